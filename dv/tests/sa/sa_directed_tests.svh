// Directed SA tests: commands, verdicts, commit statuses, allocation and the window edge

static task automatic test_commands();
  sa_handle_t outbound;
  sa_handle_t inbound;
  sa_handle_t other;
  sa_handle_t last;
  args_t inbound_args;
  args_t args;
  ref_policy_t policy;
  sel_res_t res;

  start_block(1'b0);

  // checks up to ENGINE_NOT_SYNCED
  cmd_expect(OP_SA_ADD, sa_args(6, 1, 0, 32'h100, 0, Owner) | FamilyIpv6,
             DualStack ? CODE_ENGINE_NOT_SYNCED : CODE_BAD_FIELD, "IPv6 inbound before the sync");
  cmd_expect(OP_SA_ADD, sa_args(5, 0), CODE_ENGINE_NOT_SYNCED, "add before the sync");
  cmd_expect(OP_SA_READ, handle_args('{index: 14'd5, gen: 8'd0}), CODE_STALE_HANDLE,
             "read before any add");
  cmd_expect(OP_ENGINE_SYNC, '0, CODE_OK, "sync");
  cmd_expect(OP_ENGINE_SYNC, '0, CODE_OK, "second sync");

  // adds
  add_sa(sa_args(5, 0, 1) | FamilyIpv6, outbound, "outbound ignores the family bit");
  cmd_expect(OP_SA_ADD, sa_args(5, 1, 0, 32'h100, 0, Owner), CODE_ID_IN_USE, "index in use");
  inbound_args = sa_args(6, 1, 0, 32'h100, 0, Owner);
  add_sa(inbound_args, inbound, "inbound");
  cmd_expect(OP_SA_ADD, sa_args(7, 1, 1, 32'h100, 0, Owner), CODE_KEY_IN_USE, "key in use");
  add_sa(sa_args(7, 1, 1, 32'h100, 0, Owner, 32'hc633_6402), other, "other destination");
  add_sa(sa_args(8, 1, 0, 32'h100, 1, Owner), other, "other VRF");
  add_sa(sa_args(9, 1, 0, 32'h101, 0, Owner) | (32'h3 << 14), other, "ARG0 bits 15:14 ignored");
  add_sa(sa_args(NumSas - 1, 0, 0), last, "last index");

  // reads
  read_sa(inbound, 0, "inbound page 0");
  read_sa(inbound, 1, "inbound page 1");
  read_sa(outbound, 0, "outbound page 0");
  read_sa(last, 1, "last index page 1");
  cmd_expect(OP_SA_READ, handle_args('{index: 14'd5, gen: 8'd1}), CODE_STALE_HANDLE,
             "read with another generation");
  cmd_expect(OP_SA_READ, handle_args('{index: 14'd10, gen: 8'd0}), CODE_STALE_HANDLE,
             "read of an unused index");

  // deletes check the handle, then the key
  cmd_expect(OP_SA_DELETE, handle_args(inbound, sa_args(6, 1, 0, 32'h101, 0, Owner)),
             CODE_BAD_FIELD, "delete with another SPI");
  cmd_expect(OP_SA_DELETE, handle_args(inbound, sa_args(6, 1, 0, 32'h100, 1, Owner)),
             CODE_BAD_FIELD, "delete with another VRF");
  cmd_expect(OP_SA_DELETE, handle_args(inbound, sa_args(6, 1, 0, 32'h100, 0, Owner, 32'h1)),
             CODE_BAD_FIELD, "delete with another destination");
  cmd_expect(OP_SA_DELETE, handle_args('{index: 14'd6, gen: 8'd1}, inbound_args),
             CODE_STALE_HANDLE, "delete with another generation");
  delete_sa(inbound, inbound_args, CODE_OK, "delete inbound");
  delete_sa(inbound, inbound_args, CODE_STALE_HANDLE, "delete twice");
  add_sa(sa_args(11, 1, 0, 32'h100, 0, Owner), other, "key free after the delete");
  add_sa(sa_args(6, 0, 0), inbound, "index reused with the next generation");
  check(inbound.gen == 8'd1, $sformatf("index 6 came back with generation %0d", inbound.gen));
  delete_sa(inbound, sa_args(6, 1, 0, 32'h555, 3, Owner), CODE_OK,
            "an outbound delete ignores the key words");
  add_sa(sa_args(6, 1, 0, 32'h600, 0, Owner), inbound, "generation 2");
  check(inbound.gen == 8'd2, $sformatf("index 6 came back with generation %0d", inbound.gen));

  // modify
  cmd_expect(OP_SA_MODIFY, handle_args('{index: 14'd6, gen: 8'd1}), CODE_STALE_HANDLE,
             "modify with another generation");
  cmd_expect(OP_SA_MODIFY, handle_args(outbound), CODE_OK, "modify");

  // SA handle checks of outbound protect policies
  policy = protect_policy(50, 1, '{index: 14'd6, gen: 8'd1});
  add_policy(policy, CODE_STALE_HANDLE, "policy on a deleted SA");
  policy.sa = inbound;
  add_policy(policy, CODE_WRONG_DIRECTION, "policy on an inbound SA");
  policy.sa = '{index: 14'd12, gen: 8'd0};
  add_policy(policy, CODE_STALE_HANDLE, "policy on an unused index");
  cmd_expect(OP_ABORT, '0, CODE_OK, "abort the failed batch");
  policy.sa = outbound;
  add_policy(policy, CODE_OK, "policy on an outbound SA");
  policy = protect_policy(51, 2, '{index: 14'h3fff, gen: 8'hff});
  policy.selector.dir = DIR_IN;
  add_policy(policy, CODE_OK, "an inbound protect policy keeps any handle");
  policy = protect_policy(52, 3, '{index: 14'h3fff, gen: 8'hff});
  policy.action = ACTION_BYPASS;
  add_policy(policy, CODE_OK, "a bypass policy keeps any handle");
  commit_policies("commit 50 to 52");
  policy = protect_policy(50, 1, inbound);
  add_policy(policy, CODE_ID_IN_USE, "ID_IN_USE comes before the handle checks");
  cmd_expect(OP_ABORT, '0, CODE_OK, "abort");
  cmd_expect(OP_POLICY_MODIFY, modify_args(52, 1, ACTION_PROTECT, 0, '0), CODE_STALE_HANDLE,
             "modify to protect with a stale handle");
  cmd_expect(OP_ABORT, '0, CODE_OK, "abort");
  cmd_expect(OP_POLICY_MODIFY, modify_args(50, 0, ACTION_PROTECT, 1, inbound),
             CODE_WRONG_DIRECTION, "modify to an inbound SA");
  cmd_expect(OP_ABORT, '0, CODE_OK, "abort");
  cmd_expect(OP_POLICY_MODIFY, modify_args(51, 0, ACTION_PROTECT, 1, '{index: 14'd12, gen: 8'd0}),
             CODE_OK, "the handle of an inbound policy is not checked");
  cmd_expect(OP_POLICY_MODIFY, modify_args(52, 1, ACTION_PROTECT, 1, outbound), CODE_OK,
             "modify to protect on an outbound SA");
  commit_policies("commit the modifies");

  // both policies allocate from one SA, in result order
  expect_allocation(1, REASON_MATCH, 1, "first number of policy 50");
  expect_allocation(3, REASON_MATCH, 2, "second number, from policy 52");
  expect_allocation(1, REASON_MATCH, 3, "third number");
  read_sa(outbound, 0, "last number issued");
  read_sa(outbound, 1, "counts after three packets");

  cmd_expect(8'h15, '0, CODE_BAD_OPCODE, "opcode after SA_MODIFY");
  sa_finish();
endtask

static task automatic test_verdicts();
  sa_handle_t plain;
  sa_handle_t extended;
  sa_handle_t soft_bytes_sa;
  sa_handle_t outbound;
  ref_sa_limits_t limits = '0;

  start_block();
  crypto.auto_hold = 1'b0;
  limits.hard_packets = 4;
  add_inbound(20, 32'h1001, limits, plain, 1'b0);
  add_inbound(21, 32'h1002, '0, extended);
  limits = '0;
  limits.soft_bytes = 200;
  add_inbound(22, 32'h1003, limits, soft_bytes_sa, 1'b0);
  add_outbound(23, '0, outbound);

  // NO_SA
  expect_check(check_request(32'h1004, 1), VERDICT_NO_SA, 0, "unknown SPI");
  expect_check(check_request(32'h1001, 1, 1), VERDICT_NO_SA, 0, "other VRF");
  expect_check(check_request(32'h1001, 1, 0, 32'hc633_6402), VERDICT_NO_SA, 0,
               "other destination");

  // number 0, PASS and REPLAY
  expect_check(check_request(32'h1001, 0), VERDICT_REPLAY, 0, "number 0");
  expect_check(check_request(32'h1001, 1), VERDICT_PASS, 1, "first number");
  expect_commit(commit_request(plain, 1), COMMIT_OK, "commit 1");
  expect_check(check_request(32'h1001, 1), VERDICT_REPLAY, 1, "1 after its commit");
  expect_commit(commit_request(plain, 1), COMMIT_DUPLICATE, "1 again");
  expect_commit(commit_request(plain, 2, 1'b0), COMMIT_ICV_FAIL, "2 with a bad ICV");
  expect_check(check_request(32'h1001, 2), VERDICT_PASS, 2, "2 after the ICV failure");

  // TOO_OLD
  expect_commit(commit_request(plain, 1000), COMMIT_OK, "commit 1000");
  expect_check(check_request(32'h1001, 745), VERDICT_PASS, 745, "bottom of the window");
  expect_check(check_request(32'h1001, 744), VERDICT_TOO_OLD, 0, "below the window");
  expect_commit(commit_request(plain, 744), COMMIT_TOO_OLD, "commit below the window");
  expect_commit(commit_request(plain, 745), COMMIT_OK, "commit at the bottom");
  expect_check(check_request(32'h1002, 32'hffff_fff0), VERDICT_TOO_OLD, 0,
               "ESN high half below 0");
  expect_check(check_request(32'h1002, 32'h0000_0010), VERDICT_PASS, 16, "ESN small number");

  // STALE
  expect_commit(commit_request('{index: 14'd20, gen: 8'd1}, 5), COMMIT_STALE,
                "another generation");
  expect_commit(commit_request(outbound, 5), COMMIT_STALE, "an outbound handle");
  expect_commit(commit_request('{index: 14'd24, gen: 8'd0}, 5), COMMIT_STALE, "an unused index");

  // the fourth packet reaches the hard limit, completes and stops the SA
  expect_commit(commit_request(plain, 999), COMMIT_OK, "fourth packet");
  expect_check(check_request(32'h1001, 1001), VERDICT_STOPPED, 0, "check on the stopped SA");
  expect_commit(commit_request(plain, 998), COMMIT_STOPPED, "commit on the stopped SA");
  expect_commit(commit_request(plain, 997, 1'b0), COMMIT_STOPPED, "STOPPED before ICV_FAIL");
  expect_commit(commit_request('{index: 14'd20, gen: 8'd3}, 5), COMMIT_STALE,
                "STALE before STOPPED");
  read_sa(plain, 0, "stopped SA page 0");
  read_sa(plain, 1, "stopped SA page 1");

  // the soft byte limit posts once
  for (int unsigned number = 1; number <= 4; number++) begin
    expect_commit(commit_request(soft_bytes_sa, number, 1'b1, 100), COMMIT_OK, "soft byte count");
  end
  expect_check(check_request(32'h1003, 5), VERDICT_PASS, 5, "past the soft limit");
  sa_finish();
endtask

static task automatic test_outbound();
  sa_handle_t packets;
  sa_handle_t bytes;
  sa_handle_t numbers;
  sa_handle_t deleted;
  sa_handle_t lowered;
  ref_sa_limits_t limits = '0;

  start_block();
  limits.soft_packets = 3;
  limits.hard_packets = 5;
  add_outbound(100, limits, packets, 1'b0);
  limits = '0;
  limits.soft_bytes = 500;
  limits.hard_bytes = 1000;
  add_outbound(101, limits, bytes);
  limits = '0;
  limits.soft_seq = 2;
  limits.hard_seq = 3;
  add_outbound(102, limits, numbers);
  add_outbound(103, '0, deleted);
  add_outbound(104, '0, lowered);
  add_policy(protect_policy(1, 1, packets), CODE_OK, "policy on the packet limits");
  add_policy(protect_policy(2, 2, bytes), CODE_OK, "policy on the byte limits");
  add_policy(protect_policy(3, 3, numbers), CODE_OK, "policy on the number limits");
  add_policy(protect_policy(4, 4, deleted), CODE_OK, "policy on an SA to delete");
  add_policy(protect_policy(5, 5, lowered), CODE_OK, "policy on an SA to modify");
  commit_policies("commit the protect policies");

  for (int unsigned number = 1; number <= 5; number++) begin
    expect_allocation(1, REASON_MATCH, number, "within the packet limit");
  end
  expect_allocation(1, REASON_SA_STOPPED, 0, "after the hard packet limit");
  for (int unsigned number = 1; number <= 4; number++) begin
    expect_allocation(2, REASON_MATCH, number, "within the byte limit", 300);
  end
  expect_allocation(2, REASON_SA_STOPPED, 0, "after the hard byte limit", 300);
  for (int unsigned number = 1; number <= 3; number++) begin
    expect_allocation(3, REASON_MATCH, number, "within the number limit");
  end
  expect_allocation(3, REASON_SA_STOPPED, 0, "after the hard number limit");
  read_sa(packets, 0, "last number of the packet-limited SA");
  read_sa(bytes, 1, "counts of the byte-limited SA");

  expect_allocation(4, REASON_MATCH, 1, "before the delete");
  delete_sa(deleted, '0, CODE_OK, "delete the SA under policy 4");
  expect_allocation(4, REASON_SA_STALE, 0, "after the delete");
  expect_allocation(4, REASON_SA_STALE, 0, "still stale");

  expect_allocation(5, REASON_MATCH, 1, "before the modify");
  expect_allocation(5, REASON_MATCH, 2, "before the modify");
  limits = '0;
  limits.hard_packets = 1;
  cmd_expect(OP_SA_MODIFY, handle_args(lowered, sa_args(0, 0, 0, 0, 0, '0, 0, limits)), CODE_OK,
             "lower the hard limit below the count");
  expect_allocation(5, REASON_MATCH, 3, "the next allocation completes");
  expect_allocation(5, REASON_SA_STOPPED, 0, "and stops the SA");
  sa_finish();
endtask

// The low 32 bits wrap at the window edge.
static task automatic test_esn_wrap();
  sa_handle_t wrap;
  sa_handle_t plain;
  sa_handle_t last;
  logic [63:0] number;

  start_block();
  crypto.auto_hold = 1'b0;
  add_inbound(10, 32'h0a, '0, wrap);
  add_inbound(11, 32'h0b, '0, plain, 1'b0);
  add_inbound(12, 32'h0c, '0, last);

  // Tl >= W - 1 below the wrap
  expect_commit(commit_request(wrap, 64'h0_ffff_ff80), COMMIT_OK, "move below the wrap");
  expect_check(check_request(32'h0a, 32'hffff_ff90), VERDICT_PASS, 64'h0_ffff_ff90, "above T");
  expect_check(check_request(32'h0a, 32'h0000_0010), VERDICT_PASS, 64'h1_0000_0010,
               "past the wrap takes Th + 1");
  expect_check(check_request(32'h0a, 32'hffff_fe81), VERDICT_PASS, 64'h0_ffff_fe81,
               "bottom of the window");
  expect_check(check_request(32'h0a, 32'hffff_fe80), VERDICT_PASS, 64'h1_ffff_fe80,
               "below the bottom is the next epoch");

  // walk the top across the wrap, each number checked, committed and checked again
  for (number = 64'h0_ffff_ffc0; number <= 64'h1_0000_0040; number += 3) begin
    expect_check(check_request(32'h0a, number[31:0]), VERDICT_PASS, number, "walk");
    expect_commit(commit_request(wrap, number), COMMIT_OK, "walk");
    expect_check(check_request(32'h0a, number[31:0]), VERDICT_REPLAY, number, "walk replay");
  end

  // Tl < W - 1 above the wrap: T is 2^32 + 0x3e
  expect_check(check_request(32'h0a, 32'hffff_ff50), VERDICT_PASS, 64'h0_ffff_ff50,
               "inside the window below the wrap takes Th - 1");
  expect_check(check_request(32'h0a, 32'hffff_ffc3), VERDICT_REPLAY, 64'h0_ffff_ffc3,
               "committed below the wrap");
  expect_check(check_request(32'h0a, 32'hffff_ff3f), VERDICT_PASS, 64'h0_ffff_ff3f,
               "bottom edge");
  expect_check(check_request(32'h0a, 32'hffff_ff3e), VERDICT_PASS, 64'h1_ffff_ff3e,
               "below the bottom edge");
  expect_commit(commit_request(wrap, 64'h0_ffff_ff3f), COMMIT_OK, "commit at the bottom edge");
  expect_commit(commit_request(wrap, 64'h0_ffff_ff3e), COMMIT_TOO_OLD, "commit below it");

  // without ESN the number stays the low half
  expect_commit(commit_request(plain, 64'hffff_fff0), COMMIT_OK, "plain near 2^32");
  expect_check(check_request(32'h0b, 32'hffff_ffff), VERDICT_PASS, 64'hffff_ffff, "plain last");
  expect_check(check_request(32'h0b, 32'h0000_0005), VERDICT_TOO_OLD, 0, "plain does not wrap");

  // the last high half
  expect_commit(commit_request(last, 64'hffff_ffff_ffff_ff00), COMMIT_OK, "move to the last epoch");
  expect_check(check_request(32'h0c, 32'hffff_ffff), VERDICT_PASS, 64'hffff_ffff_ffff_ffff,
               "last number");
  expect_check(check_request(32'h0c, 32'h0000_0005), VERDICT_TOO_OLD, 0,
               "high half past 2^32-1");

  // random numbers around the top, judged by the model
  for (int unsigned count = 0; count < 300; count++) begin
    number = 64'h1_0000_0040 - 64'(random_below(600)) + 64'd300;
    void'(send_check(check_request(32'h0a, number[31:0])));
    if (chance(30)) void'(send_commit(commit_request(wrap, number)));
    if (sa_driver.backlog() > 8) repeat (4) @(posedge clk);
  end
  sa_finish();
endtask

// SA_MODIFY to limits below the counts: the next counted operation completes and stops
// the SA, for each kind of limit.
static task automatic test_modify_limits();
  sa_handle_t handles[3];
  sa_handle_t inbound;
  ref_sa_limits_t limits;

  start_block();
  crypto.auto_hold = 1'b0;
  for (int unsigned k = 0; k < 3; k++) begin
    add_outbound(10 + k, '0, handles[k]);
    add_policy(protect_policy(10 + k, 10 + k, handles[k]), CODE_OK, "protect policy");
  end
  commit_policies("commit");
  add_inbound(20, 32'h20, '0, inbound);
  for (int unsigned k = 0; k < 3; k++) begin
    for (int unsigned number = 1; number <= 5; number++) begin
      expect_allocation(10 + k, REASON_MATCH, number, "before the modify", 100);
    end
  end
  for (int unsigned number = 1; number <= 10; number++) begin
    expect_commit(commit_request(inbound, number), COMMIT_OK, "before the modify");
  end

  for (int unsigned k = 0; k < 3; k++) begin
    limits = '0;
    case (k)
      0: limits.hard_packets = 3;
      1: limits.hard_bytes = 300;
      default: limits.hard_seq = 3;
    endcase
    cmd_expect(OP_SA_MODIFY, handle_args(handles[k], sa_args(0, 0, 0, 0, 0, '0, 0, limits)),
               CODE_OK, "lower a limit below the count");
  end
  expect_allocation(10, REASON_MATCH, 6, "packets past the limit: the next allocation completes");
  expect_allocation(11, REASON_MATCH, 6, "bytes past the limit: the next allocation completes", 100);
  expect_allocation(12, REASON_MATCH, 6, "number past the limit: the next allocation completes");
  for (int unsigned k = 0; k < 3; k++) begin
    expect_allocation(10 + k, REASON_SA_STOPPED, 0, "then the SA is stopped");
  end

  limits = '0;
  limits.hard_seq = 5;
  cmd_expect(OP_SA_MODIFY, handle_args(inbound, sa_args(0, 0, 0, 0, 0, '0, 0, limits)), CODE_OK,
             "lower the inbound number limit below T");
  expect_check(check_request(32'h20, 11), VERDICT_PASS, 11, "not stopped by the modify");
  expect_commit(commit_request(inbound, 11), COMMIT_OK, "the next commit completes");
  expect_commit(commit_request(inbound, 12), COMMIT_STOPPED, "then the SA is stopped");
  sa_finish();
endtask
