// The first cycle every channel accepts after a reset, and a reset in mid-traffic

// Every channel has a request on offer through each reset and sweep, and every result
// channel is always ready, so the cycle of each first transfer and result is fixed.
static task automatic init_start_streams();
  host.max_delay = 0;
  ob_sink.ready_percent = 100;
  ib_sink.ready_percent = 100;
  crypto.sa_ready_percent = 100;
  crypto.rsp_ready_percent = 100;
  crypto.commit_percent = 100;
  crypto.auto_hold = 1'b0;
  sa_driver.valid_percent = 100;
  sa_driver.keep_on_reset = 1'b1;
  direct_requests = 1'b1;
  init_draining = 1'b0;
  init_stream = 1'b1;
  init_watch = 1'b1;
endtask

// Every request on offer is taken before its channel goes quiet, and every answer arrives.
static task automatic init_stop_streams();
  longint unsigned deadline;
  init_draining = 1'b1;
  sa_driver.flush();
  crypto.directed.delete();
  deadline = cycle + 4096;
  while ((ob_direct_valid || ib_direct_valid || sa_driver.backlog() != 0 ||
          crypto.backlog() != 0 || init_ob_wait.size() != 0 || init_ib_wait.size() != 0 ||
          init_sa_wait.size() != 0 || init_commit_wait.size() != 0) && cycle < deadline) begin
    @(posedge clk);
  end
  check(init_ob_wait.size() + init_ib_wait.size() + init_sa_wait.size() == 0, $sformatf(
        "%0d outbound, %0d inbound and %0d SA requests without a result at the end",
        init_ob_wait.size(),
        init_ib_wait.size(),
        init_sa_wait.size()
        ));
  check(init_commit_wait.size() == 0 && crypto.backlog() == 0, $sformatf(
        "%0d commits without a response at the end, %0d in the crypto engine model",
        init_commit_wait.size(),
        crypto.backlog()
        ));
  init_stream = 1'b0;
  init_watch = 1'b0;
  direct_requests = 1'b0;
endtask

