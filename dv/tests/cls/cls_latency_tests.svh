// Lookup latency while the maintenance slots add, move and delete entries in groups and the stash

// Policies of one masked key under a wildcard tuple, half of each direction. A group holds
// GroupLimit entries of a key, so the rest of a round goes to the stash.
static function automatic ref_policy_t crowded_policy(input int unsigned id);
  ref_policy_t policy = wide_policy(id, dir_e'(id % 2), 0, ACTION_BYPASS, 1 + id);
  policy.selector.dst_port_lo = 16'(1000 + id);
  policy.selector.dst_port_hi = 16'(1000 + id);
  return policy;
endfunction

// Both channels are valid in every cycle and every result is taken at once, so every result
// is due exactly LookupLatency cycles after its lookup, and the scoreboard fails any other.
// Each round adds 24 crowded policies, commits them, deletes the previous round's and commits
// again, while the lookups aim at the live ones.
static task automatic test_latency_maint();
  lens_t any_key = lens_of(0, 0, 0, 0, 0);
  lens_t host = lens_of(AddrWidth, AddrWidth, 1, PortWidth, PortWidth);
  int unsigned rounds = 6;
  int unsigned base;
  int unsigned stashed = 0;
  longint unsigned results_before;
  longint unsigned on_time_before;
  longint unsigned accepted_before;
  longint unsigned start_cycle;
  longint unsigned window;
  longint unsigned results_in_window;
  longint unsigned on_time_in_window;
  cpl_t cpl;

  void'($value$plusargs("rounds=%d", rounds));
  start_dut();
  cmd_expect(OP_TUPLE_SET, tuple_set_args(0, any_key, 64'h1, 64'h2), CODE_OK, "wildcard tuple");
  for (int unsigned t = 1; t < NumTuples; t++) begin
    cmd_expect(OP_TUPLE_SET, tuple_set_args(t, host, 64'(2 * t + 1), 64'(2 * t + 2)), CODE_OK,
               "host tuple");
  end

  set_traffic(100, 100);
  start_feeders(8);
  repeat (200) @(posedge clk);

  @(negedge clk);
  results_before = results[0] + results[1];
  on_time_before = on_time[0] + on_time[1];
  accepted_before = accepted[0] + accepted[1];
  start_cycle = cycle;
  window_accepts_min = 4;
  same_channel_accepts = 0;
  last_channel = 2;
  measure_window = 1'b1;
  check_alternation = 1'b1;

  // The host model's tasks start just after a rising edge.
  @(posedge clk);

  for (int unsigned round = 0; round < rounds; round++) begin
    base = 200 + 24 * (round % 2);
    for (int unsigned k = 0; k < 24; k++) begin
      add_expect(crowded_policy(base + k), CODE_OK, $sformatf("round %0d, crowded policy %0d",
                                                              round, k), cpl);
      stashed += cpl.data[2];
    end
    commit($sformatf("round %0d, adds", round));
    repeat (300) @(posedge clk);
    if (round != 0) begin
      for (int unsigned k = 0; k < 24; k++) begin
        cmd_expect(OP_POLICY_DELETE, id_args(200 + 24 * ((round - 1) % 2) + k), CODE_OK,
                   $sformatf("round %0d, delete of the previous round", round));
      end
      commit($sformatf("round %0d, deletes", round));
    end
    repeat (300) @(posedge clk);
  end

  @(negedge clk);
  measure_window = 1'b0;
  check_alternation = 1'b0;
  window = cycle - start_cycle;
  stop_feeders("lookups under maintenance");

  // results of lookups accepted in the window, all of them checked by now
  results_in_window = results[0] + results[1] - results_before;
  on_time_in_window = on_time[0] + on_time[1] - on_time_before;
  figure("cls_latency_maint_cycles", $sformatf("%0d", window));
  figure("cls_latency_maint_results", $sformatf("%0d", results_in_window));
  figure("cls_latency_maint_stash_entries_added", $sformatf("%0d", stashed));
  check(on_time_in_window == results_in_window, $sformatf(
        "%0d of %0d results exactly %0d cycles after their lookups",
        on_time_in_window,
        results_in_window,
        LookupLatency
        ));
  check(latency_min == LookupLatency && latency_max == LookupLatency, $sformatf(
        "latency %0d to %0d cycles with results always ready", latency_min, latency_max));
  check(window_accepts_min >= 3, $sformatf(
        "only %0d lookups in some 4 consecutive cycles with both channels valid", window_accepts_min));
  check(same_channel_accepts == 0, $sformatf(
        "%0d accepts followed one from the same channel with both channels valid",
        same_channel_accepts));
  check(accepted[0] + accepted[1] - accepted_before >= 3 * (window / 4), $sformatf(
        "%0d lookups accepted in %0d cycles", accepted[0] + accepted[1] - accepted_before, window));
  check(stashed >= 24, $sformatf("only %0d entries went to the stash", stashed));
endtask
