// Limit events and error log events meeting at the event merge, with room, with the queue full
// and beside ECC_LOG_CLEAR

localparam int unsigned MeetTrials = 40;
localparam int unsigned MeetSas = 4;
localparam int unsigned FullFillSas = 32;
localparam int unsigned FullOwingSas = 4;
localparam int unsigned FullStreamCommits = 300;
localparam int unsigned FullAddresses = 3;
localparam int unsigned FullEventShare = 63;
localparam int unsigned ClearTrials = 24;
localparam int unsigned ClearSas = 6;
localparam int unsigned MergeSettle = 200;

static function automatic err_args_t limit_args(input int unsigned index, input sa_key_t key,
                                                input bit hard);
  err_args_t args = inbound_args(index, key);
  args[8] = 1;
  args[10] = hard ? 1 : 0;
  return args;
endfunction

static function automatic commit_req_t merge_commit(input sa_handle_t handle, input logic [63:0] seq);
  commit_req_t commit = '0;
  commit.tag = err_next_commit_tag++;
  commit.sa = handle;
  commit.seq = seq;
  commit.icv_ok = 1'b1;
  commit.length = 16'd100;
  commit_watched[commit.tag] = 1'b1;
  return commit;
endfunction

static task automatic wait_commits(input logic [TagWidth-1:0] tags[$], input string what);
  longint unsigned deadline = cycle + ErrLookupTimeout + 4 * tags.size();
  foreach (tags[k]) begin
    while (!commit_verified.exists(tags[k])) begin
      @(posedge clk);
      if (cycle > deadline) fail_now($sformatf("%s: commit tag 0x%04x not answered", what, tags[k]));
    end
    commit_verified.delete(tags[k]);
  end
endtask

static task automatic wait_lookup_ecc(input logic [TagWidth-1:0] tag, input string what);
  longint unsigned deadline = cycle + ErrLookupTimeout;
  while (!sa_test_results.exists(tag)) begin
    @(posedge clk);
    if (cycle > deadline) fail_now($sformatf("%s: lookup not answered", what));
  end
  check(sa_test_results[tag].reason == REASON_ECC, $sformatf("%s: lookup of the poisoned bucket %s, expected ECC",
                                                             what, result_text(sa_test_results[tag])));
  sa_test_results.delete(tag);
endtask