// Polls STATUS back to back until INIT_DONE, then waits out the checked window and the
// first answers, and judges the round.
static task automatic init_round_end(input int unsigned round, input string what);
  longint unsigned done_cycle;
  int unsigned gap;
  int unsigned misses;
  bit [1:0] last;
  longint unsigned first_lookup;
  longint unsigned expected_lookup;

  wait_init_done(done_cycle);
  while (!init_released || cycle < init_ready_at + InitWindow + LookupLatency + 8) begin
    @(posedge clk);
  end

  check(init_window_seen == InitWindow, $sformatf(
        "round %0d: %0d cycles of the window seen, reset during it?", round, init_window_seen));
  check(init_first_sa == init_ready_at, $sformatf(
        "round %0d (%s): first SA check taken in cycle %0d, the sweep ended before cycle %0d",
        round,
        what,
        init_first_sa,
        init_ready_at
        ));
  check(init_first_commit == init_ready_at, $sformatf(
        "round %0d (%s): first commit taken in cycle %0d, the sweep ended before cycle %0d",
        round,
        what,
        init_first_commit,
        init_ready_at
        ));

  // The wheel leaves one cycle in four to maintenance, at a fixed phase, and the selector
  // channels alternate in the others.
  gap = InitWindow;
  for (int unsigned k = 0; k < 4; k++) begin
    if (init_window_fires[k] == 2'b00) begin
      if (gap == InitWindow) gap = k;
      else note_error($sformatf("round %0d: cycles %0d and %0d after the sweep both idle", round,
                                gap, k));
    end
  end
  if (gap == InitWindow) begin
    note_error($sformatf("round %0d: lookups taken in each of the first four cycles after the sweep",
                         round));
  end else begin
    misses = 0;
    last = 2'b00;
    for (int unsigned k = 0; k < InitWindow; k++) begin
      if ((init_window_fires[k] != 2'b00) != ((k + 4 - gap) % 4 != 0) ||
          init_window_fires[k] == 2'b11) begin
        misses++;
        if (misses <= 4) begin
          note_error($sformatf(
                     "round %0d: cycle %0d after the sweep took %b (inbound, outbound), maintenance every fourth cycle from %0d",
                     round,
                     k,
                     init_window_fires[k],
                     gap
                     ));
        end
      end
      if (init_window_fires[k] != 2'b00) begin
        if (init_window_fires[k] == last) begin
          note_error($sformatf("round %0d: cycle %0d after the sweep took the channel of the previous lookup again",
                               round, k));
        end
        last = init_window_fires[k];
      end
    end
    first_lookup = init_first_ob < init_first_ib ? init_first_ob : init_first_ib;
    expected_lookup = init_ready_at + (gap == 0 ? 1 : 0);
    check(first_lookup == expected_lookup, $sformatf(
          "round %0d (%s): first lookup taken in cycle %0d, the first cycle after the sweep that the wheel allows is %0d",
          round,
          what,
          first_lookup,
          expected_lookup
          ));
  end

  check(init_first_done_ar != NoCycle, $sformatf("round %0d: no STATUS read showed INIT_DONE",
                                                 round));
  check(init_first_ar == init_high_edge + 1, $sformatf(
        "round %0d (%s): first read taken in cycle %0d, the block leaves reset before cycle %0d",
        round,
        what,
        init_first_ar,
        init_high_edge + 1
        ));

  // The release and the sweep each on their own. The read port gives the cycle the block
  // left reset, and the sweep is measured from there to the first cycle the SA and commit
  // channels show ready, so a late release cannot hide behind a short sweep.
  check(init_early_ar == NoCycle, $sformatf(
        "round %0d (%s): read taken in cycle %0d, before the second rising edge that sees rst_ni high",
        round, what, init_early_ar));
  if (init_first_ar == NoCycle) begin
    note_error($sformatf("round %0d (%s): no read taken after the release, so the sweep is not measured",
                         round, what));
  end else begin
    check(init_sa_ready_at == init_first_ar + SweepRows, $sformatf(
          "round %0d (%s): sa_req_ready_o first high %0d cycles after the block left reset, the sweep takes %0d",
          round, what, longint'(init_sa_ready_at) - longint'(init_first_ar), SweepRows));
    check(init_commit_ready_at == init_first_ar + SweepRows, $sformatf(
          "round %0d (%s): commit_req_ready_o first high %0d cycles after the block left reset, the sweep takes %0d",
          round, what, longint'(init_commit_ready_at) - longint'(init_first_ar), SweepRows));
    check(init_last_clear_ar == NoCycle || init_last_clear_ar < init_first_ar + SweepRows, $sformatf(
          "round %0d (%s): STATUS read taken %0d cycles after the block left reset shows INIT_DONE clear, the sweep takes %0d",
          round, what, init_last_clear_ar - init_first_ar, SweepRows));
    check(init_first_done_r != NoCycle && init_first_done_r >= init_first_ar + SweepRows, $sformatf(
          "round %0d (%s): STATUS read answered %0d cycles after the block left reset shows INIT_DONE, the sweep takes %0d",
          round, what, longint'(init_first_done_r) - longint'(init_first_ar), SweepRows));
  end

  $display(
      "round %0d (%s): sweep ends before cycle %0d, %0d cycles after the first edge that saw rst_ni high; first read taken %0d cycles after that edge; first transfers at +%0d (SA), +%0d (commit), +%0d (outbound), +%0d (inbound), maintenance at phase %0d; last STATUS read with INIT_DONE clear taken at %0d, first with it set taken at %0d and answered at %0d",
      round, what, init_ready_at, init_ready_at - init_high_edge, init_first_ar - init_high_edge,
      init_first_sa - init_ready_at,
      init_first_commit - init_ready_at, init_first_ob - init_ready_at,
      init_first_ib - init_ready_at, gap, longint'(init_last_clear_ar) - longint'(init_ready_at),
      longint'(init_first_done_ar) - longint'(init_ready_at),
      longint'(init_first_done_r) - longint'(init_ready_at));
endtask

// Valid is held on all four request channels through three resets: released on a rising
// edge, asserted and released between edges, and cut again half-way through the sweep.
static task automatic test_init_ready_cycle();
  logic [31:0] status;

  init_start_streams();

  reset_dut();
  init_round_end(0, "released on an edge");

  @(posedge clk);
  #0.4 rst_n = 1'b0;
  repeat (5) @(posedge clk);
  #0.9 rst_n = 1'b1;
  // The host model's tasks start just after a rising edge.
  @(posedge clk);
  init_round_end(1, "released between edges");

  reset_dut();
  reg_read(AddrStatus, status);
  check(status === 0, $sformatf("STATUS 0x%08x at the start of the sweep", status));
  repeat (SweepRows / 2) @(posedge clk);
  check(init_first_sa == NoCycle && init_first_commit == NoCycle && init_first_ob == NoCycle &&
        init_first_ib == NoCycle, "a request taken half-way through the sweep");
  #0.6 rst_n = 1'b0;
  repeat (3) @(posedge clk);
  rst_n <= 1'b1;
  init_round_end(2, "sweep cut by a second reset");

  init_stop_streams();
endtask

// Traffic on every channel meets policies, an inbound SA and ENGINE_SYNC, and a reset
// at a random point between edges. After it nothing from before may answer, and every
// answer must come from empty tables, exactly on time.
static task automatic test_init_reset_traffic();
  evq_words_t entry;
  int unsigned matched_before;
  int unsigned passed_before;
  int unsigned committed_before;
  logic [15:0] tag;

  init_start_streams();
  reset_dut();
  init_round_end(0, "first sweep");

  for (int unsigned round = 1; round <= 3; round++) begin
    tag = 16'(16'h0e00 + 16 * round);
    matched_before = init_matched;
    passed_before = init_passed;
    committed_before = init_committed;

    // state that the reset must clear
    init_clean_commit_until = cycle;
    run_command(OP_ENGINE_SYNC, tag, '0, CODE_OK, "ENGINE_SYNC", entry);
    init_clean_sa_until = cycle;
    run_command(OP_SA_ADD, tag + 1, sa_add_args(InitSaIndex, 1'b1), CODE_OK, "SA_ADD", entry);
    check(entry[2][21:0] == 22'(InitSa), $sformatf(
          "round %0d: SA_ADD returned handle 0x%06x, expected 0x%06x", round, entry[2][21:0],
          22'(InitSa)));
    run_command(OP_POLICY_ADD, tag + 2, policy_args(12'd7, ACTION_DISCARD), CODE_OK, "POLICY_ADD",
                entry);
    init_clean_sel_until = cycle;
    run_command(OP_COMMIT, tag + 3, '0, CODE_OK, "COMMIT", entry);
    repeat (40 + random_below(400)) @(posedge clk);
    check(init_matched > matched_before && init_passed > passed_before &&
          init_committed > committed_before, $sformatf(
          "round %0d: before the reset %0d lookups matched, %0d checks passed, %0d commits recorded",
          round,
          init_matched - matched_before,
          init_passed - passed_before,
          init_committed - committed_before
          ));

    // commands waiting at the reset never complete
    for (int unsigned k = 0; k < 3; k++) push_expect(OP_NOP, tag + 4 + 16'(k));
    #(0.1 + 0.2 * real'(random_below(5))) rst_n = 1'b0;
    repeat (2 + random_below(8)) @(posedge clk);
    if (random_below(2) == 0) rst_n <= 1'b1;
    else begin
      #(0.3 * real'(1 + random_below(3))) rst_n = 1'b1;
      @(posedge clk);
    end
    init_round_end(round, "reset in traffic");

    expect_reg(AddrEvqLevel, 0, $sformatf("EVQ_LEVEL after reset %0d", round));
    expect_reg(AddrCmdqLevel, 0, $sformatf("CMDQ_LEVEL after reset %0d", round));
    expect_reg(AddrStatus, StatusIdle, $sformatf("STATUS after reset %0d", round));
  end

  init_stop_streams();
  $display("before the resets: %0d lookups matched, %0d checks passed, %0d commits recorded",
           init_matched, init_passed, init_committed);
endtask
