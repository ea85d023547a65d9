// Errors in every table under full load, the error log, and the scrub pass time

// a key whose buckets no traffic key uses
static function automatic sa_key_t pick_target_key();
  sa_key_t key;
  bit clash;
  do begin
    key = key_of(6, 32'hc633_7001, random_word());
    clash = 1'b0;
    for (int unsigned stream = 0; stream < TrafficSas; stream++) begin
      for (int unsigned way = 0; way < SadWays; way++) begin
        if (sad_row(way, key) == sad_row(way, traffic_key(stream))) clash = 1'b1;
      end
    end
  end while (clash);
  return key;
endfunction

// the slot that SA_ADD of the target key wrote
static task automatic add_target_sa();
  err_row_t earlier[SadWays];
  err_row_t after;
  bit found = 1'b0;
  target_key = pick_target_key();
  for (int unsigned way = 0; way < SadWays; way++) begin
    earlier[way] = table_row(TABLE_SAD, way * SadRows + sad_row(way, target_key));
  end
  add_sa_handle(inbound_args(TargetSa, target_key), target_sa, "target SA");
  for (int unsigned way = 0; way < SadWays; way++) begin
    after = table_row(TABLE_SAD, way * SadRows + sad_row(way, target_key));
    for (int unsigned slot = 0; slot < SadSlots; slot++) begin
      if (!found && after[slot*SadSlotWidth+:SadSlotWidth] != earlier[way][slot*SadSlotWidth+:SadSlotWidth]) begin
        target_sad_row = way * SadRows + sad_row(way, target_key);
        target_sad_slot = slot;
        found = 1'b1;
      end
    end
  end
  if (!found) fail_now("SA_ADD of the target key wrote neither of its buckets");
  target_next = 1;
endtask

static task automatic table_setup();
  err_start();
  expect_command(OP_ENGINE_SYNC, '0, CODE_OK, "ENGINE_SYNC");
  add_traffic_sas();
  add_target_sa();
  add_policies(0, 32);
  expect_command(OP_POLICY_ADD, policy_args(small_policy(StablePolicy)), CODE_OK, "stable policy");
  expect_command(OP_COMMIT, '0, CODE_OK, "commit the stable policy");
  wait_idle();
endtask

static task automatic table_traffic_start(input bit churn);
  ob_driver.valid_percent = 100;
  ib_driver.valid_percent = 100;
  ob_sink.ready_percent = 90;
  ib_sink.ready_percent = 90;
  err_allow_table_full = 1'b1;
  load_feed_stop = 1'b0;
  load_churn_stop = !churn;
  load_churn_idle = !churn;
  sa_feed_stop = 1'b0;
  fork
    load_feed(ChannelOut);
    load_feed(ChannelIn);
    if (churn) load_churn();
    sa_feed();
  join_none
endtask

static task automatic table_quiet();
  load_quiet();
  sa_quiet();
endtask

static task automatic table_resume();
  load_resume();
  sa_feed_pause = 1'b0;
endtask

static task automatic table_traffic_stop();
  load_churn_stop = 1'b1;
  wait (load_churn_idle);
  load_feed_stop = 1'b1;
  sa_feed_stop = 1'b1;
  err_drain("end of the traffic");
  sa_quiet();
endtask

// rows that the single errors may use: the live ones of the table and some others
static function automatic int unsigned single_row(input table_e table_id);
  case (table_id)
    TABLE_ACTION, TABLE_COUNTER, TABLE_DESCRIPTOR: return random_below(64);
    TABLE_SAD: begin
      int unsigned stream = random_below(TrafficSas);
      int unsigned way = random_below(SadWays);
      if (err_chance(30)) return random_below(2 * SadRows);
      return way * SadRows + sad_row(way, traffic_key(stream));
    end
    default: return err_chance(50) ? 200 + random_below(TrafficSas) : random_below(NumSas);
  endcase
endfunction

static function automatic int unsigned target_row(input table_e table_id);
  case (table_id)
    TABLE_ACTION, TABLE_COUNTER, TABLE_DESCRIPTOR: return StablePolicy;
    TABLE_SAD: return target_sad_row;
    default: return TargetSa;
  endcase
endfunction

// Single flips at random times, never twice in one row, so no word gets two.
static task automatic table_singles(input table_e table_id, input int unsigned count);
  bit used[int unsigned];
  int unsigned row;
  int unsigned slot;
  used[target_row(table_id)] = 1'b1;
  for (int unsigned flip = 0; flip < count; flip++) begin
    repeat (20 + random_below(80)) @(posedge clk);
    row = single_row(table_id);
    slot = random_below(SadSlots);
    if (used.exists(row)) continue;
    used[row] = 1'b1;
    inject_table(table_id, row, 1'b0, slot);
  end
endtask

static task automatic target_check(input verdict_e verdict, input string what);
  expect_verdict(target_key, target_next++, verdict, what);
endtask

static task automatic target_commit(input commit_status_e status, input string what);
  expect_commit_status(target_sa, 64'(32'h0010_0000 + target_next++), status, what);
endtask

static function automatic err_args_t handle_args(input sa_handle_t handle, input bit page);
  err_args_t args = '0;
  args[0] = 32'(handle);
  args[1] = 32'(page);
  return args;
endfunction

// Only lookups and checks must report what they read. A word that only a command or an
// update reads may wait for the scrubber, up to one pass. The SA hash slot is bad in
// both copies, and each copy is logged on its own.
static function automatic bit reported_at_once(input table_e table_id);
  return table_id inside {TABLE_ACTION, TABLE_SA_REPLICA};
endfunction

static function automatic void expect_target_report(input table_e table_id);
  int unsigned row = target_row(table_id);
  if (table_id == TABLE_SAD) begin
    for (int unsigned copy = 0; copy < 2; copy++) begin
      ref_model::ref_log_report(table_id, table_address(table_id, row, target_sad_slot, copy), 1'b1);
    end
  end else begin
    ref_model::ref_log_report(table_id, table_address(table_id, row), !reported_at_once(table_id));
  end
  // A replica rebuilt from a bad state row stays uncorrectable, and a check then finds it.
  if (table_id == TABLE_SA_MASTER) begin
    ref_model::ref_log_report(TABLE_SA_REPLICA, table_address(TABLE_SA_REPLICA, row), 1'b1);
  end
endfunction

static function automatic int unsigned target_events(input table_e table_id);
  return table_id == TABLE_SAD ? 2 : 1;
endfunction

// The double error and the outcomes that follow it right away, with the traffic quiet
static task automatic table_double(input table_e table_id);
  ref_policy_t policy = ref_model::ref_current(StablePolicy);
  cpl_t cpl;
  verdict_e verdict;
  sa_res_t res;
  commit_status_e status;

  inject_table(table_id, target_row(table_id), 1'b1, target_sad_slot);
  $display("cycle %0d: double error in table %0d row %0d", cycle, table_id, target_row(table_id));
  expect_target_report(table_id);
  case (table_id)
    TABLE_ACTION: begin
      ref_model::ref_poison_action(StablePolicy);
      expect_ecc(channel_of(policy), request_in(policy), 1'b1, "lookup of the bad action row");
      expect_command(OP_POLICY_READ, err_id_args(StablePolicy), CODE_ECC_ERROR, "POLICY_READ");
    end
    TABLE_COUNTER: begin
      ref_model::ref_poison_counter(StablePolicy);
      for (int unsigned k = 0; k < 4; k++) begin
        expect_ecc(channel_of(policy), request_in(policy), 1'b0, "lookup with a bad counter");
      end
      expect_command(OP_COUNTER_READ, err_id_args(StablePolicy), CODE_ECC_ERROR, "COUNTER_READ");
    end
    TABLE_DESCRIPTOR: begin
      ref_model::ref_poison_descriptor(StablePolicy);
      expect_ecc(channel_of(policy), request_in(policy), 1'b0, "lookup with a bad descriptor");
      expect_command(OP_POLICY_DELETE, err_id_args(StablePolicy), CODE_ECC_ERROR, "POLICY_DELETE");
      expect_command(OP_ABORT, '0, CODE_OK, "ABORT");
    end
    TABLE_SAD: begin
      target_check(VERDICT_ERROR, "check of the key in the bad slot");
      target_check(VERDICT_ERROR, "second check of the key in the bad slot");
      target_commit(COMMIT_OK, "commit on the SA of the bad slot");
    end
    TABLE_SA_MASTER: begin
      target_commit(COMMIT_ERROR, "commit with a bad state row");
      target_commit(COMMIT_ERROR, "second commit with a bad state row");
      sa_check(target_key, target_next++, res);
      check(res.verdict == VERDICT_ERROR || res.verdict == VERDICT_STOPPED,
            $sformatf("check after the bad state row: %s", sa_result_text(res)));
      sa_command_unmodelled(OP_SA_READ, handle_args(target_sa, 1'b0), CODE_ECC_ERROR, "SA_READ",
                            cpl);
    end
    TABLE_SA_REPLICA: begin
      target_check(VERDICT_ERROR, "check with a bad replica row");
      target_check(VERDICT_ERROR, "second check with a bad replica row");
      target_commit(COMMIT_OK, "commit with a bad replica row");
      sa_command_unmodelled(OP_SA_READ, handle_args(target_sa, 1'b0), CODE_OK, "SA_READ", cpl);
      check(cpl.data[0][31] && !cpl.data[0][28], $sformatf(
            "SA_READ with a bad replica row: page 0 word 0x%08x, expected in use and not stopped",
            cpl.data[0]));
    end
    default: begin
      // The specification does not say how an SA with an uncorrectable limits word
      // behaves, so the outcomes are only printed.
      sa_commit(target_sa, 64'(32'h0010_0000 + target_next++), status);
      sa_check(target_key, target_next++, res);
      err_skip_model = 1'b1;
      err_command(OP_SA_READ, handle_args(target_sa, 1'b0), 1'b0, CODE_OK, "SA_READ", cpl);
      err_skip_model = 1'b0;
      $display("bad limits word: commit %s, check %s, SA_READ %s", status.name(),
               sa_result_text(res), ref_model::code_text(cpl.code));
    end
  endcase
endtask

// The replica word is rewritten from the SA state within one scrub pass, and the SA
// still passes checks afterwards.
static task automatic wait_replica_repair();
  longint unsigned start = cycle;
  sa_res_t res;
  forever begin
    sa_check(target_key, target_next++, res);
    if (res.verdict == VERDICT_PASS) break;
    check(res.verdict == VERDICT_ERROR, $sformatf("check before the repair: %s",
                                                  sa_result_text(res)));
    if (cycle > start + ErrScrubWait) begin
      note_error($sformatf("replica row still uncorrectable %0d cycles after the error",
                           cycle - start));
      return;
    end
    repeat (4096) @(posedge clk);
  end
  $display("replica row repaired %0d cycles after the error", cycle - start);
  check(cycle - start <= ErrScrubPass + 8192, $sformatf(
        "replica row repaired after %0d cycles, one pass is %0d", cycle - start, ErrScrubPass));
endtask

static task automatic test_table(input table_e table_id);
  int unsigned level;
  logic [31:0] info[16];
  logic [31:0] address[16];
  table_setup();
  table_traffic_start(1'b1);
  repeat (500) @(posedge clk);
  table_singles(table_id, 40);
  table_quiet();
  expect_log("after the single errors");

  table_double(table_id);
  check_error_log("after the double error", level, info, address);
  if (table_id == TABLE_SAD) begin
    check(level != 0, "no log entry after checks of the key in the bad SA hash slot");
  end
  table_resume();
  if (table_id == TABLE_SA_REPLICA) wait_replica_repair();
  wait_event(table_id, ErrScrubWait, "double error", target_events(table_id));
  ref_model::ref_log_require(table_id);
  repeat (2000) @(posedge clk);
  table_traffic_stop();
  expect_log("at the end");
  check_traffic("traffic");
  report_events();
endtask

// -----------------------------------------------------------------------------
// A poisoned stash slot read by every lookup
// -----------------------------------------------------------------------------

static task automatic test_hot_slot();
  int unsigned flood = 100000;
  int unsigned level;
  logic [31:0] info[16];
  logic [31:0] address[16];
  logic [31:0] data;
  longint unsigned ecc_before;

  void'($value$plusargs("flood=%d", flood));
  err_start();
  add_policies(0, 24);
  wait_idle();
  inject_stash(StashSlots - 1, 1'b1);
  ref_model::ref_poison_stash(StashSlots - 1, '0);
  ref_model::ref_log_report(TABLE_STASH, StashSlots - 1);
  $display("cycle %0d: double error in stash slot %0d", cycle, StashSlots - 1);

  // No bus access during the flood, so nothing is popped.
  ob_driver.valid_percent = 100;
  ib_driver.valid_percent = 100;
  ob_sink.ready_percent = 100;
  ib_sink.ready_percent = 100;
  ecc_before = load_ecc_results;
  load_feed_stop = 1'b0;
  fork
    load_feed(ChannelOut);
    load_feed(ChannelIn);
  join_none
  repeat (flood) @(posedge clk);
  load_feed_stop = 1'b1;
  err_drain("end of the flood");
  $display("%0d ECC results in the flood", load_ecc_results - ecc_before);

  err_read(ErrAddrEvqLevel, data);
  check(data[6:0] == 1, $sformatf("EVQ_LEVEL %0d after the flood, expected the one event", data[6:0]));
  err_read(ErrAddrEventDrops, data);
  check(data == 0, $sformatf("EVENT_DROPS %0d after the flood", data));
  err_read(ErrAddrLogFull, data);
  check(data == 0, $sformatf("ECC_LOG_FULL %0d after the flood", data));

  check_error_log("after the flood", level, info, address);
  if (level != 0) begin
    longint unsigned floor = load_ecc_results - ecc_before;
    if (floor > 65535) floor = 65535;
    check(info[0][15:0] >= floor, $sformatf("repeat count %0d, at least %0d lookups reported it",
                                            info[0][15:0], floor));
  end

  // the completion finds room, then the slot is freed and the lookups are normal
  expect_command(OP_NOP, '0, CODE_OK, "NOP after the flood");
  expect_command(OP_SLOT_CLEAR, clear_args(1'b1, 0, 0, StashSlots - 1), CODE_OK, "SLOT_CLEAR");
  clear_log();
  random_lookups(400);
  err_drain("after the clear");
  expect_log("after the clear");
  report_events();
endtask

// -----------------------------------------------------------------------------
// A counter incremented back to back while it turns uncorrectable
// -----------------------------------------------------------------------------

static task automatic test_counter_hot();
  ref_policy_t policy = host_policy(StablePolicy, DIR_OUT, 32'h0a01_0101, 32'h0b01_0101, 16'd1000,
                                    16'd2000, 5, ACTION_BYPASS);
  sel_req_t req;
  err_start();
  expect_command(OP_POLICY_ADD, policy_args(policy), CODE_OK, "hot policy");
  expect_command(OP_COMMIT, '0, CODE_OK, "commit");
  wait_idle();
  ob_driver.valid_percent = 100;
  ob_sink.ready_percent = 100;
  req = request_in(ref_model::ref_current(StablePolicy));
  fork
    for (int unsigned k = 0; k < 6000; k++) begin
      while (ob_driver.backlog() >= 4 || hot_pause) @(posedge clk);
      send_request(ChannelOut, req);
    end
    begin
      logic [31:0] level;
      err_row_t flipped;
      bit seen = 1'b0;
      repeat (3000) @(posedge clk);
      // Back to back increments forward the count from the one before and never read
      // the row, so their writes erase a flip unseen. Each retry first holds the
      // lookups a little longer, until an increment reads the flipped row and the log
      // shows it.
      for (int unsigned attempt = 0; attempt < 20 && !seen; attempt++) begin
        hot_pause = 1'b1;
        repeat (4 * attempt) @(posedge clk);
        // a flip still in place is not flipped again, which could make it a triple error
        if (attempt == 0 || table_row(TABLE_COUNTER, StablePolicy) != flipped) begin
          inject_table(TABLE_COUNTER, StablePolicy, 1'b1);
          flipped = table_row(TABLE_COUNTER, StablePolicy);
        end
        hot_pause = 1'b0;
        repeat (64) @(posedge clk);
        err_read(ErrAddrLogLevel, level);
        seen = level[4:0] != 0;
        if (!seen) $display("cycle %0d: flip after a gap of %0d cycles not reported", cycle, 4 * attempt);
      end
      if (!seen) note_error("no flip of the counter row was reported, with gaps of up to 76 cycles");
      ref_model::ref_poison_counter(StablePolicy);
      ref_model::ref_log_report(TABLE_COUNTER, table_address(TABLE_COUNTER, StablePolicy));
      $display("cycle %0d: double error in the counter row of policy %0d", cycle, StablePolicy);
    end
  join
  err_drain("end of the lookups");
  expect_log("after the lookups");
  check(ecc_events.exists(TABLE_COUNTER) && ecc_events[TABLE_COUNTER] == 1, $sformatf(
        "%0d counter events, expected one",
        ecc_events.exists(TABLE_COUNTER) ? ecc_events[TABLE_COUNTER] : 0));
  expect_command(OP_COUNTER_READ, err_id_args(StablePolicy), CODE_ECC_ERROR, "COUNTER_READ");
  report_events();
endtask

// -----------------------------------------------------------------------------
// Single errors everywhere while moves and commits write the same rows
// -----------------------------------------------------------------------------

// one flip in every clean bank and stash word and in the action rows of the live ids
static task automatic flip_everything(output int unsigned flipped);
  logic [BankWordWidth-1:0] word;
  logic [StashSlots*SlotWidth-1:0] stash;
  flipped = 0;
  @(negedge clk);
  for (int unsigned bank = 0; bank < NumBanks; bank++) begin
    for (int unsigned row = 0; row < BankRows; row++) begin
      word = bank_word(bank, row);
      for (int unsigned slot = 0; slot < BucketSlots; slot++) begin
        if (word_state(1024'(word[slot*SlotWidth+:SlotWidth]), EntryWidth) == WordClean) begin
          word[slot*SlotWidth+random_below(SlotWidth)] ^= 1'b1;
          flipped++;
        end
      end
      bank_store(bank, row, word);
    end
  end
  stash = dut.u_tss.u_stash.stash_q;
  for (int unsigned slot = 0; slot < StashSlots; slot++) begin
    if (word_state(1024'(stash[slot*SlotWidth+:SlotWidth]), EntryWidth) == WordClean) begin
      stash[slot*SlotWidth+random_below(SlotWidth)] ^= 1'b1;
      flipped++;
    end
  end
  stash_store(stash);
  @(posedge clk);
  for (int unsigned id = 0; id < load_ids; id++) begin
    if (word_state(1024'(action_word(id)), ActionDataWidth) == WordClean) begin
      inject_action(id, 1'b0);
      flipped++;
    end
  end
endtask

static task automatic test_scrub_race();
  err_place_t bad[$];
  err_place_t found[$];
  int unsigned singles;
  int unsigned doubles;
  int unsigned flipped;

  err_start();
  add_policies(0, 32);
  wait_idle();
  ob_driver.valid_percent = 100;
  ib_driver.valid_percent = 100;
  err_allow_table_full = 1'b1;
  fork
    load_feed(ChannelOut);
    load_feed(ChannelIn);
    load_churn();
  join_none
  for (int unsigned round = 0; round < 4; round++) begin
    flip_everything(flipped);
    $display("cycle %0d: round %0d, %0d single flips", cycle, round, flipped);
    repeat (6000) @(posedge clk);
    load_quiet();
    scan_tables(singles, doubles, bad, $sformatf("round %0d", round));
    $display("round %0d: %0d words still hold a single error", round, singles);
    check(doubles == 0, $sformatf("round %0d: %0d uncorrectable words after single flips", round,
                                  doubles));
    foreach (ref_live_ids[k]) begin
      find_entries(ref_live_ids[k], found);
      check(found.size() == ref_model::ref_entry_count(ref_model::ref_current(ref_live_ids[k]).selector), $sformatf(
            "round %0d: policy %0d has %0d entries in the tables, expected %0d", round,
            ref_live_ids[k], found.size(), ref_model::ref_entry_count(ref_model::ref_current(ref_live_ids[k]).selector)));
    end
    load_resume();
  end
  load_churn_stop = 1'b1;
  wait (load_churn_idle);
  load_feed_stop = 1'b1;
  err_drain("end of the race");
  expect_log("at the end");
  report_events();
endtask

// -----------------------------------------------------------------------------
// Scrub pass time under full load
// -----------------------------------------------------------------------------

// One revolution of a table's scrubber, from the write-back of a single error in a
// quiet row to the write-back of a second one put there right after.
static task automatic scrub_revolution(input table_e table_id, input int unsigned row,
                                       output longint unsigned cycles);
  err_row_t clean = table_row(table_id, row);
  longint unsigned start;
  longint unsigned limit = 1_000_000;
  cycles = 0;
  for (int unsigned lap = 0; lap < 2; lap++) begin
    inject_table(table_id, row, 1'b0);
    start = cycle;
    while (!table_row_is(table_id, row, clean)) begin
      @(posedge clk);
      if (cycle > start + limit) begin
        note_error($sformatf("table %0d row %0d: single error not written back in %0d cycles",
                             table_id, row, limit));
        cycles = '1;
        return;
      end
    end
    $display("cycle %0d: table %0d row %0d written back %0d cycles after flip %0d", cycle, table_id,
             row, cycle - start, lap);
    $fflush();
  end
  cycles = cycle - start;
endtask

// a way 0 row of the SA hash that no key of the test uses
static function automatic int unsigned quiet_sad_row();
  for (int unsigned row = 0; row < SadRows; row++) begin
    bit used = row == sad_row(0, target_key);
    for (int unsigned stream = 0; stream < TrafficSas; stream++) begin
      if (row == sad_row(0, traffic_key(stream))) used = 1'b1;
    end
    if (!used) return row;
  end
  return 0;
endfunction

static task automatic test_scrub_measure();
  table_e tables[7] = '{TABLE_ACTION, TABLE_COUNTER, TABLE_DESCRIPTOR, TABLE_SAD, TABLE_SA_MASTER,
                        TABLE_SA_REPLICA, TABLE_SA_LIMIT};
  int unsigned rows[7] = '{NumPolicies - 1, NumPolicies - 1, NumPolicies - 1, 0, NumSas - 1,
                           NumSas - 1, NumSas - 1};
  longint unsigned passes[7];
  longint unsigned slowest = 0;
  int unsigned slowest_table = 0;
  int unsigned measured = 0;

  table_setup();
  // an SA hash row that holds no key
  rows[3] = quiet_sad_row();
  table_traffic_start(1'b0);
  repeat (1000) @(posedge clk);
  for (int unsigned k = 0; k < 7; k++) begin
    fork
      automatic int unsigned index = k;
      begin
        scrub_revolution(tables[index], rows[index], passes[index]);
        measured++;
      end
    join_none
  end
  // Progress goes out flushed, so that a run stopped from outside still shows how far it got.
  while (measured != 7) begin
    repeat (1000) @(posedge clk);
    if (cycle % 50000 < 1000) begin
      $display("cycle %0d: %0d of 7 tables measured", cycle, measured);
      $fflush();
    end
  end
  table_traffic_stop();
  for (int unsigned k = 0; k < 7; k++) begin
    $display("table %0d: scrub pass %0d cycles", tables[k], passes[k]);
    if (passes[k] > slowest) begin
      slowest = passes[k];
      slowest_table = tables[k];
    end
  end
  figure("scrub_pass_table", $sformatf("%0d", slowest_table));
  figure("scrub_pass_cycles", $sformatf("%0d", slowest));
  figure("scrub_pass_ms", $sformatf("%0.3f", real'(slowest) * 2.5e-6));
  check(slowest <= 400000, $sformatf("slowest scrub pass %0d cycles (table %0d), above 1 ms",
                                     slowest, slowest_table));
  check_traffic("traffic");
endtask