// A bank slot of bank `bank` turned uncorrectable, and a lookup that reads it
static task automatic poison_slot(input int unsigned bank, output sel_req_t req, output logic [31:0] address,
                                  output int unsigned row, output int unsigned slot);
  bit found;
  slot = random_below(BucketSlots);
  req = request_in_row(bank, 0, DIR_OUT, found);
  row = ref_model::ref_bucket_row(bank, ref_model::ref_request_key(DIR_OUT, req));
  address = (32'(bank) << 16) | (32'(row) << 8) | 32'(slot);
  inject_bank(bank, row, slot, 1'b1);
endtask

static function automatic bit limit_events_in_order(input err_entry_t entries[$], input sa_handle_t handle,
                                                     input bit hard);
  int soft_index = -1;
  int hard_index = -1;
  int soft_count = 0;
  int hard_count = 0;
  foreach (entries[k]) begin
    if (entries[k][2] != 32'(handle) || entries[k][0][31:30] != 2'b11) continue;
    if (entries[k][0][7:0] == EVENT_SA_SOFT_LIMIT) begin
      soft_index = k;
      soft_count++;
    end
    if (entries[k][0][7:0] == EVENT_SA_HARD_LIMIT) begin
      hard_index = k;
      hard_count++;
    end
  end
  if (!hard) return soft_count == 1 && hard_count == 0;
  return soft_count == 1 && hard_count == 1 && soft_index < hard_index;
endfunction

static function automatic void merge_figures(input string name);
  $display("%s: %0d cycles with both events ready, %0d limit events gave way, the error log event waited at most %0d cycles, a limit event that gave way was raised again after at most %0d cycles",
           name, merge_met, merge_sa_lost, merge_log_wait_longest, merge_raise_longest);
  figure({name, "_met"}, $sformatf("%0d", merge_met));
  figure({name, "_limit_lost"}, $sformatf("%0d", merge_sa_lost));
  figure({name, "_log_wait_longest"}, $sformatf("%0d", merge_log_wait_longest));
  figure({name, "_raise_longest"}, $sformatf("%0d", merge_raise_longest));
endfunction

// The rules at the merge that every test checks
static function automatic void check_merge_rules(input string name);
  check(merge_met != 0, $sformatf("%s: a limit event and an error log event were never ready together", name));
  check(merge_log_wait_longest <= MergeLogWaitBound, $sformatf(
        "%s: an error log event waited %0d cycles, the bound is %0d", name, merge_log_wait_longest,
        MergeLogWaitBound));
  check(merge_raise_late == 0 && merge_lost.size() == 0, $sformatf(
        "%s: %0d limit events raised again later than %0d cycles after giving way, %0d never raised again",
        name, merge_raise_late, MergeRaiseBound, merge_lost.size()));
endfunction

// -----------------------------------------------------------------------------
// Both ready in one cycle, with room in the queue
// -----------------------------------------------------------------------------

// Each trial commits on four SAs back to back, each crossing its soft and hard packet
// limits, and moves a lookup that finds a new poisoned bank slot across the commits in
// steps of one cycle. The three cycles around the meeting see the error log event wait
// one cycle and the next limit event give way, and all nine events must be queued.
static task automatic test_merge_meet();
  sa_handle_t handles[MeetSas];
  commit_req_t commit;
  logic [TagWidth-1:0] commit_tags[$];
  logic [TagWidth-1:0] lookup_tag;
  sel_req_t req;
  logic [31:0] address;
  int unsigned row;
  int unsigned slot;
  int unsigned bank;
  int offset;
  err_entry_t entries[$];

  sa_test_start();
  ob_driver.valid_percent = 100;
  ob_sink.ready_percent = 100;
  merge_reset();
  merge_watch = 1'b1;
  for (int unsigned trial = 0; trial < MeetTrials; trial++) begin
    offset = int'(trial) - int'(MeetTrials / 2);
    for (int unsigned k = 0; k < MeetSas; k++) begin
      add_sa_handle(limit_args(500 + MeetSas * trial + k, key_of(17, 32'hc633_e000 + MeetSas * trial + k,
                                                                 32'h0000_9000 + MeetSas * trial + k), 1'b1),
                    handles[k], "SA of the trial");
    end
    bank = trial % NumBanks;
    poison_slot(bank, req, address, row, slot);
    commit_tags.delete();
    lookup_tag = err_next_lookup_tag[ChannelOut];
    fork
      begin
        repeat (offset < 0 ? -offset : 0) @(posedge clk);
        for (int unsigned k = 0; k < MeetSas; k++) begin
          commit = merge_commit(handles[k], 1);
          commit_tags.push_back(commit.tag);
          crypto.inject(commit);
        end
      end
      begin
        repeat (offset > 0 ? offset : 0) @(posedge clk);
        send_request(ChannelOut, req);
      end
    join
    wait_lookup_ecc(lookup_tag, $sformatf("trial %0d", trial));
    wait_commits(commit_tags, $sformatf("trial %0d", trial));
    repeat (MergeWait) @(posedge clk);

    entries.delete();
    take_queue(entries);
    check(count_events(entries, EVENT_ECC_UNCORRECTABLE, TABLE_BANK, address, 1'b1) == 1, $sformatf(
          "trial %0d offset %0d: not one ECC_UNCORRECTABLE event for bank word 0x%08x", trial, offset, address));
    for (int unsigned k = 0; k < MeetSas; k++) begin
      check(limit_events_in_order(entries, handles[k], 1'b1), $sformatf(
            "trial %0d offset %0d: SA_SOFT_LIMIT and SA_HARD_LIMIT of SA %0d/%0d not queued once each in order",
            trial, offset, handles[k].index, handles[k].gen));
    end
    check(entries.size() == 1 + 2 * MeetSas, $sformatf("trial %0d: %0d queue entries, expected %0d", trial,
                                                       entries.size(), 1 + 2 * MeetSas));
    if (entries.size() != 1 + 2 * MeetSas) foreach (entries[k]) $display("  entry %s", entry_text(entries[k]));
    expect_register(ErrAddrEventDrops, 0, $sformatf("trial %0d: EVENT_DROPS", trial));

    expect_command(OP_SLOT_CLEAR, clear_args(1'b0, bank, row, slot), CODE_OK, "SLOT_CLEAR of the trial's slot");
    clear_log();
  end
  merge_watch = 1'b0;

  merge_figures("merge_meet");
  check_merge_rules("merge_meet");
  check(merge_sa_lost != 0, "merge_meet: no limit event gave way to an error log event");
  check(merge_sa_drops == 0 && merge_log_drops == 0, $sformatf(
        "merge_meet: %0d limit and %0d error log events dropped with room in the queue", merge_sa_drops,
        merge_log_drops));
endtask

// -----------------------------------------------------------------------------
// The queue full
// -----------------------------------------------------------------------------

// 32 SAs post 64 events into the queue that nobody pops, so it holds 63 and the last
// SA_HARD_LIMIT is dropped. A stream of commits on that SA and on four more that cross
// their limits into the full queue then posts a limit event in most cycles, and three
// lookups find new poisoned bank slots meanwhile. Every event offered must be queued or
// counted, and each of the three error log events is offered once and counted.
static task automatic test_merge_full();
  sa_handle_t fill[FullFillSas];
  sa_handle_t owing[$];
  sa_handle_t handle;
  commit_req_t commit;
  logic [TagWidth-1:0] commit_tags[$];
  logic [TagWidth-1:0] lookup_tags[FullAddresses];
  logic [31:0] addresses[FullAddresses];
  int unsigned rows[FullAddresses];
  int unsigned slots[FullAddresses];
  sel_req_t req;
  logic [31:0] data;
  logic [31:0] drops;
  logic [31:0] level_before;
  logic [31:0] level_after;
  int unsigned seen;
  err_entry_t entries[$];

  sa_test_start();
  ob_driver.valid_percent = 100;
  ob_sink.ready_percent = 100;
  for (int unsigned k = 0; k < FullFillSas + FullOwingSas; k++) begin
    add_sa_handle(limit_args(600 + k, key_of(18, 32'hc633_f000 + k, 32'h0000_a000 + k), 1'b1), handle,
                  "SA with packet limits of 1");
    if (k < FullFillSas) fill[k] = handle;
    else owing.push_back(handle);
  end

  commit_tags.delete();
  foreach (fill[k]) begin
    commit = merge_commit(fill[k], 1);
    commit_tags.push_back(commit.tag);
    crypto.inject(commit);
    repeat (48) @(posedge clk);
  end
  wait_commits(commit_tags, "commits that fill the queue");
  repeat (MergeSettle) @(posedge clk);
  err_read(ErrAddrEvqLevel, data);
  check(data[6:0] == FullEventShare, $sformatf("EVQ_LEVEL %0d after 64 events, expected %0d", data[6:0],
                                                FullEventShare));
  err_read(ErrAddrEventDrops, drops);
  check(drops == 1, $sformatf("EVENT_DROPS %0d after 64 events, expected 1", drops));
  err_post(ErrAddrEventDrops, 0);
  owing.push_front(fill[FullFillSas-1]);
  err_read(ErrAddrLogLevel, level_before);

  merge_reset();
  merge_watch = 1'b1;
  commit_tags.delete();
  fork
    for (int unsigned k = 0; k < FullStreamCommits; k++) begin
      commit = merge_commit(owing[k % owing.size()], 2 + k);
      commit_tags.push_back(commit.tag);
      crypto.inject(commit);
      if (k % 4 == 3) @(posedge clk);
    end
    begin
      repeat (40) @(posedge clk);
      for (int unsigned k = 0; k < FullAddresses; k++) begin
        poison_slot(k, req, addresses[k], rows[k], slots[k]);
        lookup_tags[k] = err_next_lookup_tag[ChannelOut];
        send_request(ChannelOut, req);
        repeat (37 + 3 * k) @(posedge clk);
      end
    end
  join
  foreach (lookup_tags[k]) wait_lookup_ecc(lookup_tags[k], $sformatf("lookup %0d into the full queue", k));
  wait_commits(commit_tags, "commit stream");
  repeat (MergeSettle) @(posedge clk);
  merge_watch = 1'b0;

  merge_figures("merge_full");
  check_merge_rules("merge_full");
  check(merge_sa_lost != 0, "merge_full: no limit event gave way to an error log event");

  // queued or counted, exactly
  err_read(ErrAddrEventDrops, drops);
  $display("merge_full: %0d limit events and %0d error log events offered, %0d queued, EVENT_DROPS %0d",
           merge_sa_grants, merge_log_grants, merge_taken, drops);
  figure("merge_full_drops", $sformatf("%0d", drops));
  check(merge_taken == 0, $sformatf("merge_full: %0d events queued into the full queue", merge_taken));
  check(64'(drops) == merge_sa_drops + merge_log_drops, $sformatf(
        "merge_full: EVENT_DROPS %0d, but %0d limit and %0d error log events were offered and not queued",
        drops, merge_sa_drops, merge_log_drops));
  check(merge_sa_grants + merge_log_grants == merge_taken + 64'(drops), $sformatf(
        "merge_full: %0d events offered, %0d queued and %0d counted", merge_sa_grants + merge_log_grants,
        merge_taken, drops));
  check(merge_sa_drops != 0, "merge_full: no limit event was offered into the full queue");

  // each new address made one error log event, offered once and counted
  err_read(ErrAddrLogLevel, level_after);
  check(level_after[4:0] == level_before[4:0] + FullAddresses, $sformatf(
        "merge_full: ECC_LOG_LEVEL %0d after %0d new addresses, %0d before", level_after[4:0], FullAddresses,
        level_before[4:0]));
  check(merge_log_grants == FullAddresses && merge_log_drops == FullAddresses, $sformatf(
        "merge_full: %0d error log events offered and %0d counted for %0d new addresses", merge_log_grants,
        merge_log_drops, FullAddresses));
  for (int unsigned k = 0; k < FullAddresses; k++) begin
    seen = 0;
    foreach (merge_log_events[e]) begin
      if (merge_log_events[e].kind == EVENT_ECC_UNCORRECTABLE && merge_log_events[e].data[0] == TABLE_BANK &&
          merge_log_events[e].data[1] == addresses[k]) begin
        seen++;
      end
    end
    check(seen == 1, $sformatf("merge_full: bank word 0x%08x offered %0d times, expected once", addresses[k],
                               seen));
  end

  // the queue still holds the 63 events of the fill
  entries.delete();
  take_queue(entries);
  check(entries.size() == FullEventShare, $sformatf("merge_full: %0d entries read, expected %0d",
                                                     entries.size(), FullEventShare));
  check(count_events(entries, EVENT_ECC_UNCORRECTABLE, TABLE_BANK, 0, 1'b0) == 0,
        "merge_full: an ECC_UNCORRECTABLE event was queued into the full queue");
  for (int unsigned k = 0; k < FullAddresses; k++) begin
    expect_command(OP_SLOT_CLEAR, clear_args(1'b0, k, rows[k], slots[k]), CODE_OK, "SLOT_CLEAR of a poisoned slot");
  end
endtask

// -----------------------------------------------------------------------------
// ECC_LOG_CLEAR beside a new address
// -----------------------------------------------------------------------------

// Each trial commits on six SAs that cross a soft packet limit, so limit events come in
// consecutive cycles, and a lookup finds a new poisoned bank slot while they do. The first
// trial measures when the log makes the entry and when a clear written at the start
// lands, and the later trials write ECC_LOG_CLEAR to land from one cycle before the entry's
// event is first offered to two cycles after. The event must be queued once with its table
// and address whether the clear came before or after, and some trials must catch the event
// still waiting at the clear.
static task automatic test_merge_clear();
  sa_handle_t handles[ClearSas];
  commit_req_t commit;
  logic [TagWidth-1:0] commit_tags[$];
  logic [TagWidth-1:0] lookup_tag;
  sel_req_t req;
  logic [31:0] address;
  int unsigned row;
  int unsigned slot;
  int unsigned bank;
  longint unsigned start;
  int fill_at;
  int limit_at;
  int clear_at;
  int commit_delay;
  int lookup_delay;
  int clear_delay;
  int target;
  int unsigned made;
  err_entry_t entries[$];

  sa_test_start();
  ob_driver.valid_percent = 100;
  ob_sink.ready_percent = 100;
  merge_reset();
  merge_watch = 1'b1;
  fill_at = 0;
  limit_at = 0;
  clear_at = 0;
  for (int unsigned trial = 0; trial < ClearTrials; trial++) begin
    for (int unsigned k = 0; k < ClearSas; k++) begin
      add_sa_handle(limit_args(700 + ClearSas * trial + k, key_of(19, 32'hc634_0000 + ClearSas * trial + k,
                                                                  32'h0000_b000 + ClearSas * trial + k), 1'b0),
                    handles[k], "SA with a soft packet limit of 1");
    end
    bank = trial % NumBanks;
    poison_slot(bank, req, address, row, slot);

    // Offsets from the start of the trial: the limit events begin one cycle before the
    // log's event is first offered, and the clear lands at that cycle plus -1 to 2.
    if (trial == 0) begin
      commit_delay = 0;
      lookup_delay = 0;
      clear_delay = 200;
    end else begin
      target = fill_at + 1 + int'(trial % 4) - 1;
      commit_delay = fill_at - limit_at > 0 ? fill_at - limit_at : 0;
      lookup_delay = fill_at - limit_at > 0 ? 0 : limit_at - fill_at;
      clear_delay = lookup_delay + target - clear_at;
      if (clear_delay < 0) clear_delay = 0;
    end

    commit_tags.delete();
    lookup_tag = err_next_lookup_tag[ChannelOut];
    merge_fill_cycle = 0;
    merge_sa_first_cycle = 0;
    merge_made.delete();
    start = cycle;
    fork
      begin
        repeat (commit_delay) @(posedge clk);
        for (int unsigned k = 0; k < ClearSas; k++) begin
          commit = merge_commit(handles[k], 1);
          commit_tags.push_back(commit.tag);
          crypto.inject(commit);
        end
      end
      begin
        repeat (lookup_delay) @(posedge clk);
        send_request(ChannelOut, req);
      end
      begin
        repeat (clear_delay) @(posedge clk);
        clear_log();
      end
    join
    wait_lookup_ecc(lookup_tag, $sformatf("trial %0d", trial));
    wait_commits(commit_tags, $sformatf("trial %0d", trial));

    // the first trial's own timing, each relative to the branch that caused it
    if (trial == 0) begin
      fill_at = int'(merge_fill_cycle - start);
      limit_at = int'(merge_sa_first_cycle - start);
      clear_at = int'(merge_clear_cycle - start) - clear_delay;
      $display("merge_clear: the entry is made %0d cycles after the lookup is sent, the first limit event %0d after the commits, and a clear lands %0d cycles after it is written",
               fill_at, limit_at, clear_at);
    end
    $display("trial %0d: entry made at +%0d, clear landed at +%0d, %0d clears with an event waiting so far", trial,
             merge_fill_cycle > start ? merge_fill_cycle - start : 0, merge_clear_cycle - start,
             merge_clear_hazards);
    // A report of the address that reaches the emptied log makes a second entry, with an
    // event of its own, so we expect one event for every entry made. A scrub can make that
    // entry while the queue is read, so we read again until no entry was made during the wait
    // and the read before it.
    entries.delete();
    begin
      int unsigned made_before;
      do begin
        made_before = merge_made.exists({4'(TABLE_BANK), address}) ? merge_made[{4'(TABLE_BANK), address}] : 0;
        repeat (MergeWait) @(posedge clk);
        take_queue(entries);
        made = merge_made.exists({4'(TABLE_BANK), address}) ? merge_made[{4'(TABLE_BANK), address}] : 0;
      end while (made != made_before);
    end
    if (made > 1) $display("trial %0d: %0d entries made for bank word 0x%08x", trial, made, address);
    check(made >= 1, $sformatf("trial %0d: no entry made for bank word 0x%08x", trial, address));
    check(count_events(entries, EVENT_ECC_UNCORRECTABLE, TABLE_BANK, address, 1'b1) == made, $sformatf(
          "trial %0d: %0d ECC_UNCORRECTABLE events for bank word 0x%08x, expected %0d", trial,
          count_events(entries, EVENT_ECC_UNCORRECTABLE, TABLE_BANK, address, 1'b1), address, made));
    check(count_events(entries, EVENT_ECC_UNCORRECTABLE, TABLE_BANK, 0, 1'b0) == made && merge_made.size() == 1,
          $sformatf("trial %0d: %0d ECC_UNCORRECTABLE events and %0d addresses logged", trial,
                    count_events(entries, EVENT_ECC_UNCORRECTABLE, TABLE_BANK, 0, 1'b0), merge_made.size()));
    for (int unsigned k = 0; k < ClearSas; k++) begin
      check(limit_events_in_order(entries, handles[k], 1'b0), $sformatf(
            "trial %0d: SA_SOFT_LIMIT of SA %0d/%0d not queued once", trial, handles[k].index, handles[k].gen));
    end
    expect_register(ErrAddrEventDrops, 0, $sformatf("trial %0d: EVENT_DROPS", trial));

    expect_command(OP_SLOT_CLEAR, clear_args(1'b0, bank, row, slot), CODE_OK, "SLOT_CLEAR of the trial's slot");
    clear_log();
  end
  merge_watch = 1'b0;

  merge_figures("merge_clear");
  check_merge_rules("merge_clear");
  figure("merge_clear_hazards", $sformatf("%0d", merge_clear_hazards));
  check(merge_clear_hazards != 0, "merge_clear: no ECC_LOG_CLEAR landed while an error log event waited");
endtask

// -----------------------------------------------------------------------------
// A limit event giving way under a commit stream that never pauses
// -----------------------------------------------------------------------------

localparam int unsigned RaiseTrials = 32;
localparam int unsigned RaiseOps = 10;
localparam int unsigned RaiseStreamSas = 4;
localparam int unsigned RaiseWindow = 800;
localparam int unsigned RaiseSettle = 400;

// Commits on SAs without limits, kept on offer in every cycle
static task automatic raise_stream(input sa_handle_t handles[RaiseStreamSas]);
  commit_req_t commit;
  logic [63:0] next[RaiseStreamSas];
  int unsigned pick = 0;
  foreach (next[k]) next[k] = 1;
  while (raise_stream_on) begin
    while (crypto.directed.size() < 4) begin
      commit = '0;
      commit.tag = err_next_commit_tag++;
      commit.sa = handles[pick];
      commit.seq = next[pick]++;
      commit.icv_ok = 1'b1;
      commit.length = 16'd100;
      crypto.inject(commit);
      pick = (pick + 1) % RaiseStreamSas;
    end
    @(posedge clk);
  end
endtask

static function automatic string raise_handle_text(input logic [31:0] handle);
  sa_handle_t sa = sa_handle_t'(handle);
  return $sformatf("SA %0d/%0d", sa.index, sa.gen);
endfunction

// Each trial commits once on ten SAs whose soft and hard packet limits are 1, back to
// back inside a commit stream that never pauses, so the first eight operations' further
// events wait while the last ones answer, and a lookup finds a new poisoned bank slot at
// an offset that moves over the trials. A second commit on every SA then raises the events
// of operations beyond the eight. Each limit event that gives way must be raised again
// within 37 cycles plus 32 for every other operation whose further events wait, and
// SA_HARD_LIMIT must be queued within 37 cycles of SA_SOFT_LIMIT, plus 32 per operation
// waiting ahead and 37 per give-way. Operations with eight or more others waiting are
// only required to post their events once the second commit answers.
static task automatic test_merge_raise();
  sa_handle_t stream[RaiseStreamSas];
  sa_handle_t handles[RaiseOps];
  commit_req_t commit;
  logic [TagWidth-1:0] lookup_tag;
  logic [TagWidth-1:0] second_tags[$];
  sel_req_t req;
  logic [31:0] address;
  int unsigned row;
  int unsigned slot;
  int unsigned bank;
  int offset;
  longint unsigned bound;
  longint first_offset;
  longint first_delay;
  bit first_known;
  longint unsigned raise_longest = 0;
  longint unsigned raise_longest_beyond = 0;
  longint unsigned raise_net_longest = 0;
  longint unsigned hard_longest = 0;
  int unsigned lost_total = 0;
  int unsigned lost_beyond = 0;
  int unsigned waiting_most = 0;
  int unsigned late = 0;
  err_entry_t entries[$];

  sa_test_start();
  ob_driver.valid_percent = 100;
  ob_sink.ready_percent = 100;
  for (int unsigned k = 0; k < RaiseStreamSas; k++) begin
    add_sa_handle(inbound_args(800 + k, key_of(20, 32'hc634_8000 + k, 32'h0000_c000 + k)), stream[k],
                  "SA of the commit stream");
  end
  raise_stream_on = 1'b1;
  fork
    raise_stream(stream);
  join_none
  merge_reset();

  for (int unsigned trial = 0; trial < RaiseTrials; trial++) begin
    for (int unsigned k = 0; k < RaiseOps; k++) begin
      add_sa_handle(limit_args(820 + RaiseOps * trial + k, key_of(21, 32'hc634_9000 + RaiseOps * trial + k,
                                                                  32'h0000_d000 + RaiseOps * trial + k), 1'b1),
                    handles[k], "SA with soft and hard packet limits of 1");
    end
    bank = trial % NumBanks;
    poison_slot(bank, req, address, row, slot);
    offset = int'(trial) - 4;

    raise_ops.delete();
    raise_tags.delete();
    raise_lost.delete();
    raise_commit_gaps = 0;
    repeat (8) @(posedge clk);
    raise_watch = 1'b1;
    merge_watch = 1'b1;
    lookup_tag = err_next_lookup_tag[ChannelOut];
    fork
      begin
        repeat (offset < 0 ? -offset : 0) @(posedge clk);
        for (int unsigned k = 0; k < RaiseOps; k++) begin
          commit = merge_commit(handles[k], 1);
          raise_ops[32'(handles[k])] = '{default: 0};
          raise_tags[commit.tag] = 32'(handles[k]);
          crypto.inject(commit);
        end
      end
      begin
        repeat (offset > 0 ? offset : 0) @(posedge clk);
        send_request(ChannelOut, req);
      end
    join
    wait_lookup_ecc(lookup_tag, $sformatf("trial %0d", trial));
    repeat (RaiseWindow) @(posedge clk);

    // the next operation of every SA raises what is still owed
    second_tags.delete();
    for (int unsigned k = 0; k < RaiseOps; k++) begin
      commit = merge_commit(handles[k], 2);
      second_tags.push_back(commit.tag);
      crypto.inject(commit);
    end
    repeat (RaiseSettle) @(posedge clk);
    raise_watch = 1'b0;
    merge_watch = 1'b0;
    foreach (second_tags[k]) begin
      check(commit_verified.exists(second_tags[k]) && commit_verified[second_tags[k]] == COMMIT_STOPPED, $sformatf(
            "trial %0d: second commit on %s not answered STOPPED", trial, raise_handle_text(32'(handles[k]))));
      commit_verified.delete(second_tags[k]);
    end
    check(raise_commit_gaps == 0, $sformatf("trial %0d: the commit stream paused in %0d cycles", trial,
                                            raise_commit_gaps));

    // the first event's queue cycle relative to the answer, from the operations that
    // neither gave way nor had eight others waiting
    first_offset = 0;
    first_known = 1'b0;
    foreach (raise_ops[handle]) begin
      first_delay = longint'(raise_ops[handle].soft_queued) - longint'(raise_ops[handle].answered);
      if (raise_ops[handle].soft_lost == 0 && raise_ops[handle].ahead < MergeWaitingOps &&
          raise_ops[handle].soft_queued != 0 && raise_ops[handle].answered != 0 &&
          (!first_known || first_delay > first_offset)) begin
        first_offset = first_delay;
        first_known = 1'b1;
      end
    end

    foreach (raise_lost[k]) begin
      lost_total++;
      if (raise_lost[k].waiting > waiting_most) waiting_most = raise_lost[k].waiting;
      if (raise_lost[k].raised == 0) begin
        note_error($sformatf("trial %0d: %s of %s gave way in cycle %0d and was never raised again", trial,
                             raise_lost[k].kind.name(), raise_handle_text(raise_lost[k].handle), raise_lost[k].cycle));
        continue;
      end
      if (raise_lost[k].waiting >= MergeWaitingOps) begin
        lost_beyond++;
        if (raise_lost[k].raised - raise_lost[k].cycle > raise_longest_beyond) begin
          raise_longest_beyond = raise_lost[k].raised - raise_lost[k].cycle;
        end
        continue;
      end
      bound = MergeRaiseBound + MergeWaitAhead * raise_lost[k].others;
      $display("trial %0d: %s of %s gave way in cycle %0d with %0d other operations waiting, raised again after %0d cycles (bound %0d)",
               trial, raise_lost[k].kind.name(), raise_handle_text(raise_lost[k].handle), raise_lost[k].cycle,
               raise_lost[k].others, raise_lost[k].raised - raise_lost[k].cycle, bound);
      if (raise_lost[k].raised - raise_lost[k].cycle > MergeWaitAhead * raise_lost[k].others &&
          raise_lost[k].raised - raise_lost[k].cycle - MergeWaitAhead * raise_lost[k].others > raise_net_longest) begin
        raise_net_longest = raise_lost[k].raised - raise_lost[k].cycle - MergeWaitAhead * raise_lost[k].others;
      end
      if (raise_lost[k].raised - raise_lost[k].cycle > raise_longest) begin
        raise_longest = raise_lost[k].raised - raise_lost[k].cycle;
      end
      if (raise_lost[k].raised - raise_lost[k].cycle > bound) begin
        late++;
        note_error($sformatf(
                   "trial %0d: %s of %s gave way in cycle %0d with %0d other operations waiting and was raised again %0d cycles later, the bound is %0d",
                   trial, raise_lost[k].kind.name(), raise_handle_text(raise_lost[k].handle), raise_lost[k].cycle,
                   raise_lost[k].others, raise_lost[k].raised - raise_lost[k].cycle, bound));
      end
    end

    foreach (raise_ops[handle]) begin
      raise_op_t op = raise_ops[handle];
      if (op.soft_queued == 0 || op.hard_queued == 0) begin
        note_error($sformatf("trial %0d: %s has SA_SOFT_LIMIT queued in cycle %0d and SA_HARD_LIMIT in cycle %0d",
                             trial, raise_handle_text(handle), op.soft_queued, op.hard_queued));
        continue;
      end
      if (op.ahead >= MergeWaitingOps) continue;
      if (op.soft_lost != 0 && op.answered != 0 && first_known && op.lost_others < MergeWaitingOps) begin
        first_delay = longint'(op.soft_queued) - longint'(op.answered);
        bound = longint'(first_offset) + MergeRaiseBound * op.soft_lost + MergeWaitAhead * op.lost_others;
        check(first_delay <= longint'(bound), $sformatf(
              "trial %0d: SA_SOFT_LIMIT of %s gave way %0d times with %0d operations waiting and was queued %0d cycles after the answer, the bound is %0d",
              trial, raise_handle_text(handle), op.soft_lost, op.lost_others, first_delay, bound));
      end
      bound = MergeRaiseBound + MergeWaitAhead * op.ahead + MergeRaiseBound * op.hard_lost;
      if (op.hard_queued - op.soft_queued > hard_longest) hard_longest = op.hard_queued - op.soft_queued;
      check(op.hard_queued - op.soft_queued <= bound, $sformatf(
            "trial %0d: SA_HARD_LIMIT of %s queued %0d cycles after SA_SOFT_LIMIT with %0d operations ahead and %0d give-ways, the bound is %0d",
            trial, raise_handle_text(handle), op.hard_queued - op.soft_queued, op.ahead, op.hard_lost, bound));
    end

    entries.delete();
    take_queue(entries);
    check(count_events(entries, EVENT_ECC_UNCORRECTABLE, TABLE_BANK, address, 1'b1) == 1, $sformatf(
          "trial %0d offset %0d: not one ECC_UNCORRECTABLE event for bank word 0x%08x", trial, offset, address));
    for (int unsigned k = 0; k < RaiseOps; k++) begin
      check(limit_events_in_order(entries, handles[k], 1'b1), $sformatf(
            "trial %0d offset %0d: SA_SOFT_LIMIT and SA_HARD_LIMIT of %s not queued once each in order", trial,
            offset, raise_handle_text(32'(handles[k]))));
    end
    check(entries.size() == 1 + 2 * RaiseOps, $sformatf("trial %0d: %0d queue entries, expected %0d", trial,
                                                        entries.size(), 1 + 2 * RaiseOps));
    expect_register(ErrAddrEventDrops, 0, $sformatf("trial %0d: EVENT_DROPS", trial));
    $display("trial %0d offset %0d: %0d limit events gave way (%0d operations waiting at the first), first events queued %0d cycles from the answer at the port",
             trial, offset, raise_lost.size(), raise_lost.size() != 0 ? raise_lost[0].waiting : 0, first_offset);

    expect_command(OP_SLOT_CLEAR, clear_args(1'b0, bank, row, slot), CODE_OK, "SLOT_CLEAR of the trial's slot");
    clear_log();
  end
  raise_stream_on = 1'b0;

  figure("merge_raise_lost", $sformatf("%0d", lost_total));
  figure("merge_raise_lost_beyond_eight", $sformatf("%0d", lost_beyond));
  figure("merge_raise_waiting_most", $sformatf("%0d", waiting_most));
  figure("merge_raise_longest", $sformatf("%0d", raise_longest));
  figure("merge_raise_net_longest", $sformatf("%0d", raise_net_longest));
  figure("merge_raise_longest_beyond_eight", $sformatf("%0d", raise_longest_beyond));
  figure("merge_raise_hard_longest", $sformatf("%0d", hard_longest));
  figure("merge_raise_log_wait_longest", $sformatf("%0d", merge_log_wait_longest));
  check(merge_log_wait_longest <= MergeLogWaitBound, $sformatf(
        "merge_raise: an error log event waited %0d cycles, the bound is %0d", merge_log_wait_longest,
        MergeLogWaitBound));
  check(lost_total != 0, "merge_raise: no limit event gave way to an error log event");
  check(waiting_most >= MergeWaitingOps, $sformatf(
        "merge_raise: no limit event gave way while eight operations' further events waited (at most %0d)",
        waiting_most));
endtask

// -----------------------------------------------------------------------------
// A new address that needs an entry still owing its event at ECC_LOG_CLEAR
// -----------------------------------------------------------------------------

localparam int unsigned OwedTrials = 36;

// Two poisoned bank slots in row 0, each read by its own lookup and by no lookup of the
// other. The banks must be those of tuples 0 to 3, whose keys hold the addresses, because
// the few keys of the port-only tuples may never reach row 0.
static task automatic poison_pair(input int unsigned first_bank, input int unsigned second_bank,
                                  output sel_req_t requests[2], output logic [31:0] addresses[2],
                                  output int unsigned rows[2], output int unsigned slots[2]);
  int unsigned banks[2] = '{first_bank, second_bank};
  bit found;
  int unsigned attempts = 0;
  do begin
    for (int unsigned k = 0; k < 2; k++) begin
      requests[k] = request_in_row(banks[k], 0, DIR_OUT, found);
      if (!found) fail_now("no key found for the row");
    end
    attempts++;
    if (attempts > 64) fail_now("no pair of keys found that read only their own slot");
  end while (ref_model::ref_bucket_row(banks[0], ref_model::ref_request_key(DIR_OUT, requests[1])) == 0 ||
             ref_model::ref_bucket_row(banks[1], ref_model::ref_request_key(DIR_OUT, requests[0])) == 0);
  for (int unsigned k = 0; k < 2; k++) begin
    rows[k] = 0;
    slots[k] = random_below(BucketSlots);
    addresses[k] = (32'(banks[k]) << 16) | 32'(slots[k]);
    inject_bank(banks[k], rows[k], slots[k], 1'b1);
  end
endtask

static task automatic log_entries_of(input logic [31:0] address, output int unsigned count,
                                     output int unsigned level);
  logic [31:0] info[16];
  logic [31:0] addresses[16];
  read_log(level, info, addresses);
  count = 0;
  for (int unsigned entry = 0; entry < 16; entry++) begin
    if (info[entry][31] && info[entry][19:16] == TABLE_BANK && addresses[entry] == address) count++;
  end
endtask

// Each trial is a trial of err_merge_clear (a new address A logged beside limit events,
// and ECC_LOG_CLEAR landing from one cycle before A's event is first offered to two
// cycles after) with a second new address B whose lookup is timed to report from one
// cycle before the clear to one cycle after. When B finds A's entry still owing its
// event, B is counted in ECC_LOG_FULL and not logged, and a second lookup of B logs it.
// Otherwise B is logged at once. Either way A's event is queued once with A's table and
// address, and B gets one entry and one event. At least one trial must see B counted.
static task automatic test_merge_owed();
  sa_handle_t handles[ClearSas];
  commit_req_t commit;
  logic [TagWidth-1:0] commit_tags[$];
  logic [TagWidth-1:0] lookup_tags[2];
  sel_req_t requests[2];
  logic [31:0] addresses[2];
  int unsigned rows[2];
  int unsigned slots[2];
  int unsigned banks[2];
  logic [31:0] full;
  longint unsigned start;
  longint unsigned owed_event_cycle;
  longint unsigned clear_cycle;
  longint second_made;
  longint unsigned read_start;
  int fill_at;
  int limit_at;
  int clear_at;
  int commit_delay;
  int lookup_delay;
  int clear_delay;
  int second_delay;
  int target;
  int unsigned logged;
  int unsigned level;
  int unsigned counted = 0;
  int unsigned at_once = 0;
  err_entry_t entries[$];

  sa_test_start();
  ob_driver.valid_percent = 100;
  ob_sink.ready_percent = 100;
  merge_reset();
  merge_watch = 1'b1;
  fill_at = 0;
  limit_at = 0;
  clear_at = 0;
  for (int unsigned trial = 0; trial < OwedTrials; trial++) begin
    for (int unsigned k = 0; k < ClearSas; k++) begin
      add_sa_handle(limit_args(1000 + ClearSas * trial + k, key_of(22, 32'hc634_a000 + ClearSas * trial + k,
                                                                   32'h0000_e000 + ClearSas * trial + k), 1'b0),
                    handles[k], "SA with a soft packet limit of 1");
    end
    banks[0] = (2 * trial) % 8;
    banks[1] = (2 * trial + 1) % 8;
    poison_pair(banks[0], banks[1], requests, addresses, rows, slots);

    // trial 0 measures, as in err_merge_clear, without the second address
    if (trial == 0) begin
      commit_delay = 0;
      lookup_delay = 0;
      clear_delay = 200;
      second_delay = 400;
    end else begin
      target = fill_at + 1 + int'(trial % 4) - 1;
      commit_delay = fill_at - limit_at > 0 ? fill_at - limit_at : 0;
      lookup_delay = fill_at - limit_at > 0 ? 0 : limit_at - fill_at;
      clear_delay = lookup_delay + target - clear_at;
      if (clear_delay < 0) clear_delay = 0;
      second_delay = lookup_delay + target - fill_at + int'((trial / 4) % 3) - 1;
      if (second_delay < 0) second_delay = 0;
    end

    commit_tags.delete();
    lookup_tags[0] = err_next_lookup_tag[ChannelOut];
    lookup_tags[1] = lookup_tags[0] + 1;
    merge_fill_cycle = 0;
    merge_sa_first_cycle = 0;
    merge_made.delete();
    merge_made_cycle.delete();
    merge_log_events.delete();
    merge_log_cycles.delete();
    start = cycle;
    fork
      begin
        repeat (commit_delay) @(posedge clk);
        for (int unsigned k = 0; k < ClearSas; k++) begin
          commit = merge_commit(handles[k], 1);
          commit_tags.push_back(commit.tag);
          crypto.inject(commit);
        end
      end
      begin
        repeat (lookup_delay) @(posedge clk);
        send_request(ChannelOut, requests[0]);
        if (trial != 0) begin
          repeat (second_delay - lookup_delay > 0 ? second_delay - lookup_delay : 0) @(posedge clk);
          send_request(ChannelOut, requests[1]);
        end
      end
      begin
        repeat (clear_delay) @(posedge clk);
        clear_log();
      end
    join
    wait_lookup_ecc(lookup_tags[0], $sformatf("trial %0d, first address", trial));
    wait_commits(commit_tags, $sformatf("trial %0d", trial));
    // The scrubber may log B before its lookup, so A's own entry gives the timing.
    if (trial == 0) begin
      repeat (MergeWait) @(posedge clk);
      if (!merge_made_cycle.exists({4'(TABLE_BANK), addresses[0]})) fail_now("merge_owed: no entry made for the first address");
      fill_at = int'(merge_made_cycle[{4'(TABLE_BANK), addresses[0]}] - start);
      limit_at = int'(merge_sa_first_cycle - start);
      clear_at = int'(merge_clear_cycle - start) - clear_delay;
      $display("merge_owed: the entry is made %0d cycles after the lookup is sent, the first limit event %0d after the commits, and a clear lands %0d cycles after it is written",
               fill_at, limit_at, clear_at);
      lookup_tags[1] = err_next_lookup_tag[ChannelOut];
      send_request(ChannelOut, requests[1]);
    end
    wait_lookup_ecc(lookup_tags[1], $sformatf("trial %0d, second address", trial));
    clear_cycle = merge_clear_cycle;
    repeat (MergeWait) @(posedge clk);

    // the cycle in which A's first event was granted at the merge
    owed_event_cycle = 0;
    foreach (merge_log_events[e]) begin
      if (owed_event_cycle == 0 && merge_log_events[e].kind == EVENT_ECC_UNCORRECTABLE &&
          merge_log_events[e].data[1] == addresses[0]) begin
        owed_event_cycle = merge_log_cycles[e];
      end
    end
    err_read(ErrAddrLogFull, full);
    read_start = cycle;
    log_entries_of(addresses[1], logged, level);
    if (full != 0) begin
      // B was counted: a second read of its word logs it
      counted++;
      check(trial != 0 && full == 1, $sformatf("trial %0d: ECC_LOG_FULL %0d, expected at most 1", trial, full));
      check(owed_event_cycle >= clear_cycle, $sformatf(
            "trial %0d: ECC_LOG_FULL counted, but the first address's event was granted in cycle %0d, before the clear in cycle %0d",
            trial, owed_event_cycle, clear_cycle));
      lookup_tags[1] = err_next_lookup_tag[ChannelOut];
      send_request(ChannelOut, requests[1]);
      wait_lookup_ecc(lookup_tags[1], $sformatf("trial %0d, second read of the second address", trial));
      repeat (MergeWait) @(posedge clk);
      log_entries_of(addresses[1], logged, level);
      check(logged == 1, $sformatf("trial %0d: the second address is logged %0d times after its second read",
                                   trial, logged));
      // A scrub of the word after the clear logs it too, as the specification allows, so only
      // an entry made by a lookup report so soon after the clear is the counted report itself.
      check(merge_made_cycle.exists({4'(TABLE_BANK), addresses[1]}) &&
            (merge_made_cycle[{4'(TABLE_BANK), addresses[1]}] > clear_cycle + 8 ||
             merge_made_cycle[{4'(TABLE_BANK), addresses[1]}] > clear_cycle &&
             merge_made_source[{4'(TABLE_BANK), addresses[1]}] == ScrubSource), $sformatf(
            "trial %0d: the second address was counted in ECC_LOG_FULL and logged at once as well", trial));
      expect_register(ErrAddrLogFull, 1, $sformatf("trial %0d: ECC_LOG_FULL after the second read", trial));
    end else begin
      // B logged at once, and emptied by the clear when it came before it. The clear is
      // watched where it leaves the register block, so an entry made in that cycle or the
      // next may fall on either side of it.
      at_once++;
      check(merge_made_cycle.exists({4'(TABLE_BANK), addresses[1]}), $sformatf(
            "trial %0d: ECC_LOG_FULL is 0 and no entry was made for the second address", trial));
      if (merge_made_cycle.exists({4'(TABLE_BANK), addresses[1]})) begin
        second_made = longint'(merge_made_cycle[{4'(TABLE_BANK), addresses[1]}]) - longint'(clear_cycle);
        if (second_made < 0) begin
          check(logged == 0, $sformatf("trial %0d: the second address, logged %0d cycles before the clear, is logged %0d times",
                                       trial, -second_made, logged));
        end else if (merge_made_cycle[{4'(TABLE_BANK), addresses[1]}] >= read_start) begin
          // a scrub visit logged B again while the log was being read
          check(logged <= 1, $sformatf("trial %0d: the second address is logged %0d times", trial, logged));
        end else if (second_made > 1) begin
          check(logged == 1, $sformatf("trial %0d: the second address, logged %0d cycles after the clear, is logged %0d times",
                                       trial, second_made, logged));
        end else begin
          check(logged <= 1, $sformatf("trial %0d: the second address is logged %0d times", trial, logged));
        end
      end
    end
    $display("trial %0d: entry of the first address made at +%0d, clear landed at +%0d, second address %s, ECC_LOG_LEVEL %0d",
             trial, merge_made_cycle.exists({4'(TABLE_BANK), addresses[0]}) ?
             longint'(merge_made_cycle[{4'(TABLE_BANK), addresses[0]}]) - longint'(start) : -1, clear_cycle - start,
             full == 0 ? "logged at once" : merge_made_source.exists({4'(TABLE_BANK), addresses[1]}) &&
             merge_made_source[{4'(TABLE_BANK), addresses[1]}] == ScrubSource ?
             "counted in ECC_LOG_FULL, then logged by a scrub of its word" :
             "counted in ECC_LOG_FULL, then logged on its second read", level);

    entries.delete();
    take_queue(entries);
    check(count_events(entries, EVENT_ECC_UNCORRECTABLE, TABLE_BANK, addresses[0], 1'b1) ==
          (merge_made.exists({4'(TABLE_BANK), addresses[0]}) ? merge_made[{4'(TABLE_BANK), addresses[0]}] : 0) &&
          merge_made.exists({4'(TABLE_BANK), addresses[0]}), $sformatf(
          "trial %0d: %0d ECC_UNCORRECTABLE events for the first address 0x%08x, one expected for each entry made",
          trial, count_events(entries, EVENT_ECC_UNCORRECTABLE, TABLE_BANK, addresses[0], 1'b1), addresses[0]));
    // A scrub visit before the clear can log B once more, with its own event.
    check(merge_made.exists({4'(TABLE_BANK), addresses[1]}) &&
          count_events(entries, EVENT_ECC_UNCORRECTABLE, TABLE_BANK, addresses[1], 1'b1) ==
          merge_made[{4'(TABLE_BANK), addresses[1]}],
          $sformatf("trial %0d: %0d ECC_UNCORRECTABLE events and %0d entries for the second address 0x%08x, expected one for each entry",
                    trial, count_events(entries, EVENT_ECC_UNCORRECTABLE, TABLE_BANK, addresses[1], 1'b1),
                    merge_made.exists({4'(TABLE_BANK), addresses[1]}) ? merge_made[{4'(TABLE_BANK), addresses[1]}] : 0,
                    addresses[1]));
    for (int unsigned k = 0; k < ClearSas; k++) begin
      check(limit_events_in_order(entries, handles[k], 1'b0), $sformatf(
            "trial %0d: SA_SOFT_LIMIT of SA %0d/%0d not queued once", trial, handles[k].index, handles[k].gen));
    end
    expect_register(ErrAddrEventDrops, 0, $sformatf("trial %0d: EVENT_DROPS", trial));

    for (int unsigned k = 0; k < 2; k++) begin
      expect_command(OP_SLOT_CLEAR, clear_args(1'b0, banks[k], rows[k], slots[k]), CODE_OK,
                     "SLOT_CLEAR of the trial's slot");
    end
    clear_log();
  end
  merge_watch = 1'b0;

  figure("merge_owed_counted", $sformatf("%0d", counted));
  figure("merge_owed_at_once", $sformatf("%0d", at_once));
  figure("merge_owed_clear_hazards", $sformatf("%0d", merge_clear_hazards));
  check(counted != 0, "merge_owed: no second address found the entry still owing its event");
endtask
