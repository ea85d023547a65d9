// Report bursts into the error log, and limit events meeting error log events

localparam logic [11:0] ErrAddrReportDrops = 12'h10c;
localparam int unsigned MergeTrials = 33;
localparam int unsigned MergeWait = 120;

typedef logic [5:0][31:0] err_entry_t;

static task automatic err_post(input logic [11:0] addr, input logic [31:0] data);
  err_bus_t request;
  int unsigned ticket;
  request.op = ErrBusWrite;
  request.addr = addr;
  request.data = data;
  err_bus_call(request, ticket);
endtask

// reads and pops every entry of the completion and event queue
static task automatic take_queue(inout err_entry_t entries[$]);
  err_entry_t entry;
  forever begin
    err_read(ErrAddrEvqHead0, entry[0]);
    if (!entry[0][31]) break;
    for (int unsigned word = 1; word < 6; word++) err_read(ErrAddrEvqHead0 + 12'(4 * word), entry[word]);
    err_post(ErrAddrEvqPop, 0);
    entries.push_back(entry);
  end
endtask

static function automatic string entry_text(input err_entry_t entry);
  return $sformatf("%08x %08x %08x %08x %08x %08x", entry[0], entry[1], entry[2], entry[3], entry[4],
                   entry[5]);
endfunction

static function automatic int unsigned count_events(input err_entry_t entries[$], input event_e kind,
                                                    input logic [31:0] data0, input logic [31:0] data1,
                                                    input bit match_data1);
  int unsigned count = 0;
  foreach (entries[k]) begin
    if (entries[k][0][31:30] == 2'b11 && entries[k][0][7:0] == kind && entries[k][2] == data0 &&
        (!match_data1 || entries[k][3] == data1)) begin
      count++;
    end
  end
  return count;
endfunction

static task automatic expect_register(input logic [11:0] addr, input logic [31:0] value, input string what);
  logic [31:0] data;
  err_read(addr, data);
  check(data == value, $sformatf("%s reads %0d, expected %0d", what, data, value));
endtask

// -----------------------------------------------------------------------------
// A limit event and a new uncorrectable address ready together
// -----------------------------------------------------------------------------

// The cycle in which the event merge sees both is inside the block, so each trial
// moves the lookup that finds a new poisoned bank slot against the commit that crosses
// an SA's soft and hard packet limits, over 65 cycles in steps of 2. Every trial must
// queue all three events within MergeWait cycles of both answers, and drop none.
static task automatic test_event_merge();
  sa_key_t key;
  err_args_t args;
  sa_handle_t handle;
  sel_req_t req;
  commit_req_t commit;
  bit found;
  int offset;
  int unsigned bank;
  int unsigned row;
  int unsigned slot;
  logic [31:0] address;
  logic [TagWidth-1:0] lookup_tag;
  longint unsigned deadline;
  longint unsigned lookup_cycle;
  longint unsigned commit_cycle;
  longint unsigned lookup_sent;
  longint unsigned commit_sent;
  err_entry_t entries[$];
  int unsigned soft_index;
  int unsigned hard_index;

  sa_test_start();
  ob_driver.valid_percent = 100;
  ob_sink.ready_percent = 100;
  for (int unsigned trial = 0; trial < MergeTrials; trial++) begin
    offset = 2 * int'(trial) - int'(MergeTrials - 1);
    key = key_of(12, 32'hc633_9000 + trial, 32'h0000_5000 + trial);
    args = inbound_args(300 + trial, key);
    args[8] = 1;
    args[10] = 1;
    add_sa_handle(args, handle, "SA of the trial");

    // A tuple may mask most of the key, so the row is taken from a drawn request.
    bank = trial % NumBanks;
    slot = random_below(BucketSlots);
    req = request_in_row(bank, 0, DIR_OUT, found);
    row = ref_model::ref_bucket_row(bank, ref_model::ref_request_key(DIR_OUT, req));
    address = (32'(bank) << 16) | (32'(row) << 8) | 32'(slot);
    inject_bank(bank, row, slot, 1'b1);

    commit = '0;
    commit.tag = err_next_commit_tag++;
    commit.sa = handle;
    commit.seq = 1;
    commit.icv_ok = 1'b1;
    commit.length = 16'd100;
    commit_watched[commit.tag] = 1'b1;
    lookup_tag = err_next_lookup_tag[ChannelOut];
    deadline = cycle + ErrLookupTimeout + 64;
    fork
      begin
        repeat (offset < 0 ? -offset : 0) @(posedge clk);
        crypto.inject(commit);
        commit_sent = cycle;
        while (!commit_verified.exists(commit.tag)) begin
          @(posedge clk);
          if (cycle > deadline) fail_now($sformatf("trial %0d: commit not answered", trial));
        end
        commit_cycle = cycle;
      end
      begin
        repeat (offset > 0 ? offset : 0) @(posedge clk);
        send_request(ChannelOut, req);
        lookup_sent = cycle;
        while (!sa_test_results.exists(lookup_tag)) begin
          @(posedge clk);
          if (cycle > deadline) fail_now($sformatf("trial %0d: lookup not answered", trial));
        end
        lookup_cycle = cycle;
      end
    join
    check(sa_test_results[lookup_tag].reason == REASON_ECC, $sformatf(
          "trial %0d: lookup of the poisoned bucket %s, expected ECC", trial,
          result_text(sa_test_results[lookup_tag])));
    check(commit_verified[commit.tag] == COMMIT_OK, $sformatf(
          "trial %0d: commit answered %s", trial, commit_verified[commit.tag].name()));
    sa_test_results.delete(lookup_tag);
    commit_verified.delete(commit.tag);

    repeat (MergeWait) @(posedge clk);
    entries.delete();
    take_queue(entries);
    soft_index = entries.size();
    hard_index = entries.size();
    foreach (entries[k]) begin
      if (entries[k][0] == {24'hc00000, EVENT_SA_SOFT_LIMIT} && entries[k][2] == 32'(handle)) soft_index = k;
      if (entries[k][0] == {24'hc00000, EVENT_SA_HARD_LIMIT} && entries[k][2] == 32'(handle)) hard_index = k;
    end
    $display("trial %0d offset %0d: lookup sent in cycle %0d and answered in %0d, commit sent in %0d and answered in %0d, %0d events",
             trial, offset, lookup_sent, lookup_cycle, commit_sent, commit_cycle, entries.size());
    check(count_events(entries, EVENT_ECC_UNCORRECTABLE, TABLE_BANK, address, 1'b1) == 1, $sformatf(
          "trial %0d offset %0d: no ECC_UNCORRECTABLE event for bank word 0x%08x %0d cycles after the answers",
          trial, offset, address, MergeWait));
    check(soft_index < entries.size() && hard_index < entries.size() && soft_index < hard_index,
          $sformatf("trial %0d offset %0d: SA_SOFT_LIMIT and SA_HARD_LIMIT of SA %0d/%0d not both queued in order %0d cycles after the commit response",
                    trial, offset, handle.index, handle.gen, MergeWait));
    check(entries.size() == 3, $sformatf("trial %0d: %0d queue entries, expected the three events",
                                         trial, entries.size()));
    if (entries.size() != 3) foreach (entries[k]) $display("  entry %s", entry_text(entries[k]));
    expect_register(ErrAddrEventDrops, 0, $sformatf("trial %0d: EVENT_DROPS", trial));

    expect_command(OP_SLOT_CLEAR, clear_args(1'b0, bank, row, slot), CODE_OK, "SLOT_CLEAR of the trial's slot");
    clear_log();
  end
endtask

// -----------------------------------------------------------------------------
// Report bursts of one unit
// -----------------------------------------------------------------------------

static function automatic ref_policy_t burst_policy(input int unsigned index);
  return host_policy(40 + index, DIR_OUT, 32'hac14_0000 + index, 32'hc0a8_1400 + index, 16'd700,
                     16'd4700, 0, ACTION_BYPASS);
endfunction

static function automatic sa_key_t burst_key(input int unsigned index);
  return key_of(13, 32'hc633_a000 + index, 32'h0000_6000 + index);
endfunction

static function automatic sa_req_t burst_check(input int unsigned index, input logic [31:0] seq_low);
  sa_key_t key = burst_key(index);
  sa_req_t req = '0;
  req.tag = err_next_check_tag++;
  req.vrf = key.vrf;
  req.family = key.family;
  req.dst_addr = key.dst_addr;
  req.spi = key.spi;
  req.seq_low = seq_low;
  sa_watched[req.tag] = 1'b1;
  return req;
endfunction

// waits for the verdicts of checks sent with burst_check, which must all be ERROR
static task automatic expect_errors(input logic [TagWidth-1:0] tags[$], input string what);
  longint unsigned deadline = cycle + ErrLookupTimeout;
  int unsigned wrong = 0;
  foreach (tags[k]) begin
    while (!sa_verified.exists(tags[k])) begin
      @(posedge clk);
      if (cycle > deadline) fail_now($sformatf("%s: check tag 0x%04x has no verdict", what, tags[k]));
    end
    if (sa_verified[tags[k]].verdict != VERDICT_ERROR) wrong++;
    sa_verified.delete(tags[k]);
  end
  check(wrong == 0, $sformatf("%s: %0d of %0d checks not ERROR", what, wrong, tags.size()));
endtask

static task automatic expect_logged(input table_e table_id, input int unsigned address, input string what);
  int count;
  log_count(table_id, address, count);
  check(count >= 0, $sformatf("%s: table %0d address 0x%08x not in the log", what, table_id, address));
endtask

static task automatic test_report_burst();
  sa_handle_t handle;
  sa_handle_t stopped[$];
  logic [TagWidth-1:0] tags[$];
  logic [TagWidth-1:0] commit_tags[$];
  err_entry_t entries[$];
  sa_req_t req;
  commit_req_t commit;
  logic [31:0] data;
  logic [31:0] drops;
  int count_before;
  int count_after;
  int unsigned wrong;
  int unsigned burst = 64;
  int unsigned long_burst = 300;
  int unsigned commits = 40;
  sa_key_t sad_keys[$];
  logic [SadWordWidth-1:0] sad_before[SadWays];
  int unsigned sad_ways[4];
  int unsigned sad_slots[4];

  sa_test_start();
  ob_driver.valid_percent = 100;
  ob_sink.ready_percent = 100;
  sa_driver.valid_percent = 100;
  crypto.sa_ready_percent = 100;
  crypto.rsp_ready_percent = 100;

  // sme_act: four action rows read by four lookups in a row
  for (int unsigned k = 0; k < 4; k++) begin
    expect_command(OP_POLICY_ADD, policy_args(burst_policy(k)), CODE_OK, "burst policy");
  end
  expect_command(OP_COMMIT, '0, CODE_OK, "commit of the burst policies");
  wait_idle();
  for (int unsigned k = 0; k < 4; k++) inject_action(40 + k, 1'b1);
  for (int unsigned k = 0; k < 4; k++) begin
    tags.push_back(err_next_lookup_tag[ChannelOut]);
    send_request(ChannelOut, request_in(burst_policy(k)));
  end
  foreach (tags[k]) begin
    longint unsigned deadline = cycle + ErrLookupTimeout;
    while (!sa_test_results.exists(tags[k])) begin
      @(posedge clk);
      if (cycle > deadline) fail_now("action burst: lookup not answered");
    end
    check(sa_test_results[tags[k]].reason == REASON_ECC, $sformatf(
          "action burst: lookup %0d %s, expected ECC", k, result_text(sa_test_results[tags[k]])));
  end
  repeat (64) @(posedge clk);
  expect_register(ErrAddrReportDrops, 0, "ECC_REPORT_DROPS after four action rows");
  for (int unsigned k = 0; k < 4; k++) expect_logged(TABLE_ACTION, 40 + k, "action burst");
  entries.delete();
  take_queue(entries);
  for (int unsigned k = 0; k < 4; k++) begin
    check(count_events(entries, EVENT_ECC_UNCORRECTABLE, TABLE_ACTION, 40 + k, 1'b1) == 1, $sformatf(
          "action burst: no single event for the action row of policy %0d", 40 + k));
  end

  // sme_seq: four check replica rows read by four checks in a row
  for (int unsigned k = 0; k < 4; k++) begin
    add_sa_handle(inbound_args(60 + k, burst_key(k)), handle, "burst SA");
    expect_verdict(burst_key(k), 1, VERDICT_PASS, "check before the error");
  end
  for (int unsigned k = 0; k < 4; k++) inject_replica(60 + k);
  tags.delete();
  for (int unsigned k = 0; k < 4; k++) begin
    req = burst_check(k, 2);
    tags.push_back(req.tag);
    sa_driver.send(req);
  end
  expect_errors(tags, "replica burst");
  repeat (64) @(posedge clk);
  expect_register(ErrAddrReportDrops, 0, "ECC_REPORT_DROPS after four replica rows");
  for (int unsigned k = 0; k < 4; k++) expect_logged(TABLE_SA_REPLICA, 60 + k, "replica burst");
  entries.delete();
  take_queue(entries);
  for (int unsigned k = 0; k < 4; k++) begin
    check(count_events(entries, EVENT_ECC_UNCORRECTABLE, TABLE_SA_REPLICA, 60 + k, 1'b1) == 1,
          $sformatf("replica burst: no single event for the replica row of SA %0d", 60 + k));
  end

  // sme_sad: four SA hash slots read by four checks in a row. A check reads one copy of
  // its way, so either copy's address may be the one logged.
  sad_keys.delete();
  for (int unsigned k = 0; k < 4; k++) begin
    sa_key_t key;
    bit clash;
    do begin
      key = key_of(15, 32'hc633_c000 + k, random_word());
      clash = 1'b0;
      foreach (sad_keys[other]) begin
        for (int unsigned way = 0; way < SadWays; way++) begin
          if (sad_row(way, key) == sad_row(way, sad_keys[other])) clash = 1'b1;
        end
      end
    end while (clash);
    sad_keys.push_back(key);
    for (int unsigned way = 0; way < SadWays; way++) sad_before[way] = sad_word(way, sad_row(way, key));
    add_sa_handle(inbound_args(80 + k, key), handle, "SA in the SA hash burst");
    sad_ways[k] = SadWays;
    for (int unsigned way = 0; way < SadWays; way++) begin
      logic [SadWordWidth-1:0] now = sad_word(way, sad_row(way, key));
      for (int unsigned slot = 0; slot < SadSlots; slot++) begin
        if (now[slot*SadSlotWidth+:SadSlotWidth] != sad_before[way][slot*SadSlotWidth+:SadSlotWidth]) begin
          sad_ways[k] = way;
          sad_slots[k] = slot;
        end
      end
    end
    if (sad_ways[k] == SadWays) fail_now("SA_ADD wrote neither bucket of its key");
  end
  for (int unsigned k = 0; k < 4; k++) inject_sad(sad_ways[k], sad_row(sad_ways[k], sad_keys[k]), sad_slots[k]);
  tags.delete();
  for (int unsigned k = 0; k < 4; k++) begin
    req = '0;
    req.tag = err_next_check_tag++;
    req.vrf = sad_keys[k].vrf;
    req.family = sad_keys[k].family;
    req.dst_addr = sad_keys[k].dst_addr;
    req.spi = sad_keys[k].spi;
    req.seq_low = 1;
    sa_watched[req.tag] = 1'b1;
    tags.push_back(req.tag);
    sa_driver.send(req);
  end
  expect_errors(tags, "SA hash burst");
  repeat (64) @(posedge clk);
  expect_register(ErrAddrReportDrops, 0, "ECC_REPORT_DROPS after four SA hash slots");
  for (int unsigned k = 0; k < 4; k++) begin
    int copy0;
    int copy1;
    int unsigned row = sad_ways[k] * SadRows + sad_row(sad_ways[k], sad_keys[k]);
    log_count(TABLE_SAD, table_address(TABLE_SAD, row, sad_slots[k], 0), copy0);
    log_count(TABLE_SAD, table_address(TABLE_SAD, row, sad_slots[k], 1), copy1);
    check(copy0 >= 0 || copy1 >= 0, $sformatf(
          "SA hash burst: neither copy of way %0d bucket 0x%03x slot %0d is in the log", sad_ways[k],
          sad_row(sad_ways[k], sad_keys[k]), sad_slots[k]));
  end
  entries.delete();
  take_queue(entries);

  // one source alone: checks every cycle, each adding one to the repeat count
  log_count(TABLE_SA_REPLICA, 60, count_before);
  tags.delete();
  for (int unsigned k = 0; k < burst; k++) begin
    req = burst_check(0, 3 + k);
    tags.push_back(req.tag);
    sa_driver.send(req);
  end
  expect_errors(tags, "long burst of one source");
  repeat (64) @(posedge clk);
  log_count(TABLE_SA_REPLICA, 60, count_after);
  $display("one source: repeat count %0d before and %0d after %0d checks", count_before, count_after,
           burst);
  check(count_after - count_before >= int'(burst) && count_after - count_before <= int'(burst) + 1,
        $sformatf("one source: %0d checks of a bad replica row added %0d to its repeat count", burst,
                  count_after - count_before));
  expect_register(ErrAddrReportDrops, 0, "ECC_REPORT_DROPS after one source's burst");

  // Beyond the queues: checks every cycle and, in the same cycles, commits on SAs whose
  // state rows are bad, more reports than the unit passes to the log.
  for (int unsigned k = 0; k < commits; k++) begin
    add_sa_handle(inbound_args(100 + k, key_of(14, 32'hc633_b000 + k, 32'h0000_7000 + k)), handle,
                  "SA with a bad state row");
    stopped.push_back(handle);
  end
  for (int unsigned k = 0; k < commits; k++) inject_master(100 + k);
  log_count(TABLE_SA_REPLICA, 60, count_before);
  tags.delete();
  fork
    for (int unsigned k = 0; k < long_burst; k++) begin
      while (sa_driver.backlog() >= 8) @(posedge clk);
      req = burst_check(0, 1000 + k);
      tags.push_back(req.tag);
      sa_driver.send(req);
    end
    begin
      repeat (40) @(posedge clk);
      foreach (stopped[k]) begin
        commit = '0;
        commit.tag = err_next_commit_tag++;
        commit.sa = stopped[k];
        commit.seq = 1;
        commit.icv_ok = 1'b1;
        commit.length = 16'd100;
        commit_watched[commit.tag] = 1'b1;
        commit_tags.push_back(commit.tag);
        crypto.inject(commit);
      end
    end
  join
  expect_errors(tags, "checks beside the commits");
  wrong = 0;
  foreach (commit_tags[k]) begin
    longint unsigned deadline = cycle + ErrLookupTimeout;
    while (!commit_verified.exists(commit_tags[k])) begin
      @(posedge clk);
      if (cycle > deadline) fail_now("commit on a bad state row not answered");
    end
    if (commit_verified[commit_tags[k]] != COMMIT_ERROR) wrong++;
    commit_verified.delete(commit_tags[k]);
  end
  check(wrong == 0, $sformatf("%0d of %0d commits on bad state rows not ERROR", wrong, commits));
  repeat (64) @(posedge clk);
  err_read(ErrAddrReportDrops, drops);
  log_count(TABLE_SA_REPLICA, 60, count_after);
  $display("beyond the queues: ECC_REPORT_DROPS %0d, replica repeat count %0d before and %0d after %0d checks",
           drops, count_before, count_after, long_burst);
  figure("report_drops", $sformatf("%0d", drops));
  check(drops != 0, $sformatf(
        "ECC_REPORT_DROPS is 0 after %0d checks and %0d commits reported uncorrectable words in the same cycles",
        long_burst, commits));
  check(count_after - count_before <= int'(long_burst) + 1 &&
        (count_after - count_before) + int'(drops) >= int'(long_burst),
        $sformatf("%0d check reports, %0d added to the repeat count and %0d drops", long_burst,
                  count_after - count_before, drops));

  // the clear zeroes the drops, and the next check logs the word again
  clear_log();
  expect_register(ErrAddrReportDrops, 0, "ECC_REPORT_DROPS after ECC_LOG_CLEAR");
  expect_register(ErrAddrLogFull, 0, "ECC_LOG_FULL after ECC_LOG_CLEAR");
  entries.delete();
  take_queue(entries);
  tags.delete();
  req = burst_check(0, 5000);
  tags.push_back(req.tag);
  sa_driver.send(req);
  expect_errors(tags, "check after the clear");
  repeat (64) @(posedge clk);
  expect_logged(TABLE_SA_REPLICA, 60, "after the clear");
  entries.delete();
  take_queue(entries);
  check(count_events(entries, EVENT_ECC_UNCORRECTABLE, TABLE_SA_REPLICA, 60, 1'b1) == 1,
        "no event for the replica row logged again after the clear");
endtask
