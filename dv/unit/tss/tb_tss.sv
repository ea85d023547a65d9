// Unit testbench of sme_tss
`timescale 1ns / 1ps

module tb_tss;
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import tb_tss_pkg::*;

  localparam int unsigned TestCycleLimit = 400000;
  localparam int unsigned InitExtraCycles = 37;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                         clk;
  logic                         rst_n;

  logic                         init_done;
  logic                         init_done_in;
  logic                         ob_valid;
  logic                         ob_ready;
  sel_req_t                     ob_req;
  logic                         ib_valid;
  logic                         ib_ready;
  sel_req_t                     ib_req;
  logic                         ob_credit;
  logic                         ib_credit;
  logic                         epoch;
  logic                         accept;
  logic                         cand_valid;
  cands_t                       cand;
  lookup_ctx_t                  cand_ctx;

  logic                         tuple_write;
  logic        [TupleWidth-1:0] tuple_index;
  tuple_t                       tuple_value;
  tuple_t      [ NumTuples-1:0] tuples;

  logic                         mnt_valid;
  logic                         mnt_ready;
  mnt_req_t                     mnt_req;
  logic                         mnt_rsp_valid;
  mnt_rsp_t                     mnt_rsp;

  logic                         lookup_error_valid;
  table_e                       lookup_error_table;
  logic        [          31:0] lookup_error_address;
  logic                         scrub_error_valid;
  table_e                       scrub_error_table;
  logic        [          31:0] scrub_error_address;

  sme_tss u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .init_done_o           (init_done),
      .ob_req_valid_i        (ob_valid),
      .ob_req_ready_o        (ob_ready),
      .ob_req_i              (ob_req),
      .ib_req_valid_i        (ib_valid),
      .ib_req_ready_o        (ib_ready),
      .ib_req_i              (ib_req),
      .ob_credit_i           (ob_credit),
      .ib_credit_i           (ib_credit),
      .init_done_i           (init_done_in),
      .epoch_i               (epoch),
      .accept_o              (accept),
      .cand_valid_o          (cand_valid),
      .cand_o                (cand),
      .cand_ctx_o            (cand_ctx),
      .tuple_write_i         (tuple_write),
      .tuple_index_i         (tuple_index),
      .tuple_i               (tuple_value),
      .tuples_o              (tuples),
      .mnt_req_valid_i       (mnt_valid),
      .mnt_req_ready_o       (mnt_ready),
      .mnt_req_i             (mnt_req),
      .mnt_rsp_valid_o       (mnt_rsp_valid),
      .mnt_rsp_o             (mnt_rsp),
      .lookup_error_valid_o  (lookup_error_valid),
      .lookup_error_table_o  (lookup_error_table),
      .lookup_error_address_o(lookup_error_address),
      .scrub_error_valid_o   (scrub_error_valid),
      .scrub_error_table_o   (scrub_error_table),
      .scrub_error_address_o (scrub_error_address)
  );

  // ---------------------------------------------------------------------------
  // Error log on the two report ports, for the hot-slot test
  // ---------------------------------------------------------------------------

  localparam int unsigned LogEntries = 16;

  logic               log_evt_valid;
  evt_t               log_evt;
  logic               log_clear;
  logic        [ 3:0] log_index;
  logic               log_read_valid;
  table_e             log_read_table;
  logic        [31:0] log_read_address;
  logic        [15:0] log_read_count;
  logic        [ 4:0] log_level;
  logic        [31:0] log_full;
  int unsigned        log_ready_rate;
  evt_t               log_events       [$];

  sme_ecc_log #(
      .NumSources(2),
      .Entries   (LogEntries)
  ) u_log (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .report_valid_i  ({scrub_error_valid, lookup_error_valid}),
      .report_table_i  ({scrub_error_table, lookup_error_table}),
      .report_address_i({scrub_error_address, lookup_error_address}),
      .evt_valid_o     (log_evt_valid),
      .evt_o           (log_evt),
      .evt_turn_i      (log_evt_turn),
      .evt_contend_i   (log_evt_contend),
      .clear_i         (log_clear),
      .read_index_i    (log_index),
      .read_valid_o    (log_read_valid),
      .read_table_o    (log_read_table),
      .read_address_o  (log_read_address),
      .read_count_o    (log_read_count),
      .level_o         (log_level),
      .full_count_o    (log_full)
  );

  // A limit event contends for the event input at random, and the log gets the cycle after it
  // loses one, as at the event merge of sme_csr.
  logic log_evt_turn;
  logic log_evt_contend;
  logic log_evt_goes;

  always @(negedge clk) log_evt_contend = !chance(log_ready_rate);
  assign log_evt_goes = log_evt_valid && (log_evt_turn || !log_evt_contend);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) log_evt_turn <= 1'b0;
    else log_evt_turn <= log_evt_valid && !log_evt_goes;
  end

  always @(posedge clk) begin
    if (!rst_n) log_events.delete();
    else if (log_evt_goes) log_events.push_back(log_evt);
  end

  // ---------------------------------------------------------------------------
  // Reference hashes: the bucket rows of accepted lookups, and of keys to place
  // ---------------------------------------------------------------------------

  logic lookup_hash_valid;
  key_t lookup_hash_key;
  logic lookup_rows_valid;
  rows_t lookup_rows;
  logic fill_hash_valid;
  key_t fill_hash_key;
  logic fill_rows_valid;
  rows_t fill_rows;
  tuple_t [NumTuples-1:0] ref_tuples;

  sme_hash u_lookup_hash (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .key_valid_i  (lookup_hash_valid),
      .key_i        (lookup_hash_key),
      .hash_valid_o (lookup_rows_valid),
      .row_o        (lookup_rows),
      .masked_key_o (),
      .tuple_write_i(tuple_write),
      .tuple_index_i(tuple_index),
      .tuple_i      (tuple_value),
      .tuples_o     ()
  );

  sme_hash u_fill_hash (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .key_valid_i  (fill_hash_valid),
      .key_i        (fill_hash_key),
      .hash_valid_o (fill_rows_valid),
      .row_o        (fill_rows),
      .masked_key_o (),
      .tuple_write_i(tuple_write),
      .tuple_index_i(tuple_index),
      .tuple_i      (tuple_value),
      .tuples_o     (ref_tuples)
  );

  // ---------------------------------------------------------------------------
  // Clock, cycle count, wheel phase as the testbench expects it
  // ---------------------------------------------------------------------------

  longint unsigned cycle;
  int unsigned     tb_phase;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tb_phase <= 0;
    else tb_phase <= (tb_phase + 1) % 4;
  end

  // ---------------------------------------------------------------------------
  // Test bookkeeping
  // ---------------------------------------------------------------------------

  string           test_name;
  int unsigned     test_errors;
  int unsigned     total_failed;
  longint unsigned test_start;

  task automatic fail(string what);
    if (test_errors < 10) $error("%s: %s (cycle %0d)", test_name, what, cycle);
    test_errors++;
  endtask

  task automatic verdict();
    $display("%s: %0d cycles", test_name, cycle - test_start);
    if (test_errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d mismatches", test_name, test_errors);
      total_failed++;
    end
  endtask

  initial begin
    cycle = 0;
    test_start = 0;
    test_name = "setup";
    forever begin
      @(posedge clk);
      if (cycle - test_start > TestCycleLimit) begin
        $display("FAIL %s: watchdog, no end after %0d cycles", test_name, TestCycleLimit);
        $fatal(1, "watchdog");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table model
  // ---------------------------------------------------------------------------

  tb_code_t model_raw  [  NumBanks] [BankRows][BucketSlots];
  entry_t   model_entry[  NumBanks] [BankRows][BucketSlots];
  logic     model_bad  [  NumBanks] [BankRows][BucketSlots];
  tb_code_t stash_raw  [StashSlots];
  entry_t   stash_entry[StashSlots];
  logic     stash_bad  [StashSlots];

  task automatic set_bank_word(int unsigned bank, int unsigned row, int unsigned slot,
                               tb_code_t raw);
    model_raw[bank][row][slot] = raw;
    tb_decode(raw, model_entry[bank][row][slot], model_bad[bank][row][slot]);
  endtask

  task automatic set_stash_word(int unsigned slot, tb_code_t raw);
    stash_raw[slot] = raw;
    tb_decode(raw, stash_entry[slot], stash_bad[slot]);
  endtask

  task automatic model_clear();
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      for (int unsigned row = 0; row < BankRows; row++) begin
        for (int unsigned slot = 0; slot < BucketSlots; slot++) begin
          set_bank_word(bank, row, slot, tb_encode('0));
        end
      end
    end
    for (int unsigned slot = 0; slot < StashSlots; slot++) set_stash_word(slot, tb_encode('0));
  endtask

  // candidates of one lookup as the tables stand
  function automatic void model_cands(input key_t key, input logic lookup_epoch, input rows_t rows,
                                      output cands_t cands, output logic ecc_error);
    cands     = '0;
    ecc_error = 1'b0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      for (int unsigned slot = 0; slot < BucketSlots; slot++) begin
        entry_t entry;
        int unsigned index;
        index = bank * BucketSlots + slot;
        entry = model_entry[bank][rows[bank]][slot];
        if (model_bad[bank][rows[bank]][slot]) begin
          ecc_error = 1'b1;
        end else if (entry.valid[lookup_epoch] && tb_match(key, entry)) begin
          cands[index].hit       = 1'b1;
          cands[index].prio      = entry.prio[lookup_epoch];
          cands[index].policy_id = entry.policy_id;
        end
      end
    end
    for (int unsigned slot = 0; slot < StashSlots; slot++) begin
      int unsigned index;
      index = NumBanks * BucketSlots + slot;
      if (stash_bad[slot]) begin
        ecc_error = 1'b1;
      end else if (stash_entry[slot].valid[lookup_epoch] && tb_match(key, stash_entry[slot])) begin
        cands[index].hit       = 1'b1;
        cands[index].prio      = stash_entry[slot].prio[lookup_epoch];
        cands[index].policy_id = stash_entry[slot].policy_id;
      end
    end
  endfunction

  // the first uncorrectable word a lookup on these rows reads, banks first
  function automatic site_t model_first_bad(rows_t rows);
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      for (int unsigned slot = 0; slot < BucketSlots; slot++) begin
        if (model_bad[bank][rows[bank]][slot]) return bank_site(bank, rows[bank], slot);
      end
    end
    for (int unsigned slot = 0; slot < StashSlots; slot++) begin
      if (stash_bad[slot]) return stash_site(slot);
    end
    return '0;
  endfunction

  function automatic logic model_bad_at(site_t site);
    if (site.table_id == TABLE_STASH) return stash_bad[site.address];
    return model_bad[site.address[19:16]][site.address[15:8]][site.address[1:0]];
  endfunction

  // A scrub rewrites a single-bit word corrected and an uncorrectable one as poison, and
  // reports each uncorrectable word in bank and slot order.
  int unsigned scrub_fixed;
  int unsigned scrub_poisoned;
  site_t       scrub_expected [$];
  site_t       scrub_reports  [$];
  site_t       lookup_reports [$];

  task automatic model_scrub(logic stash, int unsigned row);
    if (stash) begin
      for (int unsigned slot = 0; slot < StashSlots; slot++) begin
        if (stash_bad[slot]) begin
          scrub_expected.push_back(stash_site(slot));
          if (stash_raw[slot] != Poison) scrub_poisoned++;
          set_stash_word(slot, Poison);
        end else if (stash_raw[slot] != tb_encode(stash_entry[slot])) begin
          scrub_fixed++;
          set_stash_word(slot, tb_encode(stash_entry[slot]));
        end
      end
    end else begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        for (int unsigned slot = 0; slot < BucketSlots; slot++) begin
          if (model_bad[bank][row][slot]) begin
            scrub_expected.push_back(bank_site(bank, row, slot));
            if (model_raw[bank][row][slot] != Poison) scrub_poisoned++;
            set_bank_word(bank, row, slot, Poison);
          end else if (model_raw[bank][row][slot] != tb_encode(model_entry[bank][row][slot])) begin
            scrub_fixed++;
            set_bank_word(bank, row, slot, tb_encode(model_entry[bank][row][slot]));
          end
        end
      end
    end
  endtask

  // response that the specification gives for a probe or read, before the operation
  function automatic mnt_rsp_t model_response(mnt_req_t req, rows_t rows);
    mnt_rsp_t rsp;
    rsp = '0;
    case (req.op)
      MNT_PROBE: begin
        rsp.probe_row = rows;
        for (int unsigned bank = 0; bank < NumBanks; bank++) begin
          lens_t tuple_lens;
          tuple_lens = ref_tuples[bank/2].lens;
          for (int unsigned slot = 0; slot < BucketSlots; slot++) begin
            entry_t entry;
            logic   bad;
            logic   live;
            entry = model_entry[bank][rows[bank]][slot];
            bad = model_bad[bank][rows[bank]][slot];
            live = !bad && entry.valid != 2'b00;
            rsp.probe_occupied[bank][slot] = live || bad;
            rsp.probe_uncorrectable[bank][slot] = bad;
            rsp.probe_exact[bank][slot] = live && entry.key == req.entry.key &&
                entry.lens == req.entry.lens && entry.policy_id == req.entry.policy_id;
            rsp.probe_group[bank][slot] = live &&
                tb_mask(entry.key, tuple_lens) == tb_mask(req.entry.key, tuple_lens);
          end
        end
        for (int unsigned slot = 0; slot < StashSlots; slot++) begin
          logic live;
          live = !stash_bad[slot] && stash_entry[slot].valid != 2'b00;
          rsp.stash_occupied[slot] = live || stash_bad[slot];
          rsp.stash_uncorrectable[slot] = stash_bad[slot];
          rsp.stash_exact[slot] = live && stash_entry[slot].key == req.entry.key &&
              stash_entry[slot].lens == req.entry.lens &&
              stash_entry[slot].policy_id == req.entry.policy_id;
        end
      end
      MNT_READ: begin
        if (req.stash) begin
          rsp.read_entry[0]         = stash_entry[req.slot];
          rsp.read_uncorrectable[0] = stash_bad[req.slot];
        end else begin
          for (int unsigned slot = 0; slot < BucketSlots; slot++) begin
            rsp.read_entry[slot]         = model_entry[req.bank][req.row][slot];
            rsp.read_uncorrectable[slot] = model_bad[req.bank][req.row][slot];
          end
        end
      end
      MNT_WRITE: begin
        logic bad;
        bad = req.stash ? stash_bad[req.slot] : model_bad[req.bank][req.row][req.slot%4];
        rsp.write_refused = bad && req.write_mode inside {WRITE_FULL, WRITE_EPOCH};
      end
      default: ;
    endcase
    return rsp;
  endfunction

  function automatic entry_t retire_entry(entry_t entry, logic new_epoch, logic revert);
    entry_t result;
    result = entry;
    if (!revert) begin
      result.valid[!new_epoch] = entry.valid[new_epoch];
      result.prio[!new_epoch]  = entry.prio[new_epoch];
    end else begin
      result.valid[new_epoch] = entry.valid[!new_epoch];
      result.prio[new_epoch]  = entry.prio[!new_epoch];
    end
    return result;
  endfunction

  function automatic tb_code_t written_word(mnt_req_t req, entry_t old_entry);
    entry_t entry;
    case (req.write_mode)
      WRITE_FULL: return tb_encode(req.entry);
      WRITE_EPOCH: begin
        entry = old_entry;
        entry.valid[req.epoch] = req.epoch_valid;
        entry.prio[req.epoch] = req.epoch_prio;
        return tb_encode(entry);
      end
      WRITE_CLEAR: return tb_encode('0);
      default: return Poison;
    endcase
  endfunction

  // the effect of one operation on the tables
  task automatic model_apply(mnt_req_t req);
    case (req.op)
      MNT_WRITE: begin
        if (req.stash) begin
          if (!(stash_bad[req.slot] && req.write_mode inside {WRITE_FULL, WRITE_EPOCH})) begin
            set_stash_word(req.slot, written_word(req, stash_entry[req.slot]));
          end
        end else begin
          int unsigned target;
          target = req.slot % 4;
          if (!(model_bad[req.bank][req.row][target] &&
                req.write_mode inside {WRITE_FULL, WRITE_EPOCH})) begin
            for (int unsigned slot = 0; slot < BucketSlots; slot++) begin
              if (slot == target) begin
                set_bank_word(req.bank, req.row, slot, written_word(
                              req, model_entry[req.bank][req.row][slot]));
              end else if (!model_bad[req.bank][req.row][slot]) begin
                set_bank_word(req.bank, req.row, slot, tb_encode(
                              model_entry[req.bank][req.row][slot]));
              end
            end
          end
        end
      end
      MNT_RETIRE: begin
        if (req.stash) begin
          for (int unsigned slot = 0; slot < StashSlots; slot++) begin
            if (!stash_bad[slot]) begin
              set_stash_word(slot, tb_encode(retire_entry(stash_entry[slot], req.epoch, req.revert)
                             ));
            end
          end
        end else begin
          for (int unsigned bank = 0; bank < NumBanks; bank++) begin
            for (int unsigned slot = 0; slot < BucketSlots; slot++) begin
              if (!model_bad[bank][req.row][slot]) begin
                set_bank_word(bank, req.row, slot, tb_encode(
                              retire_entry(model_entry[bank][req.row][slot], req.epoch, req.revert)
                              ));
              end
            end
          end
        end
      end
      default: ;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Scrubber: walk order, write-back, finds and timing
  // ---------------------------------------------------------------------------

  // The scrubber runs by itself, so we watch its operations inside the DUT. All of an
  // operation's writes have landed one cycle after its match stage, and the model takes them
  // then, from the words as they stood when it read them.
  logic            scrub_apply;
  logic            scrub_apply_stash;
  int unsigned     scrub_apply_row;
  logic            scrub_next_stash;
  int unsigned     scrub_next_row;
  int unsigned     scrub_ops;
  int unsigned     scrub_passes;
  longint unsigned scrub_pass_cycle  [$];
  int unsigned     slots_since_scrub;
  int unsigned     scrub_gap_max;
  logic            scrub_gap_on;

  // a scrub operation between its read and its write-back
  function automatic logic scrub_window();
    return u_dut.u_mnt.scrub_flight_q || scrub_apply;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_apply       = 1'b0;
      scrub_next_stash  = 1'b0;
      scrub_next_row    = 0;
      slots_since_scrub = 0;
      scrub_expected.delete();
    end else begin
      // finds, in order
      if (scrub_error_valid) begin
        site_t got;
        got = '{table_id: scrub_error_table, address: scrub_error_address};
        scrub_reports.push_back(got);
        if (scrub_expected.size() == 0) begin
          fail($sformatf("scrub reported %s %h unexpectedly", got.table_id.name(), got.address));
        end else if (got != scrub_expected[0]) begin
          fail($sformatf(
               "scrub reported %s %h, expected %s %h",
               got.table_id.name(),
               got.address,
               scrub_expected[0].table_id.name(),
               scrub_expected[0].address
               ));
          void'(scrub_expected.pop_front());
        end else begin
          void'(scrub_expected.pop_front());
        end
      end

      if (scrub_apply) begin
        model_scrub(scrub_apply_stash, scrub_apply_row);
        scrub_apply = 1'b0;
      end

      // rows in order, then the stash
      if (u_dut.u_mnt.scrub_done) begin
        logic        stash;
        int unsigned row;
        stash = u_dut.match_op.stash;
        row   = u_dut.match_op.row;
        if (stash !== scrub_next_stash || (!stash && row != scrub_next_row)) begin
          fail($sformatf(
               "scrub of %s row %0d, expected %s row %0d",
               stash ? "stash" : "bank",
               row,
               scrub_next_stash ? "stash" : "bank",
               scrub_next_row
               ));
        end
        if (scrub_next_stash) begin
          scrub_next_stash = 1'b0;
          scrub_next_row   = 0;
          scrub_passes++;
          scrub_pass_cycle.push_back(cycle);
        end else if (scrub_next_row == BankRows - 1) begin
          scrub_next_stash = 1'b1;
        end else begin
          scrub_next_row++;
        end
        scrub_apply       = 1'b1;
        scrub_apply_stash = stash;
        scrub_apply_row   = row;
        scrub_ops++;
      end

      // maintenance slots from one scrub operation to the next
      if (u_dut.phase == 2'd3) begin
        slots_since_scrub++;
        if (u_dut.inject && u_dut.u_mnt.req_scrub_q) begin
          if (scrub_gap_on && slots_since_scrub > scrub_gap_max) scrub_gap_max = slots_since_scrub;
          slots_since_scrub = 0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Backdoor: the behavioural RAM arrays and the stash flops, for tests only
  // ---------------------------------------------------------------------------

  `define TSS_RAM(bank) u_dut.g_bank[bank].u_bank.u_ram.g_array.mem_q

  function automatic logic [RowBits-1:0] ram_peek(int unsigned bank, int unsigned row);
    case (bank)
      0: return `TSS_RAM(0) [row];
      1: return `TSS_RAM(1) [row];
      2: return `TSS_RAM(2) [row];
      3: return `TSS_RAM(3) [row];
      4: return `TSS_RAM(4) [row];
      5: return `TSS_RAM(5) [row];
      6: return `TSS_RAM(6) [row];
      7: return `TSS_RAM(7) [row];
      8: return `TSS_RAM(8) [row];
      9: return `TSS_RAM(9) [row];
      10: return `TSS_RAM(10) [row];
      11: return `TSS_RAM(11) [row];
      12: return `TSS_RAM(12) [row];
      13: return `TSS_RAM(13) [row];
      14: return `TSS_RAM(14) [row];
      default: return `TSS_RAM(15) [row];
    endcase
  endfunction

  task automatic ram_poke(int unsigned bank, int unsigned row, logic [RowBits-1:0] value);
    case (bank)
      0: `TSS_RAM(0) [row] = value;
      1: `TSS_RAM(1) [row] = value;
      2: `TSS_RAM(2) [row] = value;
      3: `TSS_RAM(3) [row] = value;
      4: `TSS_RAM(4) [row] = value;
      5: `TSS_RAM(5) [row] = value;
      6: `TSS_RAM(6) [row] = value;
      7: `TSS_RAM(7) [row] = value;
      8: `TSS_RAM(8) [row] = value;
      9: `TSS_RAM(9) [row] = value;
      10: `TSS_RAM(10) [row] = value;
      11: `TSS_RAM(11) [row] = value;
      12: `TSS_RAM(12) [row] = value;
      13: `TSS_RAM(13) [row] = value;
      14: `TSS_RAM(14) [row] = value;
      default: `TSS_RAM(15) [row] = value;
    endcase
  endtask

  // One process does every backdoor access, for the same reason as the maintenance process below.
  // It works at the falling edge, because a write-back that lands on the rising edge would
  // overwrite a flip and hide from a check.
  typedef enum logic [1:0] {
    BACKDOOR_CHECK,
    BACKDOOR_FLIP_BANK,
    BACKDOOR_FLIP_STASH
  } backdoor_e;

  backdoor_e   backdoor_op;
  int unsigned backdoor_bank;
  int unsigned backdoor_row;
  int unsigned backdoor_slot;
  int unsigned backdoor_bits;
  logic        backdoor_valid;
  logic        backdoor_done;

  task automatic backdoor(backdoor_e op, int unsigned bank, int unsigned row, int unsigned slot,
                          int unsigned bits);
    backdoor_op    = op;
    backdoor_bank  = bank;
    backdoor_row   = row;
    backdoor_slot  = slot;
    backdoor_bits  = bits;
    backdoor_done  = 1'b0;
    backdoor_valid = 1'b1;
    wait (backdoor_done);
  endtask

  // flip distinct bits of one stored word, in the RAM and in the model
  task automatic flip_bank_word(int unsigned bank, int unsigned row, int unsigned slot,
                                int unsigned bits);
    backdoor(BACKDOOR_FLIP_BANK, bank, row, slot, bits);
  endtask

  task automatic flip_stash_word(int unsigned slot, int unsigned bits);
    backdoor(BACKDOOR_FLIP_STASH, 0, 0, slot, bits);
  endtask

  // every stored word equal, bit for bit, to the model's
  task automatic check_tables();
    backdoor(BACKDOOR_CHECK, 0, 0, 0, 0);
  endtask

  initial begin : backdoor_server
    logic        [RowBits-1:0] value;
    tb_code_t                  mask;
    int unsigned               mismatches;
    backdoor_valid = 1'b0;
    backdoor_done  = 1'b0;
    forever begin
      wait (backdoor_valid);
      backdoor_valid = 1'b0;
      @(negedge clk);
      // A flip between a scrub's read and its write-back would be written over in the RAM
      // but not in the model, so the backdoor waits for the scrubber to be outside that span.
      while (scrub_window()) @(negedge clk);
      mask = '0;
      while ($countones(mask) < backdoor_bits) mask[pick(CodeBits)] = 1'b1;
      case (backdoor_op)
        BACKDOOR_FLIP_BANK: begin
          value = ram_peek(backdoor_bank, backdoor_row);
          value[backdoor_slot*CodeBits+:CodeBits] ^= mask;
          ram_poke(backdoor_bank, backdoor_row, value);
          set_bank_word(backdoor_bank, backdoor_row, backdoor_slot,
                        model_raw[backdoor_bank][backdoor_row][backdoor_slot] ^ mask);
        end
        BACKDOOR_FLIP_STASH: begin
          u_dut.u_stash.stash_q[backdoor_slot] = u_dut.u_stash.stash_q[backdoor_slot] ^ mask;
          set_stash_word(backdoor_slot, stash_raw[backdoor_slot] ^ mask);
        end
        default: begin
          mismatches = 0;
          for (int unsigned bank = 0; bank < NumBanks; bank++) begin
            for (int unsigned row = 0; row < BankRows; row++) begin
              value = ram_peek(bank, row);
              for (int unsigned slot = 0; slot < BucketSlots; slot++) begin
                if (value[slot*CodeBits+:CodeBits] !== model_raw[bank][row][slot]) begin
                  if (mismatches < 4) begin
                    fail($sformatf(
                         "bank %0d row %0d slot %0d stored %h, model %h",
                         bank,
                         row,
                         slot,
                         value[slot*CodeBits+:CodeBits],
                         model_raw[bank][row][slot]
                         ));
                  end
                  mismatches++;
                end
              end
            end
          end
          for (int unsigned slot = 0; slot < StashSlots; slot++) begin
            if (u_dut.u_stash.stash_q[slot] !== stash_raw[slot]) begin
              if (mismatches < 8) begin
                fail($sformatf(
                     "stash %0d stored %h, model %h",
                     slot,
                     u_dut.u_stash.stash_q[slot],
                     stash_raw[slot]
                     ));
              end
              mismatches++;
            end
          end
          if (mismatches > 0) fail($sformatf("%0d stored words differ from the model", mismatches));
        end
      endcase
      backdoor_done = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup channels: stimulus
  // ---------------------------------------------------------------------------

  typedef struct packed {
    key_t  key;
    lens_t lens;
  } target_t;

  typedef struct packed {
    logic        stash;
    int unsigned bank;
    int unsigned row;
    int unsigned slot;
  } position_t;

  target_t     targets         [$];
  position_t   placed          [$];

  logic        traffic_on;
  int unsigned valid_rate;
  int unsigned credit_rate     [2];
  int unsigned epoch_flip_rate;
  int unsigned held            [2];
  logic        ob_fired;
  logic        ib_fired;

  function automatic sel_req_t random_request(dir_e dir);
    sel_req_t req;
    key_t     key;
    req = '0;
    key = random_key();
    if (targets.size() > 0 && chance(80)) begin
      for (int attempt = 0; attempt < 8; attempt++) begin
        target_t target;
        target = targets[pick(targets.size())];
        if (target.key.dir == dir) begin
          key = key_within(target.key, target.lens);
          break;
        end
      end
      if (chance(10)) begin
        int unsigned position;
        position = pick(AddrWidth);
        key.dst_addr[position] = !key.dst_addr[position];
      end
    end
    req.tag         = TagWidth'($urandom());
    req.vrf         = key.vrf;
    req.family      = key.family;
    req.src_addr    = key.src_addr;
    req.dst_addr    = key.dst_addr;
    req.proto       = key.proto;
    req.src_port    = key.src_port;
    req.dst_port    = key.dst_port;
    req.length      = LengthWidth'($urandom());
    req.owner_valid = chance(50);
    req.owner       = policy_ref_t'($urandom());
    return req;
  endfunction

  // Requests change only after a transfer, and never while valid waits.
  always @(negedge clk) begin
    if (!(ob_valid && !ob_fired)) begin
      ob_valid = traffic_on && chance(valid_rate);
      if (ob_valid) ob_req = random_request(DIR_OUT);
    end
    if (!(ib_valid && !ib_fired)) begin
      ib_valid = traffic_on && chance(valid_rate);
      if (ib_valid) ib_req = random_request(DIR_IN);
    end
    ob_credit = held[0] > 0 && chance(credit_rate[0]);
    ib_credit = held[1] > 0 && chance(credit_rate[1]);
    if (ob_credit) held[0]--;
    if (ib_credit) held[1]--;
    if (chance(epoch_flip_rate)) epoch = !epoch;
  end

  // ---------------------------------------------------------------------------
  // Lookup channels: checking
  // ---------------------------------------------------------------------------

  typedef struct packed {
    longint unsigned cycle;
    key_t            key;
    lookup_ctx_t     ctx;
    rows_t           rows;
    cands_t          prior;
    logic            prior_ecc;
    site_t           prior_site;
  } lookup_t;

  lookup_t     hashing    [$];
  lookup_t     pending    [$];
  int unsigned accepted   [2];
  int unsigned checked;
  int unsigned seen_after;
  int unsigned raced;
  int unsigned hits_seen;
  int unsigned ecc_seen;

  function automatic key_t request_key(sel_req_t req, dir_e dir);
    key_t key;
    key.dir      = dir;
    key.vrf      = req.vrf;
    key.family   = req.family;
    key.src_addr = req.src_addr;
    key.dst_addr = req.dst_addr;
    key.proto    = req.proto;
    key.src_port = req.src_port;
    key.dst_port = req.dst_port;
    return key;
  endfunction

  assign lookup_hash_valid = (ob_valid && ob_ready) || (ib_valid && ib_ready);
  assign lookup_hash_key = ib_valid && ib_ready ? request_key(
      ib_req, DIR_IN
  ) : request_key(
      ob_req, DIR_OUT
  );

  longint unsigned first_accept;

  always @(posedge clk) begin
    logic [1:0] has_credit;
    ob_fired = ob_valid && ob_ready;
    ib_fired = ib_valid && ib_ready;
    // a credit pulse in this cycle counts only from the next one on
    has_credit[0] = held[0] + int'(ob_credit) < ResultFifoDepth;
    has_credit[1] = held[1] + int'(ib_credit) < ResultFifoDepth;
    if (!rst_n) begin
      hashing.delete();
      pending.delete();
      held = '{0, 0};
      if (ob_ready || ib_ready || mnt_ready) fail("ready during reset");
      if (cand_valid || mnt_rsp_valid) fail("output valid during reset");
    end else begin
      // acceptance
      if (mnt_ready && !init_done) fail("maintenance ready before the sweep ended");
      if (ob_fired && ib_fired) fail("both channels accepted in one cycle");
      if (accept !== (ob_fired || ib_fired)) fail("accept_o differs from the transfers");
      if ((ob_ready || ib_ready) && (tb_phase == 3 || !init_done_in)) begin
        fail($sformatf("ready in phase %0d, init_done_i %0b", tb_phase, init_done_in));
      end
      if (ob_ready && !has_credit[0]) fail("ob ready without a credit");
      if (ib_ready && !has_credit[1]) fail("ib ready without a credit");
      if (init_done_in && tb_phase != 3 && !(ob_fired || ib_fired) &&
          ((ob_valid && has_credit[0]) || (ib_valid && has_credit[1]))) begin
        fail("a lookup slot was left idle");
      end
      if ((ob_fired || ib_fired) && accepted[0] + accepted[1] == 0) first_accept = cycle;
      if (ob_fired || ib_fired) begin
        lookup_t lookup;
        sel_req_t req;
        dir_e dir;
        dir = ib_fired ? DIR_IN : DIR_OUT;
        req = ib_fired ? ib_req : ob_req;
        lookup = '0;
        lookup.cycle = cycle;
        lookup.key = request_key(req, dir);
        lookup.ctx.dir = dir;
        lookup.ctx.tag = req.tag;
        lookup.ctx.epoch = epoch;
        lookup.ctx.length = req.length;
        lookup.ctx.owner_valid = ib_fired && req.owner_valid;
        lookup.ctx.owner = ib_fired ? req.owner : '0;
        hashing.push_back(lookup);
        held[ib_fired]++;
        accepted[ib_fired]++;
      end

      // bucket rows, two cycles on
      if (lookup_rows_valid) begin
        if (hashing.size() == 0) begin
          fail("reference hash without a lookup");
        end else begin
          lookup_t lookup;
          lookup = hashing.pop_front();
          lookup.rows = lookup_rows;
          model_cands(lookup.key, lookup.ctx.epoch, lookup.rows, lookup.prior, lookup.prior_ecc);
          lookup.prior_site = model_first_bad(lookup.rows);
          pending.push_back(lookup);
        end
      end

      // candidates in exactly c+8
      if (cand_valid) begin
        if (pending.size() == 0) begin
          fail("candidates without a lookup");
        end else begin
          lookup_t     lookup;
          cands_t      after;
          logic        after_ecc;
          lookup_ctx_t expected;
          cands_t      got;
          site_t       after_site;
          site_t       expected_site;
          logic        either_site;
          site_t       reported_site;
          lookup = pending.pop_front();
          model_cands(lookup.key, lookup.ctx.epoch, lookup.rows, after, after_ecc);
          after_site = model_first_bad(lookup.rows);
          expected_site = lookup.prior_site;
          got = normalize(cand);
          // A flip between the two snapshots may leave the candidates alone and still move
          // the first bad word, so then either report is right.
          either_site = got == lookup.prior && got == after && lookup.prior_ecc == after_ecc;
          reported_site = '{table_id: lookup_error_table, address: lookup_error_address};
          if (after != lookup.prior || after_ecc != lookup.prior_ecc) raced++;
          if (cycle != lookup.cycle + TssLatency) begin
            fail($sformatf(
                 "candidates of the lookup from cycle %0d came %0d cycles late",
                 lookup.cycle,
                 cycle - lookup.cycle
                 ));
          end
          expected = lookup.ctx;
          if (got == lookup.prior && cand_ctx.ecc_error == lookup.prior_ecc) begin
            expected.ecc_error = lookup.prior_ecc;
          end else if (got == after && cand_ctx.ecc_error == after_ecc) begin
            expected.ecc_error = after_ecc;
            expected_site = after_site;
            seen_after++;
          end else begin
            for (int unsigned index = 0; index < NumCandidates; index++) begin
              if (got[index] != lookup.prior[index]) begin
                fail($sformatf(
                     "lookup from cycle %0d candidate %0d: got %h, expected %h",
                     lookup.cycle,
                     index,
                     got[index],
                     lookup.prior[index]
                     ));
                break;
              end
            end
            fail($sformatf(
                 "lookup from cycle %0d: ecc_error %0b, expected %0b",
                 lookup.cycle,
                 cand_ctx.ecc_error,
                 lookup.prior_ecc
                 ));
          end
          if (cand_ctx !== expected) begin
            fail($sformatf(
                 "lookup from cycle %0d: context %h, expected %h", lookup.cycle, cand_ctx, expected
                 ));
          end
          for (int unsigned index = 0; index < NumCandidates; index++) begin
            if (got[index].hit) hits_seen++;
          end
          if (cand_ctx.ecc_error) ecc_seen++;
          // the report names the first bad word, banks before the stash
          if (lookup_error_valid !== expected.ecc_error) begin
            fail($sformatf(
                 "lookup from cycle %0d: error report %0b, expected %0b",
                 lookup.cycle,
                 lookup_error_valid,
                 expected.ecc_error
                 ));
          end else if (lookup_error_valid && reported_site != expected_site &&
                       !(either_site && reported_site == after_site)) begin
            fail($sformatf(
                 "lookup from cycle %0d: reported %s %h, expected %s %h",
                 lookup.cycle,
                 lookup_error_table.name(),
                 lookup_error_address,
                 expected_site.table_id.name(),
                 expected_site.address
                 ));
          end
          if (lookup_error_valid)
            lookup_reports.push_back('{lookup_error_table, lookup_error_address});
          checked++;
        end
      end else if (pending.size() > 0 && pending[0].cycle + TssLatency <= cycle) begin
        void'(pending.pop_front());
        fail("lookup without candidates");
      end
      if (lookup_error_valid && !cand_valid) fail("error report without a lookup");
    end
  end

  // ---------------------------------------------------------------------------
  // Maintenance port
  // ---------------------------------------------------------------------------

  int unsigned mnt_count;
  logic        mnt_aborted;

  // the first phase-3 cycle after acceptance, then the eight stages
  // An operation enters in the first phase-3 slot after its acceptance, unless a write or
  // retire entered in the slot before that one, which keeps the slot for its write-back.
  longint unsigned write_entry_cycle;

  always @(posedge clk) begin
    if (u_dut.inject && u_dut.mnt_req.op inside {MNT_WRITE, MNT_RETIRE}) begin
      write_entry_cycle = cycle;
    end
  end

  function automatic int unsigned mnt_latency(int unsigned phase, longint unsigned start);
    int unsigned wait_cycles;
    wait_cycles = (3 + 4 - phase) % 4;
    if (wait_cycles == 0) wait_cycles = 4;
    if (write_entry_cycle + 4 == start + wait_cycles) wait_cycles += 4;
    return wait_cycles + TssLatency;
  endfunction

  // One process drives the port and checks every response, and the tasks below hand it their
  // operations. This keeps a single copy of the model code in Verilator, which would otherwise
  // inline it into every call.
  mnt_req_t job_req;
  rows_t    job_rows;
  mnt_rsp_t job_rsp;
  logic     job_valid;
  logic     job_done;

  task automatic mnt(input mnt_req_t req, input rows_t rows, output mnt_rsp_t rsp);
    job_req   = req;
    job_rows  = rows;
    job_done  = 1'b0;
    job_valid = 1'b1;
    wait (job_done);
    rsp = job_rsp;
  endtask

  initial begin : mnt_server
    longint unsigned start;
    int unsigned     phase;
    int unsigned     latency;
    mnt_req_t        req;
    mnt_rsp_t        rsp;
    mnt_rsp_t        expected;
    job_valid = 1'b0;
    job_done  = 1'b0;
    forever begin
      wait (job_valid);
      job_valid   = 1'b0;
      req         = job_req;
      mnt_aborted = 1'b0;
      rsp         = '0;
      @(negedge clk);
      mnt_valid = 1'b1;
      mnt_req   = req;
      do begin
        @(posedge clk);
      end while (rst_n && !mnt_ready);
      if (!rst_n) begin
        mnt_valid   = 1'b0;
        mnt_aborted = 1'b1;
      end else begin
        start = cycle;
        phase = tb_phase;
        latency = mnt_latency(phase, start);
        @(negedge clk);
        mnt_valid = 1'b0;
        mnt_req = mnt_req_t'({
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom()
        });
        do begin
          @(posedge clk);
        end while (rst_n && !mnt_rsp_valid);
        if (!rst_n) begin
          mnt_aborted = 1'b1;
        end else begin
          if (cycle - start != latency) begin
            fail($sformatf(
                 "maintenance response after %0d cycles, expected %0d",
                 cycle - start,
                 latency
                 ));
          end
          rsp = mnt_rsp;
          expected = model_response(req, job_rows);
          case (req.op)
            MNT_PROBE: begin
              if (rsp !== expected)
                fail($sformatf("probe response %h, expected %h", rsp, expected));
            end
            MNT_READ: begin
              for (int unsigned slot = 0; slot < (req.stash ? 1 : BucketSlots); slot++) begin
                if (rsp.read_uncorrectable[slot] !== expected.read_uncorrectable[slot] ||
                    (!expected.read_uncorrectable[slot] &&
                     rsp.read_entry[slot] !== expected.read_entry[slot])) begin
                  fail($sformatf(
                       "read slot %0d: %h (uncorrectable %0b), expected %h (%0b)",
                       slot,
                       rsp.read_entry[slot],
                       rsp.read_uncorrectable[slot],
                       expected.read_entry[slot],
                       expected.read_uncorrectable[slot]
                       ));
                end
              end
            end
            MNT_WRITE: begin
              if (rsp.write_refused !== expected.write_refused) begin
                fail($sformatf(
                     "write_refused %0b, expected %0b", rsp.write_refused, expected.write_refused));
              end
            end
            default: ;
          endcase
          model_apply(req);
          mnt_count++;
        end
      end
      job_rsp  = rsp;
      job_done = 1'b1;
    end
  end

  // bucket rows of a key, from the reference hash
  task automatic rows_of(input key_t key, output rows_t rows);
    @(negedge clk);
    fill_hash_valid = 1'b1;
    fill_hash_key   = key;
    @(negedge clk);
    fill_hash_valid = 1'b0;
    repeat (2) @(posedge clk);
    if (!fill_rows_valid) fail("reference hash gave no rows");
    rows = fill_rows;
  endtask

  function automatic mnt_req_t base_request(mnt_op_e op);
    mnt_req_t req;
    req = '0;
    req.op = op;
    return req;
  endfunction

  task automatic write_bank(int unsigned bank, int unsigned row, int unsigned slot, entry_t entry,
                            mnt_write_e mode = WRITE_FULL);
    mnt_req_t req;
    mnt_rsp_t rsp;
    req            = base_request(MNT_WRITE);
    req.write_mode = mode;
    req.bank       = BankWidth'(bank);
    req.row        = BankRowWidth'(row);
    req.slot       = StashSlotWidth'(slot);
    req.entry      = entry;
    mnt(req, '0, rsp);
  endtask

  task automatic write_stash(int unsigned slot, entry_t entry, mnt_write_e mode = WRITE_FULL);
    mnt_req_t req;
    mnt_rsp_t rsp;
    req            = base_request(MNT_WRITE);
    req.write_mode = mode;
    req.stash      = 1'b1;
    req.slot       = StashSlotWidth'(slot);
    req.entry      = entry;
    mnt(req, '0, rsp);
  endtask

  task automatic write_epoch(logic stash, int unsigned bank, int unsigned row, int unsigned slot,
                             logic which, logic valid, logic [PrioWidth-1:0] prio);
    mnt_req_t req;
    mnt_rsp_t rsp;
    req             = base_request(MNT_WRITE);
    req.write_mode  = WRITE_EPOCH;
    req.stash       = stash;
    req.bank        = BankWidth'(bank);
    req.row         = BankRowWidth'(row);
    req.slot        = StashSlotWidth'(slot);
    req.epoch       = which;
    req.epoch_valid = valid;
    req.epoch_prio  = prio;
    mnt(req, '0, rsp);
  endtask

  task automatic read_bank(int unsigned bank, int unsigned row);
    mnt_req_t req;
    mnt_rsp_t rsp;
    req      = base_request(MNT_READ);
    req.bank = BankWidth'(bank);
    req.row  = BankRowWidth'(row);
    mnt(req, '0, rsp);
  endtask

  task automatic read_stash(int unsigned slot);
    mnt_req_t req;
    mnt_rsp_t rsp;
    req       = base_request(MNT_READ);
    req.stash = 1'b1;
    req.slot  = StashSlotWidth'(slot);
    mnt(req, '0, rsp);
  endtask

  task automatic retire(logic stash, int unsigned row, logic new_epoch, logic revert);
    mnt_req_t req;
    mnt_rsp_t rsp;
    req        = base_request(MNT_RETIRE);
    req.stash  = stash;
    req.row    = BankRowWidth'(row);
    req.epoch  = new_epoch;
    req.revert = revert;
    mnt(req, '0, rsp);
  endtask

  task automatic probe(entry_t entry, output mnt_rsp_t rsp);
    mnt_req_t req;
    rows_t    rows;
    req       = base_request(MNT_PROBE);
    req.entry = entry;
    rows_of(entry.key, rows);
    mnt(req, rows, rsp);
  endtask

  // place a new entry under tuple t in one of its two buckets
  task automatic place(int unsigned tuple, output int unsigned bank, output int unsigned row,
                       output int unsigned slot, output entry_t entry);
    rows_t rows;
    lens_t lens;
    key_t  key;
    lens  = covering_lens(ref_tuples[tuple].lens);
    key   = random_key();
    entry = random_entry(key, lens);
    rows_of(entry.key, rows);
    bank = 2 * tuple + pick(2);
    row  = rows[bank];
    slot = pick(BucketSlots);
    for (int unsigned free_slot = 0; free_slot < BucketSlots; free_slot++) begin
      if (model_entry[bank][row][free_slot].valid == 2'b00 && !model_bad[bank][row][free_slot]) begin
        slot = free_slot;
        break;
      end
    end
    write_bank(bank, row, slot, entry);
    targets.push_back('{key: entry.key, lens: lens});
    placed.push_back('{stash: 1'b0, bank: bank, row: row, slot: slot});
  endtask

  task automatic place_random(int unsigned count);
    for (int unsigned index = 0; index < count; index++) begin
      int unsigned bank;
      int unsigned row;
      int unsigned slot;
      entry_t      entry;
      place(pick(NumTuples), bank, row, slot, entry);
    end
  endtask

  task automatic stash_random(int unsigned count);
    for (int unsigned index = 0; index < count; index++) begin
      lens_t lens;
      entry_t entry;
      int unsigned slot;
      lens  = random_lens();
      entry = random_entry(random_key(), lens);
      slot  = pick(StashSlots);
      write_stash(slot, entry);
      targets.push_back('{key: entry.key, lens: lens});
      placed.push_back('{stash: 1'b1, bank: 0, row: 0, slot: slot});
    end
  endtask

  // one random operation of any kind, as sme_ins and the scrubber would send
  task automatic random_operation();
    int unsigned kind;
    int unsigned bank;
    int unsigned row;
    int unsigned slot;
    entry_t      entry;
    mnt_rsp_t    rsp;
    kind = pick(100);
    if (kind < 35) begin
      place_random(1);
    end else if (kind < 45) begin
      stash_random(1);
    end else if (kind < 55) begin
      // mostly on entries that lookups are aimed at, so that writes meet lookups in flight
      position_t position;
      if (placed.size() > 0 && chance(80)) begin
        position = placed[pick(placed.size())];
      end else begin
        position.stash = chance(20);
        position.bank  = pick(NumBanks);
        position.row   = pick(BankRows);
        position.slot  = position.stash ? pick(StashSlots) : pick(BucketSlots);
      end
      write_epoch(position.stash, position.bank, position.row, position.slot, $urandom(),
                  $urandom(), $urandom());
    end else if (kind < 62) begin
      if (placed.size() > 0 && chance(50)) begin
        position_t position;
        position = placed[pick(placed.size())];
        if (position.stash) write_stash(position.slot, '0, WRITE_CLEAR);
        else write_bank(position.bank, position.row, position.slot, '0, WRITE_CLEAR);
      end else if (chance(50)) begin
        write_bank(pick(NumBanks), pick(BankRows), pick(BucketSlots), '0, WRITE_CLEAR);
      end else begin
        write_stash(pick(StashSlots), '0, WRITE_CLEAR);
      end
    end else if (kind < 75) begin
      if (targets.size() > 0 && chance(70)) begin
        target_t target;
        target = targets[pick(targets.size())];
        entry = '0;
        entry.key = target.key;
        entry.lens = target.lens;
        entry.policy_id = PolicyIdWidth'($urandom());
      end else begin
        entry = random_entry(random_key(), random_lens());
      end
      probe(entry, rsp);
    end else if (kind < 88) begin
      if (chance(80)) read_bank(pick(NumBanks), pick(BankRows));
      else read_stash(pick(StashSlots));
    end else if (placed.size() > 0 && chance(60)) begin
      position_t position;
      position = placed[pick(placed.size())];
      retire(position.stash, position.row, $urandom(), $urandom());
    end else begin
      retire(chance(20), pick(BankRows), $urandom(), $urandom());
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------

  logic        init_delay_on;
  int unsigned init_seen;

  // init_done_i is the AND of every unit's init; the action unit's sweep may end later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_seen <= 0;
    else if (init_done && init_seen < InitExtraCycles) init_seen <= init_seen + 1;
  end
  assign init_done_in = init_done && (!init_delay_on || init_seen >= InitExtraCycles);

  task automatic idle_inputs();
    traffic_on      = 1'b0;
    valid_rate      = 0;
    credit_rate     = '{60, 60};
    epoch_flip_rate = 0;
    mnt_valid       = 1'b0;
    mnt_req         = '0;
    tuple_write     = 1'b0;
    tuple_index     = '0;
    tuple_value     = '0;
    fill_hash_valid = 1'b0;
    fill_hash_key   = '0;
  endtask

  task automatic start_test(string name);
    test_name   = name;
    test_errors = 0;
    test_start  = cycle;
    accepted    = '{0, 0};
    checked     = 0;
    seen_after  = 0;
    raced       = 0;
    hits_seen   = 0;
    ecc_seen    = 0;
    mnt_count   = 0;
  endtask

  task automatic reset_dut(int unsigned cycles = 3);
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    targets.delete();
    placed.delete();
    model_clear();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    while (!init_done_in) @(posedge clk);
    @(negedge clk);
  endtask

  // stop new requests and wait until every accepted lookup has been checked
  task automatic drain();
    traffic_on = 1'b0;
    while (ob_valid || ib_valid || hashing.size() > 0 || pending.size() > 0) @(posedge clk);
    repeat (4) @(posedge clk);
    @(negedge clk);
  endtask

  task automatic program_tuples();
    for (int unsigned tuple = 0; tuple < NumTuples; tuple++) begin
      @(negedge clk);
      tuple_write       = 1'b1;
      tuple_index       = TupleWidth'(tuple);
      tuple_value.lens  = random_lens();
      tuple_value.seed0 = {$urandom(), $urandom()};
      tuple_value.seed1 = {$urandom(), $urandom()};
    end
    @(negedge clk);
    tuple_write = 1'b0;
    @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // ready stays low through reset and the sweep, every word is rewritten empty
  task automatic test_init();
    longint unsigned released;
    longint unsigned done_cycle;
    start_test("tss_init");
    init_delay_on = 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    model_clear();
    traffic_on = 1'b1;
    valid_rate = 100;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    released = cycle;
    while (!init_done) @(posedge clk);
    done_cycle = cycle;
    if (done_cycle - released != BankRows) begin
      fail($sformatf("init_done_o after %0d cycles, expected %0d", done_cycle - released, BankRows
           ));
    end
    while (accepted[0] + accepted[1] == 0) @(negedge clk);
    if (first_accept < done_cycle + InitExtraCycles) fail("accepted before init_done_i");
    if (first_accept > done_cycle + InitExtraCycles + 1) fail("first acceptance came late");
    drain();
    init_delay_on = 1'b0;
    check_tables();
    for (int unsigned index = 0; index < 8; index++) read_bank(pick(NumBanks), pick(BankRows));
    read_stash(pick(StashSlots));
    if (checked == 0) fail("no lookup checked");
    verdict();
  endtask

  // random lookups on both channels against random maintenance traffic
  task automatic test_random(string name, logic custom_tuples, int unsigned operations);
    start_test(name);
    reset_dut();
    wait_init();
    if (custom_tuples) program_tuples();
    place_random(120);
    stash_random(12);
    traffic_on      = 1'b1;
    valid_rate      = 70;
    credit_rate     = '{40, 25};
    epoch_flip_rate = 3;
    for (int unsigned index = 0; index < operations; index++) random_operation();
    drain();
    check_tables();
    $display(
        "%s: %0d lookups checked (%0d ob, %0d ib), %0d hits, %0d saw a write in flight, %0d operations",
        name, checked, accepted[0], accepted[1], hits_seen, seen_after, mnt_count);
    if (checked < 1000 || hits_seen < 200) fail("too little traffic or too few hits");
    verdict();
  endtask

  // entries valid in one epoch only, with the epoch flipping under traffic
  task automatic test_epoch();
    int unsigned bank;
    int unsigned row;
    int unsigned slot;
    entry_t      entry;
    int unsigned hits_before;
    start_test("tss_epoch");
    reset_dut();
    wait_init();
    for (int unsigned index = 0; index < 60; index++) begin
      place(pick(NumTuples), bank, row, slot, entry);
      write_epoch(1'b0, bank, row, slot, index % 2, 1'b0, $urandom());
      write_epoch(1'b0, bank, row, slot, !(index % 2), 1'b1, $urandom());
    end
    for (int unsigned index = 0; index < 8; index++) begin
      lens_t lens;
      lens = random_lens();
      entry = random_entry(random_key(), lens);
      entry.valid = index % 2 ? 2'b10 : 2'b01;
      write_stash(index, entry);
      targets.push_back('{key: entry.key, lens: lens});
    end
    traffic_on      = 1'b1;
    valid_rate      = 80;
    credit_rate     = '{70, 70};
    epoch_flip_rate = 10;
    repeat (3000) @(posedge clk);
    hits_before = hits_seen;
    epoch_flip_rate = 0;
    epoch = 1'b0;
    repeat (500) @(posedge clk);
    epoch = 1'b1;
    repeat (500) @(posedge clk);
    drain();
    if (hits_seen == hits_before || hits_before == 0) fail("no hits in one of the epochs");
    verdict();
  endtask

  // exactly 3 of 4 cycles with both channels busy, candidates exactly c+8
  task automatic test_throughput();
    longint unsigned first;
    int unsigned     total;
    int unsigned     last_dir;
    int unsigned     alternations;
    mnt_rsp_t        rsp;
    start_test("tss_throughput");
    reset_dut();
    wait_init();
    place_random(40);
    traffic_on  = 1'b1;
    valid_rate  = 100;
    credit_rate = '{100, 100};
    repeat (20) @(posedge clk);
    first = cycle;
    total = accepted[0] + accepted[1];
    alternations = 0;
    last_dir = 2;
    fork
      begin
        repeat (400) begin
          @(posedge clk);
          if (ob_fired || ib_fired) begin
            if (last_dir != 2 && last_dir != int'(ib_fired)) alternations++;
            last_dir = ib_fired;
          end
        end
      end
      begin
        while (cycle < first + 380) probe(random_entry(random_key(), random_lens()), rsp);
      end
    join
    total = accepted[0] + accepted[1] - total;
    if (total != 300) fail($sformatf("%0d lookups accepted in 400 cycles, expected 300", total));
    if (alternations != total - 1)
      fail($sformatf("channels alternated %0d times of %0d", alternations, total - 1));
    drain();
    verdict();
  endtask

  // a channel without credits stops, the other goes on
  task automatic test_credit();
    int unsigned ob_before;
    start_test("tss_credit");
    reset_dut();
    wait_init();
    traffic_on  = 1'b1;
    valid_rate  = 100;
    credit_rate = '{0, 100};
    repeat (200) @(posedge clk);
    if (accepted[0] != ResultFifoDepth) begin
      fail($sformatf(
           "ob accepted %0d without credits back, expected %0d", accepted[0], ResultFifoDepth));
    end
    if (accepted[1] < 100) fail("ib starved while ob had no credit");
    ob_before   = accepted[0];
    credit_rate = '{100, 100};
    repeat (100) @(posedge clk);
    if (accepted[0] == ob_before) fail("ob did not resume with credits");
    drain();
    verdict();
  endtask

  // single-bit errors are corrected, double-bit errors set ecc_error and read as uncorrectable
  task automatic test_ecc();
    int unsigned bank;
    int unsigned row;
    int unsigned slot;
    entry_t      entry;
    mnt_rsp_t    rsp;
    int unsigned checked_before;
    int unsigned ecc_before;
    start_test("tss_ecc");
    reset_dut();
    wait_init();
    place_random(60);
    for (int unsigned index = 0; index < 20; index++) begin
      place(pick(NumTuples), bank, row, slot, entry);
      flip_bank_word(bank, row, slot, 1);
    end
    for (int unsigned index = 0; index < 4; index++) begin
      stash_random(1);
      flip_stash_word(placed[$].slot, 1);
    end
    traffic_on  = 1'b1;
    valid_rate  = 80;
    credit_rate = '{70, 70};
    repeat (1500) @(posedge clk);
    drain();
    if (ecc_seen != 0) fail("single-bit errors raised ecc_error");
    for (int unsigned index = 0; index < 6; index++) read_bank(pick(NumBanks), pick(BankRows));

    // double-bit errors in banks, then in the stash
    for (int unsigned index = 0; index < 6; index++) begin
      place(pick(NumTuples), bank, row, slot, entry);
      flip_bank_word(bank, row, slot, 2);
      read_bank(bank, row);
      probe(entry, rsp);
      if (!rsp.probe_uncorrectable[bank][slot]) fail("probe missed an uncorrectable word");
    end
    traffic_on = 1'b1;
    repeat (1500) @(posedge clk);
    drain();
    if (ecc_seen == 0) fail("no lookup saw the uncorrectable words");
    flip_stash_word(pick(StashSlots), 2);
    read_stash(0);
    checked_before = checked;
    ecc_before = ecc_seen;
    traffic_on = 1'b1;
    repeat (200) @(posedge clk);
    drain();
    if (checked == checked_before || ecc_seen - ecc_before != checked - checked_before) begin
      fail("a lookup missed the stash's double error");
    end
    check_tables();
    verdict();
  endtask

  // refused writes on an uncorrectable slot leave the row alone, neighbours are written raw
  task automatic test_refuse();
    int unsigned bank;
    int unsigned row;
    int unsigned slot;
    entry_t      entry;
    entry_t      other;
    mnt_req_t    req;
    mnt_rsp_t    rsp;
    start_test("tss_refuse");
    reset_dut();
    wait_init();
    place(3, bank, row, slot, entry);
    for (int unsigned neighbour = 0; neighbour < BucketSlots; neighbour++) begin
      other = random_entry(random_key(), covering_lens(ref_tuples[3].lens));
      if (neighbour != slot) write_bank(bank, row, neighbour, other);
    end
    flip_bank_word(bank, row, slot, 2);
    flip_bank_word(bank, row, (slot + 1) % 4, 1);
    flip_bank_word(bank, row, (slot + 2) % 4, 2);

    req = base_request(MNT_WRITE);
    req.write_mode = WRITE_FULL;
    req.bank = BankWidth'(bank);
    req.row = BankRowWidth'(row);
    req.slot = StashSlotWidth'(slot);
    req.entry = random_entry(random_key(), random_lens());
    mnt(req, '0, rsp);
    if (!rsp.write_refused) fail("full write over an uncorrectable slot not refused");
    check_tables();
    req.write_mode  = WRITE_EPOCH;
    req.epoch_valid = 1'b1;
    mnt(req, '0, rsp);
    if (!rsp.write_refused) fail("epoch write over an uncorrectable slot not refused");
    check_tables();

    // a neighbour's write corrects the single-bit word and keeps both bad ones bit for bit
    write_bank(bank, row, (slot + 3) % 4, random_entry(random_key(), random_lens()));
    check_tables();
    write_bank(bank, row, slot, '0, WRITE_CLEAR);
    check_tables();
    write_bank(bank, row, (slot + 3) % 4, '0, WRITE_POISON);
    read_bank(bank, row);
    check_tables();

    // the same in the stash
    write_stash(5, random_entry(random_key(), random_lens()));
    write_stash(6, random_entry(random_key(), random_lens()));
    flip_stash_word(5, 2);
    flip_stash_word(6, 1);
    req = base_request(MNT_WRITE);
    req.stash = 1'b1;
    req.slot = 6'd5;
    req.write_mode = WRITE_FULL;
    req.entry = random_entry(random_key(), random_lens());
    mnt(req, '0, rsp);
    if (!rsp.write_refused) fail("stash write over an uncorrectable slot not refused");
    write_stash(7, random_entry(random_key(), random_lens()));
    check_tables();
    write_stash(5, '0, WRITE_POISON);
    read_stash(5);
    write_stash(5, '0, WRITE_CLEAR);
    read_stash(5);
    check_tables();
    verdict();
  endtask

  // retire copies the new epoch over the old, revert the other way; bad words are skipped
  task automatic test_retire();
    int unsigned row;
    entry_t      entry;
    start_test("tss_retire");
    reset_dut();
    wait_init();
    row = pick(BankRows);
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      for (int unsigned slot = 0; slot < BucketSlots; slot++) begin
        entry = random_entry(random_key(), random_lens());
        entry.valid = 2'(pick(4));
        write_bank(bank, row, slot, entry);
      end
    end
    flip_bank_word(3, row, 1, 2);
    flip_bank_word(7, row, 2, 1);
    for (int unsigned slot = 0; slot < StashSlots; slot++) begin
      entry = random_entry(random_key(), random_lens());
      entry.valid = 2'(pick(4));
      write_stash(slot, entry);
    end
    flip_stash_word(9, 2);
    flip_stash_word(10, 1);
    traffic_on  = 1'b1;
    valid_rate  = 60;
    credit_rate = '{70, 70};
    retire(1'b0, row, 1'b1, 1'b0);
    check_tables();
    for (int unsigned bank = 0; bank < NumBanks; bank++) read_bank(bank, row);
    retire(1'b1, 0, 1'b1, 1'b0);
    read_stash(9);
    read_stash(11);
    check_tables();
    for (int unsigned bank = 0; bank < NumBanks; bank++)
      write_epoch(1'b0, bank, row, 0, 1'b0, 1'b1, 24'h123);
    retire(1'b0, row, 1'b0, 1'b1);
    retire(1'b1, 0, 1'b0, 1'b1);
    check_tables();
    for (int unsigned bank = 0; bank < NumBanks; bank++) read_bank(bank, row);
    drain();
    check_tables();
    verdict();
  endtask

  // group and exact flags of probes, against hand-placed entries of one group
  task automatic test_probe();
    int unsigned bank;
    int unsigned row;
    int unsigned slot;
    entry_t      entry;
    entry_t      sibling;
    mnt_rsp_t    rsp;
    int unsigned exact_seen;
    int unsigned group_seen;
    start_test("tss_probe");
    reset_dut();
    wait_init();
    exact_seen = 0;
    group_seen = 0;
    for (int unsigned round = 0; round < 12; round++) begin
      int unsigned tuple;
      rows_t       rows;
      tuple = 2 + pick(6);
      place(tuple, bank, row, slot, entry);
      // a longer entry of the same group in the other way of the tuple
      sibling = entry;
      sibling.lens.dst_port_len = PortLenWidth'(PortWidth);
      sibling.key.dst_port = PortWidth'($urandom());
      sibling.key = tb_mask(sibling.key, sibling.lens);
      sibling.policy_id = entry.policy_id + 1'b1;
      sibling.valid = 2'b01;
      rows_of(sibling.key, rows);
      write_bank(bank ^ 1, rows[bank^1], pick(BucketSlots), sibling);
      if (round % 3 == 0) write_stash(pick(StashSlots), entry);
      probe(entry, rsp);
      if (rsp.probe_exact != '0) exact_seen++;
      if ($countones(rsp.probe_group) > 1) group_seen++;
      entry.policy_id = entry.policy_id + 2'd2;
      probe(entry, rsp);
      probe(sibling, rsp);
    end
    if (exact_seen == 0 || group_seen == 0) fail("no exact or no group flag seen");
    verdict();
  endtask

  // writes meeting lookups in flight: a lookup sees each write whole, before it or after it
  task automatic test_race();
    int unsigned bank;
    int unsigned row;
    int unsigned slot;
    entry_t      entry;
    start_test("tss_race");
    reset_dut();
    wait_init();
    for (int unsigned index = 0; index < 3; index++) place(pick(NumTuples), bank, row, slot, entry);
    stash_random(2);
    traffic_on      = 1'b1;
    valid_rate      = 100;
    credit_rate     = '{100, 100};
    epoch_flip_rate = 5;
    for (int unsigned index = 0; index < 300; index++) begin
      position_t position;
      position = placed[pick(placed.size())];
      if (chance(85)) begin
        write_epoch(position.stash, position.bank, position.row, position.slot, $urandom(),
                    $urandom(), $urandom());
      end else begin
        retire(position.stash, position.row, $urandom(), $urandom());
      end
    end
    drain();
    check_tables();
    $display("tss_race: %0d lookups checked, %0d met a write that changed them, %0d saw it",
             checked, raced, seen_after);
    if (seen_after == 0 || seen_after == raced) fail("writes never met lookups on both sides");
    verdict();
  endtask

  // reset in mid-traffic: lookups and the operation in flight vanish, tables come back empty
  task automatic test_reset();
    mnt_rsp_t rsp;
    mnt_req_t req;
    int unsigned hits_before;
    start_test("tss_reset");
    reset_dut();
    wait_init();
    place_random(80);
    stash_random(8);
    traffic_on  = 1'b1;
    valid_rate  = 90;
    credit_rate = '{80, 80};
    repeat (300) @(posedge clk);
    fork
      begin
        req = base_request(MNT_RETIRE);
        req.row = '0;
        mnt(req, '0, rsp);
      end
      begin
        repeat (3 + pick(6)) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
      end
    join
    if (!mnt_aborted) fail("operation completed across the reset");
    model_clear();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    if (pending.size() != 0 || hashing.size() != 0) fail("lookups survived the reset");
    hits_before = hits_seen;
    // requests wait through the sweep and go in the first cycle after it
    begin
      mnt_req_t first;
      first = base_request(MNT_READ);
      first.stash = 1'b1;
      first.slot = 6'd3;
      fork
        mnt(first, '0, rsp);
        begin
          while (!init_done) @(posedge clk);
          if (!mnt_ready) fail("maintenance not ready in the first cycle after the sweep");
        end
      join
    end
    repeat (600) @(posedge clk);
    drain();
    check_tables();
    if (hits_seen != hits_before) fail("hits after the tables were swept");
    if (checked < 100) fail("too few lookups after the reset");
    verdict();
  endtask

  // wait until the scrubber has been once round every row and the stash, with random
  // maintenance going on when asked
  task automatic one_scrub_round(logic maintenance);
    int unsigned target;
    target = scrub_ops + BankRows + 1;
    while (scrub_ops < target) begin
      if (maintenance) begin
        random_operation();
        repeat (pick(40)) @(posedge clk);
      end else begin
        @(posedge clk);
      end
    end
  endtask

  // every stored word clean: a valid code, or the poison pattern over an uncorrectable one
  task automatic check_clean();
    int unsigned dirty;
    dirty = 0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      for (int unsigned row = 0; row < BankRows; row++) begin
        for (int unsigned slot = 0; slot < BucketSlots; slot++) begin
          if (model_bad[bank][row][slot] ? model_raw[bank][row][slot] != Poison :
              model_raw[bank][row][slot] != tb_encode(
                  model_entry[bank][row][slot]
              )) begin
            dirty++;
          end
        end
      end
    end
    for (int unsigned slot = 0; slot < StashSlots; slot++) begin
      if (stash_bad[slot] ? stash_raw[slot] != Poison : stash_raw[slot] != tb_encode(
              stash_entry[slot]
          )) begin
        dirty++;
      end
    end
    if (dirty != 0) fail($sformatf("%0d words still hold an error after a scrub pass", dirty));
  endtask

  // single and double errors in banks and stash, under full lookup load and maintenance
  task automatic test_scrub_errors();
    site_t doubles[$];
    start_test("tss_scrub_errors");
    reset_dut();
    wait_init();
    place_random(100);
    stash_random(10);
    traffic_on      = 1'b1;
    valid_rate      = 100;
    credit_rate     = '{100, 100};
    epoch_flip_rate = 3;
    scrub_fixed     = 0;
    scrub_poisoned  = 0;
    scrub_reports.delete();
    for (int unsigned index = 0; index < 48; index++) begin
      position_t   position;
      int unsigned bits;
      position = placed[pick(placed.size())];
      if (chance(30)) begin
        position.stash = 1'b0;
        position.bank  = pick(NumBanks);
        position.row   = pick(BankRows);
        position.slot  = pick(BucketSlots);
      end
      bits = index % 4 == 3 ? 2 : 1;
      if (position.stash) begin
        flip_stash_word(position.slot, bits);
        if (bits == 2) doubles.push_back(stash_site(position.slot));
      end else begin
        flip_bank_word(position.bank, position.row, position.slot, bits);
        if (bits == 2) doubles.push_back(bank_site(position.bank, position.row, position.slot));
      end
      random_operation();
    end
    one_scrub_round(1'b1);
    drain();
    check_tables();
    check_clean();
    foreach (doubles[index]) begin
      logic found;
      found = 1'b0;
      foreach (scrub_reports[report]) if (scrub_reports[report] == doubles[index]) found = 1'b1;
      // a later write of the slot may have replaced the bad word before the scrubber came by
      if (!found && model_bad_at(doubles[index])) begin
        fail($sformatf(
             "double error at %s %h never reported by the scrubber",
             doubles[index].table_id.name(),
             doubles[index].address
             ));
      end
    end
    $display(
        "tss_scrub_errors: %0d words corrected and %0d poisoned by the scrubber, %0d finds, %0d lookups checked, %0d with an error",
        scrub_fixed, scrub_poisoned, scrub_reports.size(), checked, ecc_seen);
    if (scrub_fixed == 0 || scrub_poisoned == 0) fail("the scrubber corrected or poisoned nothing");
    verdict();
  endtask

  // a single-bit error in a row that the inserter writes while the scrubber is on that row
  task automatic test_scrub_race();
    int unsigned scrub_first;
    int unsigned writer_first;
    start_test("tss_scrub_race");
    reset_dut();
    wait_init();
    place_random(40);
    traffic_on   = 1'b1;
    valid_rate   = 100;
    credit_rate  = '{100, 100};
    scrub_first  = 0;
    writer_first = 0;
    scrub_fixed  = 0;
    for (int unsigned round = 0; round < 24; round++) begin
      int unsigned bank;
      int unsigned row;
      int unsigned slot;
      int unsigned other_bank;
      int unsigned ops_before;
      // a row a few operations ahead of the scrubber
      while (scrub_next_stash || scrub_next_row + 6 >= BankRows) @(posedge clk);
      row        = scrub_next_row + 4;
      bank       = pick(NumBanks);
      slot       = pick(BucketSlots);
      other_bank = (bank + 1 + pick(NumBanks - 1)) % NumBanks;
      flip_bank_word(bank, row, slot, 1);
      flip_bank_word(other_bank, row, pick(BucketSlots), 1);
      // even rounds: the scrub of this row is in flight; odd rounds: the one before it is
      while (!(scrub_next_row == row - (round % 2) && !scrub_next_stash &&
               u_dut.u_mnt.u_scrub.busy_q)) begin
        @(posedge clk);
      end
      ops_before = scrub_ops + (round % 2);
      write_bank(bank, row, (slot + 1) % BucketSlots, random_entry(
                 random_key(), covering_lens(ref_tuples[bank/2].lens)));
      if (scrub_ops > ops_before) scrub_first++;
      else writer_first++;
      while (scrub_next_row <= row && !scrub_next_stash) @(posedge clk);
      repeat (2) @(posedge clk);
      check_tables();
    end
    drain();
    check_tables();
    check_clean();
    $display(
        "tss_scrub_race: scrub of the row before the write %0d times, after it %0d times, %0d words corrected by the scrubber",
        scrub_first, writer_first, scrub_fixed);
    if (scrub_first == 0 || writer_first == 0)
      fail("the scrub and the write met in one order only");
    if (scrub_fixed < 24)
      fail("the scrubber corrected fewer words than were flipped in other banks");
    verdict();
  endtask

  // a poisoned stash slot read by every lookup and a poisoned bank slot every lookup aims at
  task automatic test_scrub_hot();
    int unsigned bank;
    int unsigned row;
    int unsigned slot;
    entry_t      entry;
    site_t       hot    [2];
    int unsigned reports[2];
    logic        seen   [2];
    start_test("tss_scrub_hot");
    reset_dut();
    wait_init();
    place_random(30);
    place(pick(NumTuples), bank, row, slot, entry);
    targets.delete();
    targets.push_back('{key: entry.key, lens: entry.lens});
    write_bank(bank, row, slot, '0, WRITE_POISON);
    write_stash(7, '0, WRITE_POISON);
    hot[0] = bank_site(bank, row, slot);
    hot[1] = stash_site(7);
    lookup_reports.delete();
    scrub_reports.delete();
    log_ready_rate = 30;
    traffic_on     = 1'b1;
    valid_rate     = 100;
    credit_rate    = '{100, 100};
    one_scrub_round(1'b0);
    drain();
    repeat (4) @(negedge clk);
    if (ecc_seen != checked) fail($sformatf("%0d of %0d lookups saw an error", ecc_seen, checked));
    reports = '{0, 0};
    foreach (lookup_reports[index]) begin
      for (int unsigned which = 0; which < 2; which++) begin
        if (lookup_reports[index] == hot[which]) reports[which]++;
      end
    end
    foreach (scrub_reports[index]) begin
      for (int unsigned which = 0; which < 2; which++) begin
        if (scrub_reports[index] == hot[which]) reports[which]++;
      end
    end
    if (reports[0] + reports[1] != lookup_reports.size() + scrub_reports.size()) begin
      fail("a report named neither poisoned slot");
    end
    if (reports[0] == 0 || reports[1] < checked / 2) fail("too few reports of the hot slots");
    if (log_level != 2) fail($sformatf("log holds %0d entries, expected 2", log_level));
    seen = '{0, 0};
    for (int unsigned index = 0; index < LogEntries; index++) begin
      log_index = 4'(index);
      @(negedge clk);
      if (log_read_valid != (index < 2)) begin
        fail($sformatf("log entry %0d valid %0b", index, log_read_valid));
      end
      for (int unsigned which = 0; which < 2; which++) begin
        if (log_read_valid && log_read_table == hot[which].table_id &&
            log_read_address == hot[which].address) begin
          if (seen[which]) fail("an address logged twice");
          seen[which] = 1'b1;
          if (log_read_count != 16'(reports[which] - 1)) begin
            fail($sformatf(
                 "log counts %0d repeats of %s %h, expected %0d",
                 log_read_count,
                 hot[which].table_id.name(),
                 hot[which].address,
                 reports[which] - 1
                 ));
          end
        end
      end
    end
    if (!seen[0] || !seen[1]) fail("a poisoned slot is missing from the log");
    if (log_full != 0) fail("the log counted a refusal");
    if (log_events.size() != 2) fail($sformatf("%0d ECC events, expected 2", log_events.size()));
    foreach (log_events[index]) begin
      site_t site;
      site = '{
          table_id: table_e'(log_events[index].data[0][3:0]),
          address: log_events[index].data[1]
      };
      if (log_events[index].kind != EVENT_ECC_UNCORRECTABLE ||
          log_events[index].data[0][31:4] != '0 || (site != hot[0] && site != hot[1])) begin
        fail($sformatf("event %h", log_events[index]));
      end
    end
    $display("tss_scrub_hot: %0d lookups, %0d and %0d reports of the two slots, log of %0d entries",
             checked, reports[0], reports[1], log_level);
    log_ready_rate = 100;
    verdict();
  endtask

  // The worst case for the scrubber is an inserter that asks again in the very cycle the engine
  // frees up, which the one-operation-at-a-time server above cannot do. Flooding holds a read
  // request on the port without a break, and reads change no table.
  logic        flood_on;
  int unsigned flood_ops;

  always @(posedge clk) begin
    if (flood_on && mnt_valid && mnt_ready) flood_ops++;
  end

  task automatic flood(logic on);
    // a held request may only be dropped once it is taken
    if (!on && mnt_valid) begin
      do begin
        @(posedge clk);
      end while (!mnt_ready);
    end
    @(negedge clk);
    flood_on  = on;
    flood_ops = 0;
    mnt_req   = base_request(MNT_READ);
    mnt_valid = on;
  endtask

  // scrub pass time under full lookup load with the inserter busy, and the scrubber's share
  task automatic test_scrub_pass();
    longint unsigned flood_pass;
    longint unsigned idle_pass;
    longint unsigned start;
    int unsigned     flood_gap;
    int unsigned     flooded;
    int unsigned     passes;
    start_test("tss_scrub_pass");
    reset_dut();
    traffic_on  = 1'b1;
    valid_rate  = 100;
    credit_rate = '{100, 100};

    // inserter asking without a break from the end of the sweep, over the first pass
    flood(1'b1);
    while (!init_done) @(posedge clk);
    start = cycle;
    @(negedge clk);
    slots_since_scrub = 0;
    scrub_gap_max     = 0;
    scrub_gap_on      = 1'b1;
    passes            = scrub_passes;
    while (scrub_passes == passes) @(posedge clk);
    scrub_gap_on = 1'b0;
    flooded      = flood_ops;
    flood(1'b0);
    flood_pass = scrub_pass_cycle[$] - start;
    flood_gap  = scrub_gap_max;

    // inserter idle
    passes     = scrub_passes;
    while (scrub_passes == passes) @(posedge clk);
    idle_pass = scrub_pass_cycle[$] - scrub_pass_cycle[$-1];
    drain();
    check_tables();

    $display("tss_scrub_pass: one pass over %0d bank rows and the stash under full lookup load",
             BankRows);
    $display(
        "tss_scrub_pass:   inserter asking every cycle: %0d cycles (%0d ns at 400 MHz), %0d inserter operations, longest run %0d maintenance slots",
        flood_pass, flood_pass * 5 / 2, flooded, flood_gap);
    $display("tss_scrub_pass:   inserter idle: %0d cycles", idle_pass);
    if (flood_gap > 16) fail($sformatf("the scrubber waited %0d maintenance slots", flood_gap));
    if (flood_gap < 12) begin
      fail($sformatf("the scrubber took slots from the inserter (run of %0d)", flood_gap));
    end
    if (flood_pass > 400000) fail("scrub pass longer than 1 ms at 400 MHz");
    if (flooded < 4 * (BankRows + 1)) fail("the inserter was not kept busy");
    verdict();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_tss: seed %0d", seed);
    rst_n          = 1'b0;
    epoch          = 1'b0;
    ob_valid       = 1'b0;
    ib_valid       = 1'b0;
    ob_req         = '0;
    ib_req         = '0;
    ob_credit      = 1'b0;
    ib_credit      = 1'b0;
    ob_fired       = 1'b0;
    ib_fired       = 1'b0;
    held           = '{0, 0};
    init_delay_on  = 1'b0;
    total_failed   = 0;
    scrub_apply    = 1'b0;
    scrub_gap_on   = 1'b0;
    scrub_gap_max  = 0;
    flood_on       = 1'b0;
    log_ready_rate = 100;
    log_clear      = 1'b0;
    log_index      = '0;
    idle_inputs();
    repeat (2) @(negedge clk);

    test_init();
    test_random("tss_random", 1'b0, 300);
    test_random("tss_random_tuples", 1'b1, 200);
    test_epoch();
    test_throughput();
    test_credit();
    test_ecc();
    test_refuse();
    test_retire();
    test_probe();
    test_race();
    test_reset();
    test_scrub_errors();
    test_scrub_race();
    test_scrub_hot();
    test_scrub_pass();

    if (total_failed != 0) $fatal(1, "%0d tests failed", total_failed);
    $finish;
  end

endmodule
