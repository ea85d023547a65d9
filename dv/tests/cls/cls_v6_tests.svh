// IPv6 and dual-stack classifier tests, for builds with DualStack set

static function automatic ref_policy_t v6_policy(input int unsigned id, input dir_e dir,
                                                 input int unsigned vrf, input action_e action,
                                                 input int unsigned prio);
  ref_policy_t policy = wide_policy(id, dir, vrf, action, prio);
  policy.selector.family = FAMILY_IPV6;
  return policy;
endfunction

static function automatic sel_req_t v6_request(input int unsigned vrf, input logic [AddrWidth-1:0] src,
                                               input logic [AddrWidth-1:0] dst, input int unsigned proto,
                                               input int unsigned src_port, input int unsigned dst_port);
  sel_req_t req = base_request(vrf, 0, 0, proto, src_port, dst_port);
  req.family = FAMILY_IPV6;
  req.src_addr = src;
  req.dst_addr = dst;
  return req;
endfunction

// bit 0 is the least significant bit of the address
static function automatic logic [AddrWidth-1:0] bit_address(input int unsigned position);
  return AddrWidth'(1) << position;
endfunction

// -----------------------------------------------------------------------------
// Ranges
// -----------------------------------------------------------------------------

// The widest 128-bit range, 1 to 2^128-2, covers 254 prefixes. Crossed with any
// other range it passes 256, and on its own it passes the count but crowds the
// tuples: a tuple of source length s holds at most one group of 8 at each end of
// the range and the one entry of length s there, so all eight tuples and the stash
// hold at most 208 of the 254 entries. The model takes TABLE_FULL for it only with
// more than 64 entries crowded.
static task automatic v6_widest_range();
  ref_policy_t policy;
  cpl_t cpl;
  sel_req_t req;
  logic [AddrWidth-1:0] top = '1;

  policy = v6_policy(1, DIR_OUT, 0, ACTION_BYPASS, 10);
  policy.selector.src_lo = 1;
  policy.selector.src_hi = top - 1;
  policy.selector.dst_lo = 1;
  policy.selector.dst_hi = top - 1;
  check(ref_model::ref_entry_count(policy.selector) == 254 * 254, "stimulus: 254 x 254 prefixes");
  expect_too_many(policy, "source and destination 1 to 2^128-2");
  policy.selector.dst_lo = 0;
  policy.selector.dst_hi = 2;
  expect_too_many(policy, "254 x 2 prefixes");
  policy.selector.dst_hi = '1;
  policy.selector.src_port_lo = 1;
  policy.selector.src_port_hi = 2;
  expect_too_many(policy, "254 address prefixes x 2 source port prefixes");
  cmd_expect(OP_COMMIT, '0, CODE_BATCH_FAILED, "commit after refused adds");
  abort("abort refused adds");

  policy.selector.src_port_lo = 0;
  policy.selector.src_port_hi = '1;
  check(ref_model::ref_entry_count(policy.selector) == 254, "stimulus: 254 prefixes");
  $display("254-entry policy: %0d crowded entries under the reset tuples",
           ref_model::ref_crowded_entries(policy.selector));
  allow_table_full = 1'b1;
  add_run(policy, cpl);
  allow_table_full = 1'b0;
  figure("cls_v6_widest_range_add", ref_model::code_text(cpl.code));
  if (cpl.code != CODE_OK) begin
    abort("abort the 254-entry policy");
    return;
  end
  check(cpl.data[1] == 254, $sformatf("254-entry policy: %0d entries", cpl.data[1]));
  commit("commit the 254-entry policy");
  req = v6_request(0, 0, bit_address(100), 6, 1, 2);
  expect_lookup(ChannelOut, req, REASON_NO_MATCH, 0, "source 0");
  for (int unsigned position = 0; position < AddrWidth; position++) begin
    req.src_addr = bit_address(position);
    expect_lookup(ChannelOut, req, REASON_MATCH, 1, $sformatf("source 2^%0d", position));
  end
  req.src_addr = top - 1;
  expect_lookup(ChannelOut, req, REASON_MATCH, 1, "source 2^128-2");
  req.src_addr = top;
  expect_lookup(ChannelOut, req, REASON_NO_MATCH, 0, "source 2^128-1");
  cmd_expect(OP_POLICY_DELETE, id_args(1), CODE_OK, "delete the 254-entry policy");
  commit("commit the delete");
endtask

// Ranges of a few prefixes around the 32-bit word edges of the field, each on a VRF
// of its own, as source outbound and as destination inbound.
static task automatic test_v6_ranges();
  ref_policy_t policy;
  sel_req_t req;
  logic [AddrWidth-1:0] edges[5];
  logic [AddrWidth-1:0] host = {16'h2a00, 112'h1234_5678_9abc_def0_0fed_cba9_8765};
  logic [AddrWidth-1:0] edge_address;

  require_dual_stack();
  start_dut();
  v6_widest_range();

  edges = '{bit_address(32), bit_address(64), bit_address(96), bit_address(127),
            bit_address(127) + bit_address(64)};
  foreach (edges[k]) begin
    // b-3 (/128), b-2 to b-1 (/127), b to b+3 (/126), b+4 (/128)
    policy = v6_policy(10 + k, DIR_OUT, 10 + k, ACTION_DISCARD, 10);
    policy.selector.src_lo = edges[k] - 3;
    policy.selector.src_hi = edges[k] + 4;
    policy.selector.dst_lo = host;
    policy.selector.dst_hi = host;
    expect_add(policy, 4, $sformatf("source around edge %0d", k));
    policy = v6_policy(20 + k, DIR_IN, 10 + k, ACTION_BYPASS, 10);
    policy.selector.src_lo = host;
    policy.selector.src_hi = host;
    policy.selector.dst_lo = edges[k] - 3;
    policy.selector.dst_hi = edges[k] + 4;
    expect_add(policy, 4, $sformatf("destination around edge %0d", k));
  end
  commit("commit edge ranges");

  foreach (edges[k]) begin
    for (int offset = -4; offset <= 5; offset++) begin
      edge_address = edges[k] + AddrWidth'(offset);
      req = v6_request(10 + k, edge_address, host, 17, 53, 53);
      if (offset < -3 || offset > 4) begin
        expect_lookup(ChannelOut, req, REASON_NO_MATCH, 0, $sformatf(
                      "source at edge %0d offset %0d", k, offset));
      end else begin
        expect_lookup(ChannelOut, req, REASON_MATCH, 10 + k, $sformatf(
                      "source at edge %0d offset %0d", k, offset));
      end
      req = v6_request(10 + k, host, edge_address, 17, 53, 53);
      if (offset < -3 || offset > 4) begin
        expect_lookup(ChannelIn, req, REASON_NO_MATCH, 0, $sformatf(
                      "destination at edge %0d offset %0d", k, offset));
      end else begin
        expect_lookup(ChannelIn, req, REASON_MATCH, 20 + k, $sformatf(
                      "destination at edge %0d offset %0d", k, offset));
      end
      req.family = FAMILY_IPV4;
      expect_lookup(ChannelIn, req, REASON_NO_MATCH, 0, $sformatf(
                    "IPv4 destination at edge %0d offset %0d", k, offset));
    end
  end

  set_traffic(70, 80);
  random_lookups(400, "random lookups on edge ranges");
  read_back_policies(30);
