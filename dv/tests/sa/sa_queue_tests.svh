// Queues at their limits: events dropped for a full queue, and inbound results held back

// IRQ_STATUS bits
localparam logic [31:0] IrqEvqNonempty = 32'h1;
localparam logic [31:0] IrqCmdOverflow = 32'h2;
localparam logic [31:0] IrqEventDropped = 32'h4;

// Events may fill 63 of the 64 entries. Each SA posts a soft and a hard event, so 32
// of them offer 64 events and the last hard one finds no room.
localparam int unsigned DropSas = 32;
localparam int unsigned DropFirstIndex = 200;
localparam int unsigned EventShare = 63;
localparam int unsigned DropSpacing = 64;
localparam int unsigned IrqSettle = 3;

// inbound lookups of the stall test, and the cycles it holds the full queue
localparam int unsigned StallLookups = 48;
localparam int unsigned StallWindow = 400;

static task automatic expect_register(input logic [11:0] addr, input logic [31:0] value,
                                      input string what);
  logic [31:0] data;
  reg_read(addr, data);
  check(data == value, $sformatf("%s: register 0x%03x reads 0x%08x, expected 0x%08x", what, addr,
                                 data, value));
endtask

static task automatic expect_irq(input logic level, input string what);
  repeat (IrqSettle) @(posedge clk);
  check(irq === level, $sformatf("%s: irq_o %b, expected %b", what, irq, level));
endtask

// A scrub visit to a row that owes a dropped event raises it again, and while the queue
// is full that is one more drop. One SA scrub pass takes far longer than this test, so
// we allow for a single such visit and print it.
static task automatic expect_drops(input int unsigned caused, inout int unsigned scrubbed,
                                   inout int unsigned allowance, input string what);
  logic [31:0] drops;
  reg_read(AddrEventDrops, drops);
  if (drops == caused + scrubbed + 1 && allowance != 0) begin
    scrubbed++;
    allowance--;
    $display("%s: EVENT_DROPS %0d, one more than the test caused, taken as a scrub visit", what,
             drops);
  end
  check(drops == caused + scrubbed, $sformatf("%s: EVENT_DROPS %0d, expected %0d", what, drops,
                                              caused + scrubbed));
endtask

