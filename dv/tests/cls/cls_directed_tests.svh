// Directed classifier tests: ranges, order, keys, owner rules, batches and tuples

// background lookups on both channels, stopped by the caller
static task automatic start_feeders(input int unsigned depth = 4);
  feed_stop = 1'b0;
  fork
    feed(ChannelOut, depth);
    feed(ChannelIn, depth);
  join_none
endtask

static task automatic stop_feeders(input string what);
  feed_stop = 1'b1;
  @(posedge clk);
  drain(what);
endtask

static task automatic random_lookups(input int unsigned count, input string what);
  fork
    send_random_lookups(ChannelOut, count);
    send_random_lookups(ChannelIn, count);
  join
  drain(what);
endtask

static task automatic expect_add(input ref_policy_t policy, input int unsigned entries, input string what);
  cpl_t cpl;
  add_expect(policy, CODE_OK, what, cpl);
  check(cpl.data[1] == entries, $sformatf(
        "%s: %0d entries, expected %0d", what, cpl.data[1], entries));
endtask

static task automatic expect_too_many(input ref_policy_t policy, input string what);
  cpl_t cpl;
  add_expect(policy, CODE_TOO_MANY_ENTRIES, what, cpl);
  check(cpl.data[0] == MaxExpansion + 1, $sformatf(
        "%s: count %0d, expected %0d", what, cpl.data[0], MaxExpansion + 1));
endtask

static task automatic expect_status_bits(input bit epoch, input bit batch_failed, input string what);
  logic [31:0] status;
  read_status(status);
  check(status[StatusEpoch] == epoch && status[StatusBatchFailed] == batch_failed, $sformatf(
        "%s: STATUS 0x%08x, expected EPOCH %0d BATCH_FAILED %0d", what, status, epoch, batch_failed
        ));
endtask

// -----------------------------------------------------------------------------
// Ranges
// -----------------------------------------------------------------------------

static task automatic test_port_ranges();
  ref_policy_t policy;
  sel_req_t req;
  int unsigned inside_ports[6] = '{1, 2, 32767, 32768, 65533, 65534};

  start_dut();

  policy = wide_policy(1, DIR_OUT, 1, ACTION_BYPASS, 100);
  policy.selector.proto_any = 1'b0;
  policy.selector.proto = 8'd17;
  policy.selector.dst_port_lo = 1;
  policy.selector.dst_port_hi = 65534;
  expect_add(policy, 30, "destination ports 1-65534");

  policy = wide_policy(2, DIR_OUT, 1, ACTION_PROTECT, 50);
  policy.selector.proto_any = 1'b0;
  policy.selector.proto = 8'd17;
  policy.selector.src_port_lo = 5000;
  policy.selector.src_port_hi = 5000;
  policy.selector.dst_port_lo = 0;
  policy.selector.dst_port_hi = 0;
  expect_add(policy, 1, "single ports 5000 and 0");

  expect_add(wide_policy(3, DIR_OUT, 1, ACTION_DISCARD, 200), 1, "ports 0-65535");

  policy = wide_policy(4, DIR_IN, 1, ACTION_BYPASS, 10);
  policy.selector.src_port_lo = 1;
  policy.selector.src_port_hi = 65534;
  policy.selector.dst_port_lo = 443;
  policy.selector.dst_port_hi = 443;
  expect_add(policy, 30, "inbound source ports 1-65534, destination port 443");
  commit("commit port policies");

  req = base_request(1, 32'h0a00_0001, 32'h0b00_0001, 17, 5000, 0);
  expect_lookup(ChannelOut, req, REASON_MATCH, 2, "single ports");
  req.src_port = 4999;
  expect_lookup(ChannelOut, req, REASON_MATCH, 3, "source port below the single port");
  req.src_port = 5001;
  expect_lookup(ChannelOut, req, REASON_MATCH, 3, "source port above the single port");
  foreach (inside_ports[k]) begin
    req.dst_port = 16'(inside_ports[k]);
    expect_lookup(ChannelOut, req, REASON_MATCH, 1, $sformatf("destination port %0d", req.dst_port
                  ));
  end
  req.dst_port = 65535;
  expect_lookup(ChannelOut, req, REASON_MATCH, 3, "destination port 65535");
  req.proto = 6;
  req.dst_port = 100;
  expect_lookup(ChannelOut, req, REASON_MATCH, 3, "other protocol");

  req = base_request(1, 32'h0a00_0001, 32'h0b00_0001, 6, 1, 443);
  expect_lookup(ChannelIn, req, REASON_MATCH, 4, "inbound source port 1");
  req.src_port = 65534;
  expect_lookup(ChannelIn, req, REASON_MATCH, 4, "inbound source port 65534");
  req.src_port = 65535;
  expect_lookup(ChannelIn, req, REASON_NO_MATCH, 0, "inbound source port 65535");
  req.src_port = 0;
  expect_lookup(ChannelIn, req, REASON_NO_MATCH, 0, "inbound source port 0");
  req.src_port = 80;
  req.dst_port = 442;
  expect_lookup(ChannelIn, req, REASON_NO_MATCH, 0, "inbound destination port 442");
  req.dst_port = 444;
  expect_lookup(ChannelIn, req, REASON_NO_MATCH, 0, "inbound destination port 444");

  set_traffic(70, 80);
  random_lookups(400, "random port lookups");
