// The protocol-model counterexamples of dv/tests/cases, replayed on the block

// model_reset_stale_commit: a commit held across a reset must not reach the SA that
// gets its handle again.
static task automatic test_reset_stale_commit();
  sa_handle_t handle;
  sa_handle_t again;
  args_t args = sa_args(1, 1, 1, 32'h1);

  start_block(1'b0);
  cmd_expect(OP_ENGINE_SYNC, '0, CODE_OK, "ENGINE_SYNC");
  add_sa(args, handle, "SA_ADD index 1 inbound");
  check(handle == sa_handle_t'{index: 14'd1, gen: 8'd0}, "first handle is (1, 0)");

  // the crypto engine holds the commit of the checked packet
  crypto.hold_commits = 1'b1;
  expect_check(check_request(32'h1, 1), VERDICT_PASS, 1, "check of number 1");
  check(crypto.held.size() == 1, "the crypto engine holds the packet");

  reset_dut(1);
  wait_init_done();
  cmd_expect(OP_SA_ADD, args, CODE_ENGINE_NOT_SYNCED, "SA_ADD before the sync");

  crypto.hold_commits = 1'b0;
  drain("held commit");
  check(commit_status_counts[COMMIT_STALE] == 1, "the held commit is answered STALE");

  cmd_expect(OP_ENGINE_SYNC, '0, CODE_OK, "ENGINE_SYNC");
  add_sa(args, again, "SA_ADD index 1 again");
  check(again == handle, "the new SA gets handle (1, 0) again");
  expect_check(check_request(32'h1, 1), VERDICT_PASS, 1, "number 1 never committed on the new SA");
  sa_finish();
endtask

// model_dropped_expiry: a hard-limit event dropped on a full queue is posted again by
// the SA scrub, although no packet reaches the stopped SA.
static task automatic test_dropped_expiry();
  sa_handle_t handle;
  sa_handle_t outbound;
  ref_sa_limits_t limits = '0;
  logic [31:0] level;
  logic [31:0] drops;
  bit found = 1'b0;
  longint unsigned waited;

  start_block();
  crypto.auto_hold = 1'b0;

  // 62 outbound SAs that each post a soft event on their first packet
  limits.soft_packets = 1;
  for (int unsigned k = 0; k < 62; k++) begin
    add_outbound(100 + k, limits, outbound);
    add_policy(protect_policy(100 + k, 100 + k, outbound), CODE_OK, "protect policy");
  end
  commit_policies("commit");
  limits.soft_packets = 2;
  limits.hard_packets = 3;
  add_inbound(1, 32'h1, limits, handle);

  // leave 62 datapath events unread
  for (int unsigned k = 0; k < 62; k++) expect_allocation(100 + k, REASON_MATCH, 1, "event source");
  repeat (100) @(posedge clk);
  reg_read(AddrEvqLevel, level);
  check(level == 62, $sformatf("EVQ_LEVEL %0d, expected 62", level));

  expect_check(check_request(32'h1, 2), VERDICT_PASS, 2, "check 2");
  expect_commit(commit_request(handle, 2), COMMIT_OK, "commit 2");
  expect_check(check_request(32'h1, 4), VERDICT_PASS, 4, "check 4");
  expect_check(check_request(32'h1, 3), VERDICT_PASS, 3, "check 3");
  expect_commit(commit_request(handle, 4), COMMIT_OK, "commit 4 reaches the soft limit");
  expect_commit(commit_request(handle, 3), COMMIT_OK, "commit 3 reaches the hard limit");
  repeat (20) @(posedge clk);
  reg_read(AddrEvqLevel, level);
  reg_read(AddrEventDrops, drops);
  check(level == 63, $sformatf("EVQ_LEVEL %0d after the soft event, expected 63", level));
  check(drops == 1, $sformatf("EVENT_DROPS %0d, expected 1 for the hard event", drops));

  read_events();
  expect_check(check_request(32'h1, 5), VERDICT_STOPPED, 0, "check 5 on the stopped SA");

  // no packet visits the row now; the scrubber must post the event within a pass
  waited = cycle;
  settle_events(ScrubPass);
  foreach (events_read[k]) begin
    if (events_read[k].kind == EVENT_SA_HARD_LIMIT && events_read[k].data[0] == 32'(handle)) found = 1'b1;
  end
  check(found, $sformatf("no SA_HARD_LIMIT for SA 1 within %0d cycles", ScrubPass));
  $display("SA_HARD_LIMIT of SA 1 read %0d cycles after the wait began", cycle - waited);
  // one scrub pass, and the 200 cycles between two reads of the queue
  check(cycle - waited <= NumSas * UpdateSlots + 200, $sformatf(
        "SA_HARD_LIMIT of SA 1 read %0d cycles after the drop, over one scrub pass of %0d",
        cycle - waited, NumSas * UpdateSlots));
  sa_finish();
endtask

// One operation that reaches a soft and a hard limit posts both events.
static task automatic test_events();
  sa_handle_t outbound;
  sa_handle_t inbound;
  ref_sa_limits_t limits = '0;
  int unsigned seen;

  start_block();
  crypto.auto_hold = 1'b0;
  limits.soft_packets = 1;
  limits.hard_packets = 1;
  add_outbound(1, limits, outbound);
  add_policy(protect_policy(1, 1, outbound), CODE_OK, "protect policy");
  commit_policies("commit");
  add_inbound(2, 32'h2, limits, inbound);

  expect_allocation(1, REASON_MATCH, 1, "allocation that reaches both limits");
  repeat (200) @(posedge clk);
  read_events();
  seen = 0;
  foreach (events_read[k]) if (events_read[k].data[0] == 32'(outbound)) seen++;
  check(seen == 2, $sformatf("%0d events for the outbound SA 200 cycles after the allocation, expected SA_SOFT_LIMIT and SA_HARD_LIMIT", seen));

  expect_commit(commit_request(inbound, 1), COMMIT_OK, "commit that reaches both limits");
  repeat (200) @(posedge clk);
  read_events();
  seen = 0;
  foreach (events_read[k]) if (events_read[k].data[0] == 32'(inbound)) seen++;
  check(seen == 2, $sformatf("%0d events for the inbound SA 200 cycles after the commit, expected SA_SOFT_LIMIT and SA_HARD_LIMIT", seen));
  expect_allocation(1, REASON_SA_STOPPED, 0, "allocation after the limits");
  expect_commit(commit_request(inbound, 2), COMMIT_STOPPED, "commit after the limits");
  sa_finish();
endtask