endtask

// -----------------------------------------------------------------------------
// Families apart
// -----------------------------------------------------------------------------

// IPv4 and IPv6 policies on the same address bits, which must each answer only
// lookups of their own family, and masked-key groups that the family keeps apart.
static task automatic test_v6_apart();
  ref_policy_t policy;
  cpl_t cpl;
  sel_req_t req;
  lens_t any_key = lens_of(0, 0, 0, 0, 0);
  lens_t host = lens_of(AddrWidth, AddrWidth, 1, PortWidth, PortWidth);
  key_t key;
  logic [SeedWidth-1:0] seed;
  logic [2*BankRowWidth-1:0] rows;

  require_dual_stack();
  start_dut();

  // 10.0.0.0/8 and the IPv6 /8 with the same top bits, and a catch-all of each family
  policy = wide_policy(1, DIR_OUT, 7, ACTION_BYPASS, 20);
  policy.selector.src_lo = v4(32'h0a00_0000);
  policy.selector.src_hi = v4_top(32'h0aff_ffff);
  expect_add(policy, 1, "IPv4 10.0.0.0/8");
  policy.id = 2;
  policy.action = ACTION_DISCARD;
  policy.selector.family = FAMILY_IPV6;
  expect_add(policy, 1, "IPv6 with the bits of 10.0.0.0/8");
  expect_add(v6_policy(3, DIR_OUT, 7, ACTION_DISCARD, 5), 1, "IPv6 catch-all first");
  expect_add(wide_policy(4, DIR_OUT, 7, ACTION_PROTECT, 30), 1, "IPv4 catch-all last");
  policy = v6_policy(5, DIR_IN, 7, ACTION_BYPASS, 1);
  policy.selector.dst_lo = v4(32'hc0a8_0000);
  policy.selector.dst_hi = v4_top(32'hc0a8_ffff);
  expect_add(policy, 1, "inbound IPv6 with the bits of 192.168.0.0/16");
  commit("commit both families");

  req = base_request(7, 32'h0a01_0203, 32'h0b00_0001, 6, 1000, 80);
  expect_lookup(ChannelOut, req, REASON_MATCH, 1, "IPv4 in 10/8 passes the IPv6 catch-all");
  req.family = FAMILY_IPV6;
  expect_lookup(ChannelOut, req, REASON_MATCH, 3, "IPv6 catch-all before the IPv6 /8");
  req = base_request(7, 32'h0b01_0203, 32'h0b00_0001, 6, 1000, 80);
  expect_lookup(ChannelOut, req, REASON_MATCH, 4, "IPv4 outside 10/8");
  req = base_request(7, 32'h0a01_0203, 32'hc0a8_0101, 6, 1000, 80);
  expect_lookup(ChannelIn, req, REASON_NO_MATCH, 0, "inbound IPv4 with the IPv6 policy's bits");
  req.family = FAMILY_IPV6;
  expect_lookup(ChannelIn, req, REASON_MATCH, 5, "inbound IPv6");

  cmd_expect(OP_POLICY_DELETE, id_args(3), CODE_OK, "delete the IPv6 catch-all");
  commit("commit delete of 3");
  req = base_request(7, 32'h0a01_0203, 32'h0b00_0001, 6, 1000, 80);
  req.family = FAMILY_IPV6;
  expect_lookup(ChannelOut, req, REASON_MATCH, 2, "IPv6 /8 after the catch-all left");
  req.src_addr = v4(32'h0b01_0203);
  expect_lookup(ChannelOut, req, REASON_NO_MATCH, 0, "IPv6 outside the /8, IPv4 catch-all only");
  cmd_expect(OP_POLICY_DELETE, id_args(1), CODE_OK, "delete IPv4 10/8");
  cmd_expect(OP_POLICY_DELETE, id_args(4), CODE_OK, "delete the IPv4 catch-all");
  commit("commit IPv4 deletes");
  req = base_request(7, 32'h0a01_0203, 32'h0b00_0001, 6, 1000, 80);
  expect_lookup(ChannelOut, req, REASON_NO_MATCH, 0, "IPv4 with only IPv6 policies left");
  set_traffic(70, 80);
  random_lookups(300, "random lookups of both families");

  for (int unsigned id = 2; id <= 5; id += 3) begin
    cmd_expect(OP_POLICY_DELETE, id_args(id), CODE_OK, "delete the rest");
  end
  commit("commit empty tables");

  // One tuple fits the entries, whose masked keys differ only in the family. Each
  // family has its own group of 8, so the ninth of a family goes to the stash. The
  // seeds are picked so that the two groups share neither bucket.
  key = '0;
  key.dir = DIR_OUT;
  for (seed = 1; seed < 64; seed += 2) begin
    key.family = FAMILY_IPV4;
    rows = {bucket_row(key, round_keys(seed)), bucket_row(key, round_keys(seed + 1))};
    key.family = FAMILY_IPV6;
    if (bucket_row(key, round_keys(seed)) != rows[2*BankRowWidth-1:BankRowWidth] &&
        bucket_row(key, round_keys(seed + 1)) != rows[BankRowWidth-1:0])
      break;
  end
  cmd_expect(OP_TUPLE_SET, tuple_set_args(0, any_key, seed, seed + 1), CODE_OK, "wildcard tuple");
  for (int unsigned t = 1; t < NumTuples; t++) begin
    cmd_expect(OP_TUPLE_SET, tuple_set_args(t, host, 64'(2 * t + 1), 64'(2 * t + 2)), CODE_OK,
               "host tuple");
  end
  for (int unsigned index = 0; index < 2 * (GroupLimit + 1); index++) begin
    policy = wide_policy(100 + index, DIR_OUT, 0, ACTION_BYPASS, 1);
    policy.selector.family = index % 2 == 0 ? FAMILY_IPV4 : FAMILY_IPV6;
    policy.selector.dst_port_lo = 16'(100 + index / 2);
    policy.selector.dst_port_hi = 16'(100 + index / 2);
    add_expect(policy, CODE_OK, "one masked key per family", cpl);
    check(cpl.data[2] == (index < 2 * GroupLimit ? 0 : 1), $sformatf(
          "entry %0d of the %s group: %0d in the stash", index / 2 + 1,
          policy.selector.family.name(), cpl.data[2]));
  end
  commit("commit the two groups");
  for (int unsigned index = 0; index < 2 * (GroupLimit + 1); index++) begin
    req = base_request(0, 32'h0a00_0001, 32'h0b00_0001, 17, 1, 100 + index / 2);
    if (index % 2 == 1) req.family = FAMILY_IPV6;
    expect_lookup(ChannelOut, req, REASON_MATCH, 100 + index, $sformatf(
                  "%s port %0d", req.family.name(), req.dst_port));
  end
  random_lookups(300, "random lookups on the two groups");
endtask

// -----------------------------------------------------------------------------
// Prefixes longer than their tuple
// -----------------------------------------------------------------------------

// Tuples of source or destination lengths 32, 64 and 96 hold prefixes up to /128,
// whose bits below the tuple's length the tuple does not mask in. Each policy has a
// VRF of its own so that no two share a group. A lookup with the last bit of the
// prefix flipped must miss, one with the first bit past it flipped must match.
static task automatic test_v6_long_prefix();
  int unsigned lengths[10] = '{33, 40, 63, 64, 65, 95, 97, 100, 127, 128};
  logic [AddrWidth-1:0] base = {16'h2a01, 112'hb2c3_d4e5_f607_1829_3a4b_5c6d_7e8f};
  logic [AddrWidth-1:0] address;
  ref_policy_t policy;
  sel_req_t req;
  int unsigned length;

  require_dual_stack();
  start_dut();
  cmd_expect(OP_TUPLE_SET, tuple_set_args(0, lens_of(96, 0, 0, 0, 0), 64'h11, 64'h12), CODE_OK,
             "source /96 tuple");
  cmd_expect(OP_TUPLE_SET, tuple_set_args(1, lens_of(64, 0, 0, 0, 0), 64'h13, 64'h14), CODE_OK,
             "source /64 tuple");
  cmd_expect(OP_TUPLE_SET, tuple_set_args(2, lens_of(32, 0, 0, 0, 0), 64'h15, 64'h16), CODE_OK,
             "source /32 tuple");
  cmd_expect(OP_TUPLE_SET, tuple_set_args(3, lens_of(0, 96, 0, 0, 0), 64'h17, 64'h18), CODE_OK,
             "destination /96 tuple");
  cmd_expect(OP_TUPLE_SET, tuple_set_args(4, lens_of(0, 64, 0, 0, 0), 64'h19, 64'h1a), CODE_OK,
             "destination /64 tuple");
  cmd_expect(OP_TUPLE_SET, tuple_set_args(5, lens_of(0, 32, 0, 0, 0), 64'h1b, 64'h1c), CODE_OK,
             "destination /32 tuple");

  foreach (lengths[k]) begin
    length = lengths[k];
    policy = v6_policy(k, DIR_OUT, 200 + k, ACTION_BYPASS, 10);
    policy.selector.src_lo = base & addr_mask(AddrLenWidth'(length));
    policy.selector.src_hi = policy.selector.src_lo | ~addr_mask(AddrLenWidth'(length));
    expect_add(policy, 1, $sformatf("source /%0d", length));
    policy.id = PolicyIdWidth'(100 + k);
    policy.selector.dir = DIR_IN;
    policy.selector.dst_lo = policy.selector.src_lo;
    policy.selector.dst_hi = policy.selector.src_hi;
    policy.selector.src_lo = '0;
    policy.selector.src_hi = '1;
    expect_add(policy, 1, $sformatf("destination /%0d", length));
  end
  commit("commit long prefixes");

  foreach (lengths[k]) begin
    length = lengths[k];
    req = v6_request(200 + k, base, base, 6, 1, 2);
    expect_lookup(ChannelOut, req, REASON_MATCH, k, $sformatf("source /%0d itself", length));
    expect_lookup(ChannelIn, req, REASON_MATCH, 100 + k, $sformatf("destination /%0d itself",
                                                                  length));
    address = base ^ bit_address(AddrWidth - length);
    req.src_addr = address;
    expect_lookup(ChannelOut, req, REASON_NO_MATCH, 0, $sformatf(
                  "source /%0d with its last bit flipped", length));
    req.src_addr = base;
    req.dst_addr = address;
    expect_lookup(ChannelIn, req, REASON_NO_MATCH, 0, $sformatf(
                  "destination /%0d with its last bit flipped", length));
    req.dst_addr = base;
    if (length < AddrWidth) begin
      address = base ^ bit_address(AddrWidth - length - 1);
      req.src_addr = address;
      expect_lookup(ChannelOut, req, REASON_MATCH, k, $sformatf(
                    "source /%0d with the next bit flipped", length));
      req.src_addr = base;
      req.dst_addr = address;
      expect_lookup(ChannelIn, req, REASON_MATCH, 100 + k, $sformatf(
                    "destination /%0d with the next bit flipped", length));
    end
  end

  set_traffic(70, 80);
  random_lookups(400, "random lookups on long prefixes");
  read_back_policies(110);
endtask
