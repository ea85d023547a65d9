// Random, load, reset, performance and fill tests

static function automatic void close_batch_on(input cmd_t cmd, input cpl_t cpl);
  if (cmd.opcode == OP_ABORT || (cmd.opcode == OP_COMMIT && cpl.code == CODE_OK)) begin
    added_in_batch.delete();
  end
  if (cmd.opcode == OP_POLICY_ADD && cpl.code == CODE_OK) begin
    added_in_batch[cmd.args[0][PolicyIdWidth-1:0]] = 1'b1;
  end
endfunction

// One random command, mostly valid, with refused ones mixed in. Ids stay below limit
// so that the final read-back is short.
static function automatic void random_command(input int unsigned limit, output logic [7:0] opcode,
                                              output args_t args);
  int unsigned id;
  int unsigned pick = random_below(100);
  ref_policy_t policy;
  logic [63:0] low;
  logic [63:0] high;

  args = '0;
  if (ref_model::ref_batch_failed() && chance(60)) begin
    opcode = chance(70) ? OP_ABORT : OP_COMMIT;
    return;
  end
  if (pick < 35) begin
    opcode = OP_POLICY_ADD;
    id = random_free_id(limit);
    if (id == NumPolicies || chance(4)) id = random_below(limit);
    policy = random_policy(id, 16);
    if (chance(4)) begin
      range_of(PortWidth, 30, low, high);
      policy.selector.src_port_lo = 16'(low);
      policy.selector.src_port_hi = 16'(high);
      policy.selector.dst_port_lo = 16'(low);
      policy.selector.dst_port_hi = 16'(high);
    end
    args = ref_model::ref_encode_add(policy);
  end else if (pick < 55) begin
    opcode = OP_POLICY_DELETE;
    id = random_below(limit);
    for (int attempt = 0; attempt < 16 && ref_live_ids.size() != 0; attempt++) begin
      id = ref_live_ids[random_below(ref_live_ids.size())];
      if (ref_model::ref_is_staged(id) && !added_in_batch.exists(id)) break;
    end
    if (added_in_batch.exists(id)) opcode = OP_NOP;
    args = id_args(id);
  end else if (pick < 75) begin
    opcode = OP_POLICY_MODIFY;
    id = ref_live_ids.size() != 0 && chance(95) ? ref_live_ids[random_below(ref_live_ids.size())] :
        random_below(limit);
    args = modify_args(
        id,
        chance(
            60
        ),
        action_e'(random_below(
            chance(3) ? 4 : 3
        )),
        chance(
            40
        ),
        outbound_sa(random_word() + random_word()),
        chance(
            50
        ),
        random_below(
            4
        ) == 0 ? random_word() : random_below(
            16)
    );
  end else if (pick < 90) begin
    opcode = OP_COMMIT;
  end else if (pick < 95) begin
    opcode = OP_ABORT;
  end else begin
    opcode = chance(50) ? OP_POLICY_READ : OP_COUNTER_READ;
    args   = id_args(random_below(limit), chance(50) ? 32'h8000_0000 : 0);
  end
endfunction

// runs count random commands, sometimes two back to back
static task automatic random_commands(input int unsigned count, input int unsigned limit);
  logic [7:0] opcode;
  args_t args;
  cpl_t cpl;
  issued_t issued;
  int unsigned done = 0;
  while (done < count && !commands_stop) begin
    random_command(limit, opcode, args);
    cmd_push(opcode, args);
    if (chance(30) && commands.size() < 2) begin
      // a second command right behind, often into a retire
      random_command(limit, opcode, args);
      if (opcode == OP_POLICY_DELETE && args[0][PolicyIdWidth-1:0] == commands[0].cmd.args[0][PolicyIdWidth-1:0])
        opcode = OP_NOP;
      cmd_push(opcode, args);
    end
    while (commands.size() != 0) begin
      issued = commands[0];
      cmd_collect(cpl);
      close_batch_on(issued.cmd, cpl);
      done++;
    end
  end
endtask

// -----------------------------------------------------------------------------
// Random policies and lookups
// -----------------------------------------------------------------------------

// Random policies and lookups. The spread mix keeps every entry placeable with the
// reset tuples, the wildcard mix does not (see random_policy).
static task automatic random_policies_and_lookups(input bit spread);
  int unsigned policies = 150;
  int unsigned lookups = 3000;
  int unsigned id;
  cpl_t cpl;

  void'($value$plusargs("policies=%d", policies));
  void'($value$plusargs("lookups=%d", lookups));
  start_dut();
  set_traffic(60, 70);

  for (int unsigned added = 0; added < policies; added++) begin
    id = random_free_id(512);
    if (id == NumPolicies) continue;
    add_random(id, 16, spread, cpl, 1'b0);
    if (added % 25 == 24) begin
      if (ref_model::ref_batch_failed() || chance(20)) abort("abort a random batch");
      else commit("commit a random batch");
    end
  end
  if (ref_model::ref_batch_failed()) abort("abort the last batch");
  commit("commit the last batch");
  $display("%0d policies committed, %0d entries held", ref_live_ids.size(), ref_model::ref_entries_held());

  random_lookups(lookups, "random lookups");
  check(matched_results > lookups / 4 && no_match_results > lookups / 20, $sformatf(
        "weak stimulus: %0d matched and %0d unmatched results", matched_results, no_match_results));
  read_back_policies(512);
  foreach (ref_live_ids[k]) cmd_run(OP_COUNTER_READ, id_args(ref_live_ids[k]), cpl);
endtask

static task automatic test_random();
  random_policies_and_lookups(1'b1);
endtask

static task automatic test_random_wildcard();
  random_policies_and_lookups(1'b0);
endtask

// commands of every kind under full lookup load with random result backpressure
static task automatic test_churn();
  int unsigned count = 300;
  int unsigned limit = 192;

  void'($value$plusargs("commands=%d", count));
  start_dut();
  add_random_policies(40, 16);
  commit("commit seed policies");

  set_traffic(100, 70);
  start_feeders(6);
  commands_stop = 1'b0;
  random_commands(count, limit);
  if (ref_model::ref_batch_failed()) abort("abort the last failed batch");
  commit("commit the last batch");
  stop_feeders("churn traffic");

  $display("%0d policies live, %0d entries held, epoch %0d", ref_live_ids.size(),
           ref_model::ref_entries_held(), ref_model::ref_epoch());
  read_back_policies(limit);
  read_back_counters(limit);
endtask

// -----------------------------------------------------------------------------
// Reset
// -----------------------------------------------------------------------------

static task automatic test_reset_traffic();
  ref_policy_t old_policies[$];
  logic [31:0] data;
  sel_req_t req;
  cpl_t cpl;
  longint unsigned checked_before;
  longint unsigned matched_before;

  start_dut();
  for (int round = 0; round < 3; round++) begin
    add_random_policies(30, 16);
    commit("commit before reset");
    old_policies.delete();
    foreach (ref_live_ids[k]) old_policies.push_back(ref_model::ref_committed(ref_live_ids[k]));

    // commands still queued and lookups in flight when the reset hits
    set_traffic(100, 60);
    start_feeders(6);
    repeat (200 + random_below(800)) @(posedge clk);
    cmd_push(OP_POLICY_DELETE, id_args(0));
    cmd_push(OP_COMMIT, '0);
    push_random(100, 16);
    repeat (random_below(40)) @(posedge clk);
    reset_dut(2 + random_below(10));
    wait_init_done();
    repeat (200) @(posedge clk);
    feed_stop = 1'b1;
    @(posedge clk);
    drain($sformatf("traffic after reset %0d", round));

    // empty tables: every lookup misses, and nothing from before the reset is left
    reg_read(AddrEvqLevel, data);
    check(data == 0, $sformatf("round %0d: EVQ_LEVEL %0d after the reset", round, data));
    read_status(data);
    check(data == 32'h1, $sformatf("round %0d: STATUS 0x%08x after the reset", round, data));
    checked_before = checked[0] + checked[1];
    matched_before = matched_results;
    set_traffic(80, 80);
    foreach (old_policies[k]) begin
      req = random_request(ChannelOut);
      req.vrf = old_policies[k].selector.vrf;
      req.family = old_policies[k].selector.family;
      req.src_addr = address_step(req.family, old_policies[k].selector.src_lo, 0);
      req.dst_addr = address_step(req.family, old_policies[k].selector.dst_hi, 0);
      req.proto = old_policies[k].selector.proto;
      req.src_port = old_policies[k].selector.src_port_lo;
      req.dst_port = old_policies[k].selector.dst_port_hi;
      expect_lookup(old_policies[k].selector.dir == DIR_OUT ? ChannelOut : ChannelIn, req,
                    REASON_NO_MATCH, 0, $sformatf(
                    "round %0d: old policy %0d", round, old_policies[k].id));
    end
    random_lookups(200, "random lookups after reset");
    check(matched_results == matched_before && checked[0] + checked[1] > checked_before, $sformatf(
          "round %0d: matched results after the reset", round));
    for (int unsigned id = 0; id < 31; id++) cmd_run(OP_POLICY_READ, id_args(id), cpl);
    for (int unsigned id = 0; id < 31; id++) cmd_run(OP_COUNTER_READ, id_args(id), cpl);
    add_outbound_sas();
  end
  $display("%0d lookups lost in resets", dropped_at_reset);
  check(dropped_at_reset != 0, "no lookup was in flight at any reset");
endtask

// -----------------------------------------------------------------------------
// Throughput and latency
// -----------------------------------------------------------------------------

static task automatic test_throughput();
  int unsigned window = 20000;
  int unsigned max_window;
  longint unsigned accepted_before;
  longint unsigned accepted_in_window;
  int unsigned commits_before;
  real rate;
  bit commands_done = 1'b0;

  void'($value$plusargs("window=%d", window));
  max_window = 10 * window;
  start_dut();
  add_random_policies(40, 16);
  commit("commit seed policies");

  // both channels always valid, results always taken, commands running throughout
  set_traffic(100, 100);
  start_feeders(8);
  commands_stop = 1'b0;
  fork
    begin
      random_commands(1_000_000, 192);
      commands_done = 1'b1;
    end
  join_none
  repeat (500) @(posedge clk);

  @(negedge clk);
  accepted_before = accepted[0] + accepted[1];
  commits_before = ref_version;
  same_channel_accepts = 0;
  last_channel = 2;
  window_accepts_min = 4;
  check_alternation = 1'b1;
  measure_window = 1'b1;
  repeat (window) @(negedge clk);

  // How many commits finish in a fixed window depends on the random command mix, and a
  // commit's drain and retire can take most of the window, so the window runs on until
  // it holds two.
  while (ref_version - commits_before < 2 && window < max_window) begin
    @(negedge clk);
    window++;
  end
  measure_window = 1'b0;
  check_alternation = 1'b0;
  accepted_in_window = accepted[0] + accepted[1] - accepted_before;

  rate = real'(accepted_in_window) / real'(window);
  figure("cls_window_cycles", $sformatf("%0d", window));
  figure("cls_accept_rate", $sformatf("%.4f", rate));
  figure("cls_accept_min_in_4_cycles", $sformatf("%0d", window_accepts_min));
  figure("cls_commits_in_window", $sformatf("%0d", ref_version - commits_before));
  check(accepted_in_window >= 3 * (window / 4), $sformatf(
        "%0d lookups accepted in %0d cycles, below 3 in 4", accepted_in_window, window));
  check(window_accepts_min >= 3, $sformatf(
        "only %0d lookups in some 4 consecutive cycles with both channels valid", window_accepts_min
        ));
  check(same_channel_accepts == 0, $sformatf(
        "%0d accepts followed one from the same channel with both channels valid",
        same_channel_accepts
        ));
  check(ref_version - commits_before >= 2, "fewer than two commits in the window");

  commands_stop = 1'b1;
  wait (commands_done);
  stop_feeders("throughput traffic");
endtask

// A stalled result channel stops its own requests only, and the other channel then
// gets every lookup slot of the wheel.
static task automatic test_stall();
  int unsigned window = 2000;
  longint unsigned outbound_before;
  longint unsigned inbound_before;

  start_dut();
  add_random_policies(20, 8);
  commit("commit seed policies");

  set_traffic(100, 100);
  ob_sink.ready_percent = 0;
  start_feeders(8);
  repeat (300) @(posedge clk);
  @(negedge clk);
  outbound_before = accepted[ChannelOut];
  inbound_before  = accepted[ChannelIn];
  repeat (window) @(negedge clk);
  figure("cls_stall_outstanding", $sformatf("%0d", in_flight[ChannelOut].size()));
  check(in_flight[ChannelOut].size() == ResultFifoDepth, $sformatf(
        "%0d outbound lookups outstanding behind a stalled result channel, expected the %0d of its queue",
        in_flight[ChannelOut].size(), ResultFifoDepth));
  check(accepted[ChannelOut] == outbound_before, $sformatf(
        "%0d outbound lookups accepted with results stalled and %0d outstanding",
        accepted[ChannelOut] - outbound_before,
        in_flight[ChannelOut].size()
        ));
  check(accepted[ChannelIn] - inbound_before >= 3 * (window / 4), $sformatf(
        "%0d inbound lookups in %0d cycles next to a stalled outbound channel",
        accepted[ChannelIn] - inbound_before,
        window
        ));

  ob_sink.ready_percent = 100;
  stop_feeders("stall traffic");
endtask

static task automatic test_latency();
  int unsigned count = 600;

  void'($value$plusargs("lookups=%d", count));
  start_dut();
  add_random_policies(30, 16);
  commit("commit seed policies");

  // With the result channel ready every result comes exactly LookupLatency cycles
  // after acceptance, sparse or back to back.
  latency_min = '1;
  latency_max = 0;
  set_traffic(30, 100);
  random_lookups(count, "sparse lookups");
  set_traffic(100, 100);
  random_lookups(count, "back-to-back lookups");
  figure("cls_latency_min", $sformatf("%0d", latency_min));
  figure("cls_latency_max", $sformatf("%0d", latency_max));
  check(latency_min == LookupLatency && latency_max == LookupLatency, $sformatf(
        "latency %0d to %0d cycles with results ready, expected %0d",
        latency_min,
        latency_max,
        LookupLatency
        ));

  // with backpressure the scoreboard still checks every result that was due on time
  latency_max = 0;
  set_traffic(100, 50);
  random_lookups(count, "lookups with backpressure");
  figure("cls_latency_max_backpressure", $sformatf("%0d", latency_max));
endtask

// -----------------------------------------------------------------------------
// Fill
// -----------------------------------------------------------------------------

// a random host address of the family, IPv4 ones with zeros below
static function automatic logic [AddrWidth-1:0] random_host(input family_e family);
  logic [AddrWidth-1:0] address = '0;
  if (family == FAMILY_IPV4) return v4(random_word());
  for (int unsigned word = 0; word < AddrWidth / 32; word++) address[32*word+:32] = random_word();
  return address;
endfunction

// Policies with spread-out keys and a few entries each, like a large site-to-site
// configuration.
static function automatic ref_policy_t fill_policy(input int unsigned id,
                                                   input family_e family = FAMILY_IPV4);
  ref_policy_t policy = '0;
  logic [63:0] low;
  logic [63:0] high;
  int unsigned entries = 1 + random_below(15);
  logic [AddrWidth-1:0] block = ~(AddrWidth'('1) << 8);

  policy.present = 1'b1;
  policy.id = PolicyIdWidth'(id);
  policy.action = action_e'(random_below(3));
  policy.prio = PrioWidth'(random_word());
  policy.sa = outbound_sa(random_word() + random_word());
  policy.selector.dir = dir_e'(random_below(2));
  policy.selector.vrf = VrfWidth'(random_word());
  policy.selector.proto_any = chance(20);
  policy.selector.proto = chance(50) ? 8'd6 : 8'd17;
  policy.selector.family = family;
  policy.selector.src_lo = random_host(family);
  policy.selector.src_hi = policy.selector.src_lo;
  policy.selector.dst_lo = random_host(family);
  policy.selector.dst_hi = policy.selector.dst_lo;
  if (family == FAMILY_IPV4) begin
    policy.selector.src_hi = v4_top(v4_of(policy.selector.src_lo));
    policy.selector.dst_hi = v4_top(v4_of(policy.selector.dst_lo));
  end
  if (chance(30)) begin
    if (family == FAMILY_IPV4) block = ~(AddrWidth'('1) << (Ipv4Pad + 8));
    policy.selector.dst_lo = policy.selector.dst_lo & ~block;
    policy.selector.dst_hi = policy.selector.dst_lo | block;
  end
  policy.selector.src_port_hi = '1;
  range_of(PortWidth, entries, low, high);
  policy.selector.dst_port_lo = 16'(low) ^ 16'(random_below(16) << 12);
  policy.selector.dst_port_hi = 16'(high) ^ 16'(random_below(16) << 12);
  if (policy.selector.dst_port_lo > policy.selector.dst_port_hi || ref_model::ref_entry_count(
          policy.selector
      ) != entries) begin
    policy.selector.dst_port_lo = 16'(low);
    policy.selector.dst_port_hi = 16'(high);
  end
  return policy;
endfunction

// Adds batches of random policies until the first TABLE_FULL, and on to the target
// fill if that came earlier, so both the fill at the first refusal and the refusal
// rate below the target are measured. With +fill_stop=P the adds stop at P percent
// of the bank entries instead, which checks only that nothing is refused below P.
// Longest add, and the mean add over the adds made while the table held 80 % to 85 %
static function automatic void fill_add_time(input longint unsigned took, input int unsigned held,
                                      input int unsigned target, inout longint unsigned longest,
                                      inout int unsigned near_adds, inout longint unsigned near_cycles);
  if (took > longest) longest = took;
  if (held >= (ExpandedEntries * 80) / 100 && held < target) begin
    near_adds++;
    near_cycles += took;
  end
endfunction

static function automatic void fill_time_figures(input string name, input longint unsigned longest,
                                          input int unsigned near_adds,
                                          input longint unsigned near_cycles);
  figure({name, "_longest_add_cycles"}, $sformatf("%0d", longest));
  figure({name, "_cycles_per_add_80_to_85"}, near_adds == 0 ? "none" :
         $sformatf("%0d over %0d adds", near_cycles / near_adds, near_adds));
endfunction

static task automatic test_fill(input string name = "cls_fill", input family_e family = FAMILY_IPV4);
  int unsigned batch = 32;
  int unsigned stop_percent = 0;
  int unsigned stop_entries;
  int unsigned target = (ExpandedEntries * 85) / 100;
  int unsigned attempts = 0;
  int unsigned rejected = 0;
  int unsigned attempts_to_target = 0;
  int unsigned rejected_to_target = 0;
  int unsigned first_full = 0;
  bit full_seen = 1'b0;
  int unsigned next_id = 0;
  int unsigned committed_entries = 0;
  int unsigned batch_entries;
  int unsigned held;
  int unsigned entries;
  longint unsigned started;
  longint unsigned add_started;
  longint unsigned longest_add = 0, near_cycles = 0;
  int unsigned near_adds = 0;
  ref_policy_t pending[$];
  ref_policy_t placed[$];
  cpl_t cpl;
  bit failed;

  if (family == FAMILY_IPV6) require_dual_stack();
  void'($value$plusargs("fill_batch=%d", batch));
  void'($value$plusargs("fill_stop=%d", stop_percent));
  stop_entries = (ExpandedEntries * stop_percent) / 100;

  // Near capacity an add may walk many cuckoo moves, so allow far more than the
  // usual command time.
  if (!$value$plusargs("command_timeout=%d", command_timeout)) command_timeout = 500_000;
  start_dut();
  started = cycle;
  allow_table_full = 1'b1;

  // A batch with a TABLE_FULL is aborted and added again without the refused
  // policies, so only complete batches are committed.
  while (next_id < NumPolicies && (!full_seen || committed_entries < target) &&
         (stop_percent == 0 || committed_entries < stop_entries)) begin
    pending.delete();
    while (pending.size() < batch && next_id < NumPolicies)
    pending.push_back(fill_policy(next_id++, family));
    forever begin
      placed.delete();
      failed = 1'b0;
      batch_entries = 0;
      foreach (pending[k]) begin
        held = committed_entries + batch_entries;
        entries = int'(ref_model::ref_entry_count(pending[k].selector));
        add_started = cycle;
        add_run(pending[k], cpl);
        fill_add_time(cycle - add_started, held, target, longest_add, near_adds, near_cycles);
        attempts++;
        if (held < target) attempts_to_target++;
        if (cpl.code == CODE_TABLE_FULL) begin
          rejected++;
          if (held < target) rejected_to_target++;
          if (!full_seen) first_full = held;
          full_seen = 1'b1;
          failed = 1'b1;
        end else if (cpl.code == CODE_OK) begin
          placed.push_back(pending[k]);
          batch_entries += entries;
        end else begin
          note_error($sformatf("fill add of policy %0d: %s", pending[k].id, ref_model::code_text(cpl.code)));
        end
      end
      if (!failed) break;
      abort("abort a batch with a refused add");
      pending = placed;
    end
    commit("commit a fill batch");
    committed_entries += batch_entries;
    if (next_id % 256 == 0) begin
      $display("fill: %0d policies, %0d entries held, %0d of %0d adds refused, cycle %0d",
               ref_live_ids.size(), committed_entries, rejected, attempts, cycle - started);
    end
  end
  allow_table_full = 1'b0;

  held = committed_entries;
  check(held == ref_model::ref_entries_held(), $sformatf(
        "testbench counted %0d entries, the model %0d", held, ref_model::ref_entries_held()));
  $display("fill: %0d policies committed, %0d entries, %0d of %0d adds refused in %0d cycles",
           ref_live_ids.size(), held, rejected, attempts, cycle - started);
  if (stop_percent != 0) begin
    $display(
        "fill: stopped at %0d%% by +fill_stop, the first TABLE_FULL and the %0d%% target were not measured",
        stop_percent, 85);
    check(rejected == 0, $sformatf(
          "%0d of %0d adds refused below %0d entries", rejected, attempts, stop_entries));
  end else begin
    figure({name, "_first_full"}, full_seen ? $sformatf(
           "%.4f", real'(first_full) / real'(ExpandedEntries)) : "none");
    figure({name, "_reached"}, $sformatf("%.4f", real'(held) / real'(ExpandedEntries)));
    figure({name, "_rejected_below_target"}, $sformatf(
           "%.5f",
           attempts_to_target == 0 ? 0.0 : real'(rejected_to_target) / real'(attempts_to_target)
           ));
    fill_time_figures(name, longest_add, near_adds, near_cycles);
    check(held >= target, $sformatf(
          "filled %0d of %0d expanded entries, target %0d", held, ExpandedEntries, target));
    check(
        rejected_to_target * 1000 < attempts_to_target, $sformatf(
        "%0d of %0d adds refused below %0d entries", rejected_to_target, attempts_to_target, target
        ));
    check(full_seen, "no TABLE_FULL before the policy ids ran out");
  end

  // classification of a full table, sampled
  set_traffic(100, 90);
  random_lookups(300, "lookups on a full table");
endtask

// -----------------------------------------------------------------------------
// Result queue credit
// -----------------------------------------------------------------------------

localparam int unsigned StallRounds = 4;
localparam int unsigned StallFillLimit = 400;
localparam int unsigned StallHold = 120;
localparam int unsigned StallReleases = 4;
localparam int unsigned StallGap = 12;
localparam int unsigned StallSteady = 60;
localparam int unsigned StallRandom = 300;
localparam longint unsigned StallNone = '1;

static function automatic bit request_valid(input int unsigned channel);
  return channel == ChannelOut ? ob_req_valid : ib_req_valid;
endfunction

static function automatic bit request_taken(input int unsigned channel);
  return channel == ChannelOut ? ob_req_valid && ob_req_ready === 1'b1 :
      ib_req_valid && ib_req_ready === 1'b1;
endfunction

static function automatic bit result_leaves(input int unsigned channel);
  return channel == ChannelOut ? ob_res_valid === 1'b1 && ob_res_ready :
      ib_res_valid === 1'b1 && ib_res_ready;
endfunction

static function automatic void set_result_ready(input int unsigned channel,
                                                input int unsigned percent);
  if (channel == ChannelOut) ob_sink.ready_percent = percent;
  else ib_sink.ready_percent = percent;
endfunction

// the first cycle from first on that the wheel gives to a lookup
static function automatic longint unsigned lookup_cycle_from(input longint unsigned first);
  return first % 4 == maintenance_phase ? first + 1 : first;
endfunction

// One cycle of both channels against their queues' credit and the wheel. A lookup may
// be taken from a channel with 32 unanswered only if one of its results leaves in that
// cycle. Once the maintenance cycle is known, nothing is taken in it, and in each of the
// other three a channel that is valid and starts the cycle with fewer than 32 unanswered
// must be taken, unless the other channel is taken in its turn of the round robin.
static function automatic void stall_sample(input string what);
  bit fire[2];
  bit leave[2];
  bit room[2];
  bit lookup_cycle = maintenance_phase == NoPhase || cycle % 4 != maintenance_phase;
  string name;

  for (int unsigned channel = 0; channel < 2; channel++) begin
    fire[channel] = request_taken(channel);
    leave[channel] = result_leaves(channel);
    room[channel] = stall_outstanding[channel] < ResultFifoDepth;
  end

  for (int unsigned channel = 0; channel < 2; channel++) begin
    name = channel == ChannelOut ? "outbound" : "inbound";
    if (fire[channel] && !room[channel] && !leave[channel]) begin
      stall_rule_errors++;
      note_error($sformatf("%s: %s lookup taken in cycle %0d with %0d unanswered and no result leaving",
                           what, name, cycle, stall_outstanding[channel]));
    end
    if (maintenance_phase == NoPhase) continue;
    if (fire[channel] && !lookup_cycle) begin
      stall_rule_errors++;
      note_error($sformatf("%s: %s lookup taken in cycle %0d, the wheel's maintenance cycle",
                           what, name, cycle));
    end
    if (lookup_cycle && request_valid(channel) && room[channel] && !fire[channel] &&
        !(fire[1-channel] && stall_last_channel == channel)) begin
      stall_rule_errors++;
      note_error($sformatf("%s: %s lookup refused in cycle %0d with %0d unanswered, %s",
                           what, name, cycle, stall_outstanding[channel],
                           fire[1-channel] ? "the other channel was taken out of turn" :
                                             "no lookup taken"));
    end
  end

  for (int unsigned channel = 0; channel < 2; channel++) begin
    if (leave[channel]) begin
      stall_answered[channel]++;
      if (!room[channel]) stall_full_releases[channel]++;
      if (stall_outstanding[channel] == 0) begin
        stall_rule_errors++;
        note_error($sformatf("%s: result in cycle %0d with no lookup unanswered", what, cycle));
      end else begin
        stall_outstanding[channel]--;
      end
    end
    if (fire[channel]) begin
      stall_taken[channel]++;
      stall_outstanding[channel]++;
      stall_last_channel = channel;
    end
  end
endfunction

static task automatic stall_watch(input int unsigned cycles, input string what);
  repeat (cycles) begin
    @(negedge clk);
    stall_sample(what);
  end
endtask

// One channel's result ready is held low with both channels valid in every cycle. The
// stalled channel must take exactly 32 lookups, and the other one every cycle of the
// wheel but the maintenance cycle, which the hold shows. Ready then rises for one cycle
// at a time, aimed so that the cycle after the result leaves falls on each phase of the
// wheel in turn. The queue has room again from that cycle, so the stalled channel must be
// taken in the first lookup cycle from then on, which is the cycle after the result
// leaves or, when that is the maintenance cycle, the one after it. Its turn of the round
// robin has come, because the other channel took every lookup cycle of the hold. Rounds
// stall the outbound and the inbound channel in turn and end under random backpressure,
// and the scoreboard checks every result against the model.
static task automatic test_result_stall();
  int unsigned stalled;
  int unsigned other;
  int unsigned phase_cycles[4];
  int unsigned phase_taken[4];
  int unsigned idle_phase;
  int unsigned idle_phases;
  int unsigned resume_max = 0;
  longint unsigned release_at;
  longint unsigned resumed_at;
  longint unsigned latest;
  longint unsigned deadline;
  string what;

  start_dut();
  add_random_policies(20, 8);
  commit("commit seed policies");

  set_traffic(100, 100);
  stall_outstanding = '{0, 0};
  stall_last_channel = 2;
  maintenance_phase = NoPhase;
  start_feeders(8);

  for (int unsigned round = 0; round < StallRounds; round++) begin
    stalled = round % 2 == 0 ? ChannelOut : ChannelIn;
    other = 1 - stalled;
    what = $sformatf("round %0d, %s stalled", round, stalled == ChannelOut ? "outbound" : "inbound");

    // fill
    set_result_ready(stalled, 0);
    deadline = cycle + StallFillLimit;
    while (stall_outstanding[stalled] < ResultFifoDepth && cycle < deadline) begin
      stall_watch(1, {what, ", filling"});
    end

    // hold, and the wheel's maintenance cycle from the other channel's refusals
    phase_cycles = '{default: 0};
    phase_taken = '{default: 0};
    repeat (StallHold) begin
      @(negedge clk);
      if (request_valid(other)) begin
        phase_cycles[cycle%4]++;
        if (request_taken(other)) phase_taken[cycle%4]++;
      end
      stall_sample({what, ", held"});
    end
    check(stall_outstanding[stalled] == ResultFifoDepth, $sformatf(
          "%s: %0d lookups unanswered with result ready low, expected %0d", what,
          stall_outstanding[stalled], ResultFifoDepth));
    idle_phases = 0;
    idle_phase = NoPhase;
    for (int unsigned phase = 0; phase < 4; phase++) begin
      if (phase_taken[phase] == 0) begin
        idle_phases++;
        idle_phase = phase;
      end else if (phase_taken[phase] != phase_cycles[phase]) begin
        idle_phases = 4;
      end
    end
    if (idle_phases != 1 || phase_cycles[idle_phase] == 0) begin
      fail_now($sformatf(
               "%s: the other channel was taken in %0d %0d %0d %0d of %0d %0d %0d %0d cycles by cycle %% 4, expected all but one phase",
               what, phase_taken[0], phase_taken[1], phase_taken[2], phase_taken[3],
               phase_cycles[0], phase_cycles[1], phase_cycles[2], phase_cycles[3]));
    end
    if (maintenance_phase == NoPhase) begin
      maintenance_phase = idle_phase;
      figure("cls_result_stall_maintenance_phase", $sformatf("%0d", maintenance_phase));
    end
    check(idle_phase == maintenance_phase, $sformatf(
          "%s: the maintenance cycle moved from phase %0d to %0d", what, maintenance_phase,
          idle_phase));

    // One result leaves per release. The percentage is set between rising edges, so
    // ready is high in exactly the next cycle, chosen so that the cycle after it has
    // phase maintenance_phase + pulse.
    for (int unsigned pulse = 0; pulse < StallReleases; pulse++) begin
      while ((cycle + 2) % 4 != (maintenance_phase + pulse) % 4) stall_watch(1, {what, ", held"});
      set_result_ready(stalled, 100);
      @(negedge clk);
      set_result_ready(stalled, 0);
      release_at = cycle;
      check(result_leaves(stalled), $sformatf("%s: no result left in cycle %0d with ready high",
                                              what, cycle));
      resumed_at = request_taken(stalled) ? cycle : StallNone;
      stall_sample({what, ", released"});
      latest = lookup_cycle_from(release_at + 1);

      deadline = cycle + 16;
      while (resumed_at == StallNone && cycle < deadline) begin
        @(negedge clk);
        if (request_taken(stalled)) resumed_at = cycle;
        stall_sample({what, ", released"});
      end
      if (resumed_at == StallNone) begin
        note_error($sformatf("%s: no lookup taken within 16 cycles of the result in cycle %0d",
                             what, release_at));
      end else begin
        check(resumed_at <= latest, $sformatf(
              "%s: a result left in cycle %0d, the next lookup was taken in cycle %0d, expected by cycle %0d",
              what, release_at, resumed_at, latest));
        if (resumed_at - release_at > resume_max) resume_max = int'(resumed_at - release_at);
        $display("%s: result left in cycle %0d (phase %0d), lookup taken in cycle %0d", what,
                 release_at, release_at % 4, resumed_at);
      end

      // full again, and nothing more taken
      stall_watch(StallGap, {what, ", held again"});
      check(stall_outstanding[stalled] == ResultFifoDepth, $sformatf(
            "%s: %0d lookups unanswered after release %0d, expected %0d", what,
            stall_outstanding[stalled], pulse, ResultFifoDepth));
    end

    // flow, steady and then with random backpressure on both
    set_result_ready(stalled, 100);
    stall_watch(StallSteady, {what, ", ready high"});
    set_result_ready(stalled, 30);
    set_result_ready(other, 70);
    stall_watch(StallRandom, {what, ", backpressure"});
    set_traffic(100, 100);
    $display("%s: %0d and %0d lookups taken, %0d and %0d unanswered", what, stall_taken[0],
             stall_taken[1], stall_outstanding[0], stall_outstanding[1]);
  end

  // the feeders stop and every lookup taken is answered
  feed_stop = 1'b1;
  deadline = cycle + LookupTimeout;
  while ((backlog(ChannelOut) != 0 || backlog(ChannelIn) != 0 || stall_outstanding[0] != 0 ||
          stall_outstanding[1] != 0) && cycle < deadline) begin
    stall_watch(1, "drain");
  end
  drain("after the stall rounds");
  for (int unsigned channel = 0; channel < 2; channel++) begin
    check(stall_outstanding[channel] == 0 && stall_answered[channel] == stall_taken[channel] &&
          stall_taken[channel] == accepted[channel], $sformatf(
          "%s: %0d lookups taken, %0d answered, %0d accepted by the scoreboard",
          channel == ChannelOut ? "outbound" : "inbound", stall_taken[channel],
          stall_answered[channel], accepted[channel]));
    check(stall_full_releases[channel] >= StallRounds / 2 * StallReleases, $sformatf(
          "%s: %0d results left a full queue, expected at least %0d",
          channel == ChannelOut ? "outbound" : "inbound", stall_full_releases[channel],
          StallRounds / 2 * StallReleases));
  end
  check(stall_rule_errors == 0, $sformatf("%0d cycles broke the queues' credit or the wheel",
                                          stall_rule_errors));
  figure("cls_result_stall_full_releases", $sformatf("%0d %0d", stall_full_releases[0],
                                                     stall_full_releases[1]));
  figure("cls_result_stall_resume_max", $sformatf("%0d", resume_max));
endtask
