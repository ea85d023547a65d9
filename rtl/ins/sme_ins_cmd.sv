// Command sequencer of the inserter
//
// Runs one policy command at a time from sme_csr and posts its completion. Staging commands
// read the action row first, expand the selector through sme_r2p, and hand the entries to the
// placement engine (add) or the entry walk (delete, modify, rollback). COMMIT flips the epoch,
// completes, and then holds every later command off until the retire scan has finished. ABORT
// runs the same scan backwards before it completes.
`include "sme_assert.svh"

module sme_ins_cmd
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_ins_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // commands
    input  logic cmd_valid_i,
    output logic cmd_ready_o,
    // the tag stays with sme_csr, and no command uses the last two argument words
    /* verilator lint_off UNUSEDSIGNAL */
    input  cmd_t cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic cpl_valid_o,
    output cpl_t cpl_o,
    input  logic stage_refused_i,

    // range expansion
    output logic                                r2p_start_o,
    input  logic                                r2p_ready_i,
    output selector_t                           r2p_selector_o,
    input  logic                                r2p_count_valid_i,
    input  logic      [ExpansionCountWidth-1:0] r2p_count_i,
    input  logic                                r2p_too_many_i,

    // tuples
    output logic                    tuple_write_o,
    output logic   [TupleWidth-1:0] tuple_index_o,
    output tuple_t                  tuple_o,

    // own table maintenance requests
    output logic     mnt_req_valid_o,
    input  logic     mnt_req_ready_i,
    output mnt_req_t mnt_req_o,
    input  logic     mnt_rsp_valid_i,
    // the response carries the fields of every operation, and each client reads its own
    /* verilator lint_off UNUSEDSIGNAL */
    input  mnt_rsp_t mnt_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // action table maintenance
    output logic     act_req_valid_o,
    input  logic     act_req_ready_i,
    output act_req_t act_req_o,
    input  logic     act_rsp_valid_i,
    input  act_rsp_t act_rsp_i,

    // epoch
    input  logic epoch_i,
    output logic flip_o,
    input  logic drained_i,
    output logic batch_failed_o,
    output logic busy_o,

    // placement engine
    output logic                           place_start_o,
    output logic [      PolicyIdWidth-1:0] policy_id_o,
    output logic [          PrioWidth-1:0] prio_o,
    output logic                           stage_epoch_o,
    input  logic                           place_done_i,
    input  logic                           place_full_i,
    input  logic [ExpansionCountWidth-1:0] place_placed_i,
    input  logic [ExpansionCountWidth-1:0] place_stashed_i,

    // entry walk
    output logic                                 walk_start_o,
    output walk_mode_e                           walk_mode_o,
    output logic       [ExpansionCountWidth-1:0] walk_limit_o,
    output logic                                 walk_write_valid_o,
    output logic       [          PrioWidth-1:0] walk_write_prio_o,
    input  logic                                 walk_done_i,
    input  logic                                 walk_ecc_error_i,
    input  logic       [ExpansionCountWidth-1:0] walk_failed_index_i,
    input  logic                                 walk_prio_valid_i,
    input  logic       [          PrioWidth-1:0] walk_prio_i,

    // retire scan and journal
    output logic retire_start_o,
    output logic retire_revert_o,
    input  logic retire_done_i,
    input  logic retire_released_i,
    output logic journal_add_o,
    input  logic staged_i
);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_ROW_READ,
    ST_DESC_READ,
    ST_EXPAND,
    ST_COUNT,
    ST_PLACE,
    ST_WALK,
    ST_DESC_WRITE,
    ST_COPY_WRITE,
    ST_COUNTER_CLEAR,
    ST_COUNTER_READ,
    ST_SLOT_READ,
    ST_SLOT_CLEAR,
    ST_TUPLE_WRITE,
    ST_FLIP,
    ST_FLIP_SETTLE,
    ST_COMPLETE,
    ST_RETIRE
  } cmd_state_e;

  // expansions of one command
  typedef enum logic [2:0] {
    PASS_PLACE,
    PASS_ROLLBACK,
    PASS_CHECK,
    PASS_WRITE,
    PASS_RESTORE
  } pass_e;

  localparam int unsigned TooManyCount = MaxExpansion + 1;
  localparam int unsigned SaIndexLsb = SaGenWidth;
  localparam int unsigned ArgWordsUsed = 22;

  cmd_state_e                                  state_q;
  cmd_state_e                                  state_d;
  pass_e                                       pass_q;
  pass_e                                       pass_d;

  opcode_e                                     opcode_q;
  logic        [       ArgWordsUsed-1:0][31:0] args_q;
  logic                                        stage_epoch_q;
  action_row_t                                 row_q;
  selector_t                                   selector_q;
  logic        [     PolicyGenWidth-1:0]       gen_q;
  logic        [ExpansionCountWidth-1:0]       count_q;
  logic        [ExpansionCountWidth-1:0]       placed_q;
  logic        [ExpansionCountWidth-1:0]       stashed_q;
  logic        [ExpansionCountWidth-1:0]       restore_limit_q;
  logic        [          PrioWidth-1:0]       saved_prio_q;
  logic                                        flipped_q;

  // completion
  logic                                        cpl_valid_q;
  code_e                                       cpl_code_q;
  logic        [       CplDataWords-1:0][31:0] cpl_data_q;
  logic                                        finish;
  code_e                                       finish_code;
  logic        [       CplDataWords-1:0][31:0] finish_data;

  // batch state
  logic                                        batch_failed_q;
  logic        [   PolicyCountWidth-1:0]       present_count_q;
  logic                                        count_up;
  logic                                        count_down;

  logic                                        journal_add;

  // outputs
  logic                                        r2p_start_q;
  logic                                        retire_start_q;
  logic                                        flip_q;
  logic                                        tuple_write_q;
  logic                                        place_start;
  logic                                        walk_start;

  // act client
  logic                                        act_valid_q;
  logic                                        act_wait_q;
  act_req_t                                    act_req_q;
  logic                                        act_issue;
  act_req_t                                    act_next;
  logic                                        act_busy;
  logic                                        act_done;

  // mnt client
  logic                                        mnt_valid_q;
  logic                                        mnt_wait_q;
  mnt_req_t                                    mnt_req_q;
  logic                                        mnt_issue;
  mnt_req_t                                    mnt_next;
  logic                                        mnt_busy;
  logic                                        mnt_done;

  // ---------------------------------------------------------------------------
  // Command fields
  // ---------------------------------------------------------------------------

  opcode_e                                     opcode;
  logic        [      PolicyIdWidth-1:0]       policy_id;
  action_e                                     arg_action;
  logic        [          PrioWidth-1:0]       arg_prio;
  sa_handle_t                                  arg_sa;
  logic                                        change_action;
  logic                                        change_sa;
  logic                                        change_prio;
  logic                                        counter_clear;
  logic                                        slot_stash;
  slot_loc_t                                   slot_loc;
  logic        [     StashSlotWidth-1:0]       slot_number;
  selector_t                                   arg_selector;
  logic                                        staging_op;

  // an address field is four words, most significant first, and a narrow address is the top
  function automatic logic [AddrWidth-1:0] arg_address(logic [127:0] words);
    return AddrWidth'(words >> (128 - AddrWidth));
  endfunction

  function automatic logic [31:0] copy_word(logic present, action_e action,
                                            logic [PolicyGenWidth-1:0] gen);
    logic [31:0] word;
    word        = '0;
    word[31]    = present;
    word[25:24] = action;
    word[7:0]   = 8'(gen);
    return word;
  endfunction

  function automatic logic [31:0] handle_word(sa_handle_t handle);
    logic [31:0] word;
    word = '0;
    word[SaIndexLsb+:SaIndexWidth] = handle.index;
    word[SaGenWidth-1:0] = handle.gen;
    return word;
  endfunction

  assign opcode        = opcode_q;
  assign policy_id     = args_q[0][PolicyIdWidth-1:0];
  assign arg_action    = action_e'(args_q[0][17:16]);
  assign arg_prio      = args_q[1][PrioWidth-1:0];
  assign arg_sa.index  = args_q[3][SaIndexLsb+:SaIndexWidth];
  assign arg_sa.gen    = args_q[3][SaGenWidth-1:0];
  assign change_action = args_q[0][28];
  assign change_sa     = args_q[0][29];
  assign change_prio   = args_q[0][30];
  assign counter_clear = args_q[0][31];
  assign slot_stash    = args_q[0][0];
  assign slot_loc.bank = args_q[1][BankWidth-1:0];
  assign slot_loc.row  = args_q[2][BankRowWidth-1:0];
  assign slot_loc.slot = args_q[3][BucketSlotWidth-1:0];
  assign slot_number   = args_q[3][StashSlotWidth-1:0];
  assign staging_op    = opcode inside {OP_POLICY_ADD, OP_POLICY_DELETE, OP_POLICY_MODIFY};

  always_comb begin
    arg_selector.dir         = dir_e'(args_q[0][20]);
    arg_selector.family      = family_e'(args_q[0][21]);
    arg_selector.proto_any   = args_q[0][24];
    arg_selector.vrf         = args_q[2][VrfWidth-1:0];
    arg_selector.proto       = args_q[2][23:16];
    arg_selector.src_port_lo = args_q[4][15:0];
    arg_selector.src_port_hi = args_q[4][31:16];
    arg_selector.dst_port_lo = args_q[5][15:0];
    arg_selector.dst_port_hi = args_q[5][31:16];
    arg_selector.src_lo      = arg_address({args_q[6], args_q[7], args_q[8], args_q[9]});
    arg_selector.src_hi      = arg_address({args_q[10], args_q[11], args_q[12], args_q[13]});
    arg_selector.dst_lo      = arg_address({args_q[14], args_q[15], args_q[16], args_q[17]});
    arg_selector.dst_hi      = arg_address({args_q[18], args_q[19], args_q[20], args_q[21]});
  end

  // TUPLE_SET
  always_comb begin
    tuple_o.lens.src_len      = args_q[1][AddrLenWidth-1:0];
    tuple_o.lens.dst_len      = args_q[1][8+:AddrLenWidth];
    tuple_o.lens.src_port_len = args_q[1][16+:PortLenWidth];
    tuple_o.lens.dst_port_len = args_q[1][24+:PortLenWidth];
    tuple_o.lens.proto_exact  = args_q[1][31];
    tuple_o.seed0             = {args_q[3], args_q[2]};
    tuple_o.seed1             = {args_q[5], args_q[4]};
  end

  assign tuple_index_o = args_q[0][TupleWidth-1:0];

  // ---------------------------------------------------------------------------
  // Table clients
  // ---------------------------------------------------------------------------

  assign act_busy = act_valid_q || act_wait_q;
  assign act_done = act_wait_q && act_rsp_valid_i;
  assign mnt_busy = mnt_valid_q || mnt_wait_q;
  assign mnt_done = mnt_wait_q && mnt_rsp_valid_i;

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  action_copy_t stage_copy;
  logic         other_present;
  logic         rsp_stage_present;
  logic         rsp_other_present;
  logic         slot_uncorrectable;

  assign stage_copy = row_q.copy[stage_epoch_q];
  assign other_present = row_q.copy[!stage_epoch_q].present;
  assign rsp_stage_present = act_rsp_i.row.copy[stage_epoch_q].present;
  assign rsp_other_present = act_rsp_i.row.copy[!stage_epoch_q].present;
  assign slot_uncorrectable = slot_stash ? mnt_rsp_i.read_uncorrectable[0] :
                                           mnt_rsp_i.read_uncorrectable[slot_loc.slot];

  always_comb begin
    state_d        = state_q;
    pass_d         = pass_q;
    finish         = 1'b0;
    finish_code    = CODE_OK;
    finish_data    = '0;
    act_issue      = 1'b0;
    act_next       = '0;
    mnt_issue      = 1'b0;
    mnt_next       = '0;
    place_start    = 1'b0;
    walk_start     = 1'b0;
    journal_add    = 1'b0;
    count_up       = 1'b0;
    count_down     = 1'b0;

    act_next.id    = policy_id;
    act_next.epoch = stage_epoch_q;

    mnt_next.epoch = stage_epoch_q;

    unique case (state_q)
      ST_IDLE: begin
        if (cmd_valid_i && cmd_ready_o) begin
          unique case (cmd_i.opcode)
            OP_POLICY_ADD, OP_POLICY_DELETE, OP_POLICY_MODIFY, OP_POLICY_READ: begin
              state_d = ST_ROW_READ;
            end
            OP_COUNTER_READ: state_d = ST_COUNTER_READ;
            OP_SLOT_CLEAR:   state_d = ST_SLOT_READ;
            OP_TUPLE_SET:    state_d = ST_TUPLE_WRITE;
            OP_COMMIT: begin
              if (batch_failed_q) begin
                finish      = 1'b1;
                finish_code = CODE_BATCH_FAILED;
              end else if (!staged_i) begin
                finish         = 1'b1;
                finish_data[0] = 32'(epoch_i);
              end else begin
                state_d = ST_FLIP;
              end
            end
            OP_ABORT:        state_d = ST_RETIRE;
            default: begin
              finish      = 1'b1;
              finish_code = CODE_BAD_OPCODE;
            end
          endcase
        end
      end

      // Action row: presence, generation and the ECC check of the command's own row
      ST_ROW_READ: begin
        act_next.op = ACT_OP_READ;
        act_issue   = !act_busy;
        if (act_done) begin
          if (act_rsp_i.uncorrectable) begin
            finish      = 1'b1;
            finish_code = CODE_ECC_ERROR;
          end else begin
            unique case (opcode)
              OP_POLICY_ADD: begin
                if (rsp_stage_present || rsp_other_present) begin
                  finish      = 1'b1;
                  finish_code = CODE_ID_IN_USE;
                end else begin
                  pass_d  = PASS_PLACE;
                  state_d = ST_EXPAND;
                end
              end
              OP_POLICY_DELETE, OP_POLICY_MODIFY: begin
                if (!rsp_stage_present) begin
                  finish      = 1'b1;
                  finish_code = CODE_NO_POLICY;
                end else if (opcode == OP_POLICY_DELETE || change_prio) begin
                  state_d = ST_DESC_READ;
                end else begin
                  state_d = ST_COPY_WRITE;
                end
              end
              default: begin
                finish = 1'b1;
                finish_data[0] = copy_word(
                  act_rsp_i.row.copy[0].present,
                  act_rsp_i.row.copy[0].action,
                  act_rsp_i.row.copy[0].gen
                );
                finish_data[1] = handle_word(act_rsp_i.row.copy[0].sa);
                finish_data[2] = copy_word(
                  act_rsp_i.row.copy[1].present,
                  act_rsp_i.row.copy[1].action,
                  act_rsp_i.row.copy[1].gen
                );
                finish_data[3] = handle_word(act_rsp_i.row.copy[1].sa);
              end
            endcase
          end
        end
      end

      ST_DESC_READ: begin
        act_next.op = ACT_OP_DESC_READ;
        act_issue   = !act_busy;
        if (act_done) begin
          if (act_rsp_i.uncorrectable) begin
            finish      = 1'b1;
            finish_code = CODE_ECC_ERROR;
          end else begin
            pass_d  = PASS_CHECK;
            state_d = ST_EXPAND;
          end
        end
      end

      ST_EXPAND: begin
        if (r2p_ready_i && !r2p_start_q) begin
          state_d = ST_COUNT;
        end
      end

      ST_COUNT: begin
        if (r2p_count_valid_i) begin
          if (r2p_too_many_i) begin
            // A stored descriptor always expanded before, so only an add can land here
            finish      = 1'b1;
            finish_code = (pass_q == PASS_PLACE) ? CODE_TOO_MANY_ENTRIES : CODE_ECC_ERROR;
            if (pass_q == PASS_PLACE) begin
              finish_data[0] = 32'(r2p_count_i) > TooManyCount ? TooManyCount : 32'(r2p_count_i);
            end
          end else if (pass_q == PASS_PLACE) begin
            place_start = 1'b1;
            state_d     = ST_PLACE;
          end else begin
            walk_start = 1'b1;
            state_d    = ST_WALK;
          end
        end
      end

      ST_PLACE: begin
        if (place_done_i) begin
          if (!place_full_i) begin
            state_d = ST_DESC_WRITE;
          end else if (place_placed_i == '0) begin
            finish      = 1'b1;
            finish_code = CODE_TABLE_FULL;
          end else begin
            pass_d  = PASS_ROLLBACK;
            state_d = ST_EXPAND;
          end
        end
      end

      ST_WALK: begin
        if (walk_done_i) begin
          unique case (pass_q)
            PASS_CHECK: begin
              if (walk_ecc_error_i) begin
                finish      = 1'b1;
                finish_code = CODE_ECC_ERROR;
              end else begin
                pass_d  = PASS_WRITE;
                state_d = ST_EXPAND;
              end
            end
            PASS_WRITE: begin
              if (walk_ecc_error_i) begin
                pass_d  = PASS_RESTORE;
                state_d = ST_EXPAND;
              end else if (opcode == OP_POLICY_DELETE) begin
                state_d = ST_COPY_WRITE;
              end else begin
                state_d = ST_DESC_WRITE;
              end
            end
            PASS_RESTORE: begin
              finish      = 1'b1;
              finish_code = CODE_ECC_ERROR;
            end
            default: begin
              finish      = 1'b1;
              finish_code = CODE_TABLE_FULL;
            end
          endcase
        end
      end

      ST_DESC_WRITE: begin
        act_next.op            = ACT_OP_DESC_WRITE;
        act_next.desc.selector = selector_q;
        act_next.desc.prio     = arg_prio;
        act_issue              = !act_busy;
        if (act_done) begin
          if (opcode == OP_POLICY_ADD || change_action || change_sa) begin
            state_d = ST_COPY_WRITE;
          end else begin
            finish = 1'b1;
          end
        end
      end

      ST_COPY_WRITE: begin
        act_next.op   = ACT_OP_WRITE_COPY;
        act_next.copy = stage_copy;
        unique case (opcode)
          OP_POLICY_ADD: begin
            act_next.copy.present = 1'b1;
            act_next.copy.action  = arg_action;
            act_next.copy.sa      = arg_sa;
            act_next.copy.gen     = gen_q;
          end
          OP_POLICY_DELETE: begin
            act_next.copy.present = 1'b0;
          end
          default: begin
            if (change_action) begin
              act_next.copy.action = arg_action;
            end
            if (change_sa) begin
              act_next.copy.sa = arg_sa;
            end
          end
        endcase
        act_issue = !act_busy;
        if (act_done) begin
          if (opcode == OP_POLICY_ADD) begin
            state_d = ST_COUNTER_CLEAR;
          end else begin
            finish = 1'b1;
          end
        end
      end

      ST_COUNTER_CLEAR: begin
        act_next.op = ACT_OP_COUNTER_CLEAR;
        act_issue   = !act_busy;
        if (act_done) begin
          finish         = 1'b1;
          finish_data[0] = 32'(gen_q);
          finish_data[1] = 32'(count_q);
          finish_data[2] = 32'(stashed_q);
        end
      end

      ST_COUNTER_READ: begin
        act_next.op    = ACT_OP_COUNTER_READ;
        act_next.clear = counter_clear;
        act_issue      = !act_busy;
        if (act_done) begin
          finish = 1'b1;
          if (act_rsp_i.uncorrectable) begin
            finish_code = CODE_ECC_ERROR;
          end else begin
            finish_data[0] = act_rsp_i.packets[31:0];
            finish_data[1] = act_rsp_i.packets[63:32];
            finish_data[2] = act_rsp_i.bytes[31:0];
            finish_data[3] = act_rsp_i.bytes[63:32];
          end
        end
      end

      // SLOT_CLEAR empties only a word that reads back uncorrectable
      ST_SLOT_READ: begin
        mnt_next.op    = MNT_READ;
        mnt_next.stash = slot_stash;
        mnt_next.bank  = slot_loc.bank;
        mnt_next.row   = slot_loc.row;
        mnt_next.slot  = slot_number;
        mnt_issue      = !mnt_busy;
        if (mnt_done) begin
          if (slot_uncorrectable) begin
            state_d = ST_SLOT_CLEAR;
          end else begin
            finish      = 1'b1;
            finish_code = CODE_NOT_POISONED;
          end
        end
      end

      ST_SLOT_CLEAR: begin
        mnt_next.op         = MNT_WRITE;
        mnt_next.write_mode = WRITE_CLEAR;
        mnt_next.stash      = slot_stash;
        mnt_next.bank       = slot_loc.bank;
        mnt_next.row        = slot_loc.row;
        mnt_next.slot       = slot_stash ? slot_number : StashSlotWidth'(slot_loc.slot);
        mnt_issue           = !mnt_busy;
        if (mnt_done) begin
          finish = 1'b1;
        end
      end

      ST_TUPLE_WRITE: begin
        finish = 1'b1;
        if (present_count_q != '0) begin
          finish_code = CODE_TABLES_NOT_EMPTY;
        end
      end

      // COMMIT: flip, complete, drain, retire
      ST_FLIP: begin
        if (drained_i) begin
          state_d = ST_FLIP_SETTLE;
        end
      end

      ST_FLIP_SETTLE: begin
        finish         = 1'b1;
        finish_data[0] = 32'(stage_epoch_q);
      end

      ST_COMPLETE: begin
        state_d = (opcode == OP_COMMIT && flipped_q) ? ST_RETIRE : ST_IDLE;
        if (staging_op && cpl_code_q == CODE_OK) begin
          journal_add = 1'b1;
          count_up    = opcode == OP_POLICY_ADD;
          count_down  = opcode == OP_POLICY_DELETE && !other_present;
        end
      end

      ST_RETIRE: begin
        count_down = retire_released_i;
        if (retire_done_i) begin
          if (opcode == OP_ABORT) begin
            finish = 1'b1;
          end else begin
            state_d = ST_IDLE;
          end
        end
      end

      default: begin
        state_d = ST_IDLE;
      end
    endcase

    if (finish) begin
      state_d = ST_COMPLETE;
    end
  end

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= ST_IDLE;
      pass_q          <= PASS_PLACE;
      cpl_valid_q     <= 1'b0;
      batch_failed_q  <= 1'b0;
      present_count_q <= '0;
      flipped_q       <= 1'b0;
      r2p_start_q     <= 1'b0;
      retire_start_q  <= 1'b0;
      flip_q          <= 1'b0;
      tuple_write_q   <= 1'b0;
      act_valid_q     <= 1'b0;
      act_wait_q      <= 1'b0;
      mnt_valid_q     <= 1'b0;
      mnt_wait_q      <= 1'b0;
    end else begin
      state_q        <= state_d;
      pass_q         <= pass_d;
      cpl_valid_q    <= state_q == ST_COMPLETE;
      r2p_start_q    <= state_q == ST_EXPAND && state_d == ST_COUNT;
      // registered, so that the retire takes the command fields loaded at acceptance
      retire_start_q <= state_q != ST_RETIRE && state_d == ST_RETIRE;
      flip_q         <= state_q == ST_FLIP && state_d == ST_FLIP_SETTLE;
      tuple_write_q  <= state_q == ST_TUPLE_WRITE && present_count_q == '0;

      if (state_q == ST_IDLE && cmd_valid_i && cmd_ready_o) begin
        flipped_q <= 1'b0;
      end
      if (flip_q) begin
        flipped_q <= 1'b1;
      end

      // ABORT clears the mark when it starts. A refusal in that same cycle belongs to a command
      // queued before the ABORT, and one during its retire to a command after it.
      if (state_q == ST_IDLE && cmd_valid_i && cmd_ready_o && cmd_i.opcode == OP_ABORT) begin
        batch_failed_q <= 1'b0;
      end else if (stage_refused_i ||
                   (state_q == ST_COMPLETE && staging_op && cpl_code_q != CODE_OK)) begin
        batch_failed_q <= 1'b1;
      end

      if (count_up) begin
        present_count_q <= present_count_q + 1'b1;
      end else if (count_down) begin
        present_count_q <= present_count_q - 1'b1;
      end

      if (act_issue) begin
        act_valid_q <= 1'b1;
      end else if (act_req_valid_o && act_req_ready_i) begin
        act_valid_q <= 1'b0;
        act_wait_q  <= 1'b1;
      end
      if (act_done) begin
        act_wait_q <= 1'b0;
      end

      if (mnt_issue) begin
        mnt_valid_q <= 1'b1;
      end else if (mnt_req_valid_o && mnt_req_ready_i) begin
        mnt_valid_q <= 1'b0;
        mnt_wait_q  <= 1'b1;
      end
      if (mnt_done) begin
        mnt_wait_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Data registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (state_q == ST_IDLE && cmd_valid_i && cmd_ready_o) begin
      opcode_q      <= cmd_i.opcode;
      args_q        <= cmd_i.args[ArgWordsUsed-1:0];
      stage_epoch_q <= !epoch_i;
    end

    if (finish) begin
      cpl_code_q <= finish_code;
      cpl_data_q <= finish_data;
    end

    if (state_q == ST_ROW_READ && act_done) begin
      row_q <= act_rsp_i.row;
    end

    if (state_q == ST_ROW_READ && act_done) begin
      gen_q      <= act_rsp_i.row.copy[stage_epoch_q].gen;
      selector_q <= arg_selector;
    end
    if (state_q == ST_DESC_READ && act_done) begin
      selector_q <= act_rsp_i.desc.selector;
    end

    if (state_q == ST_COUNT && r2p_count_valid_i && pass_q == PASS_PLACE) begin
      count_q <= r2p_count_i;
    end

    if (state_q == ST_PLACE && place_done_i) begin
      placed_q  <= place_placed_i;
      stashed_q <= place_stashed_i;
    end

    if (state_q == ST_WALK && walk_done_i) begin
      if (pass_q == PASS_CHECK) begin
        saved_prio_q <= walk_prio_valid_i ? walk_prio_i : arg_prio;
      end
      restore_limit_q <= walk_failed_index_i + 1'b1;
    end

    if (act_issue) begin
      act_req_q <= act_next;
    end

    if (mnt_issue) begin
      mnt_req_q <= mnt_next;
    end
  end


  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign cmd_ready_o     = init_done_i && state_q == ST_IDLE && !cpl_valid_q;
  assign busy_o          = state_q != ST_IDLE || cpl_valid_q;
  assign cpl_valid_o     = cpl_valid_q;
  assign cpl_o.code      = cpl_code_q;
  assign cpl_o.data      = cpl_data_q;
  assign batch_failed_o  = batch_failed_q;

  assign r2p_start_o     = r2p_start_q;
  assign r2p_selector_o  = selector_q;
  assign tuple_write_o   = tuple_write_q;
  assign flip_o          = flip_q;

  assign act_req_valid_o = act_valid_q;
  assign act_req_o       = act_req_q;
  assign mnt_req_valid_o = mnt_valid_q;
  assign mnt_req_o       = mnt_req_q;

  assign place_start_o   = place_start;
  assign policy_id_o     = policy_id;
  assign prio_o          = arg_prio;
  assign stage_epoch_o   = stage_epoch_q;

  assign walk_start_o    = walk_start;

  assign retire_start_o  = retire_start_q;
  assign retire_revert_o = opcode == OP_ABORT;
  assign journal_add_o   = journal_add;
  always_comb begin
    walk_mode_o        = WALK_CHECK;
    walk_limit_o       = count_q;
    walk_write_valid_o = opcode != OP_POLICY_DELETE;
    walk_write_prio_o  = opcode == OP_POLICY_DELETE ? '0 : arg_prio;
    unique case (pass_q)
      PASS_ROLLBACK: begin
        walk_mode_o  = WALK_CLEAR;
        walk_limit_o = placed_q;
      end
      PASS_WRITE: begin
        walk_mode_o  = WALK_EPOCH;
        walk_limit_o = ExpansionCountWidth'(MaxExpansion);
      end
      PASS_RESTORE: begin
        walk_mode_o        = WALK_RESTORE;
        walk_limit_o       = restore_limit_q;
        walk_write_valid_o = 1'b1;
        walk_write_prio_o  = saved_prio_q;
      end
      default: begin
        walk_limit_o = ExpansionCountWidth'(MaxExpansion);
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `SME_ASSERT_KNOWN(CmdValidKnown, cmd_valid_i)
  `SME_ASSERT_KNOWN(StateKnown, state_q)
  `SME_ASSERT_KNOWN(StageRefusedKnown, stage_refused_i)
  `SME_ASSERT(CmdHeld, cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(cmd_i))
  `SME_ASSERT(NoCommandBeforeInit, !init_done_i |-> !cmd_ready_o)
  `SME_ASSERT(CompletionIsPulse, cpl_valid_o |=> !cpl_valid_o)
  `SME_ASSERT(BusyWhileExecuting, state_q != ST_IDLE |-> busy_o && !cmd_ready_o)
  `SME_ASSERT(FlipOnlyWhenDrained, flip_o |-> drained_i)
  `SME_ASSERT(EpochFollowsFlip, flip_o |=> epoch_i == stage_epoch_q)
  `SME_ASSERT(CompletionAfterFlip,
              cpl_valid_o && opcode == OP_COMMIT && flipped_q |-> epoch_i == stage_epoch_q)
  `SME_ASSERT(ExpanderReadyAtStart, r2p_start_o |-> r2p_ready_i)
  `SME_ASSERT(ActRequestHeld, act_req_valid_o && !act_req_ready_i |=> act_req_valid_o && $stable
                              (act_req_o))
  `SME_ASSERT(ActOneOutstanding, !(act_valid_q && act_wait_q))
  `SME_ASSERT(MntRequestHeld, mnt_req_valid_o && !mnt_req_ready_i |=> mnt_req_valid_o && $stable
                              (mnt_req_o))
  `SME_ASSERT(MntOneOutstanding, !(mnt_valid_q && mnt_wait_q))
  `SME_ASSERT(PresentCountInRange, 32'(present_count_q) <= NumPolicies)
  `SME_ASSERT(NoCountUnderflow, count_down |-> present_count_q != '0)
  `SME_ASSERT(TupleSetOnlyWhenEmpty, tuple_write_o |-> present_count_q == '0)

endmodule