static task automatic test_event_dropped();
  ref_sa_limits_t limits = '0;
  sa_handle_t handles[DropSas];
  logic [31:0] level;
  cpl_t cpl;
  longint unsigned deadline;
  int unsigned first_event;
  int unsigned entry;
  int unsigned scrubbed = 0;
  int unsigned allowance = 1;

  start_block();
  reg_write(AddrIrqEnable, IrqEventDropped);
  limits.soft_packets = 1;
  limits.hard_packets = 1;
  for (int unsigned k = 0; k < DropSas; k++) begin
    add_outbound(DropFirstIndex + k, limits, handles[k]);
    add_policy(protect_policy(DropFirstIndex + k, DropFirstIndex + k, handles[k]), CODE_OK,
               "protect policy");
  end
  commit_policies("commit");

  expect_register(AddrEvqLevel, 0, "before the events");
  expect_register(AddrIrqStatus, 0, "before the events");
  expect_drops(0, scrubbed, allowance, "before the events");
  expect_irq(1'b0, "before the events");

  // Each SA's hard event is queued within 37 cycles of its soft one, so with the
  // allocations this far apart the queue holds soft and hard events SA by SA.
  first_event = events_read.size();
  for (int unsigned k = 0; k < DropSas; k++) begin
    expect_allocation(DropFirstIndex + k, REASON_MATCH, 1, $sformatf(
                      "allocation on SA %0d", DropFirstIndex + k));
    repeat (DropSpacing) @(posedge clk);
  end

  // the last SA_HARD_LIMIT found no room
  expect_register(AddrEvqLevel, EventShare, "after the 64th event");
  expect_drops(1, scrubbed, allowance, "after the 64th event");
  expect_register(AddrIrqStatus, IrqEvqNonempty | IrqEventDropped, "after the 64th event");
  expect_irq(1'b1, "after the 64th event");

  // the stopped SA still owes SA_HARD_LIMIT and posts it again into the full queue
  expect_allocation(DropFirstIndex + DropSas - 1, REASON_SA_STOPPED, 0,
                    "allocation on the SA that owes SA_HARD_LIMIT");
  repeat (DropSpacing) @(posedge clk);
  expect_drops(2, scrubbed, allowance, "after the allocation that owes an event");
  expect_allocation(DropFirstIndex, REASON_SA_STOPPED, 0, "allocation on a stopped SA that owes nothing");
  repeat (DropSpacing) @(posedge clk);
  expect_drops(2, scrubbed, allowance, "after the allocation that owes nothing");
  expect_register(AddrEvqLevel, EventShare, "after the allocations on stopped SAs");

  // neither the W1C of the other bits nor the counter clear touches EVENT_DROPPED
  reg_write(AddrIrqStatus, IrqEvqNonempty | IrqCmdOverflow);
  expect_register(AddrIrqStatus, IrqEvqNonempty | IrqEventDropped, "after a W1C of bits 1:0");
  reg_write(AddrEventDrops, 32'hffff_ffff);
  scrubbed = 0;
  expect_drops(0, scrubbed, allowance, "after the write that clears EVENT_DROPS");
  expect_register(AddrIrqStatus, IrqEvqNonempty | IrqEventDropped,
                  "after the write that clears EVENT_DROPS");
  expect_irq(1'b1, "after the write that clears EVENT_DROPS");

  // SA_DELETE of the SA that owes the event completes into the entry events cannot take
  cmd_push(OP_SA_DELETE, handle_args(handles[DropSas-1]));
  deadline = cycle + ResultTimeout;
  do begin
    reg_read(AddrEvqLevel, level);
  end while (level[6:0] != EventShare + 1 && cycle <= deadline);
  check(level[6:0] == EventShare + 1, $sformatf(
        "EVQ_LEVEL %0d with the SA_DELETE completion behind 63 events, expected 64", level[6:0]));
  expect_register(AddrIrqStatus, IrqEvqNonempty | IrqEventDropped, "with the queue full");

  reg_write(AddrIrqStatus, IrqEventDropped);
  expect_register(AddrIrqStatus, IrqEvqNonempty, "after the W1C of EVENT_DROPPED");
  expect_irq(1'b0, "after the W1C of EVENT_DROPPED");

  cmd_collect(cpl);
  check(cpl.code == CODE_OK, $sformatf("SA_DELETE completed %s", ref_model::code_text(cpl.code)));

  // soft and hard of every SA, the last SA's soft alone
  check(events_read.size() - first_event == EventShare, $sformatf(
        "%0d events read ahead of the SA_DELETE completion, expected %0d",
        events_read.size() - first_event, EventShare));
  entry = first_event;
  for (int unsigned k = 0; k < DropSas && entry < events_read.size(); k++) begin
    for (int unsigned hard = 0; hard < 2 && entry < events_read.size(); hard++) begin
      if (k == DropSas - 1 && hard == 1) break;
      check(events_read[entry].kind == (hard ? EVENT_SA_HARD_LIMIT : EVENT_SA_SOFT_LIMIT) &&
            events_read[entry].data[0] == 32'(handles[k]), $sformatf(
            "event %0d is %s, expected %s of SA %0d/%0d", entry - first_event,
            ref_model::event_text(events_read[entry]), hard ? "SA_HARD_LIMIT" : "SA_SOFT_LIMIT",
            handles[k].index, handles[k].gen));
      entry++;
    end
  end

  expect_register(AddrEvqLevel, 0, "after the events were read");
  expect_register(AddrIrqStatus, 0, "after the events were read");
  expect_drops(0, scrubbed, allowance, "after the events were read");
  expect_irq(1'b0, "after the events were read");
  sa_finish();
endtask

// With the inbound result channel held back, 32 inner lookups are taken and no more,
// while the outbound and SA channels go on. Released with backpressure, every result
// leaves in request order with the reason that its VRF and owner call for.
static task automatic test_inbound_stall();
  sa_handle_t outbound;
  sa_handle_t inbound;
  ref_policy_t policy;
  policy_ref_t owner;
  policy_ref_t stale_owner;
  cpl_t cpl;
  sa_res_t verdict;
  sel_req_t req;
  sel_res_t res;
  logic [TagWidth-1:0] check_tag;
  logic [TagWidth-1:0] tags[StallLookups];
  reason_e reasons[StallLookups];
  action_e actions[StallLookups];
  longint unsigned deadline;
  longint unsigned outbound_before;
  longint unsigned inbound_before;
  int unsigned most_outstanding = 0;
  int unsigned check_cycles = 0;
  int unsigned checks_refused = 0;

  start_block();
  add_outbound(1, '0, outbound);
  add_policy(protect_policy(1, 1, outbound), CODE_OK, "outbound protect policy");
  policy = protect_policy(2, 2, '0);
  policy.selector.dir = DIR_IN;
  cmd_expect_data(OP_POLICY_ADD, ref_model::ref_encode_add(policy), CODE_OK,
                  "inbound protect policy", cpl);
  owner = '{id: PolicyIdWidth'(2), gen: cpl.data[0][PolicyGenWidth-1:0]};
  stale_owner = '{id: owner.id, gen: owner.gen + 1'b1};
  policy = protect_policy(3, 3, '0);
  policy.selector.dir = DIR_IN;
  policy.action = ACTION_BYPASS;
  add_policy(policy, CODE_OK, "inbound bypass policy");
  commit_policies("commit");
  add_sa(sa_args(4, 1, 1, 32'h400, 0, owner), inbound, "inbound SA of the protect policy");

  // the SA check gives the owner that the inner lookups carry
  check_tag = next_check_tag;
  sa_watched[check_tag] = 1'b1;
  void'(send_check(check_request(32'h400, 1)));
  wait_check(check_tag, verdict);
  check(verdict.verdict == VERDICT_PASS && verdict.owner == owner, $sformatf(
        "first check: %s, expected PASS with owner %0d/%0d", sa_result_text(verdict), owner.id,
        owner.gen));

  // every reason of the inbound channel, in turn
  ib_sink.ready_percent = 0;
  repeat (2) @(posedge clk);
  for (int unsigned k = 0; k < StallLookups; k++) begin
    req = vrf_request(2);
    actions[k] = ACTION_DISCARD;
    case (k % 5)
      0: begin
        req.owner_valid = 1'b1;
        req.owner = verdict.owner;
        reasons[k] = REASON_MATCH;
        actions[k] = ACTION_PROTECT;
      end
      1: begin
        req.owner_valid = 1'b1;
        req.owner = stale_owner;
        reasons[k] = REASON_IB_MISMATCH;
      end
      2: reasons[k] = REASON_IB_CLEAR;
      3: begin
        req.vrf = VrfWidth'(3);
        reasons[k] = REASON_MATCH;
        actions[k] = ACTION_BYPASS;
      end
      default: begin
        req.vrf = VrfWidth'(4000);
        reasons[k] = REASON_NO_MATCH;
      end
    endcase
    watched[ChannelIn][next_lookup_tag[ChannelIn]] = 1'b1;
    send_lookup(ChannelIn, req, tags[k]);
  end

  fork
    send_outbound(1, 3 * StallWindow / 2);
    send_numbers(32'h400, 2, 3 * StallWindow / 2);
  join_none

  deadline = cycle + ResultTimeout;
  while (in_flight[ChannelIn].size() < ResultFifoDepth && cycle <= deadline) begin
    @(negedge clk);
  end
  check(in_flight[ChannelIn].size() == ResultFifoDepth, $sformatf(
        "%0d inbound lookups taken with the results held back, expected %0d",
        in_flight[ChannelIn].size(), ResultFifoDepth));

  // the full queue holds off inbound lookups only
  outbound_before = accepted[ChannelOut];
  inbound_before  = accepted[ChannelIn];
  repeat (StallWindow) begin
    @(negedge clk);
    if (in_flight[ChannelIn].size() > most_outstanding) begin
      most_outstanding = in_flight[ChannelIn].size();
    end
    if (sa_req_valid) begin
      check_cycles++;
      if (sa_req_ready !== 1'b1) checks_refused++;
    end
  end
  check(accepted[ChannelIn] == inbound_before && most_outstanding == ResultFifoDepth,
        $sformatf("%0d inbound lookups taken in %0d cycles with %0d outstanding",
                  accepted[ChannelIn] - inbound_before, StallWindow, most_outstanding));
  check(ib_driver.backlog() == StallLookups - ResultFifoDepth, $sformatf(
        "%0d inbound lookups waiting, expected %0d", ib_driver.backlog(),
        StallLookups - ResultFifoDepth));
  check(accepted[ChannelOut] - outbound_before >= 3 * (StallWindow / 4), $sformatf(
        "%0d outbound lookups in %0d cycles beside the stalled inbound channel",
        accepted[ChannelOut] - outbound_before, StallWindow));
  check(check_cycles > 0 && checks_refused == 0, $sformatf(
        "SA channel refused %0d of %0d checks during the stall", checks_refused, check_cycles));
  figure("sa_stall_outbound_accepted", $sformatf("%0d", accepted[ChannelOut] - outbound_before));
  figure("sa_stall_checks_offered", $sformatf("%0d", check_cycles));

  // release with backpressure, then every result in order with its own reason
  ib_sink.ready_percent = 50;
  for (int unsigned k = 0; k < StallLookups; k++) begin
    wait_lookup(ChannelIn, tags[k], res);
    check(res.reason == reasons[k] && res.action == actions[k], $sformatf(
          "inbound lookup %0d: %s, expected %s action %0d", k, selector_text(res),
          reasons[k].name(), actions[k]));
  end
  ib_sink.ready_percent = 100;
  check(checked[ChannelIn] == StallLookups, $sformatf(
        "%0d inbound results checked, expected %0d", checked[ChannelIn], StallLookups));
  sa_finish();
endtask

// SA result queue held full by sa_res_ready_i, then released
localparam int unsigned StallRounds = 3;
localparam int unsigned StallHold = 200;
localparam int unsigned StallSteady = 100;
localparam int unsigned StallRandom = 300;
localparam logic [31:0] StallSpi = 32'h500;
localparam longint unsigned StallNone = '1;

// A full stream of checks, one in four for a key that no SA holds
static task automatic feed_stall_checks();
  logic [31:0] number = 1;
  while (stall_feeding) begin
    if (sa_driver.backlog() < 4) begin
      void'(send_check(check_request(number % 4 == 3 ? StallSpi + 1 : StallSpi, number)));
      number++;
      stall_sent++;
    end else begin
      @(posedge clk);
    end
  end
endtask

// One cycle of the SA channel against its credit. A check must be taken in every cycle
// that starts with fewer than 32 checks unanswered, and never in one that starts with 32
// unless a result leaves in that same cycle. Results must answer the checks in order.
static function automatic void stall_sample(input string what);
  bit fire = sa_req_valid && sa_req_ready === 1'b1;
  bit taken = sa_res_valid === 1'b1 && sa_res_ready;

  if (sa_req_valid && sa_req_ready !== 1'b1 && stall_outstanding < ResultFifoDepth) begin
    stall_rule_errors++;
    note_error($sformatf("%s: check refused in cycle %0d with %0d unanswered, the queue holds %0d",
                         what, cycle, stall_outstanding, ResultFifoDepth));
  end
  if (fire && stall_outstanding >= ResultFifoDepth && !taken) begin
    stall_rule_errors++;
    note_error($sformatf("%s: check taken in cycle %0d with %0d unanswered and no result leaving",
                         what, cycle, stall_outstanding));
  end

  if (taken) begin
    stall_taken++;
    if (stall_tags.size() == 0) begin
      stall_rule_errors++;
      note_error($sformatf("%s: SA result tag 0x%04x in cycle %0d with no check unanswered", what,
                           sa_res.tag, cycle));
    end else begin
      if (sa_res.tag !== stall_tags[0]) begin
        stall_rule_errors++;
        note_error($sformatf("%s: SA result tag 0x%04x in cycle %0d, the oldest check is 0x%04x",
                             what, sa_res.tag, cycle, stall_tags[0]));
      end
      void'(stall_tags.pop_front());
      stall_outstanding--;
    end
  end
  if (fire) begin
    stall_accepted++;
    stall_tags.push_back(sa_req.tag);
    stall_outstanding++;
  end
endfunction

static task automatic stall_watch(input int unsigned cycles, input string what);
  repeat (cycles) begin
    @(negedge clk);
    stall_sample(what);
  end
endtask

// With sa_res_ready_i low under a check in every cycle, exactly 32 checks are taken. When
// ready rises, the channel takes checks again from the cycle the first result leaves or
// the one after, and from then on in every cycle that starts with room. Every result
// answers its check, in order, with the verdict the model expects.
static task automatic test_result_stall();
  sa_handle_t inbound;
  longint unsigned release_at;
  longint unsigned resumed_at;
  longint unsigned accepted_before;
  longint unsigned deadline;
  string what;

  start_block();
  add_sa(sa_args(4, 1, 1, StallSpi, 0, Owner), inbound, "inbound SA");
  crypto.auto_hold = 1'b0;
  sa_driver.valid_percent = 100;
  drain("before the stall");

  stall_outstanding = 0;
  stall_tags.delete();
  crypto.sa_ready_percent = 0;
  repeat (2) @(posedge clk);
  stall_feeding = 1'b1;
  fork
    feed_stall_checks();
  join_none

  for (int unsigned round = 0; round < StallRounds; round++) begin
    what = $sformatf("round %0d", round);

    // fill and hold
    crypto.sa_ready_percent = 0;
    accepted_before = stall_accepted;
    stall_watch(StallHold, {what, ", held"});
    check(stall_outstanding == ResultFifoDepth && sa_res_valid === 1'b1 && sa_res_ready === 1'b0,
          $sformatf("%s: %0d checks unanswered after %0d cycles with sa_res_ready_i low, expected %0d",
                    what, stall_outstanding, StallHold, ResultFifoDepth));

    // release and the first check taken after it
    crypto.sa_ready_percent = 100;
    release_at = StallNone;
    resumed_at = StallNone;
    deadline = cycle + 16;
    while (resumed_at == StallNone && cycle < deadline) begin
      @(negedge clk);
      if (release_at == StallNone && sa_res_valid === 1'b1 && sa_res_ready) release_at = cycle;
      if (release_at != StallNone && sa_req_valid && sa_req_ready === 1'b1) resumed_at = cycle;
      stall_sample({what, ", released"});
    end
    if (release_at == StallNone || resumed_at == StallNone) begin
      note_error($sformatf("%s: no result left or no check taken within 16 cycles of the release",
                           what));
    end else begin
      check(resumed_at - release_at <= 1, $sformatf(
            "%s: first result left in cycle %0d, next check taken in cycle %0d", what, release_at,
            resumed_at));
      figure($sformatf("sa_stall_resume_%0d", round), $sformatf("%0d", resumed_at - release_at));
    end

    // flow, steady and then with random backpressure
    stall_watch(StallSteady, {what, ", ready high"});
    crypto.sa_ready_percent = 50;
    stall_watch(StallRandom, {what, ", backpressure"});
    $display("%s: %0d checks taken since the hold began, %0d unanswered", what,
             stall_accepted - accepted_before, stall_outstanding);
  end

  // the stream stops and every check taken is answered
  stall_feeding = 1'b0;
  crypto.sa_ready_percent = 100;
  deadline = cycle + ResultTimeout;
  while ((sa_driver.backlog() != 0 || stall_outstanding != 0) && cycle < deadline) begin
    stall_watch(1, "drain");
  end
  check(stall_outstanding == 0 && stall_tags.size() == 0, $sformatf(
        "%0d checks without a result at the end", stall_outstanding));
  check(stall_accepted == stall_sent && stall_taken == stall_accepted, $sformatf(
        "%0d checks sent, %0d taken, %0d results", stall_sent, stall_accepted, stall_taken));
  check(stall_rule_errors == 0, $sformatf("%0d cycles broke the queue's credit or order",
                                          stall_rule_errors));
  figure("sa_stall_checks", $sformatf("%0d", stall_accepted));
  crypto.auto_hold = 1'b1;
  sa_finish();
endtask

// Commit response queue held full by commit_rsp_ready_i, then released
localparam int unsigned CommitRounds = 3;
localparam int unsigned CommitHold = 300;
localparam int unsigned CommitReleases = 4;
localparam int unsigned CommitGap = 20;
localparam int unsigned CommitSteady = 100;
localparam int unsigned CommitRandom = 300;
localparam logic [31:0] CommitSpi = 32'h600;

// A commit in every cycle on one inbound SA. The numbers mostly climb. One in eight goes
// back a little, one in 32 falls below the window and one in 16 fails its ICV, so OK,
// DUPLICATE, TOO_OLD and ICV_FAIL all come back.
static task automatic feed_stall_commits(input sa_handle_t handle);
  logic [63:0] top = 0;
  logic [63:0] number;
  while (commit_stall_feeding) begin
    if (crypto.directed.size() < 4) begin
      number = top + 64'(1 + random_below(3));
      if (top > 300 && random_below(32) == 0) number = top - 64'(260 + random_below(40));
      else if (top > 8 && random_below(8) == 0) number = top - 64'(random_below(8));
      else top = number;
      void'(send_commit(commit_request(handle, number, random_below(16) != 0)));
      commit_stall_sent++;
    end else begin
      @(posedge clk);
    end
  end
endtask

// One cycle of the commit channel against the response queue's credit. A commit must be
// taken in every cycle that starts with fewer than 32 commits unanswered, and never in one
// that starts with 32 unless a response leaves in that same cycle. Responses must answer
// the commits in order.
static function automatic void commit_stall_sample(input string what);
  bit fire = commit_req_valid && commit_req_ready === 1'b1;
  bit leave = commit_rsp_valid === 1'b1 && commit_rsp_ready;

  if (commit_req_valid && commit_req_ready !== 1'b1 && commit_stall_tags.size() < ResultFifoDepth) begin
    commit_stall_rule_errors++;
    note_error($sformatf("%s: commit refused in cycle %0d with %0d unanswered, the queue holds %0d",
                         what, cycle, commit_stall_tags.size(), ResultFifoDepth));
  end
  if (fire && commit_stall_tags.size() >= ResultFifoDepth && !leave) begin
    commit_stall_rule_errors++;
    note_error($sformatf("%s: commit taken in cycle %0d with %0d unanswered and no response leaving",
                         what, cycle, commit_stall_tags.size()));
  end

  if (leave) begin
    commit_stall_answered++;
    if (commit_stall_tags.size() >= ResultFifoDepth) commit_stall_full_releases++;
    if (commit_stall_tags.size() == 0) begin
      commit_stall_rule_errors++;
      note_error($sformatf("%s: commit response tag 0x%04x in cycle %0d with no commit unanswered",
                           what, commit_rsp.tag, cycle));
    end else begin
      if (commit_rsp.tag !== commit_stall_tags[0]) begin
        commit_stall_rule_errors++;
        note_error($sformatf("%s: commit response tag 0x%04x in cycle %0d, the oldest commit is 0x%04x",
                             what, commit_rsp.tag, cycle, commit_stall_tags[0]));
      end
      void'(commit_stall_tags.pop_front());
    end
  end
  if (fire) begin
    commit_stall_taken++;
    commit_stall_tags.push_back(commit_req.tag);
  end
endfunction

static task automatic commit_stall_watch(input int unsigned cycles, input string what);
  repeat (cycles) begin
    @(negedge clk);
    commit_stall_sample(what);
  end
endtask

// With commit_rsp_ready_i low under a commit in every cycle, exactly 32 commits are taken.
// Ready then rises for one cycle at a time, and each time the next commit must be taken in
// the cycle the response leaves or the one after. Every cycle is checked against the
// response queue's credit, also with ready high and at random, and the model judges every
// status.
static task automatic test_commit_stall();
  sa_handle_t inbound;
  longint unsigned release_at;
  longint unsigned resumed_at;
  longint unsigned deadline;
  longint unsigned taken_before;
  int unsigned resume_max = 0;
  bit left;
  string what;

  start_block();
  add_sa(sa_args(5, 1, 1, CommitSpi, 0, Owner), inbound, "inbound SA");
  crypto.auto_hold = 1'b0;
  drain("before the stall");

  commit_stall_tags.delete();
  crypto.rsp_ready_percent = 0;
  repeat (2) @(posedge clk);
  commit_stall_feeding = 1'b1;
  fork
    feed_stall_commits(inbound);
  join_none

  for (int unsigned round = 0; round < CommitRounds; round++) begin
    what = $sformatf("round %0d", round);

    // fill and hold
    crypto.rsp_ready_percent = 0;
    taken_before = commit_stall_taken;
    commit_stall_watch(CommitHold, {what, ", held"});
    check(commit_stall_tags.size() == ResultFifoDepth && commit_rsp_valid === 1'b1 &&
          commit_rsp_ready === 1'b0 && commit_req_valid, $sformatf(
          "%s: %0d commits unanswered after %0d cycles with commit_rsp_ready_i low, expected %0d",
          what, commit_stall_tags.size(), CommitHold, ResultFifoDepth));

    // One response leaves per release. The percentage is set between rising edges, so
    // ready is high in exactly the next cycle.
    for (int unsigned pulse = 0; pulse < CommitReleases; pulse++) begin
      crypto.rsp_ready_percent = 100;
      @(negedge clk);
      crypto.rsp_ready_percent = 0;
      release_at = cycle;
      left = commit_rsp_valid === 1'b1 && commit_rsp_ready;
      resumed_at = commit_req_valid && commit_req_ready === 1'b1 ? cycle : StallNone;
      commit_stall_sample({what, ", released"});
      check(left, $sformatf("%s: no response left in cycle %0d with ready high", what, cycle));

      deadline = cycle + 16;
      while (resumed_at == StallNone && cycle < deadline) begin
        @(negedge clk);
        if (commit_req_valid && commit_req_ready === 1'b1) resumed_at = cycle;
        commit_stall_sample({what, ", released"});
      end
      if (resumed_at == StallNone) begin
        note_error($sformatf("%s: no commit taken within 16 cycles of the response in cycle %0d",
                             what, release_at));
      end else begin
        check(resumed_at - release_at <= 1, $sformatf(
              "%s: a response left in cycle %0d, the next commit was taken in cycle %0d", what,
              release_at, resumed_at));
        if (resumed_at - release_at > resume_max) resume_max = int'(resumed_at - release_at);
        $display("%s: response left in cycle %0d, commit taken in cycle %0d", what, release_at,
                 resumed_at);
      end

      // full again, and nothing more taken
      commit_stall_watch(CommitGap + 3 * pulse, {what, ", held again"});
      check(commit_stall_tags.size() == ResultFifoDepth, $sformatf(
            "%s: %0d commits unanswered after release %0d, expected %0d", what,
            commit_stall_tags.size(), pulse, ResultFifoDepth));
    end

    // flow, steady and then with random backpressure
    crypto.rsp_ready_percent = 100;
    commit_stall_watch(CommitSteady, {what, ", ready high"});
    crypto.rsp_ready_percent = 50;
    commit_stall_watch(CommitRandom, {what, ", backpressure"});
    $display("%s: %0d commits taken since the hold began, %0d unanswered", what,
             commit_stall_taken - taken_before, commit_stall_tags.size());
  end

  // the stream stops and every commit taken is answered
  commit_stall_feeding = 1'b0;
  crypto.rsp_ready_percent = 100;
  deadline = cycle + ResultTimeout;
  while ((crypto.backlog() != 0 || commit_stall_tags.size() != 0) && cycle < deadline) begin
    commit_stall_watch(1, "drain");
  end
  check(commit_stall_tags.size() == 0, $sformatf(
        "%0d commits without a response at the end", commit_stall_tags.size()));
  check(commit_stall_taken == commit_stall_sent && commit_stall_answered == commit_stall_taken,
        $sformatf("%0d commits sent, %0d taken, %0d responses", commit_stall_sent,
                  commit_stall_taken, commit_stall_answered));
  check(commit_stall_full_releases >= CommitRounds * CommitReleases, $sformatf(
        "%0d responses left a full queue, expected at least %0d", commit_stall_full_releases,
        CommitRounds * CommitReleases));
  check(commit_stall_rule_errors == 0, $sformatf("%0d cycles broke the queue's credit or order",
                                                 commit_stall_rule_errors));
  figure("sa_commit_stall_commits", $sformatf("%0d", commit_stall_taken));
  figure("sa_commit_stall_full_releases", $sformatf("%0d", commit_stall_full_releases));
  figure("sa_commit_stall_resume_max", $sformatf("%0d", resume_max));
  crypto.auto_hold = 1'b1;
  sa_finish();
endtask
