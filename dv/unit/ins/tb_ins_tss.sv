// Behavioural stand-in of the sme_tss maintenance port and the sme_hash tuple registers
// Loops carry unroll_disable for Verilator, which otherwise unrolls them at every inlined call
// and takes far too long to compile the testbench.
module tb_ins_tss
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import tb_ins_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      mnt_req_valid,
    output logic                      mnt_req_ready,
    input  mnt_req_t                  mnt_req,
    output logic                      mnt_rsp_valid,
    output mnt_rsp_t                  mnt_rsp,
    input  logic                      tuple_write,
    input  logic     [TupleWidth-1:0] tuple_index,
    input  tuple_t                    tuple_value,
    output tuple_t   [ NumTuples-1:0] tuples,
    input  logic                      epoch,
    input  logic                      drained
);

  // tables
  entry_t      bank_entry         [  NumBanks] [BankRows][BucketSlots];
  bit          bank_used          [  NumBanks] [BankRows][BucketSlots];
  bit          bank_bad           [  NumBanks] [BankRows][BucketSlots];
  entry_t      stash_entry        [StashSlots];
  bit          stash_used         [StashSlots];
  bit          stash_bad          [StashSlots];

  // rows forced by a test, by bank and masked key
  int unsigned row_override       [string];

  // port behaviour

  // statistics for the tests
  int unsigned probes;
  int unsigned reads;
  int unsigned writes;
  int unsigned retires;
  int unsigned flips_seen;
  bit          retire_allowed;

  // longest run of reads after the probe of a new entry of the watched policy, which is one
  // search
  int          watch_id = -1;
  int unsigned read_run;
  int unsigned read_run_max;

  // a slot that turns uncorrectable on a chosen read of its row
  bit          poison_armed;
  int          poison_bank;
  int          poison_row;
  int          poison_slot;
  int          poison_reads;

  // full writes that find their slot uncorrectable, after letting some pass
  int          refuse_skip;
  int          refuse_writes;

  // the chosen epoch write to a policy's entry finds the word uncorrectable
  int          refuse_policy = -1;
  int          refuse_after;


  // ---------------------------------------------------------------------------
  // Hash and legality
  // ---------------------------------------------------------------------------

  function automatic string override_name(int bank, key_t masked);
    return $sformatf("%0d:%h", bank, masked);
  endfunction

  function automatic int unsigned row_of(int bank, key_t key);
    key_t masked;
    masked = mask_key(key, tuples[bank/2].lens);
    if (row_override.exists(override_name(bank, masked))) begin
      return row_override[override_name(bank, masked)];
    end
    return row_hash(masked, bank[0] ? tuples[bank/2].seed1 : tuples[bank/2].seed0);
  endfunction

  function automatic void force_row(int bank, key_t key, int unsigned row);
    row_override[override_name(bank, mask_key(key, tuples[bank/2].lens))] = row;
  endfunction

  function automatic bit legal_at(entry_t entry, int bank, int row);
    return lens_cover(entry.lens, tuples[bank/2].lens) && row_of(bank, entry.key) == row;
  endfunction

  function automatic bit same_entry(entry_t a, entry_t b);
    return a == b;
  endfunction

  // number of correctable copies of an entry in the places it may legally live
  function automatic int copies(entry_t entry);
    int count;
    int row;
    count = 0;
    /*verilator unroll_disable*/
    for (int b = 0; b < NumBanks; b++) begin
      if (lens_cover(entry.lens, tuples[b/2].lens)) begin
        row = row_of(b, entry.key);
        /*verilator unroll_disable*/
        for (int s = 0; s < BucketSlots; s++) begin
          if (bank_used[b][row][s] && !bank_bad[b][row][s] && same_entry(
                  bank_entry[b][row][s], entry
              )) begin
            count++;
          end
        end
      end
    end
    /*verilator unroll_disable*/
    for (int k = 0; k < StashSlots; k++) begin
      if (stash_used[k] && !stash_bad[k] && same_entry(stash_entry[k], entry)) begin
        count++;
      end
    end
    return count;
  endfunction

  // copies of a policy's entry by key, lens and id, wherever it may legally live
  function automatic int find(key_t key, lens_t lens, int policy_id, output entry_t found);
    int count;
    int row;
    count = 0;
    found = '0;
    /*verilator unroll_disable*/
    for (int b = 0; b < NumBanks; b++) begin
      if (lens_cover(lens, tuples[b/2].lens)) begin
        row = row_of(b, key);
        /*verilator unroll_disable*/
        for (int s = 0; s < BucketSlots; s++) begin
          if (bank_used[b][row][s] && !bank_bad[b][row][s] && bank_entry[b][row][s].key == key &&
              bank_entry[b][row][s].lens == lens && bank_entry[b][row][s].policy_id == policy_id) begin
            found = bank_entry[b][row][s];
            count++;
          end
        end
      end
    end
    /*verilator unroll_disable*/
    for (int k = 0; k < StashSlots; k++) begin
      if (stash_used[k] && !stash_bad[k] && stash_entry[k].key == key &&
          stash_entry[k].lens == lens && stash_entry[k].policy_id == policy_id) begin
        found = stash_entry[k];
        count++;
      end
    end
    return count;
  endfunction

  function automatic int stash_count(int policy_id);
    int count;
    count = 0;
    /*verilator unroll_disable*/
    for (int k = 0; k < StashSlots; k++) begin
      if (stash_used[k] && !stash_bad[k] && stash_entry[k].policy_id == policy_id) begin
        count++;
      end
    end
    return count;
  endfunction

  // correctable occupied slots, optionally leaving out entries valid in neither epoch
  function automatic int population(bit skip_unretired);
    int count;
    count = 0;
    /*verilator unroll_disable*/
    for (int b = 0; b < NumBanks; b++) begin
      /*verilator unroll_disable*/
      for (int r = 0; r < BankRows; r++) begin
        /*verilator unroll_disable*/
        for (int s = 0; s < BucketSlots; s++) begin
          if (bank_used[b][r][s] && !bank_bad[b][r][s] &&
              !(skip_unretired && bank_entry[b][r][s].valid == 2'b00)) begin
            count++;
          end
        end
      end
    end
    /*verilator unroll_disable*/
    for (int k = 0; k < StashSlots; k++) begin
      if (stash_used[k] && !stash_bad[k] && !(skip_unretired && stash_entry[k].valid == 2'b00)) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic void dump_strays(bit skip_unretired, bit [NumPolicies-1:0] present);
    int shown;
    shown = 0;
    /*verilator unroll_disable*/
    for (int b = 0; b < NumBanks; b++) begin
      /*verilator unroll_disable*/
      for (int r = 0; r < BankRows; r++) begin
        /*verilator unroll_disable*/
        for (int s = 0; s < BucketSlots; s++) begin
          if (bank_used[b][r][s] && !bank_bad[b][r][s] && !present[bank_entry[b][r][s].policy_id] &&
              !(skip_unretired && bank_entry[b][r][s].valid == 2'b00) && shown < 8) begin
            $display("  stray in bank %0d row %0d slot %0d: policy %0d valid %b %s", b, r, s,
                     bank_entry[b][r][s].policy_id, bank_entry[b][r][s].valid, key_text(
                     bank_entry[b][r][s].key, bank_entry[b][r][s].lens));
            shown++;
          end
        end
      end
    end
    /*verilator unroll_disable*/
    for (int k = 0; k < StashSlots; k++) begin
      if (stash_used[k] && !stash_bad[k] && !present[stash_entry[k].policy_id] &&
          !(skip_unretired && stash_entry[k].valid == 2'b00) && shown < 8) begin
        $display("  stray in stash %0d: policy %0d valid %b", k, stash_entry[k].policy_id,
                 stash_entry[k].valid);
        shown++;
      end
    end
  endfunction

  function automatic void clear_tables();
    /*verilator unroll_disable*/
    for (int b = 0; b < NumBanks; b++) begin
      /*verilator unroll_disable*/
      for (int r = 0; r < BankRows; r++) begin
        /*verilator unroll_disable*/
        for (int s = 0; s < BucketSlots; s++) begin
          bank_entry[b][r][s] = '0;
          bank_used[b][r][s]  = 1'b0;
          bank_bad[b][r][s]   = 1'b0;
        end
      end
    end
    /*verilator unroll_disable*/
    for (int k = 0; k < StashSlots; k++) begin
      stash_entry[k] = '0;
      stash_used[k]  = 1'b0;
      stash_bad[k]   = 1'b0;
    end
    row_override.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Operations
  // ---------------------------------------------------------------------------

  // A write that removes a correctable entry is legal only while another copy stays behind, or
  // for a clear of an entry that lookups of the current epoch do not see
  function automatic void check_removal(entry_t old, bit is_clear, string where);
    if (copies(old) < 2 && !(is_clear && !old.valid[epoch])) begin
      tb_error($sformatf(
               "%s removes the only copy of %s (policy %0d)",
               where,
               key_text(
                   old.key, old.lens
               ),
               old.policy_id
               ));
    end
  endfunction

  function automatic void retire_slot(bit stash, int bank, int row, int slot, logic new_epoch,
                                      logic revert);
    entry_t entry;
    bit     used;
    bit     bad;
    entry = stash ? stash_entry[slot] : bank_entry[bank][row][slot];
    used  = stash ? stash_used[slot] : bank_used[bank][row][slot];
    bad   = stash ? stash_bad[slot] : bank_bad[bank][row][slot];
    if (!used || bad) begin
      return;
    end
    if (!revert) begin
      entry.valid[!new_epoch] = entry.valid[new_epoch];
      entry.prio[!new_epoch]  = entry.prio[new_epoch];
    end else begin
      entry.valid[new_epoch] = entry.valid[!new_epoch];
      entry.prio[new_epoch]  = entry.prio[!new_epoch];
    end
    if (entry.valid == 2'b00) begin
      entry = '0;
      used  = 1'b0;
    end
    if (stash) begin
      stash_entry[slot] = entry;
      stash_used[slot]  = used;
    end else begin
      bank_entry[bank][row][slot] = entry;
      bank_used[bank][row][slot]  = used;
    end
  endfunction

  function automatic mnt_rsp_t execute(mnt_req_t req);
    mnt_rsp_t rsp;
    key_t     masked;
    int       row;
    rsp = '0;
    unique case (req.op)
      MNT_PROBE: begin
        probes++;
        // a search starts with the probe of an entry that is not in the tables yet
        if (int'(req.entry.policy_id) == watch_id && copies(req.entry) == 0) begin
          read_run = 0;
        end
        /*verilator unroll_disable*/
        for (int b = 0; b < NumBanks; b++) begin
          row = row_of(b, req.entry.key);
          masked = mask_key(req.entry.key, tuples[b/2].lens);
          rsp.probe_row[b] = BankRowWidth'(row);
          /*verilator unroll_disable*/
          for (int s = 0; s < BucketSlots; s++) begin
            rsp.probe_occupied[b][s]      = bank_used[b][row][s];
            rsp.probe_uncorrectable[b][s] = bank_bad[b][row][s];
            if (bank_used[b][row][s] && !bank_bad[b][row][s]) begin
              rsp.probe_exact[b][s] = bank_entry[b][row][s].key == req.entry.key &&
                                      bank_entry[b][row][s].lens == req.entry.lens &&
                                      bank_entry[b][row][s].policy_id == req.entry.policy_id;
              rsp.probe_group[b][s] = mask_key(bank_entry[b][row][s].key, tuples[b/2].lens) ==
                  masked;
            end
          end
        end
        /*verilator unroll_disable*/
        for (int k = 0; k < StashSlots; k++) begin
          rsp.stash_occupied[k] = stash_used[k];
          rsp.stash_uncorrectable[k] = stash_bad[k];
          rsp.stash_exact[k] = stash_used[k] && !stash_bad[k] &&
                               stash_entry[k].key == req.entry.key &&
                               stash_entry[k].lens == req.entry.lens &&
                               stash_entry[k].policy_id == req.entry.policy_id;
        end
      end

      MNT_READ: begin
        reads++;
        read_run++;
        if (read_run > read_run_max) begin
          read_run_max = read_run;
        end
        if (poison_armed && !req.stash && int'(req.bank) == poison_bank &&
            int'(req.row) == poison_row) begin
          poison_reads--;
          if (poison_reads == 0) begin
            /*verilator unroll_disable*/
            for (int k = 0; k < BucketSlots; k++) begin
              if (poison_slot < 0 || poison_slot == k) begin
                bank_bad[poison_bank][poison_row][k] = 1'b1;
              end
            end
            poison_armed = 1'b0;
          end
        end
        if (req.stash) begin
          rsp.read_entry[0] = stash_bad[req.slot] ? {EntryWidth{1'b1}} : stash_entry[req.slot];
          rsp.read_uncorrectable[0] = stash_bad[req.slot];
        end else begin
          /*verilator unroll_disable*/
          for (int s = 0; s < BucketSlots; s++) begin
            rsp.read_entry[s] = bank_bad[req.bank][req.row][s] ? {EntryWidth{1'b1}} :
                                                                bank_entry[req.bank][req.row][s];
            rsp.read_uncorrectable[s] = bank_bad[req.bank][req.row][s];
          end
        end
      end

      MNT_WRITE: begin
        writes++;
        if (!req.stash && req.write_mode == WRITE_FULL && !legal_at(
                req.entry, int'(req.bank), int'(req.row)
            )) begin
          tb_error($sformatf(
                   "entry %s written where it may not live (bank %0d row %0d)",
                   key_text(
                       req.entry.key, req.entry.lens
                   ),
                   req.bank,
                   req.row
                   ));
        end
        rsp.write_refused = write_slot(req);
      end

      MNT_RETIRE: begin
        retires++;
        if (!retire_allowed) begin
          tb_error("table retire while no COMMIT or ABORT is executing");
        end
        if (!req.revert && (!drained || epoch != req.epoch)) begin
          tb_error("table retire before the old epoch drained");
        end
        if (req.stash) begin
          /*verilator unroll_disable*/
          for (int k = 0; k < StashSlots; k++) begin
            retire_slot(1'b1, 0, 0, k, req.epoch, req.revert);
          end
        end else begin
          /*verilator unroll_disable*/
          for (int b = 0; b < NumBanks; b++) begin
            /*verilator unroll_disable*/
            for (int s = 0; s < BucketSlots; s++) begin
              retire_slot(1'b0, b, int'(req.row), s, req.epoch, req.revert);
            end
          end
        end
      end

      default: tb_error("unknown maintenance operation");
    endcase
    return rsp;
  endfunction

  function automatic logic write_slot(mnt_req_t req);
    entry_t entry;
    bit     used;
    bit     bad;
    logic   refused;
    int     bank;
    int     row;
    int     slot;
    string  where;
    bank = int'(req.bank);
    row = int'(req.row);
    slot = req.stash ? int'(req.slot) : int'(req.slot[BucketSlotWidth-1:0]);
    where = req.stash ? $sformatf("stash %0d", slot) :
        $sformatf("bank %0d row %0d slot %0d", bank, row, slot);
    entry = req.stash ? stash_entry[slot] : bank_entry[bank][row][slot];
    used = req.stash ? stash_used[slot] : bank_used[bank][row][slot];
    bad = req.stash ? stash_bad[slot] : bank_bad[bank][row][slot];
    refused = 1'b0;
    unique case (req.write_mode)
      WRITE_FULL: begin
        if (refuse_writes > 0) begin
          if (refuse_skip > 0) begin
            refuse_skip--;
          end else begin
            refuse_writes--;
            bad = 1'b1;
          end
        end
        if (bad) begin
          refused = 1'b1;
        end else begin
          if (used && entry != req.entry) begin
            check_removal(entry, 1'b0, where);
          end
          entry = req.entry;
          used  = 1'b1;
        end
      end
      WRITE_EPOCH: begin
        if (used && !bad && int'(entry.policy_id) == refuse_policy) begin
          refuse_after--;
          if (refuse_after == 0) begin
            bad = 1'b1;
            refuse_policy = -1;
          end
        end
        if (bad) begin
          refused = 1'b1;
        end else if (!used) begin
          tb_error($sformatf("epoch write to the empty %s", where));
        end else begin
          entry.valid[req.epoch] = req.epoch_valid;
          entry.prio[req.epoch]  = req.epoch_prio;
        end
      end
      WRITE_CLEAR: begin
        if (used && !bad) begin
          check_removal(entry, 1'b1, where);
        end
        entry = '0;
        used  = 1'b0;
        bad   = 1'b0;
      end
      default: begin
        bad = 1'b1;
      end
    endcase
    if (req.stash) begin
      stash_entry[slot] = entry;
      stash_used[slot]  = used;
      stash_bad[slot]   = bad;
    end else begin
      bank_entry[bank][row][slot] = entry;
      bank_used[bank][row][slot]  = used;
      bank_bad[bank][row][slot]   = bad;
    end
    return refused;
  endfunction

  // ---------------------------------------------------------------------------
  // Port
  // ---------------------------------------------------------------------------

  // The port follows the engine and its arbiter: an accepted operation enters at the next cycle
  // whose count is 3 modulo 4, unless a write entered in the slot before, and answers 8 cycles
  // after it enters. The request register is free again once its operation enters, so up to
  // three operations are in flight. A scrubber that always has work takes the register whenever
  // the arbiter would let it, which is the most it can take from the inserter: once it has gone
  // 12 slots without entering, or after 8 cycles without an inserter request. Its operation is a
  // retire, which keeps the next slot free.
  localparam int unsigned SlotCycles = 4;
  localparam int unsigned EntryLatency = 8;
  localparam int unsigned ScrubDueSlots = 12;
  localparam int unsigned InsQuietCycles = 8;

  longint unsigned   port_cycle;
  bit                waiting_valid;
  bit                waiting_scrub;
  mnt_req_t          waiting_req;
  bit                last_entry_wrote;
  int unsigned       scrub_slots;
  int unsigned       quiet_cycles;
  bit                scrub_due;
  mnt_rsp_t          answer_queue       [$];
  longint unsigned   answer_due         [$];
  int unsigned       in_flight_max;
  int unsigned       scrub_entries;

  assign scrub_due = scrub_slots >= ScrubDueSlots;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_req_ready <= 1'b0;
      mnt_rsp_valid <= 1'b0;
      mnt_rsp       <= '0;
      port_cycle = 0;
      waiting_valid = 1'b0;
      waiting_scrub = 1'b0;
      last_entry_wrote = 1'b0;
      scrub_slots = 0;
      quiet_cycles = 0;
      answer_queue.delete();
      answer_due.delete();
      /*verilator unroll_disable*/
      for (int t = 0; t < NumTuples; t++) begin
        tuples[t] <= reset_tuple(t);
      end
    end else begin
      mnt_rsp_valid <= 1'b0;

      // answer
      if (answer_due.size() != 0 && answer_due[0] <= port_cycle) begin
        mnt_rsp_valid <= 1'b1;
        mnt_rsp       <= answer_queue.pop_front();
        void'(answer_due.pop_front());
      end

      // slot entry
      if (port_cycle % SlotCycles == SlotCycles - 1) begin
        if (waiting_valid && !last_entry_wrote) begin
          if (waiting_scrub) begin
            scrub_entries++;
            scrub_slots = 0;
            last_entry_wrote = 1'b1;
          end else begin
            answer_queue.push_back(execute(waiting_req));
            answer_due.push_back(port_cycle + EntryLatency);
            last_entry_wrote = waiting_req.op inside {MNT_WRITE, MNT_RETIRE};
            if (scrub_slots < ScrubDueSlots) scrub_slots++;
          end
          waiting_valid = 1'b0;
        end else begin
          last_entry_wrote = 1'b0;
          if (scrub_slots < ScrubDueSlots) scrub_slots++;
        end
      end

      // request register
      if (mnt_req_valid && mnt_req_ready) begin
        waiting_valid = 1'b1;
        waiting_scrub = 1'b0;
        waiting_req   = mnt_req;
        if (answer_queue.size() + 1 > in_flight_max) begin
          in_flight_max = answer_queue.size() + 1;
        end
      end else if (!waiting_valid && (scrub_due ||
                                      (!mnt_req_valid && quiet_cycles >= InsQuietCycles))) begin
        waiting_valid = 1'b1;
        waiting_scrub = 1'b1;
      end
      if (mnt_req_valid) quiet_cycles = 0;
      else if (quiet_cycles < InsQuietCycles) quiet_cycles++;

      mnt_req_ready <= !waiting_valid && !scrub_due;

      if (tuple_write) begin
        tuples[tuple_index] <= tuple_value;
      end
      port_cycle++;
    end
  end

endmodule