endtask

static task automatic test_addr_range();
  ref_policy_t policy;
  sel_req_t req;
  logic [31:0] inside_addresses[6] = '{
      32'h1,
      32'h2,
      32'h7fff_ffff,
      32'h8000_0000,
      32'hffff_fffd,
      32'hffff_fffe
  };

  start_dut();

  policy = wide_policy(10, DIR_OUT, 0, ACTION_BYPASS, 10);
  policy.selector.src_lo = v4(1);
  policy.selector.src_hi = v4_top(32'hffff_fffe);
  policy.selector.dst_lo = v4(32'h0b00_0001);
  policy.selector.dst_hi = v4_top(32'h0b00_0001);
  expect_add(policy, 62, "source 1 to 2^32-2");
  expect_add(wide_policy(11, DIR_OUT, 0, ACTION_DISCARD, 20), 1, "outbound catch-all");

  policy = wide_policy(12, DIR_IN, 0, ACTION_PROTECT, 5);
  policy.selector.src_lo = v4(32'h0a01_0200);
  policy.selector.src_hi = v4_top(32'h0a01_02ff);
  policy.selector.dst_lo = v4(1);
  policy.selector.dst_hi = v4_top(32'hffff_fffe);
  expect_add(policy, 62, "inbound destination 1 to 2^32-2");
  commit("commit address policies");

  req = base_request(0, 0, 32'h0b00_0001, 6, 1234, 80);
  expect_lookup(ChannelOut, req, REASON_MATCH, 11, "source 0");
  foreach (inside_addresses[k]) begin
    req.src_addr = v4(inside_addresses[k]);
    expect_lookup(ChannelOut, req, REASON_MATCH, 10, $sformatf("source %08x", inside_addresses[k]));
  end
  req.src_addr = v4(32'hffff_ffff);
  expect_lookup(ChannelOut, req, REASON_MATCH, 11, "source 2^32-1");
  req.src_addr = v4(32'h1234_5678);
  req.dst_addr = v4(32'h0b00_0002);
  expect_lookup(ChannelOut, req, REASON_MATCH, 11, "other destination");

  req = base_request(0, 32'h0a01_0200, 0, 50, 0, 0);
  expect_lookup(ChannelIn, req, REASON_NO_MATCH, 0, "inbound destination 0");
  req.dst_addr = v4(1);
  expect_lookup(ChannelIn, req, REASON_IB_CLEAR, 12, "inbound destination 1");
  req.dst_addr = v4(32'hffff_fffe);
  req.src_addr = v4(32'h0a01_02ff);
  expect_lookup(ChannelIn, req, REASON_IB_CLEAR, 12, "inbound destination 2^32-2");
  req.dst_addr = v4(32'hffff_ffff);
  expect_lookup(ChannelIn, req, REASON_NO_MATCH, 0, "inbound destination 2^32-1");
  req.dst_addr = v4(32'h8000_0000);
  req.src_addr = v4(32'h0a01_0300);
  expect_lookup(ChannelIn, req, REASON_NO_MATCH, 0, "inbound source above the /24");
  req.src_addr = v4(32'h0a01_01ff);
  expect_lookup(ChannelIn, req, REASON_NO_MATCH, 0, "inbound source below the /24");
  req.src_addr = v4(32'h0a01_0280);
  req.owner_valid = 1'b1;
  req.owner = '{id: 12, gen: 0};
  expect_lookup(ChannelIn, req, REASON_MATCH, 12, "inbound owner match");

  set_traffic(70, 80);
  random_lookups(400, "random address lookups");
endtask

static task automatic test_cross_product();
  ref_policy_t policy;
  logic [63:0] low;
  logic [63:0] high;
  sel_req_t req;

  start_dut();

  policy = wide_policy(20, DIR_OUT, 0, ACTION_BYPASS, 1);
  policy.selector.proto_any = 1'b0;
  policy.selector.proto = 8'd6;
  policy.selector.src_port_lo = 1;
  policy.selector.src_port_hi = 510;
  policy.selector.dst_port_lo = 1;
  policy.selector.dst_port_hi = 510;
  expect_add(policy, 256, "16 x 16 port prefixes");

  policy = wide_policy(21, DIR_IN, 0, ACTION_DISCARD, 1);
  policy.selector.src_lo = v4(32'h0a00_0000);
  policy.selector.src_hi = v4_top(32'h0a00_0002);
  policy.selector.dst_lo = v4(32'h0b00_0000);
  policy.selector.dst_hi = v4_top(32'h0b00_0002);
  range_of(PortWidth, 8, low, high);
  policy.selector.src_port_lo = 16'(low);
  policy.selector.src_port_hi = 16'(high);
  policy.selector.dst_port_lo = 16'(low);
  policy.selector.dst_port_hi = 16'(high);
  expect_add(policy, 256, "2 x 2 x 8 x 8 prefixes");
  commit("commit 256-entry policies");

  // 258 is the smallest product above 256 (257 is prime), reported as 257
  policy = wide_policy(22, DIR_OUT, 0, ACTION_BYPASS, 1);
  range_of(Ipv4Width, 43, low, high);
  policy.selector.src_lo = v4(32'(low));
  policy.selector.src_hi = v4_top(32'(high));
  range_of(PortWidth, 3, low, high);
  policy.selector.src_port_lo = 16'(low);
  policy.selector.src_port_hi = 16'(high);
  range_of(PortWidth, 2, low, high);
  policy.selector.dst_port_lo = 16'(low);
  policy.selector.dst_port_hi = 16'(high);
  check(ref_model::ref_entry_count(policy.selector) == 258, "stimulus: 43 x 3 x 2 prefixes");
  expect_too_many(policy, "43 x 3 x 2 prefixes");

  policy = wide_policy(23, DIR_OUT, 0, ACTION_BYPASS, 1);
  policy.selector.src_lo = v4(1);
  policy.selector.src_hi = v4_top(32'hffff_fffe);
  policy.selector.dst_lo = v4(1);
  policy.selector.dst_hi = v4_top(32'hffff_fffe);
  policy.selector.src_port_lo = 1;
  policy.selector.src_port_hi = 65534;
  policy.selector.dst_port_lo = 1;
  policy.selector.dst_port_hi = 65534;
  expect_too_many(policy, "62 x 62 x 30 x 30 prefixes");

  policy = wide_policy(24, DIR_OUT, 0, ACTION_BYPASS, 1);
  policy.selector.src_lo = v4(0);
  policy.selector.src_hi = v4_top(2);
  policy.selector.src_port_lo = 1;
  policy.selector.src_port_hi = 510;
  policy.selector.dst_port_lo = 1;
  policy.selector.dst_port_hi = 510;
  expect_too_many(policy, "2 x 16 x 16 prefixes");
  cmd_expect(OP_COMMIT, '0, CODE_BATCH_FAILED, "commit after refused adds");
  abort("abort refused adds");
  read_back_policies(25);

  req = base_request(0, 32'h0102_0304, 32'h0506_0708, 6, 1, 1);
  expect_lookup(ChannelOut, req, REASON_MATCH, 20, "ports 1 and 1");
  req.src_port = 510;
  req.dst_port = 510;
  expect_lookup(ChannelOut, req, REASON_MATCH, 20, "ports 510 and 510");
  req.src_port = 511;
  expect_lookup(ChannelOut, req, REASON_NO_MATCH, 0, "source port 511");
  req.src_port = 256;
  req.dst_port = 0;
  expect_lookup(ChannelOut, req, REASON_NO_MATCH, 0, "destination port 0");
  req.dst_port = 255;
  expect_lookup(ChannelOut, req, REASON_MATCH, 20, "ports 256 and 255");

  range_of(PortWidth, 8, low, high);
  req = base_request(0, 32'h0a00_0002, 32'h0b00_0000, 6, 0, 0);
  req.src_port = 16'(low);
  req.dst_port = 16'(high);
  expect_lookup(ChannelIn, req, REASON_MATCH, 21, "inbound corner");
  req.src_addr = v4(32'h0a00_0003);
  expect_lookup(ChannelIn, req, REASON_NO_MATCH, 0, "inbound source past the range");
  req.src_addr = v4(32'h0a00_0001);
  req.dst_port = 16'(high + 1);
  expect_lookup(ChannelIn, req, REASON_NO_MATCH, 0, "inbound destination port past the range");

  set_traffic(70, 80);
  random_lookups(400, "random cross-product lookups");
endtask

// -----------------------------------------------------------------------------
// Order and keys
// -----------------------------------------------------------------------------

static task automatic test_equal_priority();
  ref_policy_t policy;
  sel_req_t req = base_request(0, 32'h0a00_0001, 32'h0b00_0001, 6, 1000, 80);
  int unsigned ids[4] = '{7, 12, 3, 5};

  start_dut();
  foreach (ids[k]) begin
    add_policy(wide_policy(ids[k], DIR_OUT, 0, action_e'(k % 3), 50), "outbound, priority 50");
    add_policy(wide_policy(ids[k] + 100, DIR_IN, 0, action_e'(k % 2), 50), "inbound, priority 50");
  end
  policy = wide_policy(40, DIR_OUT, 0, ACTION_DISCARD, 49);
  policy.selector.dst_lo = v4(32'h0b00_0009);
  policy.selector.dst_hi = v4_top(32'h0b00_0009);
  add_policy(policy, "narrow policy, priority 49");
  commit("commit equal priorities");

  expect_lookup(ChannelOut, req, REASON_MATCH, 3, "smallest id of four equal priorities");
  expect_lookup(ChannelIn, req, REASON_MATCH, 103, "inbound, smallest id");
  req.dst_addr = v4(32'h0b00_0009);
  expect_lookup(ChannelOut, req, REASON_MATCH, 40, "smaller priority beats a smaller id");
  req.dst_addr = v4(32'h0b00_0001);

  cmd_expect(OP_POLICY_DELETE, id_args(3), CODE_OK, "delete 3");
  expect_lookup(ChannelOut, req, REASON_MATCH, 3, "delete unseen before commit");
  commit("commit delete of 3");
  expect_lookup(ChannelOut, req, REASON_MATCH, 5, "5 next after 3 left");

  cmd_expect(OP_POLICY_MODIFY, modify_args(12, 0, ACTION_BYPASS, 0, '0, 1, 49), CODE_OK,
             "move 12 to priority 49");
  expect_lookup(ChannelOut, req, REASON_MATCH, 5, "priority change unseen before commit");
  commit("commit priority change");
  expect_lookup(ChannelOut, req, REASON_MATCH, 12, "12 first at priority 49");
  cmd_expect(OP_POLICY_MODIFY, modify_args(12, 0, ACTION_BYPASS, 0, '0, 1, 50), CODE_OK,
             "move 12 back to priority 50");
  cmd_expect(OP_POLICY_MODIFY, modify_args(103, 0, ACTION_BYPASS, 0, '0, 1, 51), CODE_OK,
             "move 103 to priority 51");
  commit("commit priorities back");
  expect_lookup(ChannelOut, req, REASON_MATCH, 5, "5 first again");
  expect_lookup(ChannelIn, req, REASON_MATCH, 105, "inbound 105 first after 103 moved down");

  // extreme priorities
  add_policy(wide_policy(4000, DIR_OUT, 1, ACTION_BYPASS, 0), "priority 0, id 4000");
  add_policy(wide_policy(100, DIR_OUT, 1, ACTION_DISCARD, 0), "priority 0, id 100");
  add_policy(wide_policy(0, DIR_OUT, 1, ACTION_PROTECT, 24'hff_ffff), "priority max, id 0");
  commit("commit extreme priorities");
  req.vrf = 1;
  expect_lookup(ChannelOut, req, REASON_MATCH, 100, "priority 0, smaller id");
  cmd_expect(OP_POLICY_DELETE, id_args(100), CODE_OK, "delete 100");
  cmd_expect(OP_POLICY_DELETE, id_args(4000), CODE_OK, "delete 4000");
  commit("commit deletes");
  expect_lookup(ChannelOut, req, REASON_MATCH, 0, "largest priority last");

  set_traffic(70, 80);
  random_lookups(300, "random lookups on equal priorities");
endtask

static task automatic test_apart();
  ref_policy_t policy;
  cpl_t cpl;
  sel_req_t req = base_request(1, 32'h0a00_0001, 32'h0b00_0001, 6, 1000, 80);

  start_dut();
  add_policy(wide_policy(1, DIR_OUT, 1, ACTION_BYPASS, 5), "outbound VRF 1");
  add_policy(wide_policy(2, DIR_OUT, 2, ACTION_DISCARD, 5), "outbound VRF 2");
  add_policy(wide_policy(3, DIR_IN, 1, ACTION_BYPASS, 5), "inbound VRF 1");
  add_policy(wide_policy(4, DIR_IN, 2, ACTION_DISCARD, 5), "inbound VRF 2");
  add_policy(wide_policy(5, DIR_OUT, 4095, ACTION_PROTECT, 5), "outbound VRF 4095");
  commit("commit VRF policies");

  expect_lookup(ChannelOut, req, REASON_MATCH, 1, "outbound VRF 1");
  expect_lookup(ChannelIn, req, REASON_MATCH, 3, "inbound VRF 1");
  req.vrf = 2;
  expect_lookup(ChannelOut, req, REASON_MATCH, 2, "outbound VRF 2");
  expect_lookup(ChannelIn, req, REASON_MATCH, 4, "inbound VRF 2");
  req.vrf = 3;
  expect_lookup(ChannelOut, req, REASON_NO_MATCH, 0, "outbound VRF 3");
  expect_lookup(ChannelIn, req, REASON_NO_MATCH, 0, "inbound VRF 3");
  req.vrf = 4095;
  expect_lookup(ChannelOut, req, REASON_MATCH, 5, "outbound VRF 4095");
  expect_lookup(ChannelIn, req, REASON_NO_MATCH, 0, "inbound VRF 4095");
  req.vrf = 1;
  req.family = FAMILY_IPV6;
  expect_lookup(ChannelOut, req, REASON_NO_MATCH, 0, "outbound IPv6 family");
  expect_lookup(ChannelIn, req, REASON_NO_MATCH, 0, "inbound IPv6 family");

  if (!DualStack) begin
    policy = wide_policy(6, DIR_OUT, 1, ACTION_BYPASS, 1);
    policy.selector.family = FAMILY_IPV6;
    add_expect(policy, CODE_BAD_FIELD, "IPv6 policy in gw4", cpl);
    cmd_expect(OP_COMMIT, '0, CODE_BATCH_FAILED, "commit after the IPv6 policy");
    abort("abort IPv6 policy");
  end

  set_traffic(70, 80);
  random_lookups(300, "random VRF lookups");
endtask

static task automatic test_ib_rules();
  ref_policy_t policy;
  sel_req_t req;
  sel_res_t res;
  cpl_t cpl;
  sa_handle_t sa;

  start_dut();
  policy = wide_policy(30, DIR_IN, 0, ACTION_PROTECT, 1);
  policy.selector.dst_lo = v4(32'h0b00_0000);
  policy.selector.dst_hi = v4_top(32'h0b00_00ff);
  sa = policy.sa;
  add_policy(policy, "inbound protect 30");
  add_policy(wide_policy(31, DIR_IN, 0, ACTION_BYPASS, 2), "inbound bypass 31");
  add_policy(wide_policy(33, DIR_OUT, 0, ACTION_PROTECT, 1), "outbound protect 33");
  commit("commit owner policies");

  req = base_request(0, 32'h0a00_0001, 32'h0b00_0005, 50, 0, 0);
  req.owner_valid = 1'b1;
  req.owner = '{id: 30, gen: 0};
  lookup(ChannelIn, req, res);
  check(
      res.reason == REASON_MATCH && res.action == ACTION_PROTECT && res.sa == sa &&
            res.policy == req.owner,
      $sformatf("owner match: %s", result_text(res)));
  req.owner.gen = 1;
  lookup(ChannelIn, req, res);
  check(
      res.reason == REASON_IB_MISMATCH && res.matched && res.policy.id == 30 &&
            res.action == ACTION_DISCARD && res.sa == 0,
      $sformatf("owner generation 1: %s", result_text(res)));
  req.owner = '{id: 31, gen: 0};
  expect_lookup(ChannelIn, req, REASON_IB_MISMATCH, 30, "owner of another policy");
  req.owner_valid = 1'b0;
  lookup(ChannelIn, req, res);
  check(
      res.reason == REASON_IB_CLEAR && res.matched && res.policy.id == 30 &&
            res.action == ACTION_DISCARD && res.sa == 0,
      $sformatf("clear packet on protect: %s", result_text(res)));
  req.dst_addr = v4(32'h0c00_0001);
  lookup(ChannelIn, req, res);
  check(res.reason == REASON_MATCH && res.action == ACTION_BYPASS && res.policy.id == 31, $sformatf(
        "clear packet on bypass: %s", result_text(res)));
  req.owner_valid = 1'b1;
  req.owner = '{id: 31, gen: 0};
  expect_lookup(ChannelIn, req, REASON_IB_MISMATCH, 31, "owner on a bypass policy");

  // the outbound channel ignores the owner
  req.owner = '{id: 99, gen: 9};
  lookup(ChannelOut, req, res);
  check(
      res.reason == REASON_MATCH && res.action == ACTION_PROTECT && res.policy.id == 33 &&
            res.sa == wide_policy(
      33, DIR_OUT, 0, ACTION_PROTECT, 1).sa && res.seq == 1, $sformatf(
      "outbound protect with an owner, first number of its SA: %s", result_text(res)));

  // the numbers of one SA follow the order of the lookups
  for (int unsigned number = 2; number <= 5; number++) begin
    lookup(ChannelOut, req, res);
    check(res.reason == REASON_MATCH && res.policy.id == 33 && res.seq == number, $sformatf(
          "outbound protect lookup %0d: %s", number, result_text(res)));
  end

  // delete and re-add moves the generation on
  cmd_expect(OP_POLICY_DELETE, id_args(30), CODE_OK, "delete 30");
  commit("commit delete of 30");
  req.dst_addr = v4(32'h0b00_0005);
  req.owner = '{id: 30, gen: 0};
  expect_lookup(ChannelIn, req, REASON_IB_MISMATCH, 31, "owner 30 after its delete");
  add_expect(policy, CODE_OK, "re-add 30", cpl);
  check(cpl.data[0][7:0] == 1, $sformatf("re-added 30 has generation %0d", cpl.data[0][7:0]));
  commit("commit re-add of 30");
  lookup(ChannelIn, req, res);
  check(res.reason == REASON_IB_MISMATCH && res.policy == policy_ref_t'{id: 30, gen: 1},
        $sformatf("owner with the old generation: %s", result_text(res)));
  req.owner.gen = 1;
  expect_lookup(ChannelIn, req, REASON_MATCH, 30, "owner with the new generation");

  cmd_expect(OP_POLICY_MODIFY, modify_args(30, 1, ACTION_BYPASS, 0, '0, 0, 0), CODE_OK,
             "30 to bypass");
  commit("commit bypass");
  expect_lookup(ChannelIn, req, REASON_IB_MISMATCH, 30, "owner of a policy no longer protect");
  req.owner_valid = 1'b0;
  expect_lookup(ChannelIn, req, REASON_MATCH, 30, "clear packet on 30 as bypass");
  cmd_expect(OP_POLICY_MODIFY, modify_args(30, 1, ACTION_PROTECT, 1, '{index: 7, gen: 7}, 0, 0),
             CODE_OK, "30 back to protect with a new SA");
  commit("commit protect");
  req.owner_valid = 1'b1;
  lookup(ChannelIn, req, res);
  check(res.reason == REASON_MATCH && res.sa == sa_handle_t'{index: 7, gen: 7}, $sformatf(
        "new SA handle: %s", result_text(res)));

  set_traffic(70, 80);
  random_lookups(300, "random owner lookups");
endtask

// -----------------------------------------------------------------------------
// Batches
// -----------------------------------------------------------------------------

static task automatic test_batch_failed();
  ref_policy_t narrow;
  sel_req_t req = base_request(0, 32'h0a00_0001, 32'h0b00_0007, 6, 1000, 80);
  logic [63:0] low;
  logic [63:0] high;

  start_dut();
  add_policy(wide_policy(1, DIR_OUT, 0, ACTION_BYPASS, 10), "add 1");
  narrow = wide_policy(2, DIR_OUT, 0, ACTION_DISCARD, 5);
  narrow.selector.dst_lo = v4(32'h0b00_0008);
  narrow.selector.dst_hi = v4_top(32'h0b00_0008);
  add_policy(narrow, "add 2");
  commit("commit 1 and 2");
  expect_status_bits(1, 0, "after the first commit");

  set_traffic(50, 80);
  start_feeders();

  narrow.id = 3;
  narrow.action = ACTION_PROTECT;
  narrow.prio = 1;
  narrow.selector.dst_lo = v4(32'h0b00_0007);
  narrow.selector.dst_hi = v4_top(32'h0b00_0007);
  add_policy(narrow, "add 3");
  cmd_expect(OP_POLICY_DELETE, id_args(99), CODE_NO_POLICY, "delete absent 99");
  cmd_expect(OP_POLICY_MODIFY, modify_args(1, 1, ACTION_DISCARD, 0, '0, 0, 0), CODE_OK,
             "1 to discard");
  expect_status_bits(1, 1, "after a failed delete");
  cmd_expect(OP_COMMIT, '0, CODE_BATCH_FAILED, "commit of a failed batch");
  expect_status_bits(1, 1, "after the refused commit");
  expect_lookup(ChannelOut, req, REASON_MATCH, 1, "old list after the refused commit");
  add_policy(wide_policy(4, DIR_IN, 0, ACTION_BYPASS, 10), "add 4 to the failed batch");
  cmd_expect(OP_COMMIT, '0, CODE_BATCH_FAILED, "second commit of the failed batch");
  abort("abort the failed batch");
  expect_status_bits(1, 0, "after abort");
  read_back_policies(5);
  cmd_expect(OP_COMMIT, '0, CODE_OK, "commit after abort, nothing staged");
  expect_status_bits(1, 0, "after the empty commit");
  expect_lookup(ChannelOut, req, REASON_MATCH, 1, "abort dropped 3 and the modify");

  // failed modify, then failed add
  add_policy(narrow, "add 3 again");
  cmd_expect(OP_POLICY_MODIFY, modify_args(2, 0, ACTION_BYPASS, 0, '0, 0, 0), CODE_BAD_FIELD,
             "modify without change bits");
  cmd_expect(OP_COMMIT, '0, CODE_BATCH_FAILED, "commit after a failed modify");
  abort("abort after a failed modify");
  add_policy(narrow, "add 3 once more");
  narrow.id = 5;
  range_of(PortWidth, 30, low, high);
  narrow.selector.src_port_lo = 16'(low);
  narrow.selector.src_port_hi = 16'(high);
  narrow.selector.dst_port_lo = 16'(low);
  narrow.selector.dst_port_hi = 16'(high);
  expect_too_many(narrow, "add 5 with 900 entries");
  cmd_expect(OP_COMMIT, '0, CODE_BATCH_FAILED, "commit after a refused add");
  abort("abort after a refused add");

  // a clean batch goes through
  narrow.id = 3;
  narrow.selector.src_port_lo = 0;
  narrow.selector.src_port_hi = '1;
  narrow.selector.dst_port_lo = 0;
  narrow.selector.dst_port_hi = '1;
  add_policy(narrow, "add 3 in a clean batch");
  cmd_expect(OP_POLICY_MODIFY, modify_args(1, 1, ACTION_DISCARD, 0, '0, 0, 0), CODE_OK,
             "1 to discard");
  cmd_expect(OP_POLICY_DELETE, id_args(2), CODE_OK, "delete 2");
  commit("commit the clean batch");
  expect_status_bits(0, 0, "after the clean batch");
  expect_lookup(ChannelOut, req, REASON_MATCH, 3, "3 after the clean batch");
  req.dst_addr = v4(32'h0b00_0008);
  expect_lookup(ChannelOut, req, REASON_MATCH, 1, "2 gone after the clean batch");

  stop_feeders("batch traffic");
  read_back_policies(6);
endtask

static task automatic test_empty_commit();
  cpl_t cpl;
  logic [31:0] status;
  int unsigned id;

  start_dut();
  add_random_policies(12, 8);
  commit("commit seed policies");

  set_traffic(100, 80);
  start_feeders();
  for (int round = 0; round < 6; round++) begin
    // a small batch
    for (int change = 0; change < 3; change++) begin
      id = random_free_id(64);
      if (id < NumPolicies) add_random(id, 8, 1'b1, cpl, 1'b0);
    end
    if (ref_live_ids.size() != 0) begin
      id = ref_live_ids[random_below(ref_live_ids.size())];
      if (ref_model::ref_is_staged(id)) begin
        cmd_run(OP_POLICY_MODIFY, modify_args(
                id, 1, action_e'(random_below(3)), 0, '0, 1, random_below(16)), cpl);
      end
    end

    // the second COMMIT waits for the first one's retire and finds nothing staged
    cmd_push(OP_COMMIT, '0);
    cmd_push(OP_COMMIT, '0);
    cmd_push(OP_NOP, '0);
    cmd_collect(cpl);
    check(cpl.code == CODE_OK, $sformatf("round %0d: first commit %s", round, ref_model::code_text(cpl.code)));
    cmd_collect(cpl);
    check(cpl.code == CODE_OK, $sformatf("round %0d: empty commit %s", round, ref_model::code_text(cpl.code)));
    cmd_collect(cpl);
    read_status(status);
    check(status[StatusEpoch] == ref_model::ref_epoch() && !status[StatusBusy], $sformatf(
          "round %0d: STATUS 0x%08x, expected EPOCH %0d and idle", round, status, ref_model::ref_epoch()));

    // an abort with a COMMIT right behind it
    id = random_free_id(64);
    if (id < NumPolicies) push_random(id, 8);
    cmd_push(OP_ABORT, '0);
    cmd_push(OP_COMMIT, '0);
    while (commands.size() != 0) cmd_collect(cpl);
  end
  stop_feeders("empty commit traffic");
  read_back_policies(64);
endtask

// -----------------------------------------------------------------------------
// Tuples
// -----------------------------------------------------------------------------

static function automatic args_t tuple_args(
    input int unsigned tuple, input int unsigned src_len, input int unsigned dst_len,
    input bit proto_exact, input int unsigned src_port_len, input int unsigned dst_port_len);
  args_t args = '0;
  args[0] = 32'(tuple);
  args[1] = {proto_exact, 2'b0, 5'(dst_port_len), 3'b0, 5'(src_port_len), 8'(dst_len), 8'(src_len)};
  args[2] = random_word();
  args[3] = random_word();
  args[4] = random_word();
  args[5] = random_word();
  return args;
endfunction

static task automatic test_tuple_set();
  ref_policy_t policy;
  cpl_t cpl;
  sel_req_t req;
  sel_res_t res;
  int unsigned lengths[8][5] = '{
      '{32, 32, 1, 16, 16},
      '{32, 32, 1, 0, 16},
      '{24, 24, 0, 0, 0},
      '{16, 8, 0, 0, 0},
      '{0, 0, 1, 0, 16},
      '{0, 0, 0, 0, 8},
      '{0, 16, 0, 0, 0},
      '{0, 0, 0, 0, 0}
  };

  start_dut();
  add_policy(wide_policy(1, DIR_OUT, 0, ACTION_BYPASS, 1), "add 1");
  cmd_expect(OP_TUPLE_SET, tuple_args(0, 32, 32, 1, 16, 16), CODE_TABLES_NOT_EMPTY,
             "tuple set with a staged policy");
  commit("commit 1");
  cmd_expect(OP_TUPLE_SET, tuple_args(0, 32, 32, 1, 16, 16), CODE_TABLES_NOT_EMPTY,
             "tuple set with a committed policy");
  cmd_expect(OP_POLICY_DELETE, id_args(1), CODE_OK, "delete 1");
  cmd_expect(OP_TUPLE_SET, tuple_args(0, 32, 32, 1, 16, 16), CODE_TABLES_NOT_EMPTY,
             "tuple set with a delete staged");
  commit("commit delete of 1");
  foreach (lengths[t]) begin
    cmd_expect(OP_TUPLE_SET, tuple_args(
               t, lengths[t][0], lengths[t][1], lengths[t][2], lengths[t][3], lengths[t][4]),
               CODE_OK, $sformatf("tuple %0d on empty tables", t));
  end

  // classification follows the model with the new tuples
  add_random_policies(40, 16);
  commit("commit random policies");
  set_traffic(70, 80);
  random_lookups(600, "random lookups with new tuples");
  read_back_policies(40);

  // With a source length in tuple 7 a full wildcard has no tuple and can only go to
  // the stash, and 90 such entries cannot all go there.
  for (int unsigned id = 0; id < 40; id++)
    cmd_expect(OP_POLICY_DELETE, id_args(id), CODE_OK, "delete random policy");
  commit("commit deletes");
  cmd_expect(OP_TUPLE_SET, tuple_args(7, 8, 0, 0, 0, 0), CODE_OK, "tuple 7 with a /8 source");
  allow_table_full = 1'b1;
  add_run(wide_policy(2, DIR_OUT, 0, ACTION_BYPASS, 5), cpl);
  $display("full wildcard without a tuple: %s", ref_model::code_text(cpl.code));
  policy = wide_policy(3, DIR_OUT, 0, ACTION_DISCARD, 1);
  policy.selector.src_port_lo = 1;
  policy.selector.src_port_hi = 65534;
  policy.selector.dst_hi = v4_top(32'hdfff_ffff);
  check(ref_model::ref_homeless_entries(policy.selector) == 90, "stimulus: 90 entries without a tuple");
  add_expect(policy, CODE_TABLE_FULL, "90 entries without a tuple", cpl);
  allow_table_full = 1'b0;
  abort("abort after TABLE_FULL");
  if (ref_model::ref_batch_failed()) abort("abort again");
  policy = wide_policy(4, DIR_OUT, 0, ACTION_BYPASS, 1);
  policy.selector.src_lo = v4(32'h0a00_0000);
  policy.selector.src_hi = v4_top(32'h0aff_ffff);
  add_policy(policy, "a /8 source fits tuple 7");
  commit("commit /8 policy");
  allow_table_full = 1'b1;
  add_run(wide_policy(2, DIR_OUT, 0, ACTION_DISCARD, 5), cpl);
  allow_table_full = 1'b0;
  if (cpl.code == CODE_OK) commit("commit the wildcard");
  else abort("abort the wildcard");
  req = base_request(0, 32'h0a12_3456, 32'h0b00_0001, 6, 1, 2);
  expect_lookup(ChannelOut, req, REASON_MATCH, 4, "inside the /8");
  req.src_addr = v4(32'h0b00_0000);
  lookup(ChannelOut, req, res);
  set_traffic(70, 80);
  random_lookups(300, "random lookups with the wildcard");
endtask

// -----------------------------------------------------------------------------
// Counters
// -----------------------------------------------------------------------------

static task automatic test_counters();
  cpl_t cpl;
  int unsigned id;
  longint unsigned matched_before;

  start_dut();
  add_random_policies(10, 8);
  add_policy(wide_policy(10, DIR_OUT, 0, ACTION_BYPASS, 24'hff_fff0), "outbound catch-all");
  add_policy(wide_policy(11, DIR_IN, 0, ACTION_DISCARD, 24'hff_fff0), "inbound catch-all");
  commit("commit counter policies");

  // reads under traffic land between the count at the push and the count at the end
  matched_before = matched_results;
  set_traffic(80, 70);
  start_feeders();
  for (int read = 0; read < 60; read++) begin
    repeat (random_below(200)) @(posedge clk);
    id = random_below(12);
    cmd_run(OP_COUNTER_READ, id_args(id, chance(50) ? 32'h8000_0000 : 0), cpl);
  end
  stop_feeders("counter traffic");
  check(matched_results - matched_before > 500, $sformatf(
        "only %0d matched results under traffic", matched_results - matched_before));

  // idle now, so every counter must match exactly
  read_back_counters(12);
  read_back_counters(12, 1'b1);
  for (id = 0; id < 12; id++) begin
    cmd_run(OP_COUNTER_READ, id_args(id), cpl);
    check(cpl.data == 0, $sformatf("counter %0d not zero after a clearing read", id));
  end

  // a re-add starts from zero
  random_lookups(200, "lookups before the re-add");
  cmd_expect(OP_POLICY_DELETE, id_args(10), CODE_OK, "delete 10");
  commit("commit delete of 10");
  add_policy(wide_policy(10, DIR_OUT, 0, ACTION_BYPASS, 24'hff_fff0), "re-add 10");
  cmd_run(OP_COUNTER_READ, id_args(10), cpl);
  check(cpl.code == CODE_OK && cpl.data == 0, "counters of a re-added policy not zero");
  commit("commit re-add of 10");
  random_lookups(200, "lookups after the re-add");
  read_back_counters(12);
endtask
