// Protect latency, limits in consecutive cycles, the last SA row after the sweep, and
// operations on one SA a few cycles apart

// -----------------------------------------------------------------------------
// Accept and result cycles from the drivers and sinks
// -----------------------------------------------------------------------------

// Results of the outbound lookups accepted from index first_accept of the driver's list,
// paired in order with the sink's results from first_result. Returns the number paired.
static function automatic int unsigned outbound_pairs(
    input int unsigned first_accept, input int unsigned first_result, output sel_req_t reqs[$],
    output longint unsigned accept_cycles[$], output sel_res_t results[$],
    output longint unsigned result_cycles[$]);
  int unsigned count = ob_driver.accepts.size() - first_accept;
  reqs.delete();
  accept_cycles.delete();
  results.delete();
  result_cycles.delete();
  if (ob_sink.results.size() - first_result != count) begin
    note_error($sformatf("%0d outbound lookups accepted, %0d results taken", count,
                         ob_sink.results.size() - first_result));
    if (ob_sink.results.size() - first_result < count) count = ob_sink.results.size() - first_result;
  end
  for (int unsigned k = 0; k < count; k++) begin
    reqs.push_back(ob_driver.accepts[first_accept+k].req);
    accept_cycles.push_back(ob_driver.accepts[first_accept+k].cycle);
    results.push_back(ob_sink.results[first_result+k].res);
    result_cycles.push_back(ob_sink.results[first_result+k].cycle);
  end
  return count;
endfunction

// fewest lookups accepted in any 4 consecutive cycles from the first accept to the last
static function automatic int unsigned fewest_in_four(input longint unsigned cycles[$]);
  int unsigned fewest = 4;
  int unsigned in_window;
  bit accepted_at[longint unsigned];
  if (cycles.size() < 4) return 0;
  foreach (cycles[k]) accepted_at[cycles[k]] = 1'b1;
  for (longint unsigned start = cycles[0]; start + 3 <= cycles[cycles.size()-1]; start++) begin
    in_window = 0;
    for (longint unsigned at = start; at < start + 4; at++) if (accepted_at.exists(at)) in_window++;
    if (in_window < fewest) fewest = in_window;
  end
  return fewest;
endfunction

// -----------------------------------------------------------------------------
// Protect results at exactly the lookup latency
// -----------------------------------------------------------------------------

