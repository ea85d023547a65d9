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
