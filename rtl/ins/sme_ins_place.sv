// Cuckoo placement of one policy's entries
//
// Each entry from the expander is probed and written into a free slot of its most specific
// compatible tuple. Without one, we search a move path by reading and probing victims, never
// writing, and then execute it from its free end backwards, so every moved entry is written at
// its new place before its old slot is reused. An entry that fits no tuple, or finds no path in
// PlaceSearches random walks of at most MaxMoves victim reads each, goes to the stash, and one
// that cannot go there either ends the policy with full_o.
`include "sme_assert.svh"

module sme_ins_place
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_ins_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // control
    input  logic                                   start_i,
    input  logic         [      PolicyIdWidth-1:0] policy_id_i,
    input  logic         [          PrioWidth-1:0] prio_i,
    input  logic                                   epoch_i,
    input  tuple_t       [          NumTuples-1:0] tuples_i,
    input  tuple_order_t                           order_i,
    output logic                                   done_o,
    output logic                                   full_o,
    output logic         [ExpansionCountWidth-1:0] placed_o,
    output logic         [ExpansionCountWidth-1:0] stashed_o,

    // expander entries
    input  logic          entry_valid_i,
    output logic          entry_ready_o,
    input  prefix_entry_t entry_i,
    input  logic          entry_last_i,

    // table maintenance
    output logic     mnt_req_valid_o,
    input  logic     mnt_req_ready_i,
    output mnt_req_t mnt_req_o,
    input  logic     mnt_rsp_valid_i,
    // the response carries the fields of every operation, and each client reads its own
    /* verilator lint_off UNUSEDSIGNAL */
    input  mnt_rsp_t mnt_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [4:0] {
    PL_IDLE,
    PL_TAKE,
    PL_PROBE,
    PL_CHOOSE,
    PL_DECIDE,
    PL_ROTATE,
    PL_PICK,
    PL_VICTIM_READ,
    PL_VICTIM_PROBE,
    PL_MOVE_READ,
    PL_MOVE_WRITE,
    PL_STALE_CLEAR,
    PL_WRITE_NEW,
    PL_STASH_CHOOSE,
    PL_STASH_WRITE,
    PL_RETRY,
    PL_RESTART,
    PL_NEXT,
    PL_FAIL,
    PL_DRAIN,
    PL_DONE
  } place_state_e;

  localparam logic [15:0] LfsrTaps = 16'hB400;
  localparam logic [15:0] LfsrSeed = 16'h1D2B;

  place_state_e                                             state_q;
  place_state_e                                             state_d;

  // policy
  logic         [      PolicyIdWidth-1:0]                   policy_id_q;
  logic         [          PrioWidth-1:0]                   prio_q;
  logic                                                     epoch_q;

  // entry being placed
  entry_t                                                   new_q;
  logic                                                     last_q;
  logic         [          NumTuples-1:0]                   compat_new_q;
  logic         [       AttemptWidth-1:0]                   attempts_q;
  logic                                                     search_allowed;
  logic         [   SearchCountWidth-1:0]                   walks_q;
  logic         [     PathDepthWidth-1:0]                   reads_q;
  logic                                                     walk_over;

  // probe snapshot of the current search node (the new entry or the last victim)
  logic                                                     node_victim_q;
  logic         [          BankWidth-1:0]                   node_bank_q;
  logic         [       BankRowWidth-1:0]                   node_row_q;
  logic         [          NumTuples-1:0]                   compat_node_q;
  logic         [           NumBanks-1:0][BankRowWidth-1:0] rows_q;
  logic         [          BankSlots-1:0]                   free_q;
  logic         [          BankSlots-1:0]                   cand_q;
  logic         [         StashSlots-1:0]                   stash_free_q;

  // free slot choice
  logic                                                     choice_found;
  slot_loc_t                                                choice_loc;
  logic                                                     choice_found_q;
  slot_loc_t                                                choice_loc_q;

  // victim pick
  logic         [                   15:0]                   lfsr_q;
  logic         [          BankSlots-1:0]                   excluded_q;
  logic         [          BankSlots-1:0]                   rotated_q;
  logic         [      BankSlotWidth-1:0]                   rotation_q;
  logic                                                     pick_found;
  logic         [      BankSlotWidth-1:0]                   pick_offset;
  logic         [      BankSlotWidth-1:0]                   pick_index;
  slot_loc_t                                                pick_loc;
  logic         [      BankSlotWidth-1:0]                   pick_index_q;
  slot_loc_t                                                pick_loc_q;
  entry_t                                                   victim_q;

  // path execution
  slot_loc_t                                                free_target_q;
  slot_loc_t                                                new_target_q;
  logic         [     PathDepthWidth-1:0]                   exec_index_q;
  entry_t                                                   move_q;
  slot_loc_t                                                move_target;
  logic                                                     stash_found;
  logic         [     StashSlotWidth-1:0]                   stash_index;
  logic         [     StashSlotWidth-1:0]                   stash_slot_q;

  // results
  logic                                                     full_q;
  logic         [ExpansionCountWidth-1:0]                   placed_q;
  logic         [ExpansionCountWidth-1:0]                   stashed_q;

  // path stack
  logic                                                     path_clear;
  logic                                                     path_push;
  logic                                                     path_pop;
  logic         [     PathDepthWidth-1:0]                   path_depth;
  logic         [          BankSlots-1:0]                   on_path;
  logic         [     PathIndexWidth-1:0]                   path_read_index;
  slot_loc_t                                                path_read_slot;

  // maintenance client
  logic                                                     mnt_issue;
  mnt_req_t                                                 mnt_next;
  logic                                                     mnt_busy;
  logic                                                     mnt_done;
  logic         [    BucketSlotWidth-1:0]                   read_slot_q;
  entry_t                                                   read_entry;
  logic                                                     read_uncorrectable;

  entry_t                                                   new_entry;
  logic         [          NumTuples-1:0]                   group_full;
  logic         [           NumBanks-1:0]                   allowed_banks;
  logic         [          BankSlots-1:0]                   allowed_slots;
  logic                                                     take;
  logic                                                     probe_done;
  logic                                                     placed;
  logic                                                     excluded_set;

  assign entry_ready_o = (state_q == PL_TAKE) || (state_q == PL_DRAIN);
  assign take = entry_valid_i && entry_ready_o;

  assign search_allowed = 32'(attempts_q) < PlaceAttempts - 1 && 32'(walks_q) < PlaceSearches;
  assign walk_over = !pick_found || 32'(reads_q) == MaxMoves;
  assign pick_index = pick_offset + rotation_q;
  assign pick_loc = slot_at(pick_index, rows_q);
  assign probe_done = mnt_done && (state_q == PL_PROBE || state_q == PL_VICTIM_PROBE);

  assign read_entry = mnt_rsp_i.read_entry[read_slot_q];
  assign read_uncorrectable = mnt_rsp_i.read_uncorrectable[read_slot_q];

  // ---------------------------------------------------------------------------
  // Path stack
  // ---------------------------------------------------------------------------

  always_comb begin
    unique case (state_q)
      PL_MOVE_READ: path_read_index = PathIndexWidth'(exec_index_q - 1'b1);
      PL_MOVE_WRITE, PL_STALE_CLEAR: path_read_index = PathIndexWidth'(exec_index_q);
      default: path_read_index = '0;
    endcase
  end

  sme_ins_path u_path (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (path_clear),
      .push_i      (path_push),
      .push_slot_i (pick_loc),
      .pop_i       (path_pop),
      .depth_o     (path_depth),
      .rows_i      (rows_q),
      .on_path_o   (on_path),
      .read_index_i(path_read_index),
      .read_slot_o (path_read_slot)
  );

  assign move_target = (exec_index_q == path_depth) ? free_target_q : path_read_slot;

  sme_ins_choose u_choose (
      .free_i        (free_q),
      .rows_i        (rows_q),
      .order_i       (order_i),
      .choice_found_o(choice_found),
      .choice_loc_o  (choice_loc),
      .rotated_i     (rotated_q),
      .pick_found_o  (pick_found),
      .pick_offset_o (pick_offset),
      .stash_free_i  (stash_free_q),
      .stash_found_o (stash_found),
      .stash_index_o (stash_index)
  );

  sme_ins_mnt_client u_mnt (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .issue_i        (mnt_issue),
      .req_i          (mnt_next),
      .busy_o         (mnt_busy),
      .done_o         (mnt_done),
      .mnt_req_valid_o(mnt_req_valid_o),
      .mnt_req_ready_i(mnt_req_ready_i),
      .mnt_req_o      (mnt_req_o),
      .mnt_rsp_valid_i(mnt_rsp_valid_i)
  );

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  always_comb begin
    state_d        = state_q;
    mnt_issue      = 1'b0;
    mnt_next       = '0;
    path_clear     = 1'b0;
    path_push      = 1'b0;
    path_pop       = 1'b0;
    placed         = 1'b0;
    excluded_set   = 1'b0;

    mnt_next.epoch = epoch_q;

    unique case (state_q)
      PL_IDLE: begin
        if (start_i) begin
          path_clear = 1'b1;
          state_d    = PL_TAKE;
        end
      end

      PL_TAKE: begin
        if (take) begin
          state_d = PL_PROBE;
        end
      end

      PL_PROBE: begin
        mnt_next.op    = MNT_PROBE;
        mnt_next.entry = new_q;
        mnt_issue      = !mnt_busy;
        if (mnt_done) begin
          state_d = PL_CHOOSE;
        end
      end

      PL_CHOOSE: begin
        state_d = PL_DECIDE;
      end

      PL_DECIDE: begin
        if (choice_found_q) begin
          state_d = node_victim_q ? PL_MOVE_READ : PL_WRITE_NEW;
        end else if (node_victim_q || (search_allowed && |cand_q)) begin
          state_d = PL_ROTATE;
        end else begin
          state_d = PL_STASH_CHOOSE;
        end
      end

      PL_ROTATE: begin
        state_d = PL_PICK;
      end

      // A walk that ends at a dead end or the move bound starts over from the new entry with a
      // different rotation, so that the stash is kept for entries that cannot be placed at all
      PL_PICK: begin
        if (walk_over) begin
          state_d = search_allowed ? PL_RESTART : PL_STASH_CHOOSE;
        end else begin
          path_push = 1'b1;
          state_d   = PL_VICTIM_READ;
        end
      end

      PL_VICTIM_READ: begin
        mnt_next.op   = MNT_READ;
        mnt_next.bank = pick_loc_q.bank;
        mnt_next.row  = pick_loc_q.row;
        mnt_issue     = !mnt_busy;
        if (mnt_done) begin
          if (read_uncorrectable) begin
            path_pop     = 1'b1;
            excluded_set = 1'b1;
            state_d      = PL_ROTATE;
          end else begin
            state_d = PL_VICTIM_PROBE;
          end
        end
      end

      PL_VICTIM_PROBE: begin
        mnt_next.op    = MNT_PROBE;
        mnt_next.entry = victim_q;
        mnt_issue      = !mnt_busy;
        if (mnt_done) begin
          state_d = PL_CHOOSE;
        end
      end

      PL_MOVE_READ: begin
        mnt_next.op   = MNT_READ;
        mnt_next.bank = path_read_slot.bank;
        mnt_next.row  = path_read_slot.row;
        mnt_issue     = !mnt_busy;
        if (mnt_done) begin
          if (!read_uncorrectable) begin
            state_d = PL_MOVE_WRITE;
          end else if (exec_index_q != path_depth) begin
            state_d = PL_STALE_CLEAR;
          end else begin
            state_d = PL_RETRY;
          end
        end
      end

      PL_MOVE_WRITE: begin
        mnt_next.op         = MNT_WRITE;
        mnt_next.write_mode = WRITE_FULL;
        mnt_next.bank       = move_target.bank;
        mnt_next.row        = move_target.row;
        mnt_next.slot       = StashSlotWidth'(move_target.slot);
        mnt_next.entry      = move_q;
        mnt_issue           = !mnt_busy;
        if (mnt_done) begin
          if (mnt_rsp_i.write_refused) begin
            state_d = PL_RETRY;
          end else if (exec_index_q == PathDepthWidth'(1)) begin
            state_d = PL_WRITE_NEW;
          end else begin
            state_d = PL_MOVE_READ;
          end
        end
      end

      // The entry moved last is still in its old slot and the move behind it cannot follow
      PL_STALE_CLEAR: begin
        mnt_next.op         = MNT_WRITE;
        mnt_next.write_mode = WRITE_CLEAR;
        mnt_next.bank       = path_read_slot.bank;
        mnt_next.row        = path_read_slot.row;
        mnt_next.slot       = StashSlotWidth'(path_read_slot.slot);
        mnt_issue           = !mnt_busy;
        if (mnt_done) begin
          state_d = PL_RETRY;
        end
      end

      PL_WRITE_NEW: begin
        mnt_next.op         = MNT_WRITE;
        mnt_next.write_mode = WRITE_FULL;
        mnt_next.bank       = new_target_q.bank;
        mnt_next.row        = new_target_q.row;
        mnt_next.slot       = StashSlotWidth'(new_target_q.slot);
        mnt_next.entry      = new_q;
        mnt_issue           = !mnt_busy;
        if (mnt_done) begin
          if (mnt_rsp_i.write_refused) begin
            state_d = PL_RETRY;
          end else begin
            placed  = 1'b1;
            state_d = PL_NEXT;
          end
        end
      end

      PL_STASH_CHOOSE: begin
        state_d = stash_found ? PL_STASH_WRITE : PL_FAIL;
      end

      PL_STASH_WRITE: begin
        mnt_next.op         = MNT_WRITE;
        mnt_next.write_mode = WRITE_FULL;
        mnt_next.stash      = 1'b1;
        mnt_next.slot       = stash_slot_q;
        mnt_next.entry      = new_q;
        mnt_issue           = !mnt_busy;
        if (mnt_done) begin
          if (mnt_rsp_i.write_refused) begin
            state_d = PL_RETRY;
          end else begin
            placed  = 1'b1;
            state_d = PL_NEXT;
          end
        end
      end

      PL_RETRY: begin
        path_clear = 1'b1;
        state_d    = (32'(attempts_q) + 1 == PlaceAttempts) ? PL_FAIL : PL_PROBE;
      end

      PL_RESTART: begin
        path_clear = 1'b1;
        state_d    = PL_PROBE;
      end

      PL_NEXT: begin
        path_clear = 1'b1;
        state_d    = last_q ? PL_DONE : PL_TAKE;
      end

      PL_FAIL: begin
        path_clear = 1'b1;
        state_d    = last_q ? PL_DONE : PL_DRAIN;
      end

      PL_DRAIN: begin
        if (take && entry_last_i) begin
          state_d = PL_DONE;
        end
      end

      PL_DONE: begin
        state_d = PL_IDLE;
      end

      default: begin
        state_d = PL_IDLE;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= PL_IDLE;
      last_q        <= 1'b0;
      attempts_q    <= '0;
      walks_q       <= '0;
      reads_q       <= '0;
      node_victim_q <= 1'b0;
      lfsr_q        <= LfsrSeed;
      full_q        <= 1'b0;
      placed_q      <= '0;
      stashed_q     <= '0;
    end else begin
      state_q <= state_d;

      if (state_q == PL_IDLE && start_i) begin
        full_q    <= 1'b0;
        placed_q  <= '0;
        stashed_q <= '0;
      end

      if (take) begin
        last_q     <= entry_last_i;
        attempts_q <= '0;
        walks_q    <= '0;
      end

      if (state_q == PL_RETRY) begin
        attempts_q <= attempts_q + 1'b1;
      end

      if (state_q == PL_DECIDE && state_d == PL_ROTATE && !node_victim_q) begin
        walks_q <= walks_q + 1'b1;
      end

      if (path_clear) begin
        reads_q <= '0;
      end else if (mnt_issue && state_q == PL_VICTIM_READ) begin
        reads_q <= reads_q + 1'b1;
      end

      if (probe_done) begin
        node_victim_q <= state_q == PL_VICTIM_PROBE;
      end

      if (state_q == PL_ROTATE) begin
        lfsr_q <= lfsr_q[0] ? ((lfsr_q >> 1) ^ LfsrTaps) : (lfsr_q >> 1);
      end

      if (placed) begin
        placed_q <= placed_q + 1'b1;
        if (state_q == PL_STASH_WRITE) begin
          stashed_q <= stashed_q + 1'b1;
        end
      end

      if (state_q == PL_FAIL) begin
        full_q <= 1'b1;
      end
    end
  end

  // The new entry is valid in the staging epoch only
  always_comb begin
    new_entry                = '0;
    new_entry.policy_id      = policy_id_q;
    new_entry.valid[epoch_q] = 1'b1;
    new_entry.prio[epoch_q]  = prio_q;
    new_entry.lens           = entry_i.lens;
    new_entry.key            = entry_i.key;
  end

  // Tuples whose group of the new entry's masked key is full are skipped, and a victim never
  // counts its own bank
  always_comb begin
    for (int unsigned t = 0; t < NumTuples; t++) begin
      group_full[t] = &{mnt_rsp_i.probe_group[2*t], mnt_rsp_i.probe_group[2*t+1]};
    end
    if (state_q == PL_VICTIM_PROBE) begin
      allowed_banks = tuple_banks(compat_node_q);
      allowed_banks[node_bank_q] = 1'b0;
    end else begin
      allowed_banks = tuple_banks(compat_new_q & ~group_full);
    end
    allowed_slots = bank_slots(allowed_banks);
  end

  // ---------------------------------------------------------------------------
  // Data registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (state_q == PL_IDLE && start_i) begin
      policy_id_q <= policy_id_i;
      prio_q      <= prio_i;
      epoch_q     <= epoch_i;
    end

    if (take) begin
      new_q        <= new_entry;
      compat_new_q <= compat_tuples(entry_i.lens, tuples_i);
    end

    if (probe_done) begin
      rows_q       <= mnt_rsp_i.probe_row;
      free_q       <= allowed_slots & ~mnt_rsp_i.probe_occupied & ~mnt_rsp_i.probe_uncorrectable;
      cand_q       <= allowed_slots & mnt_rsp_i.probe_occupied & ~mnt_rsp_i.probe_uncorrectable;
      stash_free_q <= ~mnt_rsp_i.stash_occupied & ~mnt_rsp_i.stash_uncorrectable;
      excluded_q   <= '0;
    end else if (excluded_set) begin
      excluded_q[pick_index_q] <= 1'b1;
    end

    if (state_q == PL_CHOOSE) begin
      choice_found_q <= choice_found;
      choice_loc_q   <= choice_loc;
    end

    if (state_q == PL_DECIDE && choice_found_q) begin
      if (node_victim_q) begin
        free_target_q <= choice_loc_q;
        exec_index_q  <= path_depth;
        new_target_q  <= path_read_slot;
      end else begin
        new_target_q <= choice_loc_q;
      end
    end

    if (state_q == PL_ROTATE) begin
      rotated_q  <= BankSlots'({cand_q & ~excluded_q & ~on_path, cand_q & ~excluded_q & ~on_path} >>
                               lfsr_q[BankSlotWidth-1:0]);
      rotation_q <= lfsr_q[BankSlotWidth-1:0];
    end

    if (state_q == PL_PICK) begin
      pick_index_q <= pick_index;
      pick_loc_q   <= pick_loc;
    end

    if (state_q == PL_VICTIM_READ && mnt_done) begin
      victim_q      <= read_entry;
      node_bank_q   <= pick_loc_q.bank;
      node_row_q    <= pick_loc_q.row;
      compat_node_q <= compat_tuples(read_entry.lens, tuples_i);
    end

    if (state_q == PL_MOVE_READ && mnt_done) begin
      move_q <= read_entry;
    end

    if (state_q == PL_MOVE_WRITE && mnt_done) begin
      exec_index_q <= exec_index_q - 1'b1;
    end

    if (state_q == PL_STASH_CHOOSE) begin
      stash_slot_q <= stash_index;
    end

    if (mnt_issue) begin
      read_slot_q <= (state_q == PL_MOVE_READ) ? path_read_slot.slot : pick_loc_q.slot;
    end
  end

  assign done_o          = state_q == PL_DONE;
  assign full_o          = full_q;
  assign placed_o        = placed_q;
  assign stashed_o       = stashed_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `SME_ASSERT_KNOWN(StartKnown, start_i)
  `SME_ASSERT_KNOWN(StateKnown, state_q)
  `SME_ASSERT(StartWhenIdle, start_i |-> state_q == PL_IDLE)
  `SME_ASSERT(PathWithinBound, 32'(path_depth) <= MaxMoves)
  `SME_ASSERT(WalksWithinBound, 32'(walks_q) <= PlaceSearches)
  `SME_ASSERT(ReadsWithinBound, 32'(reads_q) <= MaxMoves)
  `SME_ASSERT(PushNotOnPath, path_push |-> !on_path[pick_index])
  `SME_ASSERT(NoRetireOp, mnt_req_valid_o |-> mnt_req_o.op != MNT_RETIRE)
  `SME_ASSERT(
      SearchNeverWrites,
      mnt_req_valid_o && mnt_req_o.op == MNT_WRITE |-> !(state_q inside {PL_VICTIM_READ, PL_VICTIM_PROBE, PL_PROBE}))
  // A victim sits in its own row of its own bank
  `SME_ASSERT(
      VictimRowConsistent,
      probe_done && state_q == PL_VICTIM_PROBE |-> mnt_rsp_i.probe_row[node_bank_q] == node_row_q)
  // Uncorrectable words are never moved
  `SME_ASSERT(
      MoveFromCleanRead,
      state_q == PL_MOVE_READ && mnt_done && read_uncorrectable |=> state_q != PL_MOVE_WRITE)

`ifndef SYNTHESIS
  // Shadow record of the current path, per table slot, kept apart from the path stack so that
  // the revisit rule is checked independently of the membership logic above. A slot may join a
  // path once, a move may only take its entry from a slot that no earlier move of the path has
  // written, each move writes either the free end or the slot the previous move emptied, and
  // the entry a move reads back is the one the search saw in that slot.
  localparam int unsigned SlotSpace = NumBanks * BankRows * BucketSlots;

  int unsigned shadow_serial;
  int unsigned shadow_pushed       [SlotSpace];
  int unsigned shadow_written      [SlotSpace];
  slot_loc_t   shadow_source;
  slot_loc_t   shadow_last_source;
  logic        shadow_moved;
  entry_t      shadow_victim       [ MaxMoves];
  logic        revisit;
  logic        victim_changed;
  logic        source_overwritten;
  logic        target_out_of_order;
  slot_loc_t   move_write_target;

  function automatic int unsigned shadow_index(slot_loc_t loc);
    return (int'(loc.bank) * BankRows + int'(loc.row)) * BucketSlots + int'(loc.slot);
  endfunction

  assign move_write_target = state_q == PL_WRITE_NEW ? new_target_q : move_target;
  assign revisit = path_push && shadow_pushed[shadow_index(pick_loc)] == shadow_serial;
  assign source_overwritten = mnt_issue && state_q == PL_MOVE_READ && shadow_written[shadow_index(
      path_read_slot
  )] == shadow_serial;
  assign victim_changed = state_q == PL_MOVE_READ && mnt_done && !read_uncorrectable &&
      read_entry != shadow_victim[PathIndexWidth'(exec_index_q - 1'b1)];
  assign target_out_of_order = mnt_issue && (state_q == PL_MOVE_WRITE ||
      (state_q == PL_WRITE_NEW && shadow_moved)) &&
      (shadow_moved ? move_write_target != shadow_last_source : move_write_target != free_target_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_serial <= 1;
      shadow_moved  <= 1'b0;
      for (int unsigned i = 0; i < SlotSpace; i++) begin
        shadow_pushed[i]  <= 0;
        shadow_written[i] <= 0;
      end
    end else if (path_clear) begin
      shadow_serial <= shadow_serial + 1;
      shadow_moved  <= 1'b0;
    end else begin
      if (path_push) begin
        shadow_pushed[shadow_index(pick_loc)] <= shadow_serial;
      end
      if (state_q == PL_VICTIM_READ && mnt_done && !read_uncorrectable) begin
        shadow_victim[PathIndexWidth'(path_depth-1'b1)] <= read_entry;
      end
      if (mnt_issue && state_q == PL_MOVE_READ) begin
        shadow_source <= path_read_slot;
      end
      if (mnt_issue && state_q == PL_MOVE_WRITE) begin
        shadow_written[shadow_index(move_target)] <= shadow_serial;
        shadow_last_source <= shadow_source;
        shadow_moved <= 1'b1;
      end
    end
  end

  `SME_ASSERT(PathNeverRevisits, !revisit)
  `SME_ASSERT(MoveSourceNotOverwritten, !source_overwritten)
  `SME_ASSERT(MoveTargetInOrder, !target_out_of_order)
  `SME_ASSERT(MoveWritesRecordedVictim, !victim_changed)
`endif

endmodule