// A run of outbound lookups on one protect policy, first alone on the classifier and then
// beside inbound lookups. Every result must come LookupLatency cycles after its acceptance
// with the next number of the SA, and the outbound channel alone must be accepted in 3 of
// every 4 cycles.
static task automatic test_protect_latency();
  sa_handle_t handle;
  sel_req_t reqs[$];
  sel_res_t results[$];
  longint unsigned accept_cycles[$];
  longint unsigned result_cycles[$];
  int unsigned first_accept;
  int unsigned first_result;
  int unsigned count;
  int unsigned late = 0;
  int unsigned misnumbered = 0;
  logic [63:0] expected_seq = 1;
  int unsigned fewest;

  start_block();
  add_outbound(300, '0, handle);
  add_policy(protect_policy(9, 9, handle), CODE_OK, "protect policy");
  commit_policies("commit");
  set_backpressure(100);
  ob_driver.valid_percent = 100;

  for (int unsigned phase = 0; phase < 2; phase++) begin
    drain("before the run");
    first_accept = ob_driver.accepts.size();
    first_result = ob_sink.results.size();
    feed_stop = 1'b0;
    if (phase == 1) begin
      fork
        feed_inbound(8);
      join_none
    end
    send_outbound(9, 600, 16);
    while (ob_driver.backlog() != 0) @(posedge clk);
    feed_stop = 1'b1;
    drain("protect run");

    count = outbound_pairs(first_accept, first_result, reqs, accept_cycles, results, result_cycles);
    for (int unsigned k = 0; k < count; k++) begin
      if (result_cycles[k] - accept_cycles[k] != LookupLatency) begin
        late++;
        if (late <= 5) begin
          note_error($sformatf("phase %0d: tag 0x%04x accepted in cycle %0d, result after %0d cycles",
                               phase, reqs[k].tag, accept_cycles[k], result_cycles[k] - accept_cycles[k]));
        end
      end
      if (results[k].tag !== reqs[k].tag || results[k].reason != REASON_MATCH ||
          results[k].sa != handle || results[k].seq != expected_seq) begin
        misnumbered++;
        if (misnumbered <= 5) begin
          note_error($sformatf("phase %0d: tag 0x%04x got %s, expected MATCH seq %0d", phase, reqs[k].tag,
                               selector_text(results[k]), expected_seq));
        end
      end
      expected_seq++;
    end
    check(count == 600, $sformatf("phase %0d: %0d results of 600 lookups", phase, count));
    if (phase == 0) begin
      fewest = fewest_in_four(accept_cycles);
      figure("protect_latency_fewest_in_four", $sformatf("%0d", fewest));
      check(fewest >= 3, $sformatf("outbound lookups alone accepted %0d times in some 4 cycles", fewest));
    end
    $display("phase %0d: %0d results, %0d not after exactly %0d cycles, %0d misnumbered", phase, count,
             late, LookupLatency, misnumbered);
  end
  check(late == 0 && misnumbered == 0, $sformatf("%0d late and %0d misnumbered protect results", late,
                                                 misnumbered));
  read_sa(handle, 0, "last number issued");
  sa_finish();
endtask

// -----------------------------------------------------------------------------
// Limits reached by allocations in consecutive accepting cycles
// -----------------------------------------------------------------------------

localparam int unsigned EdgeLimit = 100;

// results of one policy's SA since a point in the sink's list
static function automatic void tally_results(input int unsigned first_result, input sa_handle_t handle,
                                             output int unsigned matched, output int unsigned stopped,
                                             output logic [63:0] last_seq, output int unsigned other);
  matched = 0;
  stopped = 0;
  other = 0;
  last_seq = 0;
  for (int unsigned k = first_result; k < ob_sink.results.size(); k++) begin
    if (ob_sink.results[k].res.sa != handle) continue;
    if (ob_sink.results[k].res.reason == REASON_MATCH) begin
      matched++;
      if (ob_sink.results[k].res.seq != last_seq + 1) other++;
      last_seq = ob_sink.results[k].res.seq;
    end else if (ob_sink.results[k].res.reason == REASON_SA_STOPPED) begin
      stopped++;
      if (ob_sink.results[k].res.seq != 0) other++;
    end else begin
      other++;
    end
  end
endfunction

static function automatic int unsigned events_of(input event_e kind, input sa_handle_t handle);
  int unsigned count = 0;
  foreach (events_read[k]) begin
    if (events_read[k].kind == kind && events_read[k].data[0] == 32'(handle)) count++;
  end
  return count;
endfunction

localparam int unsigned PairLeadVrf = 45;

// The two lookups that reach and pass the limit, sent in one step behind `lead` lookups on
// an SA without limits, so that the pair meets every phase of the wheel. The second must be
// accepted in the classifier's next accepting cycle. Returns the gap between the two.
static task automatic send_pair(input int unsigned vrf, input int unsigned lead, output longint unsigned gap);
  logic [TagWidth-1:0] tag;
  int unsigned first = ob_driver.accepts.size() + lead;
  for (int unsigned k = 0; k < lead; k++) send_lookup(ChannelOut, vrf_request(PairLeadVrf), tag);
  send_lookup(ChannelOut, vrf_request(vrf), tag);
  send_lookup(ChannelOut, vrf_request(vrf), tag);
  while (ob_driver.accepts.size() < first + 2) @(posedge clk);
  gap = ob_driver.accepts[first+1].cycle - ob_driver.accepts[first].cycle;
endtask

// Hard and soft packet limits of 100, reached once by a run of back-to-back allocations
// and once by a pair sent at each phase of the wheel after the count was brought to 99.
// A hard limit stops the SA after number 100 with one SA_HARD_LIMIT, and a soft limit
// posts one SA_SOFT_LIMIT and lets later packets pass.
localparam int unsigned Kinds = 3;

static task automatic test_limit_consecutive();
  sa_handle_t burst[Kinds];
  sa_handle_t paired[Kinds][4];
  sa_handle_t lead;
  ref_sa_limits_t limits[Kinds];
  int unsigned first_result;
  int unsigned matched;
  int unsigned stopped;
  int unsigned other;
  logic [63:0] last_seq;
  longint unsigned gap;
  int unsigned gaps[longint unsigned];
  string name[Kinds] = '{"hard", "soft", "soft and hard"};
  sa_handle_t handle;
  int unsigned sent;
  string what;

  start_block();
  set_backpressure(100);
  ob_driver.valid_percent = 100;
  foreach (limits[kind]) begin
    limits[kind] = '0;
    if (kind != 1) limits[kind].hard_packets = EdgeLimit;
    if (kind != 0) limits[kind].soft_packets = EdgeLimit;
  end
  for (int unsigned kind = 0; kind < Kinds; kind++) begin
    add_outbound(320 + kind, limits[kind], burst[kind]);
    add_policy(protect_policy(20 + kind, 20 + kind, burst[kind]), CODE_OK, "protect policy");
    for (int unsigned phase = 0; phase < 4; phase++) begin
      add_outbound(330 + 4 * kind + phase, limits[kind], paired[kind][phase]);
      add_policy(protect_policy(30 + 4 * kind + phase, 30 + 4 * kind + phase, paired[kind][phase]), CODE_OK,
                 "protect policy");
    end
  end
  add_outbound(345, '0, lead);
  add_policy(protect_policy(PairLeadVrf, PairLeadVrf, lead), CODE_OK, "protect policy ahead of the pairs");
  commit_policies("commit");
  first_result = ob_sink.results.size();

  // back to back through the limit
  for (int unsigned kind = 0; kind < Kinds; kind++) begin
    send_outbound(20 + kind, EdgeLimit + 3, 16);
    drain("run through the limit");
  end

  // brought to the limit minus one, then the pair at each phase of the wheel
  for (int unsigned kind = 0; kind < Kinds; kind++) begin
    for (int unsigned phase = 0; phase < 4; phase++) begin
      send_outbound(30 + 4 * kind + phase, EdgeLimit - 1, 16);
      drain("count to the limit minus one");
      send_pair(30 + 4 * kind + phase, phase, gap);
      gaps[gap] = gaps.exists(gap) ? gaps[gap] + 1 : 1;
      check(gap <= 2, $sformatf("%s limit, phase %0d: the pair was accepted %0d cycles apart", name[kind], phase,
                                gap));
      drain("pair at the limit");
    end
  end
  foreach (gaps[g]) $display("pairs accepted %0d cycles apart: %0d", g, gaps[g]);
  check(gaps.exists(1) && gaps.exists(2), "the pairs did not meet both a free and a taken fourth cycle of the wheel");

  settle_events();
  for (int unsigned kind = 0; kind < Kinds; kind++) begin
    for (int unsigned k = 0; k < 5; k++) begin
      handle = k == 0 ? burst[kind] : paired[kind][k-1];
      sent = k == 0 ? EdgeLimit + 3 : EdgeLimit + 1;
      what = $sformatf("%s limit, SA %0d", name[kind], handle.index);
      tally_results(first_result, handle, matched, stopped, last_seq, other);
      if (kind == 1) begin
        check(matched == sent && stopped == 0 && other == 0 && last_seq == sent, $sformatf(
              "%s: %0d passed up to number %0d, %0d stopped, %0d others, expected all %0d to pass", what,
              matched, last_seq, stopped, other, sent));
      end else begin
        check(matched == EdgeLimit && stopped == sent - EdgeLimit && other == 0 && last_seq == EdgeLimit,
              $sformatf("%s: %0d passed up to number %0d, %0d stopped, %0d others, expected %0d and %0d", what,
                        matched, last_seq, stopped, other, EdgeLimit, sent - EdgeLimit));
      end
      check(events_of(EVENT_SA_HARD_LIMIT, handle) == (kind == 1 ? 0 : 1), $sformatf(
            "%s: %0d SA_HARD_LIMIT events", what, events_of(EVENT_SA_HARD_LIMIT, handle)));
      check(events_of(EVENT_SA_SOFT_LIMIT, handle) == (kind == 0 ? 0 : 1), $sformatf(
            "%s: %0d SA_SOFT_LIMIT events", what, events_of(EVENT_SA_SOFT_LIMIT, handle)));
    end
  end
  read_sa(paired[0][0], 0, "hard-limited SA after the pair");
  read_sa(paired[0][0], 1, "counts after the pair");
  sa_finish();
endtask

// -----------------------------------------------------------------------------
// The last SA row in the first cycles after the sweep
// -----------------------------------------------------------------------------

// The last row holds an inbound SA in use with generation 0 and a window, and the block is
// reset. A commit and a check on that SA wait through the reset and are taken in the first
// cycle the channels accept, and SA_READ, ENGINE_SYNC, SA_ADD and SA_READ of the last row
// are pushed during the sweep, so they run as soon as it ends. Each must find the row as
// the sweep left it, and the re-added SA must work like the one on row 1 beside it.
static task automatic test_last_row();
  localparam logic [31:0] LastSpi = 32'h0000_7fff;
  localparam int unsigned LastIndex = NumSas - 1;
  sa_handle_t last;
  sa_handle_t first;
  sa_handle_t stale;
  args_t add_args = sa_args(LastIndex, 1'b1, 1'b1, LastSpi, 0, Owner);
  args_t read_args;
  cpl_t cpl;
  logic [31:0] status;
  longint unsigned released;
  longint unsigned before_done = 0;
  longint unsigned done_seen = 0;
  longint unsigned started;
  logic [TagWidth-1:0] commit_tag;
  logic [TagWidth-1:0] check_tag;
  commit_status_e commit_seen;
  sa_res_t check_seen;

  start_block();
  add_sa(add_args, last, "inbound SA on the last row");
  check(last.index == SaIndexWidth'(LastIndex) && last.gen == 0, "the last row's first SA has another handle");
  for (int unsigned number = 1; number <= 8; number++) expect_commit(commit_request(last, number), COMMIT_OK,
                                                                    "commit before the reset");
  expect_check(check_request(LastSpi, 3), VERDICT_REPLAY, 3, "before the reset");
  drain("before the reset");

  // a commit and a check held through the reset
  sa_driver.keep_on_reset = 1'b1;
  fork
    reset_dut(4);
  join_none
  wait (!rst_n);
  commit_tag = next_commit_tag;
  commit_watched[commit_tag] = 1'b1;
  void'(send_commit(commit_request(last, 9)));
  check_tag = next_check_tag;
  sa_watched[check_tag] = 1'b1;
  void'(send_check(check_request(LastSpi, 9)));
  wait (rst_n);
  released = cycle;

  // commands of the last row pushed during the sweep
  read_args = handle_args(last);
  cmd_push(OP_SA_READ, read_args);
  cmd_push(OP_ENGINE_SYNC, '0);
  cmd_push(OP_SA_ADD, add_args);
  cmd_push(OP_SA_READ, read_args);
  forever begin
    started = cycle;
    reg_read(AddrStatus, status);
    if (status[StatusInitDone]) begin
      done_seen = cycle;
      break;
    end
    before_done = started;
    sa_sweep_running_until = started;
    if (cycle > released + SweepLimit) fail_now("INIT_DONE not set after the sweep");
  end
  check(before_done != 0, "the commands were not all pushed before the sweep ended");

  wait_commit(commit_tag, commit_seen);
  check(commit_seen == COMMIT_STALE, $sformatf("commit on the last row in the first cycle: %s, expected STALE",
                                               commit_seen.name()));
  check(pair_commit_accepts.exists(commit_tag) && pair_commit_accepts[commit_tag] >= before_done &&
        pair_commit_accepts[commit_tag] <= done_seen, $sformatf(
        "the held commit was accepted in cycle %0d, the sweep ended between cycles %0d and %0d",
        pair_commit_accepts.exists(commit_tag) ? pair_commit_accepts[commit_tag] : 0, before_done, done_seen));
  if (pair_commit_accepts.exists(commit_tag)) begin
    figure("last_row_commit_accept_after_release", $sformatf("%0d", pair_commit_accepts[commit_tag] - released));
  end
  sa_driver.keep_on_reset = 1'b0;

  cmd_collect(cpl);
  check(cpl.code == CODE_STALE_HANDLE, $sformatf("SA_READ of the last row after the sweep: %s, expected STALE_HANDLE",
                                                 ref_model::code_text(cpl.code)));
  cmd_collect(cpl);
  check(cpl.code == CODE_OK, "ENGINE_SYNC pushed during the sweep did not complete OK");
  cmd_collect(cpl);
  check(cpl.code == CODE_OK && cpl.data[0][SaIndexWidth+SaGenWidth-1:0] == last, $sformatf(
        "SA_ADD of the last row after the sweep: %s data 0x%08x", ref_model::code_text(cpl.code), cpl.data[0]));
  cmd_collect(cpl);
  check(cpl.code == CODE_OK && cpl.data[0][31:30] == 2'b11 && !cpl.data[0][28] && cpl.data[0][7:0] == 0 &&
        {cpl.data[3], cpl.data[2]} == 0, $sformatf(
        "SA_READ of the re-added last row: %s data 0x%08x top 0x%08x_%08x", ref_model::code_text(cpl.code),
        cpl.data[0], cpl.data[3], cpl.data[2]));

  // the check's verdict is judged once the commands pushed before it have completed
  wait_check(check_tag, check_seen);
  check(check_seen.verdict == VERDICT_NO_SA, $sformatf("check of the last row's old key in the first cycle: %s",
                                                       sa_result_text(check_seen)));

  // the last row beside row 1
  add_sa(sa_args(1, 1'b1, 1'b1, 32'h0000_0101, 0, Owner), first, "inbound SA on row 1");
  stale = '{index: SaIndexWidth'(LastIndex), gen: 8'd1};
  expect_commit(commit_request(stale, 1), COMMIT_STALE, "last row, another generation");
  for (int unsigned number = 1; number <= 3; number++) begin
    expect_commit(commit_request(last, number), COMMIT_OK, "last row");
    expect_commit(commit_request(first, number), COMMIT_OK, "row 1");
  end
  expect_commit(commit_request(last, 2), COMMIT_DUPLICATE, "last row again");
  expect_commit(commit_request(first, 2), COMMIT_DUPLICATE, "row 1 again");
  expect_check(check_request(LastSpi, 3), VERDICT_REPLAY, 3, "last row");
  expect_check(check_request(32'h0000_0101, 3), VERDICT_REPLAY, 3, "row 1");
  expect_check(check_request(LastSpi, 9), VERDICT_PASS, 9, "last row, a new number");
  read_sa(last, 0, "last row page 0");
  read_sa(last, 1, "last row page 1");
  read_sa(first, 1, "row 1 page 1");
  sa_finish();
endtask

// -----------------------------------------------------------------------------
// Two operations on one SA 1 to 12 cycles apart
// -----------------------------------------------------------------------------

static function automatic string distances_text(input int unsigned older, input int unsigned younger);
  string text = "";
  for (int unsigned distance = 1; distance <= PairDistances; distance++) begin
    text = {text, $sformatf(" %0d", pair_hits[older][younger][distance])};
  end
  return text;
endfunction

// distances 1 to 12 that no pair of the two classes met, in either order when both is set
static function automatic string distances_missed(input int unsigned first, input int unsigned second,
                                                  input bit both);
  string text = "";
  for (int unsigned distance = 1; distance <= PairDistances; distance++) begin
    if (pair_hits[first][second][distance] == 0 && (!both || pair_hits[second][first][distance] == 0)) begin
      text = {text, $sformatf(" %0d", distance)};
    end
  end
  return text;
endfunction

static function automatic string port_missed(input int unsigned hits[longint unsigned]);
  string text = "";
  for (int unsigned distance = 1; distance <= PairDistances; distance++) begin
    if (!hits.exists(distance)) text = {text, $sformatf(" %0d", distance)};
  end
  return text;
endfunction

// A commit stream on 13 SAs in the rows the SA scrubber is about to visit. The scrubber
// moves one row every 16 cycles and the stream comes back to each SA every 13, so the
// distance between a visit and the commits around it differs for every SA.
localparam int unsigned ScrubSas = 13;
localparam int unsigned ScrubLead = 800;

static task automatic commits_across_scrub(inout logic [63:0] numbers[ScrubSas]);
  sa_handle_t handles[ScrubSas];
  int unsigned base;
  longint unsigned deadline;
  int unsigned step = 0;

  deadline = cycle + 64;
  while (pair_scrubs == 0) begin
    @(posedge clk);
    if (cycle > deadline) begin
      foreach (pair_other_kinds[name]) $display("ops seen: %s %0d", name, pair_other_kinds[name]);
      fail_now("the probe saw no scrub op of the update pipeline");
    end
  end
  base = pair_scrub_row + ScrubLead;
  if (base + ScrubSas >= NumSas - 1) fail_now($sformatf("the SA scrubber is at row %0d, too near the end",
                                                        pair_scrub_row));
  for (int unsigned k = 0; k < ScrubSas; k++) begin
    add_inbound(base + k, 32'h0000_5000 + k, '0, handles[k]);
    numbers[k] = 1;
  end
  deadline = cycle + 16 * (ScrubLead + 64);
  while (pair_scrub_row + 4 < base || pair_scrub_row > base + ScrubSas) begin
    @(posedge clk);
    if (cycle > deadline) fail_now($sformatf("the SA scrubber did not reach row %0d", base));
  end
  while (pair_scrub_row <= base + ScrubSas + 1) begin
    void'(send_commit(commit_request(handles[step % ScrubSas], numbers[step % ScrubSas])));
    numbers[step % ScrubSas]++;
    step++;
    @(posedge clk);
    if (cycle > deadline) fail_now("the SA scrubber stopped inside the commit stream");
  end
  drain("commits across the scrubber");
  for (int unsigned k = 0; k < ScrubSas; k++) begin
    expect_check(check_request(32'h0000_5000 + k, 32'(numbers[k] - 1)), VERDICT_REPLAY, numbers[k] - 1,
                 "last number of the scrubbed SA");
  end
endtask

// commits of rising numbers on one SA, a few waiting at a time, until feed_stop
static task automatic feed_commits(input sa_handle_t handle);
  while (!feed_stop) begin
    if (crypto.backlog() < 8) begin
      void'(send_commit(commit_request(handle, pair_commit_next)));
      pair_commit_next++;
    end
    @(posedge clk);
  end
endtask

// Allocation pairs, commit pairs, commits across scrub visits, and SA_MODIFY under
// allocations and commits on its SA. The second operation is placed from the
// ports at a sweep of offsets, and the probe counts the distances that reached the update
// pipeline. The model checks every number, status and completion.
static task automatic test_pair_distance();
  sa_handle_t outbound;
  sa_handle_t inbound;
  sa_handle_t busy_out;
  sa_handle_t busy_in;
  logic [TagWidth-1:0] tag;
  logic [TagWidth-1:0] first_tag;
  logic [TagWidth-1:0] second_tag;
  int unsigned first;
  longint unsigned distance;
  int unsigned alloc_ports[longint unsigned];
  int unsigned commit_ports[longint unsigned];
  logic [63:0] top = 1000;
  logic [63:0] second;
  logic [63:0] scrub_numbers[ScrubSas];
  ref_sa_limits_t limits;
  string missed;

  start_block();
  set_backpressure(100);
  ob_driver.valid_percent = 100;
  crypto.auto_hold = 1'b0;
  pair_reset();
  pair_watch = 1'b1;
  pair_commit_next = 1;
  add_outbound(400, '0, outbound);
  add_policy(protect_policy(40, 40, outbound), CODE_OK, "protect policy");
  add_outbound(401, '0, busy_out);
  add_policy(protect_policy(41, 41, busy_out), CODE_OK, "protect policy of the busy SA");
  commit_policies("commit");
  add_inbound(402, 32'h0000_4020, '0, inbound);
  add_inbound(403, 32'h0000_4030, '0, busy_in);

  // allocation after allocation
  for (int unsigned round = 0; round < 4; round++) begin
    for (int unsigned gap = 0; gap <= PairDistances + 1; gap++) begin
      repeat (random_below(4)) @(posedge clk);
      first = ob_driver.accepts.size();
      send_lookup(ChannelOut, vrf_request(40), tag);
      while (ob_driver.accepts.size() == first) @(posedge clk);
      repeat (gap) @(posedge clk);
      send_lookup(ChannelOut, vrf_request(40), tag);
      while (ob_driver.accepts.size() < first + 2) @(posedge clk);
      distance = ob_driver.accepts[first+1].cycle - ob_driver.accepts[first].cycle;
      alloc_ports[distance] = alloc_ports.exists(distance) ? alloc_ports[distance] + 1 : 1;
      drain("allocation pair");
    end
  end

  // commit after commit: the next number, the same one, one below and one far above
  void'(send_commit(commit_request(inbound, top)));
  drain("window setup");
  for (int unsigned round = 0; round < 4; round++) begin
    for (int unsigned gap = 0; gap <= PairDistances + 1; gap++) begin
      repeat (random_below(3)) @(posedge clk);
      top++;
      case (round)
        0: second = top + 1;
        1: second = top;
        2: second = top - 5;
        default: second = top + 300;
      endcase
      first_tag = send_commit(commit_request(inbound, top));
      while (!pair_commit_accepts.exists(first_tag)) @(posedge clk);
      repeat (gap) @(posedge clk);
      second_tag = send_commit(commit_request(inbound, second));
      while (!pair_commit_accepts.exists(second_tag)) @(posedge clk);
      distance = pair_commit_accepts[second_tag] - pair_commit_accepts[first_tag];
      commit_ports[distance] = commit_ports.exists(distance) ? commit_ports[distance] + 1 : 1;
      if (second > top) top = second;
      drain("commit pair");
      expect_check(check_request(32'h0000_4020, 32'(top)), VERDICT_REPLAY, top, "after the pair");
    end
  end

  // commits across scrub visits
  commits_across_scrub(scrub_numbers);

  // SA_MODIFY under allocations and commits on their SAs, then alone with commits, which
  // can take any slot of the schedule
  for (int unsigned phase = 0; phase < 2; phase++) begin
    feed_stop = 1'b0;
    fork
      if (phase == 0) feed_outbound(41, 8);
      feed_commits(busy_in);
    join_none
    for (int unsigned step = 0; step < 32; step++) begin
      repeat (random_below(24)) @(posedge clk);
      limits = '0;
      limits.soft_packets = 64'd1_000_000 + step;
      if (phase == 0 && step % 2 == 0) begin
        cmd_expect(OP_SA_MODIFY, handle_args(busy_out, sa_args(0, 0, 0, 0, 0, '0, 0, limits)), CODE_OK,
                   "SA_MODIFY under allocations");
      end else begin
        cmd_expect(OP_SA_MODIFY, handle_args(busy_in, sa_args(0, 0, 0, 0, 0, '0, 0, limits)), CODE_OK,
                   "SA_MODIFY under commits");
      end
    end

    // a hard limit below the count stops the SA at its next operation
    if (phase == 1) begin
      limits = '0;
      limits.hard_packets = 1;
      cmd_expect(OP_SA_MODIFY, handle_args(busy_in, sa_args(0, 0, 0, 0, 0, '0, 0, limits)), CODE_OK,
                 "hard limit below the count under commits");
      repeat (100) @(posedge clk);
    end
    feed_stop = 1'b1;
    drain("commands under traffic");
  end
  limits = '0;
  limits.hard_packets = 1;
  feed_stop = 1'b0;
  fork
    feed_outbound(41, 8);
  join_none
  repeat (50) @(posedge clk);
  cmd_expect(OP_SA_MODIFY, handle_args(busy_out, sa_args(0, 0, 0, 0, 0, '0, 0, limits)), CODE_OK,
             "hard limit below the count under allocations");
  repeat (100) @(posedge clk);
  feed_stop = 1'b1;
  drain("allocations after the hard limit");
  check(reason_counts[REASON_SA_STOPPED] != 0, "no allocation was refused after the hard limit");
  check(commit_status_counts[COMMIT_STOPPED] != 0, "no commit was refused after the hard limit");
  read_sa(busy_out, 0, "busy outbound SA after the hard limit");
  read_sa(busy_out, 1, "counts of the busy outbound SA");
  read_sa(busy_in, 1, "counts of the busy inbound SA");
  pair_watch = 1'b0;

  // distances met
  foreach (alloc_ports[d]) $display("allocation pairs accepted %0d cycles apart: %0d", d, alloc_ports[d]);
  foreach (commit_ports[d]) $display("commit pairs accepted %0d cycles apart: %0d", d, commit_ports[d]);
  $display("update pipeline, pairs at distances 1 to %0d:", PairDistances);
  $display("  allocation, allocation:%s", distances_text(PairAlloc, PairAlloc));
  $display("  commit, commit:%s", distances_text(PairCommit, PairCommit));
  $display("  scrub, commit:%s", distances_text(PairScrub, PairCommit));
  $display("  commit, scrub:%s", distances_text(PairCommit, PairScrub));
  $display("  command, allocation:%s", distances_text(PairCommand, PairAlloc));
  $display("  allocation, command:%s", distances_text(PairAlloc, PairCommand));
  $display("  command, commit:%s", distances_text(PairCommand, PairCommit));
  $display("  commit, command:%s", distances_text(PairCommit, PairCommand));
  foreach (pair_other_kinds[name]) $display("  other ops seen: %s %0d", name, pair_other_kinds[name]);

  missed = port_missed(alloc_ports);
  check(missed == "", {"allocation pairs were never accepted these distances apart:", missed});
  missed = port_missed(commit_ports);
  check(missed == "", {"commit pairs were never accepted these distances apart:", missed});
  missed = distances_missed(PairAlloc, PairAlloc, 1'b0);
  check(missed == "", {"no allocation followed another on its SA in the pipeline at distances:", missed});
  missed = distances_missed(PairCommit, PairCommit, 1'b0);
  check(missed == "", {"no commit followed another on its SA in the pipeline at distances:", missed});
  missed = distances_missed(PairScrub, PairCommit, 1'b0);
  check(missed == "", {"no commit followed a scrub visit of its row at distances:", missed});
  missed = distances_missed(PairCommit, PairScrub, 1'b0);
  check(missed == "", {"no scrub visit followed a commit on its row at distances:", missed});
  // An allocation never takes the command's slot phase of the wheel, so the two are never a
  // multiple of 4 cycles apart (seen at the probe).
  missed = distances_missed(PairCommand, PairAlloc, 1'b1);
  check(missed == " 4 8 12", {"SA commands and allocations on one SA, distances never met:", missed,
                              ", expected 4 8 12"});
  // The scrub slot sits 8 cycles from the command slot in the 16-cycle schedule, so no
  // commit is ever 8 cycles from a command op (seen at the probe).
  missed = distances_missed(PairCommand, PairCommit, 1'b1);
  check(missed == " 8", {"SA commands and commits on one SA, distances never met:", missed, ", expected 8"});
  sa_finish();
endtask

// -----------------------------------------------------------------------------
// A check in the cycle after a commit's response
// -----------------------------------------------------------------------------

// Each trial commits one number and sends a check of it as the response is taken, so the
// check is accepted in the next cycle and must answer REPLAY. Numbers climb by one, jump
// past the window or fall inside it, and in the second half allocations and commits on
// other SAs keep the update pipeline full.
localparam int unsigned ReplayTrials = 96;

static task automatic test_check_after_commit();
  sa_handle_t inbound;
  sa_handle_t busy_out;
  sa_handle_t busy_in;
  logic [TagWidth-1:0] commit_tag;
  logic [TagWidth-1:0] check_tag;
  logic [63:0] top = 1;
  logic [63:0] number;
  longint unsigned response_cycle;
  longint unsigned deadline;
  int unsigned first;
  int unsigned next_cycle = 0;
  sa_res_t res;
  commit_status_e status;

  start_block();
  set_backpressure(100);
  crypto.auto_hold = 1'b0;
  sa_driver.valid_percent = 100;
  add_inbound(500, 32'h0000_5500, '0, inbound);
  add_inbound(501, 32'h0000_5510, '0, busy_in);
  add_outbound(502, '0, busy_out);
  add_policy(protect_policy(50, 50, busy_out), CODE_OK, "protect policy of the busy SA");
  commit_policies("commit");

  for (int unsigned trial = 0; trial < ReplayTrials; trial++) begin
    if (trial == ReplayTrials / 2) begin
      feed_stop = 1'b0;
      fork
        feed_outbound(50, 8);
        begin
          logic [63:0] busy_number = 1;
          while (!feed_stop) begin
            if (crypto.directed.size() < 2) begin
              void'(send_commit(commit_request(busy_in, busy_number)));
              busy_number++;
            end
            @(posedge clk);
          end
        end
      join_none
    end
    // The number below the top falls in the gap that the jump before it left.
    case (trial % 4)
      0, 1: number = top + 1;
      2: number = top + 256 + 64'(random_below(100));
      default: number = top - 64'(1 + random_below(100));
    endcase
    if (number > top) top = number;

    commit_tag = next_commit_tag;
    commit_watched[commit_tag] = 1'b1;
    void'(send_commit(commit_request(inbound, number)));
    deadline = cycle + ResultTimeout;
    forever begin
      @(negedge clk);
      if (commit_rsp_valid === 1'b1 && commit_rsp_ready && commit_rsp.tag == commit_tag) break;
      if (cycle > deadline) fail_now($sformatf("trial %0d: no response to the commit", trial));
    end
    response_cycle = cycle;
    first = sa_driver.accepts.size();
    check_tag = next_check_tag;
    sa_watched[check_tag] = 1'b1;
    void'(send_check(check_request(32'h0000_5500, 32'(number))));

    wait_commit(commit_tag, status);
    check(status == COMMIT_OK, $sformatf("trial %0d: commit of %0d answered %s", trial, number, status.name()));
    wait_check(check_tag, res);
    if (sa_driver.accepts.size() > first && sa_driver.accepts[first].cycle == response_cycle + 1) next_cycle++;
    else note_error($sformatf("trial %0d: the check was not accepted in the cycle after the response", trial));
    check(res.verdict == VERDICT_REPLAY && res.seq == number, $sformatf(
          "trial %0d: check of %0d accepted in the cycle after its commit's response: %s, expected REPLAY", trial,
          number, sa_result_text(res)));
  end
  feed_stop = 1'b1;
  drain("end of the trials");
  $display("%0d of %0d checks accepted in the cycle after their commit's response", next_cycle, ReplayTrials);
  read_sa(inbound, 0, "window top");
  sa_finish();
endtask
