// Unit testbench of sme_sad
`timescale 1ns / 1ps

module tb_sad;
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import tb_sad_pkg::*;

  localparam int unsigned TestCycleLimit = 1500000;
  localparam int unsigned InitExtraCycles = 5;
  localparam int unsigned FillSlots = TotalSlots * 4 / 5;
  localparam int unsigned HotKeys = 24;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic     clk;
  logic     rst_n;
  logic     init_done;
  logic     init_done_in;
  logic     sa_valid;
  logic     sa_ready;
  sa_req_t  sa_req;
  logic     sa_res_valid;
  logic     sa_res_ready;
  logic     hit_valid;
  sad_hit_t hit;
  logic     op_valid;
  logic     op_ready;
  sad_req_t op_req;
  logic     rsp_valid;
  sad_rsp_t rsp;
  logic     err_valid;
  table_e   err_table;
  logic [31:0] err_address;

  sme_sad u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .init_done_o    (init_done),
      .init_done_i    (init_done_in),
      .sa_req_valid_i (sa_valid),
      .sa_req_ready_o (sa_ready),
      .sa_req_i       (sa_req),
      .sa_res_valid_i (sa_res_valid),
      .sa_res_ready_i (sa_res_ready),
      .hit_valid_o    (hit_valid),
      .hit_o          (hit),
      .sad_req_valid_i(op_valid),
      .sad_req_ready_o(op_ready),
      .sad_req_i      (op_req),
      .sad_rsp_valid_o(rsp_valid),
      .sad_rsp_o      (rsp),
      .err_valid_o    (err_valid),
      .err_table_o    (err_table),
      .err_address_o  (err_address)
  );

  // The whole block's sweep ends a few cycles after this unit's.
  logic [InitExtraCycles-1:0] init_delay;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_delay <= '0;
    else init_delay <= {init_delay[InitExtraCycles-2:0], init_done};
  end

  assign init_done_in = init_delay[InitExtraCycles-1];

  // ---------------------------------------------------------------------------
  // Clock, cycle count, bookkeeping
  // ---------------------------------------------------------------------------

  longint unsigned cycle;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  string           test_name;
  int unsigned     test_errors;
  int unsigned     total_failed;
  longint unsigned test_start;

  task automatic fail(string what);
    if (test_errors < 10) $error("%s: %s (cycle %0d)", test_name, what, cycle);
    test_errors++;
  endtask

  task automatic start_test(string name);
    test_name   = name;
    test_errors = 0;
    test_start  = cycle;
  endtask

  task automatic verdict();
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
  // Model: live keys, their indices and the uncorrectable slots put into the RAM
  // ---------------------------------------------------------------------------

  logic        [SaRowWidth-1:0] model_index  [sa_key_t];
  sa_key_t                      live_keys    [       $];
  int unsigned                  live_position[sa_key_t];
  sa_key_t                      dead_keys    [       $];
  tb_code_t                     bad_code     [int unsigned];
  bit                           bad_bucket   [int unsigned];

  function automatic int unsigned bucket_id(int unsigned way, int unsigned row);
    return way * SadRows + row;
  endfunction

  function automatic int unsigned slot_id(int unsigned way, int unsigned row, int unsigned slot);
    return (way * SadRows + row) * SadSlots + slot;
  endfunction

  function automatic void model_add(sa_key_t key, logic [SaRowWidth-1:0] index);
    model_index[key]   = index;
    live_position[key] = live_keys.size();
    live_keys.push_back(key);
  endfunction

  function automatic void model_remove(sa_key_t key);
    int unsigned position;
    position = live_position[key];
    live_keys[position] = live_keys[live_keys.size()-1];
    live_position[live_keys[position]] = position;
    void'(live_keys.pop_back());
    live_position.delete(key);
    model_index.delete(key);
    dead_keys.push_back(key);
    if (dead_keys.size() > 64) void'(dead_keys.pop_front());
  endfunction

  function automatic void model_clear();
    model_index.delete();
    live_keys.delete();
    live_position.delete();
    dead_keys.delete();
    bad_code.delete();
    bad_bucket.delete();
  endfunction

  function automatic logic key_meets_bad(sa_key_t key);
    if (bad_bucket.size() == 0) return 1'b0;
    return bad_bucket.exists(
        bucket_id(0, tb_row(key, 0))
    ) || bad_bucket.exists(
        bucket_id(1, tb_row(key, 1))
    );
  endfunction

  function automatic sa_key_t fresh_key();
    sa_key_t key;
    do key = random_key(); while (model_index.exists(key));
    return key;
  endfunction

  // ---------------------------------------------------------------------------
  // Backdoor: the four behavioural RAM arrays
  // ---------------------------------------------------------------------------

  `define SAD_RAM(way, copy) u_dut.g_way[way].u_ram.u_copy``copy.g_array.mem_q

  function automatic tb_row_t ram_peek(int unsigned way, int unsigned copy, int unsigned row);
    case ({
      way[0], copy[0]
    })
      2'b00:   return `SAD_RAM(0, 0) [row];
      2'b01:   return `SAD_RAM(0, 1) [row];
      2'b10:   return `SAD_RAM(1, 0) [row];
      default: return `SAD_RAM(1, 1) [row];
    endcase
  endfunction

  task automatic ram_poke(int unsigned way, int unsigned copy, int unsigned row, tb_row_t value);
    case ({
      way[0], copy[0]
    })
      2'b00:   `SAD_RAM(0, 0) [row] = value;
      2'b01:   `SAD_RAM(0, 1) [row] = value;
      2'b10:   `SAD_RAM(1, 0) [row] = value;
      default: `SAD_RAM(1, 1) [row] = value;
    endcase
  endtask

  function automatic tb_code_t code_of(tb_row_t value, int unsigned slot);
    return value[slot*CodeBits+:CodeBits];
  endfunction

  // occupied (live or uncorrectable) slots of a bucket, from copy 0
  function automatic int unsigned bucket_load(int unsigned way, int unsigned row);
    tb_row_t     value;
    int unsigned total;
    value = ram_peek(way, 0, row);
    total = 0;
    for (int unsigned slot = 0; slot < SadSlots; slot++) begin
      tb_slot_t data;
      logic     bad;
      tb_decode(code_of(value, slot), data, bad);
      if (bad || data.valid) total++;
    end
    return total;
  endfunction

  // Both copies agree, uncorrectable slots hold the word put there or the poison, every other slot is
  // correctable, empty slots are zero, and the live slots hold exactly the model's keys, each
  // once and in one of its own two buckets.
  logic        duplicates_allowed;
  int unsigned duplicates_seen;

  task automatic check_tables();
    int unsigned seen[sa_key_t];
    int unsigned mismatches;
    mismatches      = 0;
    duplicates_seen = 0;
    for (int unsigned way = 0; way < SadWays; way++) begin
      for (int unsigned row = 0; row < SadRows; row++) begin
        tb_row_t copy0;
        tb_row_t copy1;
        copy0 = ram_peek(way, 0, row);
        copy1 = ram_peek(way, 1, row);
        if (copy0 !== copy1) begin
          if (mismatches++ < 5) fail($sformatf("way %0d row %0d: copies differ", way, row));
        end
        for (int unsigned slot = 0; slot < SadSlots; slot++) begin
          tb_code_t code;
          tb_slot_t data;
          logic     bad;
          code = code_of(copy0, slot);
          tb_decode(code, data, bad);
          if (bad_code.exists(slot_id(way, row, slot))) begin
            if (code !== bad_code[slot_id(way, row, slot)] && code !== PoisonCode) begin
              if (mismatches++ < 5) begin
                fail($sformatf(
                     "way %0d row %0d slot %0d: uncorrectable word changed", way, row, slot));
              end
            end
          end else if (bad) begin
            if (mismatches++ < 5) begin
              fail($sformatf("way %0d row %0d slot %0d: uncorrectable", way, row, slot));
            end
          end else if (!data.valid) begin
            if (data != '0) begin
              if (mismatches++ < 5) begin
                fail($sformatf("way %0d row %0d slot %0d: empty slot not zero", way, row, slot));
              end
            end
          end else begin
            if (tb_row(data.key, way) != row) begin
              if (mismatches++ < 5) begin
                fail($sformatf("way %0d row %0d slot %0d: key outside its bucket", way, row, slot));
              end
            end
            if (!model_index.exists(data.key)) begin
              if (mismatches++ < 5) begin
                fail($sformatf("way %0d row %0d slot %0d: key not in the model", way, row, slot));
              end
            end else if (model_index[data.key] != data.index) begin
              if (mismatches++ < 5) begin
                fail($sformatf("way %0d row %0d slot %0d: wrong index", way, row, slot));
              end
            end
            if (seen.exists(data.key)) duplicates_seen++;
            if (seen.exists(data.key) && !duplicates_allowed) begin
              if (mismatches++ < 5) fail("a key is held twice");
            end
            seen[data.key] = 1;
          end
        end
      end
    end
    if (seen.size() != model_index.size()) begin
      fail($sformatf("%0d keys in the tables, %0d in the model", seen.size(), model_index.size()));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Lookup driver: random keys, held until taken, and the result handshake
  // ---------------------------------------------------------------------------

  int unsigned        lookup_rate;
  int unsigned        credit_rate;
  int unsigned        hot_rate;
  int unsigned        live_rate;
  logic               sa_taken;
  int unsigned        credits_owed;
  logic        [15:0] next_tag;
  sa_key_t            hot_keys     [$];
  sa_key_t            op_key_now;
  logic               op_running;

  function automatic sa_key_t lookup_key();
    int unsigned roll;
    roll = pick(100);
    if (roll < hot_rate && hot_keys.size() != 0) return hot_keys[pick(hot_keys.size())];
    roll = pick(100);
    if (roll < live_rate && live_keys.size() != 0) return live_keys[pick(live_keys.size())];
    if (roll < live_rate + 10 && op_running) return op_key_now;
    if (roll < live_rate + 20 && dead_keys.size() != 0) return dead_keys[pick(dead_keys.size())];
    return random_key();
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      sa_res_valid = 1'b0;
      sa_res_ready = 1'b0;
    end else begin
      if (!sa_valid || sa_taken) begin
        sa_key_t key;
        key             = lookup_key();
        sa_valid        = chance(lookup_rate);
        sa_req.tag      = next_tag;
        sa_req.vrf      = key.vrf;
        sa_req.family   = key.family;
        sa_req.dst_addr = key.dst_addr;
        sa_req.spi      = key.spi;
        sa_req.seq_low  = $urandom();
        next_tag++;
      end
      // a result waits for every hit not yet answered, and ready is random
      sa_res_valid = credits_owed != 0;
      sa_res_ready = chance(credit_rate);
    end
  end

  // ---------------------------------------------------------------------------
  // Monitor: acceptances, hits, results, operations and their responses
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned       accepted;
    logic [15:0]           tag;
    logic [31:0]           seq_low;
    sa_key_t               key;
    logic                  bad;
    logic                  either;
    logic                  found;
    logic [SaRowWidth-1:0] index;
    logic                  other_found;
    logic [SaRowWidth-1:0] other_index;
    logic                  bad_either;
  } expect_t;

  expect_t         pending          [$];
  bit              one_copy_bucket  [int unsigned];
  int unsigned     one_copy_bad_hits;
  int unsigned     one_copy_good_hits;
  int unsigned     outstanding;
  int unsigned     hits_seen;
  int unsigned     lookups_checked;
  int unsigned     moved_keys_seen;

  // current operation, for the checks at its response
  sad_req_t        op_now;
  logic            op_accepted;
  logic            op_answered;
  sad_rsp_t        op_rsp;
  int unsigned     full_count;
  int unsigned     first_full_keys;
  logic            full_allowed;
  int unsigned     bad_bucket_reads;
  logic            abort_expected;
  logic            move_error_armed;
  longint unsigned move_error_cycle;
  sa_key_t         first_moved_key;

  function automatic expect_t expect_lookup(sa_req_t req);
    expect_t item;
    item.accepted    = cycle;
    item.tag         = req.tag;
    item.seq_low     = req.seq_low;
    item.key         = '{vrf: req.vrf, family: req.family, dst_addr: req.dst_addr, spi: req.spi};
    item.bad         = key_meets_bad(item.key);
    item.bad_either  = one_copy_bucket.exists(bucket_id(0, tb_row(item.key, 0))) ||
        one_copy_bucket.exists(bucket_id(1, tb_row(item.key, 1)));
    item.found       = model_index.exists(item.key);
    item.index       = item.found ? model_index[item.key] : '0;
    item.either      = 1'b0;
    item.other_found = item.found;
    item.other_index = item.index;
    // A lookup of the key of the operation that runs may see it before or after.
    if (op_running && item.key == op_key_now) begin
      item.either = 1'b1;
      if (op_now.op == SAD_OP_INSERT && !item.found) begin
        item.other_found = 1'b1;
        item.other_index = op_now.index;
      end
      if (op_now.op == SAD_OP_DELETE && item.found && item.index == op_now.index) begin
        item.other_found = 1'b0;
        item.other_index = '0;
      end
    end
    return item;
  endfunction

  function automatic logic same_hit(logic found, logic [SaRowWidth-1:0] index);
    return hit.found == found && (!found || hit.index == index);
  endfunction

  task automatic check_hit();
    expect_t item;
    if (pending.size() == 0) begin
      fail("hit without a lookup");
      return;
    end
    item = pending.pop_front();
    lookups_checked++;
    if (cycle != item.accepted + SadLatency) begin
      fail($sformatf("hit %0d cycles after acceptance", cycle - item.accepted));
    end
    if (hit.tag != item.tag || hit.seq_low != item.seq_low) fail("hit context differs");
    if (item.bad_either) begin
      if (hit.uncorrectable) one_copy_bad_hits++;
      else one_copy_good_hits++;
    end
    if (item.bad) begin
      if (!hit.uncorrectable) fail("no uncorrectable flag next to an uncorrectable slot");
    end else if (hit.uncorrectable) begin
      if (!item.bad_either) fail("uncorrectable flag without an uncorrectable slot");
    end else if (!same_hit(
            item.found, item.index
        ) && !(item.either && same_hit(
            item.other_found, item.other_index
        ))) begin
      fail($sformatf(
           "lookup of %h: found %0b index %0d, expected %0b index %0d",
           item.key,
           hit.found,
           hit.index,
           item.found,
           item.index
           ));
    end
  endtask

  // status the specification gives for the operation that has just answered
  task automatic check_response();
    logic present;
    present = model_index.exists(op_now.key);
    unique case (op_now.op)
      SAD_OP_FIND: begin
        if (present) begin
          if (rsp.status != SAD_OK || rsp.index != model_index[op_now.key]) begin
            fail($sformatf("FIND of a present key: %s index %0d", rsp.status.name(), rsp.index));
          end
        end else if (rsp.status != SAD_NOT_FOUND) begin
          fail($sformatf("FIND of an absent key: %s", rsp.status.name()));
        end
      end
      SAD_OP_DELETE: begin
        if (present && model_index[op_now.key] == op_now.index) begin
          if (rsp.status != SAD_OK) fail($sformatf("DELETE: %s", rsp.status.name()));
          else model_remove(op_now.key);
        end else if (rsp.status != SAD_NOT_FOUND) begin
          fail($sformatf("DELETE of a key not held with that index: %s", rsp.status.name()));
        end
      end
      default: begin
        if (present) begin
          if (rsp.status != SAD_EXISTS || rsp.index != model_index[op_now.key]) begin
            fail($sformatf("INSERT of a present key: %s index %0d", rsp.status.name(), rsp.index));
          end
        end else if (key_meets_bad(op_now.key) || abort_expected) begin
          if (rsp.status != SAD_ECC)
            fail($sformatf("INSERT next to an uncorrectable slot: %s", rsp.status.name()));
        end else if (rsp.status == SAD_OK) begin
          model_add(op_now.key, op_now.index);
        end else if (rsp.status == SAD_FULL) begin
          full_count++;
          if (full_count == 1) first_full_keys = live_keys.size();
          if (!full_allowed) fail("INSERT refused below the fill target");
          if (bucket_load(
                  0, tb_row(op_now.key, 0)
              ) != SadSlots || bucket_load(
                  1, tb_row(op_now.key, 1)
              ) != SadSlots) begin
            fail("INSERT refused with a free slot in its own buckets");
          end
        end else begin
          fail($sformatf("INSERT: %s", rsp.status.name()));
        end
      end
    endcase
  endtask

  // keys written by the maintenance port, which lookups then aim at while they move
  task automatic note_written_keys();
    for (int unsigned way = 0; way < SadWays; way++) begin
      if (u_dut.mnt_req[way] && u_dut.mnt_ready[way]) begin
        int unsigned row;
        row = u_dut.mnt_row[way];
        if (bad_bucket.exists(bucket_id(way, row))) bad_bucket_reads++;
        if (u_dut.mnt_we[way] && init_done && move_error_armed && !abort_expected &&
            op_running && op_now.op == SAD_OP_INSERT) begin
          tb_row_t old_row;
          old_row = ram_peek(way, 0, row);
          for (int unsigned slot = 0; slot < SadSlots; slot++) begin
            tb_slot_t data;
            logic     bad;
            tb_decode(code_of(u_dut.mnt_wdata[way], slot), data, bad);
            if (code_of(
                    old_row, slot
                ) != code_of(
                    u_dut.mnt_wdata[way], slot
                ) && data.valid && data.key != op_now.key) begin
              first_moved_key  = data.key;
              move_error_cycle = cycle + 2;
            end
          end
        end
        if (u_dut.mnt_we[way] && init_done) begin
          for (int unsigned slot = 0; slot < SadSlots; slot++) begin
            tb_slot_t data;
            logic     bad;
            tb_decode(code_of(u_dut.mnt_wdata[way], slot), data, bad);
            if (!bad && data.valid && data.key != op_now.key) begin
              hot_keys.push_back(data.key);
              moved_keys_seen++;
              if (hot_keys.size() > HotKeys) void'(hot_keys.pop_front());
            end
          end
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
      outstanding  = 0;
      credits_owed = 0;
      sa_taken     = 1'b0;
      op_running   = 1'b0;
    end else begin
      // response first, so a lookup taken in the same cycle sees the change
      if (rsp_valid) begin
        if (!op_running) begin
          fail("response without an operation");
        end else begin
          check_response();
          op_rsp      = rsp;
          op_answered = 1'b1;
          op_running  = 1'b0;
        end
      end
      if (op_valid && op_ready) begin
        if (op_running) fail("operation taken while another runs");
        op_now      = op_req;
        op_key_now  = op_req.key;
        op_running  = 1'b1;
        op_accepted = 1'b1;
      end

      // readiness follows the credits and the block's sweep
      if (sa_ready !== (init_done_in && outstanding < ResultFifoDepth)) begin
        fail($sformatf("sa_req_ready_o %b with %0d results outstanding", sa_ready, outstanding));
      end
      if (op_ready && !init_done) fail("maintenance ready before the sweep ended");

      sa_taken = sa_valid && sa_ready;
      if (sa_taken) begin
        pending.push_back(expect_lookup(sa_req));
        outstanding++;
      end
      if (pending.size() != 0 && cycle > pending[0].accepted + SadLatency) begin
        fail("hit missing");
        void'(pending.pop_front());
      end
      if (hit_valid) begin
        check_hit();
        hits_seen++;
        credits_owed++;
      end
      if (sa_res_valid && sa_res_ready) begin
        credits_owed--;
        outstanding--;
      end
      note_written_keys();
    end
  end

  // ---------------------------------------------------------------------------
  // Error reports: each names a slot that holds an uncorrectable word
  // ---------------------------------------------------------------------------

  bit          report_allowed[int unsigned];
  int unsigned reports_seen  [logic [31:0]];

  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      int unsigned way;
      int unsigned copy;
      int unsigned row;
      int unsigned slot;
      way  = err_address[20];
      copy = err_address[16];
      row  = (err_address >> 4) % SadRows;
      slot = err_address[3:0];
      if (err_table != TABLE_SAD) begin
        fail($sformatf("error report for table %0d", err_table));
      end else if (slot >= SadSlots || err_address != tb_error_address(way, copy, row, slot)) begin
        fail($sformatf("malformed error address %h", err_address));
      end else if (!bad_code.exists(slot_id(way, row, slot)) &&
                   !report_allowed.exists(slot_id(way, row, slot))) begin
        fail($sformatf("error report %h for a slot with no uncorrectable word", err_address));
      end
      if (!reports_seen.exists(err_address)) reports_seen[err_address] = 0;
      reports_seen[err_address]++;
    end
  end

  function automatic int unsigned reports_of(int unsigned way, int unsigned copy,
                                             int unsigned row, int unsigned slot);
    logic [31:0] address;
    address = tb_error_address(way, copy, row, slot);
    return reports_seen.exists(address) ? reports_seen[address] : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Maintenance driver
  // ---------------------------------------------------------------------------

  // one operation; returns with aborted set when a reset came first
  task automatic run_op(input sad_op_e op, input sa_key_t key, input logic [SaRowWidth-1:0] index,
                        output sad_status_e status, output logic aborted);
    @(negedge clk);
    op_req.op    = op;
    op_req.key   = key;
    op_req.index = index;
    op_valid     = 1'b1;
    op_accepted  = 1'b0;
    op_answered  = 1'b0;
    aborted      = 1'b0;
    while (!op_accepted && rst_n) @(negedge clk);
    op_valid = 1'b0;
    while (!op_answered && rst_n) @(negedge clk);
    aborted = !op_answered;
    status  = op_rsp.status;
  endtask

  task automatic op(input sad_op_e kind, input sa_key_t key, input logic [SaRowWidth-1:0] index,
                    output sad_status_e status);
    logic aborted;
    run_op(kind, key, index, status, aborted);
    if (aborted) fail("operation lost to a reset");
  endtask

  task automatic expect_op(input sad_op_e kind, input sa_key_t key,
                           input logic [SaRowWidth-1:0] index, input sad_status_e expected);
    sad_status_e status;
    op(kind, key, index, status);
    if (status != expected) begin
      fail($sformatf("%s: %s, expected %s", kind.name(), status.name(), expected.name()));
    end
  endtask

  function automatic logic [SaRowWidth-1:0] random_index();
    return SaRowWidth'($urandom());
  endfunction

  task automatic drain();
    int unsigned wait_cycles;
    lookup_rate = 0;
    wait_cycles = 0;
    while ((pending.size() != 0 || sa_valid) && wait_cycles < 200) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (pending.size() != 0) fail("lookups did not drain");
  endtask

  task automatic reset_block();
    @(negedge clk);
    rst_n    = 1'b0;
    sa_valid = 1'b0;
    op_valid = 1'b0;
    model_clear();
    hot_keys.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done_in) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // sweep length, readiness during it, empty tables and misses afterwards
  task automatic test_init();
    longint unsigned released;
    start_test("sad_init");
    @(negedge clk);
    rst_n       = 1'b0;
    lookup_rate = 100;
    credit_rate = 80;
    repeat (2) @(negedge clk);
    rst_n    = 1'b1;
    released = cycle;
    while (!init_done) begin
      @(negedge clk);
      if ((op_ready && !init_done) || sa_ready) fail("ready during the sweep");
    end
    if (cycle - released > 2 * SadRows + 4) begin
      fail($sformatf("sweep took %0d cycles", cycle - released));
    end
    check_tables();
    repeat (2000) @(posedge clk);
    drain();
    if (hits_seen == 0 || lookups_checked < 1000) fail("too few lookups");
    verdict();
  endtask

  // every status once, with lookups running
  task automatic test_basic();
    sa_key_t keys[8];
    start_test("sad_basic");
    lookup_rate = 100;
    credit_rate = 70;
    live_rate   = 80;
    hot_rate    = 0;
    for (int unsigned index = 0; index < 8; index++) keys[index] = fresh_key();
    for (int unsigned index = 0; index < 8; index++) begin
      expect_op(SAD_OP_FIND, keys[index], '0, SAD_NOT_FOUND);
      expect_op(SAD_OP_INSERT, keys[index], SaRowWidth'(100 + index), SAD_OK);
      expect_op(SAD_OP_FIND, keys[index], '0, SAD_OK);
    end
    expect_op(SAD_OP_INSERT, keys[3], SaRowWidth'(7), SAD_EXISTS);
    expect_op(SAD_OP_DELETE, keys[3], SaRowWidth'(7), SAD_NOT_FOUND);
    expect_op(SAD_OP_DELETE, keys[3], SaRowWidth'(103), SAD_OK);
    expect_op(SAD_OP_DELETE, keys[3], SaRowWidth'(103), SAD_NOT_FOUND);
    expect_op(SAD_OP_FIND, keys[3], '0, SAD_NOT_FOUND);
    expect_op(SAD_OP_INSERT, keys[3], SaRowWidth'(3), SAD_OK);
    expect_op(SAD_OP_DELETE, fresh_key(), '0, SAD_NOT_FOUND);
    repeat (50) @(posedge clk);
    drain();
    check_tables();
    verdict();
  endtask

  // random operations on a small key set with lookups in every cycle and random credits
  task automatic test_traffic();
    sa_key_t     universe[$];
    sad_status_e status;
    start_test("sad_traffic");
    lookup_rate = 100;
    live_rate   = 60;
    hot_rate    = 20;
    for (int unsigned index = 0; index < 600; index++) universe.push_back(fresh_key());
    for (int unsigned step = 0; step < 4000; step++) begin
      sa_key_t key;
      int unsigned roll;
      if (step % 500 == 0) credit_rate = 20 + pick(80);
      key  = universe[pick(universe.size())];
      roll = pick(100);
      if (roll < 50) begin
        op(SAD_OP_INSERT, key, random_index(), status);
      end else if (roll < 80) begin
        logic [SaRowWidth-1:0] index;
        index = model_index.exists(key) && chance(80) ? model_index[key] : random_index();
        op(SAD_OP_DELETE, key, index, status);
      end else begin
        op(SAD_OP_FIND, key, '0, status);
      end
      repeat (pick(4)) @(posedge clk);
    end
    drain();
    check_tables();
    if (lookups_checked < 10000) fail("too few lookups");
    verdict();
  endtask

  // inserts to 80% of the slots with no refusal, lookups aimed at the keys being moved
  task automatic test_fill();
    sad_status_e status;
    int unsigned moved_before;
    start_test("sad_fill");
    reset_block();
    lookup_rate  = 100;
    credit_rate  = 90;
    live_rate    = 90;
    hot_rate     = 60;
    full_allowed = 1'b0;
    moved_before = moved_keys_seen;
    while (live_keys.size() < FillSlots) begin
      op(SAD_OP_INSERT, fresh_key(), random_index(), status);
      if (status != SAD_OK) break;
      if (live_keys.size() % 4096 == 0) begin
        $display("tb_sad: %0d keys, %0d moved keys written, %0d lookups checked", live_keys.size(),
                 moved_keys_seen - moved_before, lookups_checked);
      end
    end
    drain();
    check_tables();
    if (live_keys.size() != FillSlots) fail($sformatf("filled %0d slots", live_keys.size()));
    if (moved_keys_seen - moved_before < 100) fail("too few moves to test lookups against");
    verdict();
  endtask

  // past capacity: refusals only with both buckets full, then room again after deletes
  task automatic test_full();
    sad_status_e status;
    int unsigned accepted;
    start_test("sad_full");
    lookup_rate  = 100;
    credit_rate  = 80;
    full_allowed = 1'b1;
    full_count   = 0;
    while (full_count < 25 && live_keys.size() < TotalSlots) begin
      op(SAD_OP_INSERT, fresh_key(), random_index(), status);
    end
    $display("tb_sad: first refusal at %0d keys (%0d%% of the slots), 25th at %0d keys (%0d%%)",
             first_full_keys, first_full_keys * 100 / TotalSlots, live_keys.size(),
             live_keys.size() * 100 / TotalSlots);
    if (full_count < 25) fail("no refusal even with every slot used");
    for (int unsigned step = 0; step < 200; step++) begin
      sa_key_t key;
      key = live_keys[pick(live_keys.size())];
      expect_op(SAD_OP_DELETE, key, model_index[key], SAD_OK);
    end
    accepted = 0;
    for (int unsigned step = 0; step < 100; step++) begin
      op(SAD_OP_INSERT, fresh_key(), random_index(), status);
      if (status == SAD_OK) accepted++;
    end
    if (accepted < 50) fail($sformatf("only %0d of 100 inserts taken after 200 deletes", accepted));
    drain();
    check_tables();
    verdict();
  endtask

  // flip distinct bits of one slot in both copies, at a quiet moment
  task automatic flip_slot(int unsigned way, int unsigned row, int unsigned slot,
                           int unsigned bits);
    tb_row_t     value;
    tb_code_t    code;
    int unsigned flipped[$];
    @(negedge clk);
    value = ram_peek(way, 0, row);
    code  = code_of(value, slot);
    while (flipped.size() < bits) begin
      int unsigned position;
      position = pick(CodeBits);
      if (!(position inside {flipped})) begin
        flipped.push_back(position);
        code[position] = !code[position];
      end
    end
    value[slot*CodeBits+:CodeBits] = code;
    ram_poke(way, 0, row, value);
    ram_poke(way, 1, row, value);
    if (bits >= 2) begin
      tb_slot_t data;
      logic     bad;
      tb_decode(code_of(ram_peek(way, 0, row), slot), data, bad);
      if (!bad) fail("double flip not uncorrectable");
      bad_code[slot_id(way, row, slot)] = code;
      bad_bucket[bucket_id(way, row)]   = 1'b1;
    end
  endtask

  // uncorrectable slots: flagged on lookups of their buckets, refused inserts, never moved
  task automatic test_ecc();
    sad_status_e status;
    sa_key_t     lost;
    int unsigned lost_count;
    start_test("sad_ecc");
    lookup_rate      = 0;
    hot_rate         = 30;
    live_rate        = 70;
    full_allowed     = 1'b1;
    bad_bucket_reads = 0;
    drain();
    repeat (10) @(posedge clk);
    lost_count = 0;
    // one slot in each of 64 buckets; a live key lost with its slot leaves the model
    for (int unsigned count = 0; count < 64; count++) begin
      int unsigned way;
      int unsigned row;
      int unsigned slot;
      tb_slot_t    data;
      logic        bad;
      way  = count % 2;
      row  = (count * 37 + 5) % SadRows;
      slot = pick(SadSlots);
      tb_decode(code_of(ram_peek(way, 0, row), slot), data, bad);
      flip_slot(way, row, slot, 2);
      if (!bad && data.valid && model_index.exists(data.key)) begin
        lost = data.key;
        model_remove(lost);
        lost_count++;
      end
    end
    // a correctable flip elsewhere changes nothing
    flip_slot(0, 1000 % SadRows, 1, 1);
    flip_slot(1, 77, 3, 1);
    lookup_rate = 100;
    credit_rate = 70;
    repeat (500) @(posedge clk);
    if (lost_count != 0) begin
      expect_op(SAD_OP_FIND, lost, '0, SAD_NOT_FOUND);
      expect_op(SAD_OP_INSERT, lost, random_index(), SAD_ECC);
    end
    // keys of a bad bucket are still found and deleted by FIND and DELETE
    foreach (live_keys[position]) begin
      if (key_meets_bad(live_keys[position])) begin
        sa_key_t key;
        key = live_keys[position];
        expect_op(SAD_OP_FIND, key, '0, SAD_OK);
        expect_op(SAD_OP_DELETE, key, model_index[key], SAD_OK);
        break;
      end
    end
    // deletes and inserts at high load drive move paths through the bad buckets
    for (int unsigned step = 0; step < 600; step++) begin
      if (chance(50) && live_keys.size() != 0) begin
        sa_key_t key;
        key = live_keys[pick(live_keys.size())];
        op(SAD_OP_DELETE, key, model_index[key], status);
      end else begin
        op(SAD_OP_INSERT, fresh_key(), random_index(), status);
      end
    end
    drain();
    check_tables();
    $display("tb_sad: %0d keys lost to uncorrectable slots, %0d reads of bad buckets", lost_count,
             bad_bucket_reads);
    if (bad_bucket_reads < 20) fail("too few move probes through uncorrectable buckets");
    verdict();
  endtask

  // Two cycles after the first move of an insert is written, the path stack's top names the
  // next key to move, which is read in the following cycle. Breaking that slot now makes the
  // insert stop with ECC after one move, leaving the first moved key in both of its buckets.
  always @(negedge clk) begin
    if (rst_n && move_error_armed && !abort_expected && cycle == move_error_cycle &&
        u_dut.u_mnt.path_depth != 0) begin
      int unsigned way;
      int unsigned row;
      int unsigned slot;
      tb_slot_t    data;
      logic        bad;
      tb_row_t     value;
      way  = u_dut.u_mnt.path_top.way;
      row  = u_dut.u_mnt.path_top.row;
      slot = u_dut.u_mnt.path_top.slot;
      tb_decode(code_of(ram_peek(way, 0, row), slot), data, bad);
      if (bad || !data.valid || !model_index.exists(data.key)) begin
        fail("path stack top is not a live key");
      end else begin
        model_remove(data.key);
        value = ram_peek(way, 0, row);
        value[slot*CodeBits] = !value[slot*CodeBits];
        value[slot*CodeBits+1] = !value[slot*CodeBits+1];
        ram_poke(way, 0, row, value);
        ram_poke(way, 1, row, value);
        bad_code[slot_id(way, row, slot)] = code_of(value, slot);
        bad_bucket[bucket_id(way, row)] = 1'b1;
        abort_expected = 1'b1;
      end
    end
  end

  // a key to move that went bad after the search: ECC, nothing lost but that key
  task automatic test_move_error();
    sad_status_e status;
    int unsigned tries;
    start_test("sad_move_error");
    lookup_rate      = 0;
    full_allowed     = 1'b1;
    abort_expected   = 1'b0;
    move_error_cycle = '1;
    drain();
    move_error_armed = 1'b1;
    tries            = 0;
    while (!abort_expected && tries < 3000) begin
      op(SAD_OP_INSERT, fresh_key(), random_index(), status);
      tries++;
    end
    move_error_armed = 1'b0;
    if (!abort_expected) begin
      fail("no insert moved two keys");
    end else begin
      if (status != SAD_ECC) fail($sformatf("aborted insert answered %s", status.name()));
      abort_expected     = 1'b0;
      duplicates_allowed = 1'b1;
      check_tables();
      duplicates_allowed = 1'b0;
      if (duplicates_seen != 1) fail($sformatf("%0d keys held twice, expected 1", duplicates_seen));
      lookup_rate = 100;
      credit_rate = 70;
      hot_keys.delete();
      hot_keys.push_back(first_moved_key);
      hot_rate = 50;
      repeat (300) @(posedge clk);
      expect_op(SAD_OP_FIND, first_moved_key, '0, SAD_OK);
      expect_op(SAD_OP_DELETE, first_moved_key, model_index[first_moved_key], SAD_OK);
      expect_op(SAD_OP_FIND, first_moved_key, '0, SAD_NOT_FOUND);
      drain();
      check_tables();
    end
    verdict();
  endtask

  // The scrubber with a lookup in every cycle: a correctable flip in every bucket of both copies
  // is repaired within one pass, an uncorrectable slot in one copy is reported with that copy and
  // poisoned in both, and lookups report the copy they read.
  localparam longint unsigned ScrubLimit = 400000;
  localparam int unsigned OneCopySlots = 6;

  // an absent key of the given bucket whose other bucket holds no uncorrectable slot
  function automatic sa_key_t key_in_bucket(int unsigned way, int unsigned row);
    sa_key_t key;
    do key = random_key();
    while (tb_row(key, way) != row || model_index.exists(key) ||
           bad_bucket.exists(bucket_id(1 - way, tb_row(key, 1 - way))));
    return key;
  endfunction

  task automatic test_scrub();
    tb_row_t         original [int unsigned];
    tb_row_t         expected;
    int unsigned     left;
    longint unsigned started;
    longint unsigned repaired;
    int unsigned     bad_way  [OneCopySlots];
    int unsigned     bad_copy [OneCopySlots];
    int unsigned     bad_row  [OneCopySlots];
    int unsigned     bad_slot [OneCopySlots];
    int unsigned     reported [OneCopySlots][2];
    int unsigned     row;
    int unsigned     slot;
    int unsigned     both;
    tb_row_t         value;
    tb_slot_t        data;
    logic            bad;
    sa_key_t         key;
    start_test("sad_scrub");

    // correctable flips everywhere, lookups in every cycle; the slots made uncorrectable by the
    // tests before end up poisoned, and a slot that still holds an earlier flip gets no second
    lookup_rate = 100;
    credit_rate = 100;
    live_rate   = 80;
    hot_rate    = 0;
    repeat (100) @(posedge clk);
    @(negedge clk);
    for (int unsigned way = 0; way < SadWays; way++) begin
      for (int unsigned bucket = 0; bucket < SadRows; bucket++) begin
        for (int unsigned copy = 0; copy < 2; copy++) begin
          value = ram_peek(way, copy, bucket);
          for (int unsigned position = 0; position < SadSlots; position++) begin
            tb_decode(code_of(value, position), data, bad);
            expected[position*CodeBits+:CodeBits] =
                bad_code.exists(slot_id(way, bucket, position)) ? PoisonCode : tb_encode(data);
          end
          original[bucket_id(way, bucket)*2+copy] = expected;
          slot = pick(SadSlots);
          if (code_of(value, slot) !== code_of(expected, slot)) continue;
          value[slot*CodeBits+pick(CodeBits)] ^= 1'b1;
          ram_poke(way, copy, bucket, value);
        end
      end
    end
    started  = cycle;
    repaired = 0;
    while (repaired == 0 && cycle - started < ScrubLimit) begin
      repeat (1024) @(posedge clk);
      left = 0;
      foreach (original[index]) begin
        if (ram_peek(index / 2 / SadRows, index % 2, (index / 2) % SadRows) !== original[index]) left++;
      end
      if (left == 0) repaired = cycle - started;
    end
    $display(
        "tb_sad: scrub under a lookup every cycle: %0d words repaired after %0d cycles (0: not all), limit %0d",
        original.size(), repaired, ScrubLimit);
    if (repaired == 0) begin
      fail($sformatf("%0d words still flipped after %0d cycles", left, ScrubLimit));
      foreach (original[index]) begin
        value = ram_peek(index / 2 / SadRows, index % 2, (index / 2) % SadRows);
        if (value !== original[index]) begin
          for (int unsigned position = 0; position < SadSlots; position++) begin
            if (code_of(value, position) !== code_of(original[index], position)) begin
              $display("tb_sad: way %0d bucket %0d copy %0d slot %0d holds %h, expected %h",
                       index / 2 / SadRows, (index / 2) % SadRows, index % 2, position,
                       code_of(value, position), code_of(original[index], position));
            end
          end
        end
      end
    end
    drain();
    check_tables();

    // uncorrectable slots in one copy only, lookups off
    for (int unsigned count = 0; count < OneCopySlots; count++) begin
      do begin
        row = pick(SadRows);
      end while (bad_bucket.exists(bucket_id(count % 2, row)));
      bad_way[count]  = count % 2;
      bad_copy[count] = (count / 2) % 2;
      bad_row[count]  = row;
      bad_slot[count] = pick(SadSlots);
      @(negedge clk);
      value = ram_peek(bad_way[count], bad_copy[count], row);
      tb_decode(code_of(value, bad_slot[count]), data, bad);
      if (data.valid && model_index.exists(data.key)) model_remove(data.key);
      value[bad_slot[count]*CodeBits+pick(DataBits)] ^= 1'b1;
      value[bad_slot[count]*CodeBits+DataBits+pick(CheckBits)] ^= 1'b1;
      ram_poke(bad_way[count], bad_copy[count], row, value);
      report_allowed[slot_id(bad_way[count], row, bad_slot[count])] = 1'b1;
      bad_bucket[bucket_id(bad_way[count], row)] = 1'b1;
    end
    started  = cycle;
    repaired = 0;
    while (repaired == 0 && cycle - started < ScrubLimit) begin
      repeat (256) @(posedge clk);
      both = 0;
      for (int unsigned count = 0; count < OneCopySlots; count++) begin
        for (int unsigned copy = 0; copy < 2; copy++) begin
          if (code_of(ram_peek(bad_way[count], copy, bad_row[count]), bad_slot[count]) ===
              PoisonCode) begin
            both++;
          end
        end
      end
      if (both == 2 * OneCopySlots) repaired = cycle - started;
    end
    $display("tb_sad: %0d slots bad in one copy poisoned in both after %0d cycles (0: not all)",
             OneCopySlots, repaired);
    if (repaired == 0) fail("a slot bad in one copy was not poisoned in both within a pass");
    for (int unsigned count = 0; count < OneCopySlots; count++) begin
      if (reports_of(bad_way[count], bad_copy[count], bad_row[count], bad_slot[count]) == 0) begin
        fail($sformatf("no report of way %0d copy %0d bucket %0d slot %0d", bad_way[count],
                       bad_copy[count], bad_row[count], bad_slot[count]));
      end
      bad_code[slot_id(bad_way[count], bad_row[count], bad_slot[count])] = PoisonCode;
      report_allowed.delete(slot_id(bad_way[count], bad_row[count], bad_slot[count]));
    end
    check_tables();

    // lookups of the poisoned buckets report both copies
    hot_keys.delete();
    for (int unsigned count = 0; count < OneCopySlots; count++) begin
      hot_keys.push_back(key_in_bucket(bad_way[count], bad_row[count]));
      for (int unsigned copy = 0; copy < 2; copy++) begin
        reported[count][copy] = reports_of(bad_way[count], copy, bad_row[count], bad_slot[count]);
      end
    end
    hot_rate    = 100;
    lookup_rate = 100;
    repeat (400) @(posedge clk);
    drain();
    both = 0;
    for (int unsigned count = 0; count < OneCopySlots; count++) begin
      if (reports_of(bad_way[count], 0, bad_row[count], bad_slot[count]) > reported[count][0] &&
          reports_of(bad_way[count], 1, bad_row[count], bad_slot[count]) > reported[count][1]) begin
        both++;
      end
    end
    if (both == 0) fail("lookups of poisoned buckets reported neither copy");

    // a slot bad in copy 1 only is seen by lookups that read copy 1, and reported as such
    do begin
      row = (u_dut.u_scrub.row_q + SadRows / 2 + pick(64)) % SadRows;
    end while (bad_bucket.exists(bucket_id(0, row)));
    key  = key_in_bucket(0, row);
    slot = pick(SadSlots);
    @(negedge clk);
    value = ram_peek(0, 1, row);
    original[0] = value;
    value[slot*CodeBits] ^= 1'b1;
    value[slot*CodeBits+1] ^= 1'b1;
    ram_poke(0, 1, row, value);
    report_allowed[slot_id(0, row, slot)] = 1'b1;
    one_copy_bucket[bucket_id(0, row)] = 1'b1;
    one_copy_bad_hits  = 0;
    one_copy_good_hits = 0;
    hot_keys.delete();
    hot_keys.push_back(key);
    lookup_rate = 100;
    repeat (64) @(posedge clk);
    drain();
    @(negedge clk);
    ram_poke(0, 1, row, original[0]);
    one_copy_bucket.delete();
    report_allowed.delete(slot_id(0, row, slot));
    $display("tb_sad: lookups of a bucket bad in copy 1: %0d flagged, %0d clean", one_copy_bad_hits,
             one_copy_good_hits);
    if (one_copy_bad_hits == 0 || one_copy_good_hits == 0) begin
      fail("lookups did not alternate between the copies");
    end
    if (reports_of(0, 1, row, slot) == 0) fail("no lookup report of the copy 1 slot");
    if (reports_of(0, 0, row, slot) != 0) fail("lookup report names copy 0 for a copy 1 error");
    hot_keys.delete();
    hot_rate = 0;
    check_tables();
    verdict();
  endtask

  // reset in the middle of traffic, then requests waiting from the first cycle after it
  task automatic test_reset();
    sad_status_e status;
    logic        aborted;
    int unsigned waited;
    sa_key_t     key;
    start_test("sad_reset");
    lookup_rate  = 100;
    credit_rate  = 60;
    full_allowed = 1'b1;
    fork
      begin
        for (int unsigned step = 0; step < 1000 && rst_n; step++) begin
          run_op(SAD_OP_INSERT, fresh_key(), random_index(), status, aborted);
        end
      end
      begin
        repeat (3000 + pick(500)) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
      end
    join
    if (!aborted) fail("operation completed across the reset");
    sa_valid = 1'b0;
    op_valid = 1'b0;
    model_clear();
    hot_keys.delete();
    repeat (3) @(negedge clk);
    if (hit_valid || rsp_valid || sa_ready || op_ready) fail("activity during reset");
    // the requests are presented in the first cycle after the reset and wait for the sweep
    key          = fresh_key();
    lookup_rate  = 100;
    op_req.op    = SAD_OP_FIND;
    op_req.key   = key;
    op_req.index = '0;
    op_accepted  = 1'b0;
    op_answered  = 1'b0;
    rst_n        = 1'b1;
    op_valid     = 1'b1;
    waited       = 0;
    while (!op_accepted) begin
      @(negedge clk);
      if (op_ready && !init_done) fail("maintenance ready before the sweep ended");
      if (!op_accepted && init_done) waited++;
    end
    op_valid = 1'b0;
    if (waited != 1) fail("maintenance not taken in the first cycle after the sweep");
    while (!op_answered) @(negedge clk);
    if (op_rsp.status != SAD_NOT_FOUND) fail("FIND after the reset found a key");
    repeat (200) @(posedge clk);
    drain();
    check_tables();
    verdict();
  endtask

  // the first lookup after the sweep is taken in the first cycle init_done_i is high
  task automatic test_first_lookup();
    start_test("sad_first_lookup");
    @(negedge clk);
    rst_n = 1'b0;
    model_clear();
    hot_keys.delete();
    lookup_rate = 100;
    credit_rate = 100;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    do begin
      @(negedge clk);
      if (sa_ready && !init_done_in) fail("lookup ready before the sweep ended");
    end while (!init_done_in);
    if (!(sa_valid && sa_ready)) fail("lookup not taken in the first cycle after the sweep");
    repeat (100) @(posedge clk);
    drain();
    verdict();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_sad: seed %0d", seed);
    rst_n              = 1'b0;
    sa_valid           = 1'b0;
    sa_req             = '0;
    op_valid           = 1'b0;
    op_req             = '0;
    next_tag           = '0;
    lookup_rate        = 0;
    credit_rate        = 50;
    hot_rate           = 0;
    live_rate          = 50;
    full_allowed       = 1'b0;
    duplicates_allowed = 1'b0;
    abort_expected     = 1'b0;
    move_error_armed   = 1'b0;
    move_error_cycle   = '1;
    total_failed       = 0;
    moved_keys_seen    = 0;
    lookups_checked    = 0;
    hits_seen          = 0;
    repeat (2) @(negedge clk);

    test_init();
    test_basic();
    test_traffic();
    test_first_lookup();
    test_fill();
    test_full();
    test_ecc();
    test_move_error();
    test_scrub();
    test_reset();

    if (total_failed != 0) $fatal(1, "%0d tests failed", total_failed);
    $finish;
  end

endmodule
