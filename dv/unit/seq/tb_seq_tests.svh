// Test cases of tb_seq

  // the next count allocation slots from two cycles ahead
  function automatic void alloc_burst(input sa_handle_t handle, input int unsigned count,
                                      input int unsigned length = 100);
    longint unsigned target = cycle + 2;
    while (alloc_script.size() != 0 && alloc_script[$].cycle >= target) target++;
    while (count != 0) begin
      if (phase_at(target) != 2'd0) begin
        alloc_at(target, handle, length);
        count--;
      end
      target++;
    end
  endfunction

  task automatic run_until_commits(input longint unsigned count, input int unsigned limit);
    longint unsigned goal = count_commits + count;
    int unsigned waited = 0;
    while (count_commits < goal) begin
      step(1);
      waited++;
      if (waited > limit)
        fail_now($sformatf("only %0d of %0d commits accepted", count - (goal - count_commits), count
                 ));
    end
  endtask

  task automatic wait_quiet_commits();
    int unsigned waited = 0;
    while (commit_script.size() != 0 || commit_valid || commit_pending.size() != 0) begin
      step(1);
      waited++;
      if (waited > 20000) fail_now("commits did not drain");
    end
  endtask

  function automatic void stop_random();
    random_alloc_rate   = 0;
    random_commit_depth = 0;
    random_check_rate   = 0;
  endfunction

  // -------------------------------------------------------------------------
  // Allocations on one SA in update slots t, t+1, t+2 and t+4, then every gap
  // -------------------------------------------------------------------------

  task automatic test_alloc_gap();
    sa_handle_t      first;
    sa_handle_t      second;
    sa_handle_t      third;
    longint unsigned start;
    start_test();
    sync_engine();
    add_sa(5, 1'b0, 1'b0, no_limits(), first);
    add_sa(9000, 1'b0, 1'b1, no_limits(), second);
    add_sa(NumSas - 1, 1'b0, 1'b0, no_limits(), third);

    // t at phase 1, so t+3 is the phase 0 cycle between
    for (int round = 0; round < 40; round++) begin
      start = slot_at(2'd1, 2 + random_below(12));
      alloc_at(start, first, 64 + random_below(64));
      alloc_at(start + 1, first, 64 + random_below(64));
      alloc_at(start + 2, first, 64 + random_below(64));
      alloc_at(start + 4, first, 64 + random_below(64));
      if (chance(50)) alloc_at(start + 5, second);
      wait_quiet();
    end
    expect_alloc_count(5, 160);
    check_row(5);

    // two allocations on one SA at every distance, other SAs in the slots between
    for (int gap = 1; gap <= 24; gap++) begin
      for (int first_phase = 1; first_phase <= 3; first_phase++) begin
        start = slot_at(2'(first_phase), 2);
        if (phase_at(start + gap) == 2'd0) continue;
        alloc_at(start, first);
        for (longint unsigned between = start + 1; between < start + gap; between++) begin
          if (phase_at(between) != 2'd0 && chance(60))
            alloc_at(between, chance(50) ? second : third);
        end
        alloc_at(start + gap, first);
        wait_quiet();
      end
    end

    // random bursts on all three
    for (int round = 0; round < 60; round++) begin
      start = slot_at(2'd1, 2);
      for (longint unsigned target = start; target < start + 16; target++) begin
        if (phase_at(target) != 2'd0 && chance(70)) begin
          case (random_below(
              3
          ))
            0: alloc_at(target, first);
            1: alloc_at(target, second);
            default: alloc_at(target, third);
          endcase
        end
      end
      wait_quiet();
    end
    check_row(5);
    check_row(9000);
    check_row(NumSas - 1);
    finish_checks();
  endtask

  // -------------------------------------------------------------------------
  // Allocations at every allocation slot for thousands of cycles
  // -------------------------------------------------------------------------

  task automatic test_alloc_stream();
    sa_handle_t      first;
    sa_handle_t      second;
    sa_handle_t      third;
    sa_handle_t      inbound;
    longint unsigned allocs_before;
    start_test();
    sync_engine();
    add_sa(17, 1'b0, 1'b0, no_limits(), first);
    add_sa(18, 1'b0, 1'b1, no_limits(), second);
    add_sa(4000, 1'b0, 1'b0, no_limits(), third);
    add_sa(4001, 1'b1, 1'b0, no_limits(), inbound);

    // commits and checks on another SA meanwhile
    commit_pool = {inbound};
    check_pool = {4001};
    random_commit_depth = 2;
    commit_rate = 60;
    random_check_rate = 30;
    evt_taken_rate = 70;

    // one SA
    alloc_pool = {first};
    random_alloc_rate = 100;
    allocs_before = count_allocs;
    step(8000);
    stop_random();
    wait_quiet();
    if (count_allocs - allocs_before < 5990)
      note_error($sformatf("only %0d allocations in 8000 cycles", count_allocs - allocs_before));
    check_row(17);

    // two, then three SAs
    alloc_pool = {first, second};
    random_alloc_rate = 100;
    random_commit_depth = 2;
    random_check_rate = 30;
    step(4000);
    alloc_pool = {first, second, third};
    step(4000);
    stop_random();
    wait_quiet();
    $display("numbers issued: %0d, %0d, %0d", row_of(17).seq, row_of(18).seq, row_of(4000).seq);
    check_row(17);
    check_row(18);
    check_row(4000);
    check_row(4001);
    finish_checks();
  endtask

  // -------------------------------------------------------------------------
  // Commits on one SA back to back, with checks between
  // -------------------------------------------------------------------------

  task automatic test_commit_stream();
    sa_handle_t first;
    sa_handle_t second;
    sa_handle_t third;
    logic [63:0] top;
    start_test();
    sync_engine();
    add_sa(100, 1'b1, 1'b0, no_limits(), first);
    add_sa(101, 1'b1, 1'b1, no_limits(), second);

    // one SA, every cycle, responses always taken
    commit_pool = {first};
    check_pool = {100};
    random_commit_depth = 4;
    commit_rate = 100;
    commit_ready_rate = 100;
    result_ready_rate = 90;
    random_check_rate = 70;
    run_until_commits(3000, 60000);

    // two SAs with response backpressure
    commit_pool = {first, second};
    check_pool = {100, 101};
    commit_rate = 90;
    commit_ready_rate = 50;
    run_until_commits(3000, 120000);
    stop_random();
    wait_quiet();

    // the same number twice in a row, and numbers still in flight
    commit_rate = 100;
    commit_ready_rate = 100;
    for (int round = 0; round < 50; round++) begin
      top = row_of(100).seq;
      commit_now(first, top + 1);
      commit_now(first, top + 1);
      commit_now(first, top + 3);
      commit_now(first, top + 2);
      commit_now(first, top + 3);
      commit_now(first, top + 2);
      commit_now(first, top + 3 - WindowSize);
      commit_now(first, top + 4 - WindowSize);
      commit_now(first, top + 4, 1'b0);
      push_check(100, 32'(top + 1));
      push_check(100, 32'(top + 4));
      wait_quiet();
      expect_check(100, 32'(top + 3), VERDICT_REPLAY, top + 3);
      expect_check(100, 32'(top + 4), VERDICT_PASS, top + 4);
      expect_check(100, 32'(top + 4 - WindowSize), VERDICT_REPLAY, top + 4 - WindowSize);
      wait_quiet();
    end

    // one number committed twice at every spacing, with allocations taking slots elsewhere
    add_sa(102, 1'b0, 1'b0, no_limits(), third);
    alloc_pool = {third};
    for (int load = 0; load <= 100; load += 50) begin
      random_alloc_rate = load;
      for (int gap = 0; gap <= 20; gap++) begin
        top = row_of(101).seq;
        commit_now(second, top + 1);
        step(gap);
        commit_now(second, top + 1);
        commit_now(second, top + 2);
        step(gap / 2);
        commit_now(second, top + 2);
        wait_quiet_commits();
      end
    end
    random_alloc_rate = 0;
    wait_quiet();

    // a check accepted in the cycle after a commit's response sees the commit
    for (int round = 0; round < 40; round++) begin
      top = row_of(101).seq;
      commit_ready_rate = 100;
      commit_now(second, top + 2);
      while (commit_pending.size() != 0 || commit_script.size() != 0 || commit_valid) step(1);
      expect_check(101, 32'(top + 2), VERDICT_REPLAY, top + 2);
      expect_check(101, 32'(top + 1), VERDICT_PASS, top + 1);
      wait_quiet();
    end
    check_row(100);
    check_row(101);
    finish_checks();
  endtask

  // -------------------------------------------------------------------------
  // The low 32 bits wrapping at the window crossing
  // -------------------------------------------------------------------------

  task automatic test_esn_wrap();
    sa_handle_t crossing;
    sa_handle_t plain;
    sa_handle_t fresh;
    sa_handle_t high;
    sa_handle_t walker;
    start_test();
    sync_engine();
    add_sa(200, 1'b1, 1'b1, no_limits(), crossing);
    add_sa(201, 1'b1, 1'b0, no_limits(), plain);
    add_sa(202, 1'b1, 1'b1, no_limits(), fresh);
    add_sa(203, 1'b1, 1'b1, no_limits(), high);
    add_sa(204, 1'b1, 1'b1, no_limits(), walker);

    // T = 0xffff_ff00, Tl >= W - 1
    commit_now(crossing, 64'h0000_0000_ffff_ff00);
    wait_quiet();
    expect_check(200, 32'hffff_ff00, VERDICT_REPLAY, 64'h0000_0000_ffff_ff00);
    expect_check(200, 32'hffff_fe01, VERDICT_PASS, 64'h0000_0000_ffff_fe01);
    expect_check(200, 32'hffff_fe00, VERDICT_PASS, 64'h0000_0001_ffff_fe00);
    expect_check(200, 32'h0000_0010, VERDICT_PASS, 64'h0000_0001_0000_0010);
    wait_quiet();

    // across the crossing, then Tl < W - 1
    commit_now(crossing, 64'h0000_0000_ffff_ffff);
    commit_now(crossing, 64'h0000_0001_0000_0000);
    commit_now(crossing, 64'h0000_0001_0000_0010);
    commit_now(crossing, 64'h0000_0001_0000_0000);
    commit_now(crossing, 64'h0000_0000_ffff_ff00);
    wait_quiet();
    expect_check(200, 32'hffff_ffff, VERDICT_REPLAY, 64'h0000_0000_ffff_ffff);
    expect_check(200, 32'hffff_fff0, VERDICT_PASS, 64'h0000_0000_ffff_fff0);
    expect_check(200, 32'hffff_ff11, VERDICT_PASS, 64'h0000_0000_ffff_ff11);
    expect_check(200, 32'hffff_ff10, VERDICT_PASS, 64'h0000_0001_ffff_ff10);
    expect_check(200, 32'h0000_0000, VERDICT_REPLAY, 64'h0000_0001_0000_0000);
    expect_check(200, 32'h0000_0005, VERDICT_PASS, 64'h0000_0001_0000_0005);
    expect_check(200, 32'h0000_0011, VERDICT_PASS, 64'h0000_0001_0000_0011);
    wait_quiet();

    // T = 0: the inferred high half would be -1
    expect_check(202, 32'hffff_fff0, VERDICT_TOO_OLD, 0);
    expect_check(202, 32'h0000_0000, VERDICT_REPLAY, 0);
    expect_check(202, 32'h0000_0001, VERDICT_PASS, 1);

    // Th = 2^32-1: the inferred high half would be 2^32
    commit_now(high, 64'hffff_ffff_0000_1000);
    wait_quiet();
    expect_check(203, 32'h0000_0f00, VERDICT_TOO_OLD, 0);
    expect_check(203, 32'h0000_0f01, VERDICT_PASS, 64'hffff_ffff_0000_0f01);
    expect_check(203, 32'h0000_1000, VERDICT_REPLAY, 64'hffff_ffff_0000_1000);
    expect_check(203, 32'hffff_ffff, VERDICT_PASS, 64'hffff_ffff_ffff_ffff);

    // without ESN nothing wraps
    commit_now(plain, 64'h0000_0000_ffff_fff0);
    wait_quiet();
    expect_check(201, 32'h0000_0005, VERDICT_TOO_OLD, 0);
    expect_check(201, 32'hffff_fff0, VERDICT_REPLAY, 64'hffff_fff0);
    expect_check(201, 32'hffff_fff1, VERDICT_PASS, 64'hffff_fff1);
    expect_check(201, 32'hffff_fef1, VERDICT_PASS, 64'hffff_fef1);
    expect_check(201, 32'hffff_fef0, VERDICT_TOO_OLD, 0);
    wait_quiet();
    commit_now(plain, 64'h0000_0000_ffff_ffff);
    commit_now(plain, 64'h0000_0000_ffff_ffff);
    commit_now(plain, 64'h0000_0000_ffff_fef0);
    wait_quiet();
    expect_check(201, 32'hffff_ffff, VERDICT_REPLAY, 64'hffff_ffff);
    expect_check(201, 32'h0000_0000, VERDICT_TOO_OLD, 0);
    wait_quiet();

    // random commits and checks walking across the crossing with response backpressure
    commit_now(walker, 64'h0000_0000_ffff_fe00);
    wait_quiet();
    commit_pool = {walker};
    check_pool = {204};
    random_commit_depth = 3;
    random_check_rate = 80;
    commit_ready_rate = 60;
    commit_rate = 90;
    while (row_of(
        204
    ).seq < 64'h0000_0001_0000_0400) begin
      step(100);
      if (cycle > cycle_limit / 2) fail_now("the window top never crossed the crossing");
    end
    stop_random();
    wait_quiet();
    check_row(200);
    check_row(204);
    finish_checks();
  endtask

  // -------------------------------------------------------------------------
  // Exhaustion: hard sequence-number limits without and with ESN
  // -------------------------------------------------------------------------

  task automatic test_exhaust();
    sa_handle_t plain;
    sa_handle_t extended;
    sa_handle_t single;
    sa_handle_t inbound;
    sa_handle_t top_end;
    sa_limits_t limits = '0;
    start_test();
    sync_engine();
    limits.hard_seq = 20;
    add_sa(300, 1'b0, 1'b0, limits, plain);
    add_sa(301, 1'b0, 1'b1, limits, extended);
    limits.hard_seq = 1;
    add_sa(302, 1'b0, 1'b0, limits, single);
    limits.hard_seq = 64'h0000_0001_0000_0000;
    add_sa(303, 1'b1, 1'b1, limits, inbound);
    add_sa(304, 1'b1, 1'b0, no_limits(), top_end);

    // number L is issued, then the SA is stopped
    alloc_burst(plain, 30);
    wait_quiet();
    alloc_burst(extended, 30);
    wait_quiet();
    alloc_burst(single, 4);
    wait_quiet();
    expect_alloc_count(300, 20);
    expect_alloc_count(301, 20);
    expect_alloc_count(302, 1);
    check_row(300);
    check_row(301);
    check_row(302);

    // inbound: the window top reaching 2^32 stops an ESN SA
    commit_now(inbound, 64'h0000_0000_ffff_fff0);
    commit_now(inbound, 64'h0000_0001_0000_0000);
    commit_now(inbound, 64'h0000_0001_0000_0001);
    wait_quiet();
    expect_check(303, 32'h0000_0002, VERDICT_STOPPED, 0);
    check_row(303);

    // inbound without ESN at the last number
    commit_now(top_end, 64'h0000_0000_ffff_ffff);
    commit_now(top_end, 64'h0000_0000_ffff_ffff);
    commit_now(top_end, 64'h0000_0000_ffff_fffe);
    wait_quiet();
    expect_check(304, 32'h0000_0000, VERDICT_TOO_OLD, 0);
    expect_check(304, 32'hffff_fffd, VERDICT_PASS, 64'hffff_fffd);
    wait_quiet();
    finish_checks();
    foreach (rows[index]) begin
      if (rows[index].limits.hard_seq != 0 && takes_of(index, EVENT_SA_HARD_LIMIT) != 1) begin
        note_error($sformatf(
                   "SA %0d: %0d SA_HARD_LIMIT events taken, expected 1",
                   index,
                   takes_of(
                       index, EVENT_SA_HARD_LIMIT
                   )
                   ));
      end
    end
    $display("allocation past 2^32-1 or 2^64-1 is not reached at these ports, see the test plan");
  endtask

  // -------------------------------------------------------------------------
  // Soft and hard limits, and owed events
  // -------------------------------------------------------------------------

  task automatic test_limits();
    sa_handle_t      handle;
    sa_limits_t      limits;
    longint unsigned start;
    start_test();
    sync_engine();

    // packets: the soft event is dropped once and raised by the next allocation
    limits = '0;
    limits.soft_packets = 3;
    limits.hard_packets = 6;
    add_sa(400, 1'b0, 1'b0, limits, handle);
    alloc_burst(handle, 2);
    wait_quiet();
    evt_taken_rate = 0;
    alloc_burst(handle, 1);
    wait_event(400, EVENT_SA_SOFT_LIMIT, 1'b0, EventPrompt,
               "soft packet limit with the queue full");
    wait_quiet();
    step(50);
    evt_taken_rate = 100;
    alloc_burst(handle, 1);
    wait_event(400, EVENT_SA_SOFT_LIMIT, 1'b1, EventPrompt,
               "owed soft limit after the next allocation");
    alloc_burst(handle, 2);
    wait_event(400, EVENT_SA_HARD_LIMIT, 1'b1, EventPrompt, "hard packet limit");
    alloc_burst(handle, 2);
    wait_quiet();
    check_row(400);

    // a dropped hard event raised again by an allocation answered STOPPED
    limits = '0;
    limits.hard_packets = 2;
    add_sa(401, 1'b0, 1'b1, limits, handle);
    evt_taken_rate = 0;
    alloc_burst(handle, 2);
    wait_event(401, EVENT_SA_HARD_LIMIT, 1'b0, EventPrompt, "hard limit with the queue full");
    wait_quiet();
    step(50);
    evt_taken_rate = 100;
    alloc_burst(handle, 1);
    wait_event(401, EVENT_SA_HARD_LIMIT, 1'b1, EventPrompt,
               "owed hard limit after a STOPPED allocation");
    wait_quiet();

    // bytes
    limits = '0;
    limits.soft_bytes = 1000;
    limits.hard_bytes = 3000;
    add_sa(402, 1'b0, 1'b0, limits, handle);
    alloc_burst(handle, 10, 400);
    wait_quiet();
    expect_alloc_count(402, 8);

    // sequence numbers
    limits = '0;
    limits.soft_seq = 5;
    limits.hard_seq = 7;
    add_sa(403, 1'b0, 1'b0, limits, handle);
    alloc_burst(handle, 9);
    wait_quiet();
    expect_alloc_count(403, 7);

    // inbound: a hard event lost on a full queue comes back with the scrub
    limits = '0;
    limits.soft_packets = 2;
    limits.hard_packets = 3;
    add_sa(404, 1'b1, 1'b0, limits, handle);
    commit_now(handle, 2);
    expect_check(404, 4, VERDICT_PASS, 4);
    expect_check(404, 3, VERDICT_PASS, 3);
    wait_quiet();
    commit_now(handle, 4);
    wait_event(404, EVENT_SA_SOFT_LIMIT, 1'b1, EventPrompt, "inbound soft packet limit");
    wait_quiet();
    evt_taken_rate = 0;
    commit_now(handle, 3);
    wait_event(404, EVENT_SA_HARD_LIMIT, 1'b0, EventPrompt,
               "inbound hard limit with the queue full");
    wait_quiet();
    expect_check(404, 5, VERDICT_STOPPED, 0);
    wait_quiet();

    // STOPPED is judged before ICV_FAIL, STALE before both
    commit_now(handle, 6, 1'b0);
    handle.gen = handle.gen + 1;
    commit_now(handle, 6, 1'b0);
    handle.gen = handle.gen - 1;
    wait_quiet();
    step(50);
    evt_taken_rate = 100;
    start = cycle;
    wait_event(404, EVENT_SA_HARD_LIMIT, 1'b1, ScrubPass + 512,
               "dropped hard limit raised by the scrub");
    $display("dropped SA_HARD_LIMIT raised again %0d cycles later (scrub pass %0d cycles)",
             cycle - start, ScrubPass);

    // a dropped inbound hard event raised again by a commit answered STOPPED
    limits = '0;
    limits.hard_packets = 1;
    add_sa(409, 1'b1, 1'b1, limits, handle);
    evt_taken_rate = 0;
    commit_now(handle, 1);
    wait_event(409, EVENT_SA_HARD_LIMIT, 1'b0, EventPrompt,
               "inbound hard limit with the queue full");
    wait_quiet();
    step(50);
    evt_taken_rate = 100;
    commit_now(handle, 2);
    wait_event(409, EVENT_SA_HARD_LIMIT, 1'b1, EventPrompt,
               "owed hard limit after a STOPPED commit");
    wait_quiet();

    // inbound bytes and sequence numbers
    limits = '0;
    limits.soft_bytes = 250;
    limits.hard_bytes = 500;
    add_sa(405, 1'b1, 1'b1, limits, handle);
    for (int number = 1; number <= 6; number++) commit_now(handle, number, 1'b1, 100);
    limits = '0;
    limits.soft_seq = 100;
    limits.hard_seq = 200;
    add_sa(406, 1'b1, 1'b0, limits, handle);
    commit_now(handle, 50);
    commit_now(handle, 150);
    commit_now(handle, 199);
    commit_now(handle, 120);
    commit_now(handle, 260);
    commit_now(handle, 255);
    wait_quiet();
    expect_check(406, 255, VERDICT_STOPPED, 0);
    wait_quiet();

    // a dropped soft event with no later packet, raised by the scrub
    limits = '0;
    limits.soft_packets = 1;
    add_sa(407, 1'b1, 1'b0, limits, handle);
    evt_taken_rate = 0;
    commit_now(handle, 1);
    wait_event(407, EVENT_SA_SOFT_LIMIT, 1'b0, EventPrompt, "soft limit with the queue full");
    wait_quiet();
    step(50);
    evt_taken_rate = 100;
    start = cycle;
    wait_event(407, EVENT_SA_SOFT_LIMIT, 1'b1, ScrubPass + 512,
               "dropped soft limit raised by the scrub");
    $display("dropped SA_SOFT_LIMIT raised again %0d cycles later", cycle - start);

    // new limits below the counts act at the next counted operation
    add_sa(408, 1'b0, 1'b0, no_limits(), handle);
    alloc_burst(handle, 5);
    wait_quiet();
    limits = '0;
    limits.soft_packets = 3;
    limits.hard_packets = 4;
    set_limits(408, limits);
    step(100);
    if (posts_of(408, EVENT_SA_SOFT_LIMIT) + posts_of(408, EVENT_SA_HARD_LIMIT) != 0) begin
      note_error("SA_OP_LIMITS posted an event before any counted operation");
    end
    alloc_burst(handle, 2);
    wait_quiet();
    expect_alloc_count(408, 6);

    // new limits while traffic streams on the SA, far enough ahead that requests overlapping
    // the command give the same answer under the old and the new ones
    add_sa(410, 1'b0, 1'b0, no_limits(), handle);
    alloc_pool = {handle};
    random_alloc_rate = 100;
    step(100);
    limits = '0;
    limits.soft_packets = row_of(410).packets + 60;
    limits.hard_packets = row_of(410).packets + 90;
    set_limits(410, limits);
    step(300);
    stop_random();
    wait_quiet();
    expect_alloc_count(410, limits.hard_packets);
    add_sa(411, 1'b1, 1'b0, no_limits(), handle);
    commit_rate = 100;
    commit_ready_rate = 100;
    for (int number = 1; number <= 300; number++) commit_now(handle, number);
    run_until_commits(40, 2000);
    limits = '0;
    limits.hard_packets = row_of(411).packets + 80;
    set_limits(411, limits);
    wait_quiet();
    if (row_of(411).packets != limits.hard_packets || !row_of(411).stopped) begin
      note_error($sformatf("SA 411: the model counted %0d packets, the case expects a stop at %0d",
                           row_of(411).packets, limits.hard_packets));
    end
    finish_checks();
    foreach (rows[index]) begin
      if (takes_of(
              index, EVENT_SA_SOFT_LIMIT
          ) > 1 || takes_of(
              index, EVENT_SA_HARD_LIMIT
          ) > 1) begin
        note_error($sformatf("SA %0d: a limit event was taken twice", index));
      end
    end
  endtask

  // -------------------------------------------------------------------------
  // Limits crossed by ops on one SA in consecutive cycles
  // -------------------------------------------------------------------------

  // allocations in the three allocation cycles of one wheel turn, one length each
  function automatic void alloc_turn(input sa_handle_t handle, input int unsigned lengths[$]);
    longint unsigned target = slot_at(2'd1, 4);
    if (lengths.size() > 3) note_error("a wheel turn has three allocation cycles");
    foreach (lengths[k]) alloc_at(target + k, handle, lengths[k]);
  endfunction

  // The model owes every event it expects, so a second post of one is already an error. The counts
  // here also catch an event that never came.
  task automatic expect_limit_events(input int unsigned index, input int unsigned soft_count,
                                     input int unsigned hard_count, input string what);
    step(EventPrompt);
    if (posts_of(index, EVENT_SA_SOFT_LIMIT) != soft_count ||
        takes_of(index, EVENT_SA_SOFT_LIMIT) != soft_count ||
        posts_of(index, EVENT_SA_HARD_LIMIT) != hard_count ||
        takes_of(index, EVENT_SA_HARD_LIMIT) != hard_count) begin
      note_error($sformatf(
                 "%s: SA %0d posted %0d and took %0d SA_SOFT_LIMIT, posted %0d and took %0d SA_HARD_LIMIT, expected %0d and %0d",
                 what,
                 index,
                 posts_of(index, EVENT_SA_SOFT_LIMIT),
                 takes_of(index, EVENT_SA_SOFT_LIMIT),
                 posts_of(index, EVENT_SA_HARD_LIMIT),
                 takes_of(index, EVENT_SA_HARD_LIMIT),
                 soft_count,
                 hard_count
                 ));
    end
    if (hard_count != 0 && !row_of(index).stopped) begin
      note_error($sformatf("%s: the model left SA %0d running", what, index));
    end
  endtask

  // the last count commits of an SA were answered in consecutive cycles
  function automatic bit answers_consecutive(input int unsigned index, input int unsigned count);
    int unsigned size;
    if (!commit_answers.exists(index)) return 1'b0;
    size = commit_answers[index].size();
    if (size < count) return 1'b0;
    for (int unsigned k = size - count + 1; k < size; k++) begin
      if (commit_answers[index][k] != commit_answers[index][k-1] + 1) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Commits on a fresh inbound SA: the lead-in numbers first, then the run, which must reach the
  // write stage in consecutive cycles. The scrub slot can split the run, so it is tried again on
  // another SA, a few cycles later each time.
  task automatic commit_run(input int unsigned index, input sa_limits_t limits,
                            input logic [63:0] lead[$], input logic [63:0] run[$],
                            input int unsigned lengths[$], input string what,
                            output int unsigned used);
    sa_handle_t handle;
    for (int unsigned attempt = 0; attempt < 4; attempt++) begin
      used = index + 100 * attempt;
      add_sa(used, 1'b1, 1'b0, limits, handle);
      foreach (lead[k]) commit_now(handle, lead[k]);
      wait_quiet();
      step(3 * attempt);
      foreach (run[k]) commit_now(handle, run[k], 1'b1, lengths[k]);
      wait_quiet();
      if (answers_consecutive(used, run.size())) return;
      $display("%s: the run on SA %0d was split, trying again", what, used);
    end
    note_error($sformatf("%s: no run of %0d commits answered in consecutive cycles", what,
                         run.size()));
  endtask

  task automatic test_limit_pairs();
    sa_handle_t  handle;
    sa_limits_t  limits;
    int unsigned used;
    start_test();
    sync_engine();
    commit_rate = 100;
    commit_ready_rate = 100;

    // Hard packet limit 100 at a count of 99: the first allocation takes number 100 and stops
    // the SA, and the second, one cycle behind it, is refused.
    limits = '0;
    limits.hard_packets = 100;
    add_sa(420, 1'b0, 1'b0, limits, handle);
    alloc_burst(handle, 99);
    wait_quiet();
    alloc_turn(handle, '{100, 100});
    wait_quiet();
    expect_alloc_count(420, 100);
    expect_limit_events(420, 0, 1, "hard packet limit, two allocations");

    // soft then hard packet limit, then a refusal, in three cycles
    limits = '0;
    limits.soft_packets = 10;
    limits.hard_packets = 11;
    add_sa(421, 1'b0, 1'b0, limits, handle);
    alloc_burst(handle, 9);
    wait_quiet();
    alloc_turn(handle, '{100, 100, 100});
    wait_quiet();
    expect_alloc_count(421, 11);
    expect_limit_events(421, 1, 1, "packet limits, three allocations");

    // soft then hard byte limit at 900 bytes (1,100 then 2,050), then a refusal
    limits = '0;
    limits.soft_bytes = 1000;
    limits.hard_bytes = 2000;
    add_sa(422, 1'b0, 1'b0, limits, handle);
    alloc_burst(handle, 9, 100);
    wait_quiet();
    alloc_turn(handle, '{200, 950, 40});
    wait_quiet();
    expect_alloc_count(422, 11);
    expect_limit_events(422, 1, 1, "byte limits, three allocations");

    // a first packet longer than the hard byte limit
    limits = '0;
    limits.hard_bytes = 500;
    add_sa(423, 1'b0, 1'b0, limits, handle);
    alloc_turn(handle, '{600, 100});
    wait_quiet();
    expect_alloc_count(423, 1);
    expect_limit_events(423, 0, 1, "packet over the hard byte limit");

    // commits: soft then hard packet limit, then a refusal
    limits = '0;
    limits.soft_packets = 3;
    limits.hard_packets = 4;
    commit_run(424, limits, '{1, 2}, '{3, 4, 5}, '{100, 100, 100}, "packet limits, commits", used);
    expect_limit_events(used, 1, 1, "packet limits, three commits");
    if (row_of(used).packets != 4) begin
      note_error($sformatf("SA %0d: the model counted %0d commits, the case expects 4", used,
                           row_of(used).packets));
    end

    // commits: soft then hard byte limit at 200 bytes (300 then 550), then a refusal
    limits = '0;
    limits.soft_bytes = 250;
    limits.hard_bytes = 500;
    commit_run(425, limits, '{1, 2}, '{3, 4, 5}, '{100, 250, 100}, "byte limits, commits", used);
    expect_limit_events(used, 1, 1, "byte limits, three commits");
    if (row_of(used).bytes != 550) begin
      note_error($sformatf("SA %0d: the model counted %0d bytes, the case expects 550", used,
                           row_of(used).bytes));
    end

    // Commits: the soft number limit reached by a commit's own number, a commit below the top,
    // the hard number limit, then a refusal.
    limits = '0;
    limits.soft_seq = 100;
    limits.hard_seq = 200;
    commit_run(426, limits, '{50}, '{150, 120, 210, 211}, '{100, 100, 100, 100},
               "number limits, commits", used);
    expect_limit_events(used, 1, 1, "number limits, four commits");
    if (row_of(used).seq != 210) begin
      note_error($sformatf("SA %0d: the model's top is %0d, the case expects 210", used,
                           row_of(used).seq));
    end
    finish_checks();
  endtask

  // -------------------------------------------------------------------------
  // Several events owed by one op
  // -------------------------------------------------------------------------

  function automatic string taken_text(input int unsigned index);
    string text = "";
    if (taken_log.exists(index)) begin
      foreach (taken_log[index][k]) text = {text, text == "" ? "" : " ", taken_log[index][k]};
    end
    return text;
  endfunction

  // Waits for the count events of one SA, then a while longer for any extra, and checks the order
  task automatic expect_taken(input int unsigned index, input int unsigned count,
                              input string expected, input string what);
    int unsigned waited = 0;
    while (!taken_log.exists(index) || taken_log[index].size() < count) begin
      if (waited == EventPrompt) break;
      step(1);
      waited++;
    end
    step(EventPrompt);
    if (taken_text(index) != expected) begin
      note_error($sformatf("%s: SA %0d took \"%s\", expected \"%s\" within %0d cycles", what,
                           index, taken_text(index), expected, EventPrompt));
    end else begin
      $display("%s: %0d events taken %0d cycles after the op was queued", what, count, waited);
    end
  endtask

  task automatic test_events();
    sa_handle_t             handle;
    sa_limits_t             limits;
    sme_seq_pkg::sa_state_t change;
    model_row_t             row;
    start_test();
    sync_engine();
    need_backdoor();

    // an allocation that reaches the soft and the hard limit
    limits = '0;
    limits.soft_packets = 2;
    limits.hard_packets = 2;
    add_sa(500, 1'b0, 1'b0, limits, handle);
    alloc_burst(handle, 2);
    expect_taken(500, 2, "EVENT_SA_SOFT_LIMIT EVENT_SA_HARD_LIMIT", "allocation at both limits");
    wait_quiet();
    check_row(500);

    // a commit that reaches both
    limits = '0;
    limits.soft_packets = 1;
    limits.hard_packets = 1;
    add_sa(501, 1'b1, 1'b0, limits, handle);
    commit_now(handle, 1);
    expect_taken(501, 2, "EVENT_SA_SOFT_LIMIT EVENT_SA_HARD_LIMIT", "commit at both limits");
    wait_quiet();
    expect_check(501, 2, VERDICT_STOPPED, 0);
    wait_quiet();

    // a soft event lost to a full queue, then the exhaustion, from one allocation
    limits = '0;
    limits.soft_packets = 1;
    add_sa(502, 1'b0, 1'b0, limits, handle);
    change = '0;
    change.seq = LastNumber32 - 1;
    master_change(502, change);
    row = row_of(502);
    row.seq = LastNumber32 - 1;
    set_row(502, row);
    evt_taken_rate = 0;
    alloc_burst(handle, 1);
    wait_event(502, EVENT_SA_SOFT_LIMIT, 1'b0, EventPrompt, "soft limit with the queue full");
    wait_quiet();
    step(50);
    evt_taken_rate = 100;
    alloc_burst(handle, 1);
    expect_taken(502, 2, "EVENT_SA_SOFT_LIMIT EVENT_SA_SEQ_EXHAUSTED",
                 "owed soft limit and exhaustion");
    wait_quiet();
    check_row(502);

    // All three from one allocation. No sequence of ops leaves the hard limit owed on an SA
    // that is not stopped, so the row is set up through the backdoor.
    add_sa(503, 1'b0, 1'b0, no_limits(), handle);
    change = '0;
    change.seq = LastNumber32;
    change.crossed[sme_seq_pkg::EventSoft] = 1'b1;
    change.crossed[sme_seq_pkg::EventHard] = 1'b1;
    row = row_of(503);
    row.seq = LastNumber32;
    row.soft_latched = 1'b1;
    row.soft_owed = 1'b1;
    row.hard_owed = 1'b1;
    master_change(503, change);
    set_row(503, row);
    alloc_burst(handle, 1);
    expect_taken(503, 3, "EVENT_SA_SOFT_LIMIT EVENT_SA_HARD_LIMIT EVENT_SA_SEQ_EXHAUSTED",
                 "three events from one allocation");
    wait_quiet();
    check_row(503);

    // the queue takes the soft event and refuses the hard one, which the next op raises
    limits = '0;
    limits.soft_packets = 2;
    limits.hard_packets = 2;
    add_sa(504, 1'b0, 1'b1, limits, handle);
    evt_room_left = 1;
    alloc_burst(handle, 2);
    wait_event(504, EVENT_SA_HARD_LIMIT, 1'b0, EventPrompt,
               "hard limit after the queue took the soft one");
    wait_quiet();
    step(50);
    evt_room_left = -1;
    if (takes_of(504, EVENT_SA_HARD_LIMIT) != 0) begin
      note_error("SA 504: a hard event was taken while the queue was full");
    end
    alloc_burst(handle, 1);
    expect_taken(504, 2, "EVENT_SA_SOFT_LIMIT EVENT_SA_HARD_LIMIT",
                 "refused hard event raised by the next allocation");
    wait_quiet();

    finish_checks();
    foreach (rows[index]) begin
      if (takes_of(index, EVENT_SA_SOFT_LIMIT) > 1 || takes_of(index, EVENT_SA_HARD_LIMIT) > 1 ||
          takes_of(index, EVENT_SA_SEQ_EXHAUSTED) > 1) begin
        note_error($sformatf("SA %0d: a limit event was taken twice", index));
      end
    end
  endtask

  // -------------------------------------------------------------------------
  // Commits are STALE until SA_OP_SYNC after every reset
  // -------------------------------------------------------------------------

  task automatic test_sync();
    sa_handle_t      inbound;
    sa_handle_t      outbound;
    sa_handle_t      held;
    longint unsigned op_end;
    bit              stale_seen;
    bit              judged_seen;
    start_test();

    // added ahead of SYNC at the unit ports, so only the sync flag can make the commits STALE
    add_sa(1, 1'b1, 1'b0, no_limits(), inbound);
    add_sa(2, 1'b0, 1'b0, no_limits(), outbound);
    commit_now(inbound, 1);
    commit_now(inbound, 2);
    wait_quiet();
    expect_check(1, 1, VERDICT_PASS, 1);
    alloc_burst(outbound, 3);
    wait_quiet();
    expect_alloc_count(2, 3);
    sync_engine();
    commit_now(inbound, 1);
    wait_quiet();
    expect_check(1, 1, VERDICT_REPLAY, 1);
    wait_quiet();

    // the model case: a commit held across a reset names the re-added SA
    // back to back commits while SA_OP_SYNC runs: STALE, then judged from some point on
    reset_dut(2);
    wait_init();
    add_sa(3, 1'b1, 1'b0, no_limits(), inbound);
    logged_rows[3] = 1'b1;
    commit_log.delete();
    commit_rate = 100;
    commit_ready_rate = 100;
    for (int number = 1; number <= 60; number++) commit_now(inbound, number);
    run_until_commits(10, 2000);
    sync_engine();
    op_end = cycle - 1;
    wait_quiet();
    stale_seen = 1'b0;
    judged_seen = 1'b0;
    foreach (commit_log[entry]) begin
      if (commit_log[entry].status == COMMIT_STALE && !judged_seen) begin
        stale_seen = 1'b1;
      end else if (commit_log[entry].status == COMMIT_OK) begin
        judged_seen = 1'b1;
      end else begin
        note_error($sformatf("commit seq %0d around SA_OP_SYNC answered %s",
                             commit_log[entry].request.seq, commit_log[entry].status.name()));
      end
      if (commit_log[entry].accepted > op_end && commit_log[entry].status != COMMIT_OK) begin
        note_error($sformatf("commit accepted at %0d after the SA_OP_SYNC response at %0d answered %s",
                             commit_log[entry].accepted, op_end, commit_log[entry].status.name()));
      end
    end
    if (!stale_seen) note_error("no commit was STALE ahead of SA_OP_SYNC");
    logged_rows.delete(3);

    held = handle_of(1);
    reset_dut(1 + random_below(4));
    wait_init();
    commit_now(held, 1);
    wait_quiet();
    add_sa(1, 1'b1, 1'b0, no_limits(), inbound);
    if (inbound != held) note_error("the re-added SA got another handle after the sweep");
    commit_now(held, 1);
    wait_quiet();
    sync_engine();
    expect_check(1, 1, VERDICT_PASS, 1);
    wait_quiet();
    commit_now(held, 1);
    wait_quiet();
    expect_check(1, 1, VERDICT_REPLAY, 1);
    finish_checks();
  endtask

  // -------------------------------------------------------------------------
  // SA_OP_DELETE, then the old handle
  // -------------------------------------------------------------------------

  task automatic test_delete();
    sa_handle_t      outbound;
    sa_handle_t      inbound;
    sa_handle_t      renewed;
    sa_handle_t      first_gen;
    longint unsigned op_start;
    longint unsigned op_end;
    longint unsigned expected_number;
    bit              stale_seen;
    start_test();
    sync_engine();

    // quiet delete
    add_sa(100, 1'b0, 1'b0, no_limits(), outbound);
    alloc_burst(outbound, 3);
    wait_quiet();
    delete_sa(outbound);
    alloc_burst(outbound, 3);
    wait_quiet();
    check_row(100);
    add_sa(101, 1'b1, 1'b0, no_limits(), inbound);
    commit_now(inbound, 1);
    commit_now(inbound, 2);
    wait_quiet();
    delete_sa(inbound);
    commit_now(inbound, 3);
    commit_now(inbound, 4);
    wait_quiet();
    expect_check(101, 3, VERDICT_NO_SA, 0);
    wait_quiet();
    // a handle of the other direction is STALE on either path
    add_sa(102, 1'b1, 1'b0, no_limits(), inbound);
    add_sa(103, 1'b0, 1'b0, no_limits(), renewed);
    alloc_burst(inbound, 2);
    commit_now(renewed, 1);
    wait_quiet();
    expect_check(103, 1, VERDICT_NO_SA, 0);
    wait_quiet();
    add_sa(100, 1'b0, 1'b0, no_limits(), renewed);
    if (renewed.gen != outbound.gen + 1)
      note_error("re-added SA does not carry the next generation");
    alloc_burst(renewed, 2);
    alloc_burst(outbound, 2);
    wait_quiet();
    expect_alloc_count(100, 2);

    // allocations at every slot while the delete runs
    add_sa(110, 1'b0, 1'b0, no_limits(), outbound);
    logged_rows[110] = 1'b1;
    alloc_log.delete();
    alloc_pool = {outbound};
    random_alloc_rate = 100;
    step(40);
    delete_sa(outbound);
    op_start = last_op_accept;
    op_end   = cycle - 1;
    step(40);
    stop_random();
    wait_quiet();
    expected_number = 1;
    stale_seen = 1'b0;
    foreach (alloc_log[entry]) begin
      if (alloc_log[entry].response.status == ALLOC_OK && !stale_seen &&
          alloc_log[entry].response.seq == expected_number) begin
        expected_number++;
      end else if (alloc_log[entry].response.status == ALLOC_STALE) begin
        stale_seen = 1'b1;
      end else begin
        note_error($sformatf(
                   "allocation accepted at %0d during the delete: %s seq %h (next number %0d)",
                   alloc_log[entry].accepted,
                   alloc_log[entry].response.status.name(),
                   alloc_log[entry].response.seq,
                   expected_number
                   ));
      end
      if (alloc_log[entry].accepted < op_start && alloc_log[entry].response.status != ALLOC_OK) begin
        note_error($sformatf(
                   "allocation accepted at %0d before the delete at %0d answered %s",
                   alloc_log[entry].accepted,
                   op_start,
                   alloc_log[entry].response.status.name()
                   ));
      end
      if (alloc_log[entry].accepted > op_end && alloc_log[entry].response.status != ALLOC_STALE) begin
        note_error($sformatf(
                   "allocation accepted at %0d after the delete response at %0d answered %s",
                   alloc_log[entry].accepted,
                   op_end,
                   alloc_log[entry].response.status.name()
                   ));
      end
    end
    $display("delete during allocations: %0d numbers issued before the row was rewritten",
             expected_number - 1);
    logged_rows.delete(110);

    // commits back to back while the delete runs
    add_sa(111, 1'b1, 1'b0, no_limits(), inbound);
    logged_rows[111] = 1'b1;
    commit_log.delete();
    commit_rate = 100;
    commit_ready_rate = 100;
    for (int number = 1; number <= 120; number++) commit_now(inbound, number);
    run_until_commits(20, 2000);
    delete_sa(inbound);
    op_start = last_op_accept;
    op_end   = cycle - 1;
    wait_quiet();
    stale_seen = 1'b0;
    foreach (commit_log[entry]) begin
      if (commit_log[entry].status == COMMIT_STALE) stale_seen = 1'b1;
      else if (commit_log[entry].status != COMMIT_OK || stale_seen) begin
        note_error($sformatf(
                   "commit seq %0d during the delete answered %s",
                   commit_log[entry].request.seq,
                   commit_log[entry].status.name()
                   ));
      end
      if (commit_log[entry].accepted > op_end && commit_log[entry].status != COMMIT_STALE) begin
        note_error($sformatf(
                   "commit accepted at %0d after the delete response at %0d answered %s",
                   commit_log[entry].accepted,
                   op_end,
                   commit_log[entry].status.name()
                   ));
      end
    end
    logged_rows.delete(111);
    expect_check(111, 200, VERDICT_NO_SA, 0);
    wait_quiet();

    // the generation wraps after 256 deletes, and the first handle names the SA again
    add_sa(120, 1'b0, 1'b0, no_limits(), first_gen);
    outbound = first_gen;
    for (int round = 0; round < 256; round++) begin
      delete_sa(outbound);
      add_sa(120, 1'b0, 1'b0, no_limits(), outbound);
      if (round < 255) begin
        alloc_burst(first_gen, 1);
        wait_quiet();
      end
    end
    if (outbound != first_gen) note_error("the generation did not wrap after 256 deletes");
    alloc_burst(first_gen, 2);
    wait_quiet();
    expect_alloc_count(120, 2);
    check_row(120);
    finish_checks();
  endtask

  // -------------------------------------------------------------------------
  // Reset in mid-traffic, and a transfer on each channel in the first cycle after it
  // -------------------------------------------------------------------------

  task automatic add_reset_set(output sa_handle_t outbound[2], output sa_handle_t inbound[2]);
    add_sa(10, 1'b0, 1'b0, no_limits(), outbound[0]);
    add_sa(11, 1'b0, 1'b1, no_limits(), outbound[1]);
    add_sa(12, 1'b1, 1'b0, no_limits(), inbound[0]);
    add_sa(13, 1'b1, 1'b1, no_limits(), inbound[1]);
    alloc_pool  = {outbound[0], outbound[1]};
    commit_pool = {inbound[0], inbound[1]};
    check_pool  = {12, 13};
  endtask

  task automatic test_reset();
    sa_handle_t  outbound[2];
    sa_handle_t  inbound [2];
    sa_op_t      request;
    commit_req_t held;
    check_item_t item;
    start_test();
    sync_engine();
    add_reset_set(outbound, inbound);

    for (int round = 0; round < 4; round++) begin
      random_alloc_rate = 70;
      random_commit_depth = 3;
      random_check_rate = 50;
      commit_rate = 80;
      commit_ready_rate = 60;
      result_ready_rate = 60;
      evt_taken_rate = 80;
      step(300 + random_below(400));

      // a command waiting and the crypto engine's commit held across the reset
      stop_random();
      request = '0;
      request.op = SA_OP_READ;
      request.index = 12;
      op_item = request;
      op_waiting = 1'b1;
      reset_cycles_left = 1 + random_below(4);
      pick_peer_delay();
      while (rst_n) step(1);
      if (!commit_valid) begin
        held = '0;
        held.sa = inbound[0];
        held.seq = 7;
        held.icv_ok = 1'b1;
        push_commit(held);
      end
      request.op = SA_OP_READ;
      request.index = 13;
      op_item = request;
      op_done = 1'b0;
      op_waiting = 1'b1;
      commit_rate = 100;
      commit_ready_rate = 100;
      result_ready_rate = 100;
      item = new_check_item(12, 3);
      check_script.push_back(item);
      alloc_at(0, outbound[0]);
      while (!rst_n) step(1);
      wait_init();
      step(1);

      // first cycle of init_done_o: commit and command were presented throughout
      if (last_commit_accept != init_cycle) begin
        note_error($sformatf(
                   "held commit accepted in cycle %0d, the sweep ended for cycle %0d",
                   last_commit_accept,
                   init_cycle
                   ));
      end
      if (last_op_accept != init_cycle) begin
        note_error($sformatf(
                   "waiting command accepted in cycle %0d, the sweep ended for cycle %0d",
                   last_op_accept,
                   init_cycle
                   ));
      end
      wait_quiet();
      if (!op_done) note_error("command presented across the reset got no response");
      op_done = 1'b0;
      sync_engine();
      add_reset_set(outbound, inbound);
    end
    commit_rate = 80;
    random_alloc_rate = 60;
    random_commit_depth = 3;
    random_check_rate = 50;
    step(2000);
    stop_random();
    for (int index = 10; index < 14; index++) check_row(index);
    check_row(14 + random_below(NumSas - 14));
    finish_checks();
  endtask

  // -------------------------------------------------------------------------
  // Commit rate and scrub pass under full allocation load
  // -------------------------------------------------------------------------

  int unsigned     scrub_bits  [3]                                    [int unsigned];
  logic            scrub_values[3]                                    [int unsigned];
  longint unsigned scrub_done  [3];
  string           ram_name    [3] = '{"master", "replica", "limits"};

  // one flipped bit in every quiet row of the first rams RAMs, back once the scrub rewrites it
  task automatic measure_scrub(input int unsigned rams);
    longint unsigned start;
    int unsigned     position;
    @(negedge clk);
    for (int unsigned ram = 0; ram < 3; ram++) begin
      scrub_done[ram] = 0;
      scrub_bits[ram].delete();
      if (ram >= rams) continue;
      for (int unsigned index = 8; index < NumSas; index++) begin
        position = random_below(ram_width(ram));
        scrub_bits[ram][index] = position;
        scrub_values[ram][index] = ram_bit(ram, index, position);
        ram_flip(ram, index, position);
      end
    end
    start = cycle;
    while (1) begin
      // coarse polls until the end of the pass comes near, because each poll reads every row
      step(cycle - start + 4096 < ScrubPass ? 1024 : 64);
      for (int unsigned ram = 0; ram < rams; ram++) begin
        foreach (scrub_bits[ram][index]) begin
          if (ram_bit(ram, index, scrub_bits[ram][index]) == scrub_values[ram][index]) begin
            scrub_bits[ram].delete(index);
          end
        end
        if (scrub_done[ram] == 0 && scrub_bits[ram].size() == 0) scrub_done[ram] = cycle - start;
      end
      if (scrub_bits[0].size() + scrub_bits[1].size() + scrub_bits[2].size() == 0) break;
      if (cycle - start > ScrubPass + 1024) break;
    end
    for (int unsigned ram = 0; ram < rams; ram++) begin
      $display(
          "scrub under full allocation load, %s: %0d of %0d rows left after %0d cycles, all repaired after %0d cycles (0: not all), pass target %0d",
          ram_name[ram], scrub_bits[ram].size(), NumSas - 8, cycle - start, scrub_done[ram],
          ScrubPass);
      if (scrub_done[ram] == 0 || scrub_done[ram] > ScrubPass + 128) begin
        note_error($sformatf(
                   "%s scrub pass longer than %0d cycles (%0d rows not rewritten)",
                   ram_name[ram],
                   ScrubPass,
                   scrub_bits[ram].size()
                   ));
      end
    end
  endtask

  task automatic test_rate();
    sa_handle_t      handle;
    longint unsigned window    [$];
    longint unsigned start;
    longint unsigned responses;
    longint unsigned previous;
    int unsigned     fewest;
    int unsigned     in_window;
    start_test();
    sync_engine();
    alloc_pool.delete();
    commit_pool.delete();
    for (int index = 0; index < 4; index++) begin
      add_sa(index, 1'b0, index[0], no_limits(), handle);
      alloc_pool.push_back(handle);
    end
    for (int index = 4; index < 6; index++) begin
      add_sa(index, 1'b1, 1'b1, no_limits(), handle);
      commit_pool.push_back(handle);
    end
    check_pool = {4, 5};

    // every allocation slot used, commits always waiting, responses always taken
    random_alloc_rate = 100;
    random_commit_depth = 6;
    commit_rate = 100;
    commit_ready_rate = 100;
    result_ready_rate = 100;
    random_check_rate = 50;
    step(1000);
    start = cycle;
    responses = count_commit_responses;
    previous = responses;
    fewest = UpdateSlots;
    in_window = 0;
    for (int unsigned elapsed = 0; elapsed < 16000; elapsed++) begin
      step(1);
      window.push_back(count_commit_responses - previous);
      in_window += int'(count_commit_responses - previous);
      previous = count_commit_responses;
      if (window.size() > UpdateSlots) in_window -= int'(window.pop_front());
      if (window.size() == UpdateSlots && in_window < fewest) fewest = in_window;
    end
    $display(
        "commit rate under full allocation load: %0.2f per %0d cycles on average, at least %0d in every %0d cycles (target 2)",
        real'(count_commit_responses - responses) * UpdateSlots / real'(cycle - start),
        UpdateSlots, fewest, UpdateSlots);
    if (fewest < 2)
      note_error(
          $sformatf(
          "only %0d commits in some %0d cycles under full allocation load", fewest, UpdateSlots));

    // with no allocations, commits take the free slots
    random_alloc_rate = 0;
    step(200);
    start = cycle;
    responses = count_commit_responses;
    step(4000);
    $display("commit rate with no allocations: %0.2f per %0d cycles",
             real'(count_commit_responses - responses) * UpdateSlots / real'(cycle - start),
             UpdateSlots);

    need_backdoor();
    random_alloc_rate = 100;
    measure_scrub(2);
    stop_random();
    finish_checks();
  endtask

  // every word of a row repaired in one pass: master, replica and limits
  task automatic test_scrub_all();
    sa_handle_t handle;
    start_test();
    need_backdoor();
    sync_engine();
    alloc_pool.delete();
    for (int index = 0; index < 4; index++) begin
      add_sa(index, 1'b0, 1'b0, no_limits(), handle);
      alloc_pool.push_back(handle);
    end
    random_alloc_rate = 100;
    step(500);
    measure_scrub(3);
    stop_random();
    finish_checks();
  endtask

  // -------------------------------------------------------------------------
  // Errors in the master RAM
  // -------------------------------------------------------------------------

  task automatic test_ecc_master();
    sa_handle_t outbound;
    sa_handle_t inbound;
    sa_handle_t spare_out;
    sa_handle_t spare_in;
    start_test();
    need_backdoor();
    sync_engine();
    ecc_events_allowed = 1'b1;
    add_sa(20, 1'b0, 1'b0, no_limits(), outbound);
    add_sa(21, 1'b1, 1'b1, no_limits(), inbound);
    add_sa(22, 1'b0, 1'b1, no_limits(), spare_out);
    add_sa(23, 1'b1, 1'b0, no_limits(), spare_in);
    alloc_burst(outbound, 3);
    for (int number = 1; number <= 3; number++) commit_now(inbound, number);
    wait_quiet();

    // single-bit errors are corrected and change nothing
    for (int round = 0; round < 24; round++) begin
      inject(1'b0, round[0] ? 21 : 20, 1'b0);
      alloc_burst(outbound, 2);
      commit_now(inbound, row_of(21).seq + 1);
      push_check(21, 32'(row_of(21).seq));
      wait_quiet();
      push_check(21, 32'(row_of(21).seq + 1));
      check_row(round[0] ? 21 : 20);
    end

    // a double-bit error stops an outbound SA at its next allocation
    inject(1'b0, 20, 1'b1);
    alloc_burst(outbound, 1);
    wait_quiet();
    alloc_burst(outbound, 3);
    alloc_burst(spare_out, 3);
    wait_quiet();
    check_row(20);
    check_row(22);

    // and an inbound SA at its next commit, while checks still read the replica
    inject(1'b0, 21, 1'b1);
    push_check(21, 32'(row_of(21).seq + 1));
    wait_quiet();
    commit_now(inbound, row_of(21).seq + 1);
    commit_now(spare_in, 1);
    wait_quiet();
    push_check(21, 32'(row_of(21).seq + 2));
    commit_now(inbound, row_of(21).seq + 3);
    push_check(23, 2);
    wait_quiet();
    check_row(21);
    check_row(23);
    finish_checks();
  endtask

  // -------------------------------------------------------------------------
  // Errors in the check replica
  // -------------------------------------------------------------------------

  task automatic test_ecc_replica();
    sa_handle_t            inbound;
    sa_handle_t            spare;
    model_row_t            row;
    longint unsigned       start;
    longint unsigned       repaired;
    logic            [1:0] original;
    int unsigned           position;
    logic                  original_bit;
    start_test();
    need_backdoor();
    sync_engine();
    ecc_events_allowed = 1'b1;
    add_sa(30, 1'b1, 1'b0, no_limits(), inbound);
    add_sa(31, 1'b1, 1'b1, no_limits(), spare);
    for (int number = 1; number <= 5; number++) commit_now(inbound, number);
    wait_quiet();

    // single-bit errors change nothing; checks never rewrite the row, so each flip is undone
    for (int round = 0; round < 12; round++) begin
      position = random_below(ram_width(1'b1));
      @(negedge clk);
      original_bit = ram_bit(1'b1, 30, position);
      ram_flip(1'b1, 30, position);
      step(1);
      for (int number = 0; number < 8; number++) push_check(30, 32'(random_below(10)));
      wait_quiet();
      @(negedge clk);
      if (ram_bit(1'b1, 30, position) != original_bit) ram_flip(1'b1, 30, position);
      step(1);
    end

    // a double-bit error fails the checks on that SA only, until the scrub repairs the row
    original = {ram_bit(1'b1, 30, 1), ram_bit(1'b1, 30, 0)};
    inject(1'b1, 30, 1'b1);
    for (int number = 0; number < 20; number++) push_check(30, 32'(random_below(10)));
    for (int number = 0; number < 10; number++) push_check(31, 32'(random_below(10)));
    commit_now(spare, 1);
    wait_quiet();
    row = row_of(30);
    row.replica_bad = 2'd2;
    set_row(30, row);
    start = cycle;
    repaired = 0;
    while (cycle - start < ScrubPass + 256) begin
      step(16);
      if (repaired == 0 && {ram_bit(1'b1, 30, 1), ram_bit(1'b1, 30, 0)} == original) begin
        repaired = cycle - start;
      end
      if (chance(10)) push_check(30, 32'(random_below(10)));
    end
    wait_quiet();
    $display("replica row repaired %0d cycles after the error (0: never)", repaired);
    if (repaired == 0) note_error("the scrub did not rewrite the replica row within one pass");
    row = row_of(30);
    row.replica_bad = 2'd0;
    set_row(30, row);
    for (int number = 0; number < 20; number++) push_check(30, 32'(random_below(10)));
    wait_quiet();
    check_row(30);

    // commits read the master and still apply while the replica row is bad
    inject(1'b1, 30, 1'b1);
    row = row_of(30);
    row.replica_bad = 2'd2;
    set_row(30, row);
    commit_now(inbound, 6);
    commit_now(inbound, 7);
    wait_quiet();
    for (int number = 0; number < 10; number++) push_check(30, 32'(random_below(10)));
    wait_quiet();
    check_row(30);
    step(ScrubPass + 256);
    row = row_of(30);
    row.replica_bad = 2'd0;
    set_row(30, row);
    for (int number = 0; number < 10; number++) push_check(30, 32'(random_below(10)));
    finish_checks();
  endtask

  // -------------------------------------------------------------------------
  // Everything at once
  // -------------------------------------------------------------------------

  task automatic renew_random_sa(input int unsigned index, input bit inbound);
    sa_limits_t limits = '0;
    sa_handle_t handle;
    if (chance(50)) limits.soft_packets = 20 + random_below(200);
    if (chance(40)) limits.hard_packets = limits.soft_packets + random_below(300);
    if (chance(30)) limits.soft_bytes = 20000 + random_below(100000);
    if (chance(30)) limits.hard_seq = 100 + random_below(400);
    add_sa(index, inbound, chance(50), limits, handle);
    if (inbound) begin
      commit_pool.push_back(handle);
      check_pool.push_back(index);
    end else begin
      alloc_pool.push_back(handle);
    end
  endtask

  function automatic void drop_from_pools(input int unsigned index);
    foreach (alloc_pool[entry]) if (alloc_pool[entry].index == index) alloc_pool.delete(entry);
    foreach (commit_pool[entry]) if (commit_pool[entry].index == index) commit_pool.delete(entry);
  endfunction

  task automatic test_random();
    int unsigned index;
    int unsigned waited;
    model_row_t  row;
    sa_limits_t  limits;
    start_test();
    sync_engine();
    alloc_pool.delete();
    commit_pool.delete();
    check_pool.delete();
    for (int entry = 0; entry < 6; entry++) renew_random_sa(1000 + entry, 1'b0);
    for (int entry = 0; entry < 6; entry++) renew_random_sa(2000 + entry, 1'b1);
    random_alloc_rate = 60;
    refused_alloc_rate = 40;
    random_commit_depth = 3;
    random_check_rate = 60;
    commit_rate = 70;
    commit_ready_rate = 70;
    result_ready_rate = 70;
    evt_taken_rate = 70;

    for (int round = 0; round < 80; round++) begin
      step(200 + random_below(400));

      // result and response channels stalled long enough to fill their queues
      if (chance(10)) begin
        result_ready_rate = 0;
        commit_ready_rate = 0;
        step(300);
        result_ready_rate = 70;
        commit_ready_rate = 70;
      end

      // a command on a row with nothing in flight
      index = chance(50) ? 1000 + random_below(6) : 2000 + random_below(6);
      busy_rows[index] = 1'b1;
      waited = 0;
      while (in_flight.exists(
          index
      ) && in_flight[index] != 0) begin
        step(1);
        waited++;
        if (waited > 20000) fail_now($sformatf("row %0d never drained", index));
      end
      row = row_of(index);
      case (random_below(
          3
      ))
        0: check_row(index);
        1: begin
          limits = row.limits;
          if (limits.hard_packets != 0) limits.hard_packets += 50;
          set_limits(index, limits);
        end
        default: begin
          if (row.stopped && !row.soft_owed && !row.hard_owed && !row.exhausted_owed) begin
            drop_from_pools(index);
            delete_sa(handle_of(index));
            renew_random_sa(index, index >= 2000);
          end else begin
            check_row(index);
          end
        end
      endcase
      busy_rows.delete(index);
    end
    stop_random();
    wait_quiet();
    for (int entry = 0; entry < 6; entry++) begin
      check_row(1000 + entry);
      check_row(2000 + entry);
    end
    finish_checks();
  endtask

  // -------------------------------------------------------------------------
  // A single flipped bit at every position of a master and a replica row
  // -------------------------------------------------------------------------

  task automatic test_ecc_bits();
    sa_handle_t  outbound;
    sa_handle_t  inbound;
    int unsigned errors_before;
    int unsigned failing       [$];
    logic        original;
    string       list;
    start_test();
    need_backdoor();
    sync_engine();
    add_sa(40, 1'b0, 1'b1, no_limits(), outbound);
    add_sa(41, 1'b1, 1'b1, no_limits(), inbound);
    for (int number = 1; number <= 3; number++) commit_now(inbound, number);
    alloc_burst(outbound, 2);
    wait_quiet();

    // replica: each flip is put back unless something rewrote the row meanwhile
    for (int unsigned position = 0; position < ram_width(1'b1); position++) begin
      errors_before = error_count;
      @(negedge clk);
      original = ram_bit(1'b1, 41, position);
      ram_flip(1'b1, 41, position);
      step(1);
      push_check(41, 2);
      push_check(41, 9);
      wait_quiet();
      @(negedge clk);
      if (ram_bit(1'b1, 41, position) != original) ram_flip(1'b1, 41, position);
      step(1);
      if (error_count != errors_before) failing.push_back(position);
    end
    list = "";
    foreach (failing[entry]) if (entry < 64) list = {list, $sformatf(" %0d", failing[entry])};
    $display("replica bits whose single flip changed a check: %0d of %0d:%s", failing.size(),
             ram_width(1'b1), list);

    // master: the allocation or commit that reads the row writes it back corrected
    failing.delete();
    for (int unsigned position = 0; position < ram_width(1'b0); position++) begin
      errors_before = error_count;
      @(negedge clk);
      ram_flip(1'b0, 40, position);
      ram_flip(1'b0, 41, position);
      step(1);
      alloc_burst(outbound, 1);
      commit_now(inbound, row_of(41).seq + 1);
      wait_quiet();
      check_row(40);
      check_row(41);
      if (error_count != errors_before) failing.push_back(position);
    end
    list = "";
    foreach (failing[entry]) if (entry < 64) list = {list, $sformatf(" %0d", failing[entry])};
    $display("master bits whose single flip changed a result: %0d of %0d:%s", failing.size(),
             ram_width(1'b0), list);
    finish_checks();
  endtask

  // -------------------------------------------------------------------------
  // Uncorrectable SA words are reported on err_*, from which the error log posts
  // ECC_UNCORRECTABLE; the unit itself posts no such event
  // -------------------------------------------------------------------------

  function automatic int unsigned report_count(input table_e table_code, input int unsigned index);
    string key = $sformatf("%0d/%0d", table_code, index);
    return ecc_reports.exists(key) ? ecc_reports[key] : 0;
  endfunction

  task automatic wait_report(input table_e table_code, input int unsigned index,
                             input int unsigned count_before, input string what);
    int unsigned waited = 0;
    while (report_count(table_code, index) == count_before) begin
      step(1);
      waited++;
      if (waited > EventPrompt * 4) begin
        note_error($sformatf("no error report for table %0d row %0d after %s", table_code, index,
                             what));
        return;
      end
    end
  endtask

  task automatic test_ecc_events();
    sa_handle_t  outbound;
    sa_handle_t  inbound;
    sa_handle_t  second;
    sa_handle_t  unused;
    int unsigned count_before;
    model_row_t  row;
    start_test();
    need_backdoor();
    sync_engine();
    ecc_events_allowed = 1'b1;
    add_sa(50, 1'b0, 1'b0, no_limits(), outbound);
    add_sa(51, 1'b1, 1'b0, no_limits(), inbound);
    add_sa(52, 1'b1, 1'b1, no_limits(), second);
    commit_now(inbound, 1);
    commit_now(second, 1);
    wait_quiet();

    // master word read by an allocation
    count_before = report_count(TABLE_SA_MASTER, 50);
    inject(1'b0, 50, 1'b1);
    alloc_burst(outbound, 1);
    wait_report(TABLE_SA_MASTER, 50, count_before,
                "an allocation read an uncorrectable master word");
    wait_quiet();

    // master word read by a commit
    count_before = report_count(TABLE_SA_MASTER, 52);
    inject(1'b0, 52, 1'b1);
    commit_now(second, 2);
    wait_report(TABLE_SA_MASTER, 52, count_before, "a commit read an uncorrectable master word");
    wait_quiet();

    // replica word read by a check
    count_before = report_count(TABLE_SA_REPLICA, 51);
    inject(1'b1, 51, 1'b1);
    push_check(51, 2);
    wait_report(TABLE_SA_REPLICA, 51, count_before, "a check read an uncorrectable replica word");
    wait_quiet();
    row = row_of(51);
    row.replica_bad = 2'd2;
    set_row(51, row);

    // limits word of an unused row read by an allocation, which is answered STALE
    count_before = report_count(TABLE_SA_LIMIT, 60);
    @(negedge clk);
    ram_flip(2, 60, 0);
    ram_flip(2, 60, 1);
    ecc_injected[$sformatf("%0d/%0d", TABLE_SA_LIMIT, 60)] = 1'b1;
    step(1);
    unused       = '0;
    unused.index = SaIndexWidth'(60);
    alloc_burst(unused, 1);
    wait_report(TABLE_SA_LIMIT, 60, count_before,
                "an allocation read an uncorrectable limits word");
    wait_quiet();
    foreach (ecc_reports[key]) $display("error reports for table/row %s: %0d", key, ecc_reports[key]);
    finish_checks();
  endtask

  // -------------------------------------------------------------------------
  // Further events of one op under a commit stream that never pauses
  // -------------------------------------------------------------------------

  localparam int unsigned FurtherEventBound = 37;

  longint unsigned event_gap_longest;
  longint unsigned event_gap_shortest;

  // Waits for the hard event of one SA and checks that it was taken within the bound of the
  // cycle the soft event was first offered, which is no later than the cycle it was taken.
  task automatic expect_event_gap(input int unsigned index, input string what);
    string           soft_key = event_key(index, EVENT_SA_SOFT_LIMIT);
    string           hard_key = event_key(index, EVENT_SA_HARD_LIMIT);
    int unsigned     waited = 0;
    longint unsigned gap;
    while (takes_of(index, EVENT_SA_HARD_LIMIT) == 0) begin
      step(1);
      waited++;
      if (waited > 4 * FurtherEventBound + 200) begin
        note_error($sformatf("%s: SA %0d took \"%s\" in %0d cycles, the hard event is missing",
                             what, index, taken_text(index), waited));
        return;
      end
    end
    if (takes_of(index, EVENT_SA_SOFT_LIMIT) == 0 ||
        event_last_take[hard_key] < event_last_take[soft_key]) begin
      note_error($sformatf("%s: SA %0d took its hard event before the soft one", what, index));
      return;
    end
    gap = event_last_take[hard_key] - event_first_post[soft_key];
    if (gap > FurtherEventBound) begin
      note_error($sformatf(
                 "%s: the hard event came %0d cycles after the soft one was offered, bound %0d",
                 what, gap, FurtherEventBound));
    end else begin
      $display("%s: the hard event came %0d cycles after the soft one was offered (bound %0d)",
               what, gap, FurtherEventBound);
    end
    if (gap > event_gap_longest) event_gap_longest = gap;
    if (gap < event_gap_shortest) event_gap_shortest = gap;
  endtask

  localparam int unsigned ReaderRow = 10;

  bit          reader_on;
  bit          reader_busy;
  int unsigned reads_done;

  task automatic start_reader();
    reader_on   = 1'b1;
    reader_busy = 1'b1;
    fork
      begin
        sa_op_rsp_t response;
        while (reader_on) begin
          read_row(ReaderRow, response);
          reads_done++;
        end
        reader_busy = 1'b0;
      end
    join_none
  endtask

  task automatic stop_reader();
    reader_on = 1'b0;
    while (reader_busy) step(1);
  endtask

  task automatic test_event_bound();
    sa_handle_t handle;
    sa_limits_t limits;
    start_test();
    sync_engine();
    alloc_pool.delete();
    commit_pool.delete();
    for (int index = 0; index < 4; index++) begin
      add_sa(index, 1'b0, 1'b1, no_limits(), handle);
      alloc_pool.push_back(handle);
    end
    for (int index = 4; index < 6; index++) begin
      add_sa(index, 1'b1, 1'b1, no_limits(), handle);
      commit_pool.push_back(handle);
    end
    add_sa(ReaderRow, 1'b0, 1'b0, no_limits(), handle);

    reader_on          = 1'b0;
    reader_busy        = 1'b0;
    reads_done         = 0;
    event_gap_longest  = 0;
    event_gap_shortest = '1;

    // allocations in every slot, commits always waiting
    random_alloc_rate = 100;
    random_commit_depth = 6;
    commit_rate = 100;
    commit_ready_rate = 100;
    result_ready_rate = 100;
    step(500);

    // From round 8 on, SA_OP_READ commands follow each other without a gap, so that a command
    // waits at every command slot.
    for (int unsigned round = 0; round < 16; round++) begin
      limits = '0;
      limits.soft_packets = 2;
      limits.hard_packets = 2;
      add_sa(600 + round, 1'b0, 1'b0, limits, handle);
      if (round >= 8) start_reader();
      step(random_below(16));
      alloc_burst(handle, 2);
      expect_event_gap(600 + round, $sformatf("allocation at both limits, round %0d%s", round,
                                              round >= 8 ? " with commands" : ""));
      stop_reader();

      limits = '0;
      limits.soft_packets = 1;
      limits.hard_packets = 1;
      add_sa(700 + round, 1'b1, 1'b0, limits, handle);
      if (round >= 8) start_reader();
      step(random_below(16));
      commit_now(handle, 1);
      expect_event_gap(700 + round, $sformatf("commit at both limits, round %0d%s", round,
                                              round >= 8 ? " with commands" : ""));
      stop_reader();
    end
    $display("seq_event_bound: %0d reads ran beside the events, gaps %0d to %0d cycles",
             reads_done, event_gap_shortest, event_gap_longest);
    if (reads_done < 16) note_error("too few commands ran beside the events");

    stop_random();
    finish_checks();
  endtask

  // -------------------------------------------------------------------------
  // Limit events that give way at the event merge
  // -------------------------------------------------------------------------

  longint unsigned lost_gap_longest;

  task automatic lose_next(input int unsigned index, input event_e kind);
    evt_lose_index = 14'(index);
    evt_lose_kind  = kind;
    evt_lose_left  = 1;
  endtask

  // Waits for the event that gave way to be taken, and checks that it came within the bound of
  // the cycle it gave way in
  task automatic expect_raised_again(input int unsigned index, input event_e kind,
                                     input string what);
    string           key = event_key(index, kind);
    int unsigned     waited = 0;
    longint unsigned gap;
    while (!event_last_lost.exists(key) || takes_of(index, kind) == 0) begin
      step(1);
      waited++;
      if (waited > 4 * FurtherEventBound + 200) begin
        note_error($sformatf("%s: SA %0d: %s %s after %0d cycles (taken \"%s\")", what, index,
                             kind.name(), event_last_lost.exists(key) ? "not raised again" :
                             "never gave way", waited, taken_text(index)));
        return;
      end
    end
    gap = event_last_take[key] - event_last_lost[key];
    if (event_last_take[key] < event_last_lost[key] || gap > FurtherEventBound) begin
      note_error($sformatf("%s: %s taken %0d cycles after it gave way, bound %0d", what,
                           kind.name(), longint'(event_last_take[key]) -
                           longint'(event_last_lost[key]), FurtherEventBound));
    end else begin
      $display("%s: %s taken %0d cycles after it gave way (bound %0d)", what, kind.name(), gap,
               FurtherEventBound);
    end
    if (gap > lost_gap_longest) lost_gap_longest = gap;
  endtask

  // the hard event must follow the soft one's take within the bound
  task automatic expect_hard_after_soft(input int unsigned index, input string what);
    string       soft_key = event_key(index, EVENT_SA_SOFT_LIMIT);
    string       hard_key = event_key(index, EVENT_SA_HARD_LIMIT);
    int unsigned waited = 0;
    while (takes_of(index, EVENT_SA_HARD_LIMIT) == 0) begin
      step(1);
      waited++;
      if (waited > 4 * FurtherEventBound + 200) begin
        note_error($sformatf("%s: SA %0d took \"%s\", the hard event is missing", what, index,
                             taken_text(index)));
        return;
      end
    end
    if (event_last_take[hard_key] < event_last_take[soft_key] ||
        event_last_take[hard_key] - event_last_take[soft_key] > FurtherEventBound) begin
      note_error($sformatf("%s: the hard event came %0d cycles after the soft one, bound %0d",
                           what, longint'(event_last_take[hard_key]) -
                           longint'(event_last_take[soft_key]), FurtherEventBound));
    end
  endtask

  task automatic test_event_lost();
    sa_handle_t handle;
    sa_limits_t limits;
    start_test();
    sync_engine();
    alloc_pool.delete();
    commit_pool.delete();
    for (int index = 0; index < 4; index++) begin
      add_sa(index, 1'b0, 1'b1, no_limits(), handle);
      alloc_pool.push_back(handle);
    end
    for (int index = 4; index < 6; index++) begin
      add_sa(index, 1'b1, 1'b1, no_limits(), handle);
      commit_pool.push_back(handle);
    end
    lost_gap_longest = 0;

    // allocations in every slot, commits always waiting
    random_alloc_rate = 100;
    random_commit_depth = 6;
    commit_rate = 100;
    commit_ready_rate = 100;
    result_ready_rate = 100;
    step(500);

    for (int unsigned round = 0; round < 8; round++) begin
      // the first event of an allocation gives way, with the hard event still to follow
      limits = '0;
      limits.soft_packets = 2;
      limits.hard_packets = 2;
      add_sa(800 + round, 1'b0, 1'b0, limits, handle);
      lose_next(800 + round, EVENT_SA_SOFT_LIMIT);
      step(random_below(16));
      alloc_burst(handle, 2);
      expect_raised_again(800 + round, EVENT_SA_SOFT_LIMIT, $sformatf(
                          "first of two events, round %0d", round));
      expect_hard_after_soft(800 + round, $sformatf("first of two events, round %0d", round));

      // the further event of a commit gives way
      limits = '0;
      limits.soft_packets = 1;
      limits.hard_packets = 1;
      add_sa(900 + round, 1'b1, 1'b0, limits, handle);
      lose_next(900 + round, EVENT_SA_HARD_LIMIT);
      step(random_below(16));
      commit_now(handle, 1);
      expect_raised_again(900 + round, EVENT_SA_HARD_LIMIT, $sformatf(
                          "further event, round %0d", round));

      // the only event of an allocation gives way
      limits = '0;
      limits.hard_packets = 1;
      add_sa(1000 + round, 1'b0, 1'b0, limits, handle);
      lose_next(1000 + round, EVENT_SA_HARD_LIMIT);
      step(random_below(16));
      alloc_burst(handle, 1);
      expect_raised_again(1000 + round, EVENT_SA_HARD_LIMIT, $sformatf(
                          "lone event, round %0d", round));
    end
    $display("seq_event_lost: %0d events gave way, each taken at most %0d cycles later",
             count_lost_events, lost_gap_longest);
    if (count_lost_events != 24) begin
      note_error($sformatf("%0d events gave way, the test made 24 do so", count_lost_events));
    end

    stop_random();
    finish_checks();
  endtask

  // A soft-limit event offered in a cycle where the queue is at its event limit and the error
  // log has its turn at the merge. It gave way rather than being dropped, so it stays owed,
  // counts in no drop, and the event op raises it again. It must then be queued exactly once.
  task automatic test_event_yield_full();
    sa_handle_t      handle;
    sa_limits_t      limits;
    string           key;
    int unsigned     waited;
    longint unsigned drops_before;
    start_test();
    sync_engine();
    alloc_pool.delete();
    commit_pool.delete();
    for (int index = 0; index < 4; index++) begin
      add_sa(index, 1'b0, 1'b1, no_limits(), handle);
      alloc_pool.push_back(handle);
    end
    for (int index = 4; index < 6; index++) begin
      add_sa(index, 1'b1, 1'b1, no_limits(), handle);
      commit_pool.push_back(handle);
    end
    random_alloc_rate = 100;
    random_commit_depth = 6;
    commit_rate = 100;
    commit_ready_rate = 100;
    result_ready_rate = 100;
    step(200);

    limits = '0;
    limits.soft_packets = 2;
    add_sa(700, 1'b0, 1'b0, limits, handle);
    key = event_key(700, EVENT_SA_SOFT_LIMIT);
    drops_before = count_dropped_events;

    // no room in the queue, and the log's turn for this event
    evt_room_left = 0;
    lose_next(700, EVENT_SA_SOFT_LIMIT);
    alloc_burst(handle, 2);
    waited = 0;
    while (!event_last_lost.exists(key) && waited < 200) begin
      step(1);
      waited++;
    end
    if (!event_last_lost.exists(key)) note_error("the soft event never met the log's turn");
    evt_room_left = -1;
    if (count_dropped_events != drops_before) begin
      note_error($sformatf("%0d events counted as dropped while the soft event gave way",
                           count_dropped_events - drops_before));
    end

    expect_raised_again(700, EVENT_SA_SOFT_LIMIT, "soft event at the event limit");
    step(4 * FurtherEventBound);
    if (takes_of(700, EVENT_SA_SOFT_LIMIT) != 1) begin
      note_error($sformatf("the soft event was queued %0d times, not once (taken \"%s\")",
                           takes_of(700, EVENT_SA_SOFT_LIMIT), taken_text(700)));
    end
    if (posts_of(700, EVENT_SA_SOFT_LIMIT) != 2) begin
      note_error($sformatf("the soft event was offered %0d times, once to give way and once to be taken expected",
                           posts_of(700, EVENT_SA_SOFT_LIMIT)));
    end
    $display("seq_event_yield_full: soft event offered %0d times, taken %0d times",
             posts_of(700, EVENT_SA_SOFT_LIMIT), takes_of(700, EVENT_SA_SOFT_LIMIT));

    stop_random();
    finish_checks();
  endtask

  // -------------------------------------------------------------------------
  // Two ops on one SA at every distance up to the read-to-write distance plus 2
  // -------------------------------------------------------------------------

  localparam int unsigned FarthestDistance = sme_seq_pkg::ForwardSources + 2;

  // The distances at which an op of the second kind followed one of the first kind on the row,
  // with no other op on the row between them.
  function automatic void note_distances(input sme_seq_pkg::upd_kind_e first_kind,
                                         input sme_seq_pkg::upd_kind_e second_kind,
                                         input int unsigned index, inout bit seen[]);
    longint unsigned last_cycle = 0;
    bit              have_first = 1'b0;
    foreach (issues[entry]) begin
      if (issues[entry].index != index) continue;
      if (have_first && issues[entry].kind == second_kind &&
          issues[entry].cycle - last_cycle <= FarthestDistance) begin
        seen[issues[entry].cycle-last_cycle] = 1'b1;
      end
      have_first = issues[entry].kind == first_kind;
      last_cycle = issues[entry].cycle;
    end
  endfunction

  // A commit can never take the scrub slot, which lies 8 cycles from the command slot either way,
  // so a commit and an SA command are never exactly 8 cycles apart.
  localparam int unsigned CommandScrubGap = (sme_seq_pkg::ScrubSlot - sme_seq_pkg::CommandSlot) %
      UpdateSlots;

  task automatic expect_every_distance(input string what, input bit seen[],
                                       input int unsigned skipped = 0);
    for (int unsigned distance = 1; distance <= FarthestDistance; distance++) begin
      if (distance == skipped) begin
        $display("%s: distance %0d cannot occur and is not asked for", what, distance);
      end else if (!seen[distance]) begin
        note_error($sformatf("%s: the stimulus never brought the two ops %0d cycles apart", what,
                             distance));
      end
    end
  endtask

  task automatic wait_for_cycle(input longint unsigned target);
    if (cycle > target) fail_now($sformatf("stimulus late for cycle %0d", target));
    while (cycle < target) step(1);
  endtask

  // the next cycle at or after the given one whose slot is the wanted one
  function automatic longint unsigned slot_cycle(input int unsigned wanted,
                                                 input longint unsigned earliest);
    longint unsigned target = cycle + ((wanted - 32'(`TB_SEQ_SLOT)) % UpdateSlots);
    while (target < earliest) target += UpdateSlots;
    return target;
  endfunction

  // The commit channel stands still unless a commit is scripted, and a commit presented in a
  // cycle with the queue empty is issued in the next one.
  task automatic test_same_sa();
    sa_handle_t      target;
    sa_handle_t      filler[4];
    sa_handle_t      stopped_sa;
    sa_op_t          request;
    bit              seen[];
    longint unsigned start;
    longint unsigned slot;
    logic     [63:0] number;
    int unsigned     scrub_row;
    int unsigned     base_row;
    sa_handle_t      scrubbed[];

    // A commit and SA_OP_READ on the last row wait through the sweep and are taken in its first
    // cycle after. The sweep's last writes must have landed when they read the row.
    commit_rate = 100;
    commit_ready_rate = 100;
    pick_peer_delay();
    peer_delay = 0;
    reset_cycles_left = 3;
    while (rst_n) step(1);
    while (!rst_n) step(1);
    target.index = SaIndexWidth'(NumSas - 1);
    target.gen = '0;
    commit_now(target, 1);
    request = '0;
    request.op = SA_OP_READ;
    request.index = SaRowWidth'(NumSas - 1);
    op_item = request;
    op_done = 1'b0;
    op_waiting = 1'b1;
    wait_init();
    while (!op_done) step(1);
    op_waiting = 1'b0;
    if (op_accepted != init_cycle || last_commit_accept != init_cycle) begin
      note_error($sformatf("the ops on the last row were taken in cycles %0d and %0d, not %0d",
                           op_accepted, last_commit_accept, init_cycle));
    end
    wait_quiet();

    sync_engine();
    add_sa(700, 1'b1, 1'b0, no_limits(), target);
    for (int entry = 0; entry < 4; entry++) begin
      add_sa(710 + entry, 1'b1, 1'b0, no_limits(), filler[entry]);
    end
    number = 1;
    probe_on = 1'b1;

    // commit after commit, with commits on other SAs between them
    for (int unsigned distance = 1; distance <= FarthestDistance; distance++) begin
      for (int unsigned shift = 0; shift < 3; shift++) begin
        step(random_below(UpdateSlots));
        commit_now(target, number + 1);
        for (int unsigned between = 1; between < distance; between++) begin
          commit_now(filler[between%4], number + 64'(between));
        end
        commit_now(target, random_below(4) == 0 ? number + 1 : number + 2);
        number += 2;
        wait_quiet();
      end
    end
    seen = new[FarthestDistance + 1];
    note_distances(sme_seq_pkg::UPD_COMMIT, sme_seq_pkg::UPD_COMMIT, 700, seen);
    expect_every_distance("commit after commit", seen);
    check_row(700);

    // a commit before SA_OP_READ, and SA_OP_DELETE before a commit
    issues.delete();
    for (int unsigned distance = 1; distance <= FarthestDistance; distance++) begin
      slot = slot_cycle(sme_seq_pkg::CommandSlot, cycle + FarthestDistance + 4);
      wait_for_cycle(slot - distance - 1);
      commit_now(target, number + 1);
      number += 1;
      wait_for_cycle(slot - 1);
      request = '0;
      request.op = SA_OP_READ;
      request.index = SaRowWidth'(target.index);
      op_item = request;
      op_done = 1'b0;
      op_waiting = 1'b1;
      while (!op_done) step(1);
      op_waiting = 1'b0;
      wait_quiet();

      slot = slot_cycle(sme_seq_pkg::CommandSlot, cycle + 4);
      wait_for_cycle(slot - 1);
      request = '0;
      request.op = SA_OP_DELETE;
      request.index = SaRowWidth'(target.index);
      request.gen = target.gen + 1;
      op_item = request;
      op_done = 1'b0;
      op_waiting = 1'b1;
      wait_for_cycle(slot + distance - 1);
      commit_now(target, number + 1);
      while (!op_done) step(1);
      op_waiting = 1'b0;
      wait_quiet();
      add_sa(700, 1'b1, 1'b0, no_limits(), target);
      number = 1;
    end
    seen = new[FarthestDistance + 1];
    note_distances(sme_seq_pkg::UPD_COMMIT, sme_seq_pkg::UPD_COMMAND, 700, seen);
    expect_every_distance("commit before SA_OP_READ", seen, CommandScrubGap);
    seen = new[FarthestDistance + 1];
    note_distances(sme_seq_pkg::UPD_COMMAND, sme_seq_pkg::UPD_COMMIT, 700, seen);
    expect_every_distance("SA_OP_DELETE before a commit", seen, CommandScrubGap);
    check_row(700);

    // A commit before and after the scrub of its row. Every SA is visited 32 cycles after the
    // one before, which keeps the ops on neighbouring SAs apart.
    issues.delete();
    scrub_row = `TB_SEQ_SCRUB_ROW;
    base_row = (scrub_row + 300) % NumSas;
    if (base_row + 4 * FarthestDistance >= NumSas) base_row = 0;
    if (base_row <= scrub_row && scrub_row <= base_row + 4 * FarthestDistance + 300) begin
      base_row = (scrub_row + 4 * FarthestDistance + 400) % NumSas;
    end
    scrubbed = new[2 * FarthestDistance];
    for (int unsigned entry = 0; entry < 2 * FarthestDistance; entry++) begin
      add_sa(base_row + 2 * entry, 1'b1, 1'b0, no_limits(), scrubbed[entry]);
    end
    slot = slot_cycle(sme_seq_pkg::ScrubSlot, cycle);
    scrub_row = `TB_SEQ_SCRUB_ROW;
    if (scrub_row > base_row) fail_now("the scrubber passed the rows before the commits");
    start = slot + longint'(UpdateSlots) * (base_row - scrub_row);
    for (int unsigned entry = 0; entry < 2 * FarthestDistance; entry++) begin
      longint unsigned visit = start + 2 * UpdateSlots * entry;
      int unsigned     distance = entry / 2 + 1;
      if (entry % 2 == 0) begin
        wait_for_cycle(visit - distance - 1);
      end else begin
        wait_for_cycle(visit + distance - 1);
      end
      commit_now(scrubbed[entry], 5);
    end
    wait_quiet();
    seen = new[FarthestDistance + 1];
    for (int unsigned entry = 0; entry < 2 * FarthestDistance; entry += 2) begin
      note_distances(sme_seq_pkg::UPD_COMMIT, sme_seq_pkg::UPD_SCRUB, base_row + 2 * entry, seen);
    end
    expect_every_distance("commit before the scrub", seen);
    seen = new[FarthestDistance + 1];
    for (int unsigned entry = 1; entry < 2 * FarthestDistance; entry += 2) begin
      note_distances(sme_seq_pkg::UPD_SCRUB, sme_seq_pkg::UPD_COMMIT, base_row + 2 * entry, seen);
    end
    expect_every_distance("commit after the scrub", seen);
    for (int unsigned entry = 0; entry < 2 * FarthestDistance; entry++) begin
      check_row(base_row + 2 * entry);
    end

    // allocation after allocation on a row that the first finds uncorrectable
    issues.delete();
    for (int unsigned distance = 1; distance <= FarthestDistance; distance++) begin
      add_sa(800 + distance, 1'b0, 1'b0, no_limits(), stopped_sa);
      wait_quiet();
      inject(1'b0, 800 + distance, 1'b1);
      start = slot_at(2'd1, 4);
      if (phase_at(start + distance) == 2'd0) start++;
      alloc_at(start, stopped_sa);
      alloc_at(start + distance, stopped_sa);
      wait_quiet();
      check_row(800 + distance);
    end
    seen = new[FarthestDistance + 1];
    for (int unsigned distance = 1; distance <= FarthestDistance; distance++) begin
      note_distances(sme_seq_pkg::UPD_ALLOC, sme_seq_pkg::UPD_ALLOC, 800 + distance, seen);
    end
    expect_every_distance("allocation after an uncorrectable allocation", seen);
    probe_on = 1'b0;
    finish_checks();
  endtask
