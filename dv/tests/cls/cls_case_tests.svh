// Model counterexamples replayed at the top, with keys chosen by the bucket hash

// -----------------------------------------------------------------------------
// Bucket hash
// -----------------------------------------------------------------------------

static function automatic logic [SeedWidth-1:0] reset_seed(input int unsigned bank);
  case (bank)
    0: return 64'h243f_6a88_85a3_08d3;
    1: return 64'h1319_8a2e_0370_7344;
    2: return 64'ha409_3822_299f_31d0;
    3: return 64'h082e_fa98_ec4e_6c89;
    4: return 64'h4528_21e6_38d0_1377;
    5: return 64'hbe54_66cf_34e9_0c6c;
    6: return 64'hc0ac_29b7_c97c_50dd;
    7: return 64'h3f84_d5b5_b547_0917;
    8: return 64'h9216_d5d9_8979_fb1b;
    9: return 64'hd131_0ba6_98df_b5ac;
    10: return 64'h2ffd_72db_d01a_dfb7;
    11: return 64'hb8e1_afed_6a26_7e96;
    12: return 64'hba7c_9045_f12c_7f99;
    13: return 64'h24a1_9947_b391_6cf7;
    14: return 64'h0801_f2e2_858e_fc16;
    default: return 64'h6369_20d8_7157_4e69;
  endcase
endfunction

static function automatic hash_state_t hash_substitute(input hash_state_t state);
  hash_state_t result;
  for (int unsigned nibble = 0; nibble < HashWidth / 4; nibble++) begin
    result[4*nibble+:4] = HashSbox[4*state[4*nibble+:4]+:4];
  end
  return result;
endfunction

// bit i of the result is bit (i + distance) mod HashWidth of the state
static function automatic hash_state_t hash_rotate(input hash_state_t state, input int unsigned distance);
  return (state >> distance) | (state << (HashWidth - distance));
endfunction

static function automatic hash_state_t hash_diffuse(input hash_state_t state);
  return state ^ hash_rotate(state, 11) ^ hash_rotate(state, 22) ^ hash_rotate(state, 47) ^
      hash_rotate(state, 55);
endfunction

static function automatic round_keys_t round_keys(input logic [SeedWidth-1:0] seed);
  round_keys_t keys;
  for (int unsigned i = 0; i < HashWidth; i++) begin
    keys.first[i]  = seed[i%SeedWidth];
    keys.second[i] = seed[(i+23)%SeedWidth];
  end
  return keys;
endfunction

static function automatic logic [BankRowWidth-1:0] hash_fold(input hash_state_t state);
  logic [BankRowWidth-1:0] row = '0;
  for (int unsigned i = 0; i < HashWidth; i++) row[i%BankRowWidth] ^= state[i];
  return row;
endfunction

static function automatic logic [BankRowWidth-1:0] bucket_row(input key_t masked, input round_keys_t keys);
  hash_state_t state = HashWidth'(masked);
  state = hash_substitute(state ^ keys.first);
  state = hash_substitute(hash_diffuse(state) ^ keys.second);
  return hash_fold(hash_substitute(hash_diffuse(state)));
endfunction

static function automatic logic [AddrWidth-1:0] address_top(input logic [AddrWidth-1:0] value,
                                                            input int unsigned length);
  logic [AddrWidth-1:0] mask = '1;
  return length == 0 ? '0 : value & ~(mask >> length);
endfunction

static function automatic logic [PortWidth-1:0] port_top(input logic [PortWidth-1:0] value,
                                                         input int unsigned length);
  logic [PortWidth-1:0] mask = '1;
  return length == 0 ? '0 : value & ~(mask >> length);
endfunction

// the key as a tuple masks it, per Bucket hash
static function automatic key_t tuple_mask(input key_t key, input lens_t lens);
  key_t masked = '0;
  masked.dir = key.dir;
  masked.vrf = key.vrf;
  masked.family = key.family;
  masked.src_addr = address_top(key.src_addr, lens.src_len);
  masked.dst_addr = address_top(key.dst_addr, lens.dst_len);
  masked.proto = lens.proto_exact ? key.proto : '0;
  masked.src_port = port_top(key.src_port, lens.src_port_len);
  masked.dst_port = port_top(key.dst_port, lens.dst_port_len);
  return masked;
endfunction

// the testbench hash of a key under the reset tuples and seeds, against the rows
// that the specification gives for it
static task automatic check_hash_rows(input key_t key, input logic [NumBanks-1:0][7:0] expected,
                                      input string what);
  logic [BankRowWidth-1:0] row;
  for (int unsigned bank = 0; bank < NumBanks; bank++) begin
    row = bucket_row(tuple_mask(key, ref_model::ref_reset_tuple(bank / 2)), round_keys(reset_seed(bank)));
    check(8'(row) == expected[bank], $sformatf(
          "stimulus: the testbench hash gives row %02x in bank %0d for the %s, the example %02x",
          row, bank, what, expected[bank]));
    check(int'(row) == ref_model::ref_bucket_row(bank, key), $sformatf(
          "stimulus: the testbench hash gives row %02x in bank %0d for the %s, the model %02x",
          row, bank, what, ref_model::ref_bucket_row(bank, key)));
  end
endtask

// The examples of the specification, keys under the reset tuples and seeds. They are
// given for gw4 and gw46, and the quarter-size builds check nothing here.
static task automatic check_hash_example();
  localparam logic [NumBanks-1:0][7:0] ExpectedGw4 = {
    8'hcb, 8'hea, 8'h45, 8'h52, 8'hf8, 8'h33, 8'h64, 8'h1f,
    8'h96, 8'h4b, 8'h8b, 8'hd1, 8'h5a, 8'h82, 8'h51, 8'h33
  };
  localparam logic [NumBanks-1:0][7:0] ExpectedGw46 = {
    8'h24, 8'h54, 8'h04, 8'h28, 8'h30, 8'h7d, 8'h12, 8'h5b,
    8'h6e, 8'h19, 8'h1a, 8'h7d, 8'h0e, 8'h5e, 8'h2c, 8'h75
  };
  localparam logic [NumBanks-1:0][7:0] ExpectedGw46Ipv6 = {
    8'h6c, 8'h58, 8'h51, 8'h72, 8'h54, 8'h54, 8'h5c, 8'h40,
    8'h09, 8'h57, 8'h73, 8'h22, 8'h77, 8'h7c, 8'h0b, 8'h08
  };
  key_t key = '0;
  bit gw4 = AddrWidth == 32 && BankRowWidth == 8;
  bit gw46 = AddrWidth == 128 && BankRowWidth == 7;

  key.dir = DIR_OUT;
  key.vrf = VrfWidth'(5);
  key.family = FAMILY_IPV4;
  key.src_addr = v4(32'hc0a8_0101);
  key.dst_addr = v4(32'h0a00_0001);
  key.proto = 8'd17;
  key.src_port = 16'd500;
  key.dst_port = 16'd4500;
  if (!gw4 && !gw46) begin
    $display("hash example: none given for this build");
    return;
  end
  if (gw4) begin
    check(HashWidth'(key) == HashWidth'(120'h000a_c0a8_0101_0a00_0001_1101_f411_94),
          "stimulus: packed key of the hash example");
    check_hash_rows(key, ExpectedGw4, "IPv4 example");
    return;
  end
  check(HashWidth'(key) == HashWidth'({48'h000a_c0a8_0101, 96'h0, 32'h0a00_0001, 96'h0,
                                       40'h11_01f4_1194}),
        "stimulus: packed key of the hash example");
  check_hash_rows(key, ExpectedGw46, "IPv4 example");
  key.family = FAMILY_IPV6;
  key.src_addr = AddrWidth'(128'h2001_0db8_0000_0000_0000_0000_0000_0001);
  key.dst_addr = AddrWidth'(128'h2001_0db8_0000_0001_0000_0000_0000_0002);
  check_hash_rows(key, ExpectedGw46Ipv6, "IPv6 example");
endtask

// -----------------------------------------------------------------------------
// model_path_revisit
// -----------------------------------------------------------------------------

static function automatic key_t revisit_key(input revisit_key_t key);
  key_t full = '0;
  full.dir = DIR_OUT;
  full.vrf = key.vrf;
  full.family = FAMILY_IPV4;
  full.src_addr = v4({key.prefix, 16'h0});
  return full;
endfunction

static function automatic logic [2*BankRowWidth-1:0] revisit_rows(input revisit_key_t key,
                                                                 input round_keys_t bank0,
                                                                 input round_keys_t bank1);
  key_t masked = tuple_mask(revisit_key(key), RevisitT0);
  return {bucket_row(masked, bank0), bucket_row(masked, bank1)};
endfunction

// Searches the keys from the hash of tuple 0 with its reset seeds. The prefixes are
// odd so that the next /16 starts a /15.
static function automatic bit find_revisit_keys();
  round_keys_t bank0 = round_keys(reset_seed(0));
  round_keys_t bank1 = round_keys(reset_seed(1));
  logic [2*BankRowWidth-1:0] rows0;
  logic [2*BankRowWidth-1:0] rows;
  bit found = 1'b0;

  for (int unsigned vrf = 1; vrf < 64 && !found; vrf++) begin
    for (int unsigned prefix = 16'h1001; prefix < 16'hfff0 && !found; prefix += 2) begin
      revisit_k0 = '{vrf: VrfWidth'(vrf), prefix: 16'(prefix)};
      revisit_k2 = '{vrf: VrfWidth'(vrf), prefix: 16'(prefix + 1)};
      rows0 = revisit_rows(revisit_k0, bank0, bank1);
      rows = revisit_rows(revisit_k2, bank0, bank1);
      found = rows[2*BankRowWidth-1:BankRowWidth] == rows0[2*BankRowWidth-1:BankRowWidth] &&
          rows[BankRowWidth-1:0] != rows0[BankRowWidth-1:0];
    end
  end
  if (!found) return 1'b0;

  found = 1'b0;
  for (int unsigned vrf = revisit_k0.vrf + 1; vrf < revisit_k0.vrf + 64 && !found; vrf++) begin
    for (int unsigned prefix = 16'h1001; prefix < 16'hfff0 && !found; prefix += 2) begin
      revisit_k1 = '{vrf: VrfWidth'(vrf), prefix: 16'(prefix)};
      if (bucket_row(tuple_mask(revisit_key(revisit_k1), RevisitT0), bank0) !=
          rows0[2*BankRowWidth-1:BankRowWidth])
        continue;
      found = revisit_rows(revisit_k1, bank0, bank1) == rows0;
    end
  end
  return found;
endfunction

static function automatic logic [AddrWidth-1:0] prefix_base(input revisit_key_t key);
  return v4({key.prefix, 16'h0});
endfunction

// a high bound span addresses above the key's /16
static function automatic logic [AddrWidth-1:0] prefix_top(input revisit_key_t key,
                                                           input logic [31:0] span);
  return v4_top({key.prefix, 16'h0} + span);
endfunction

// a policy on its own key's VRF with the given source range and any destination
static function automatic ref_policy_t revisit_policy(input int unsigned id, input revisit_key_t key,
                                                      input logic [AddrWidth-1:0] src_lo,
                                                      input logic [AddrWidth-1:0] src_hi,
                                                      input int unsigned prio);
  ref_policy_t policy = wide_policy(id, DIR_OUT, key.vrf, ACTION_BYPASS, prio);
  policy.action = id % 2 == 0 ? ACTION_BYPASS : ACTION_DISCARD;
  policy.selector.src_lo = src_lo;
  policy.selector.src_hi = src_hi;
  return policy;
endfunction

static function automatic args_t tuple_seed_args(input int unsigned tuple, input lens_t lens);
  args_t args = '0;
  logic [SeedWidth-1:0] seed0 = reset_seed(2 * tuple);
  logic [SeedWidth-1:0] seed1 = reset_seed(2 * tuple + 1);
  args[0] = 32'(tuple);
  args[1] = {
    lens.proto_exact,
    2'b0,
    5'(lens.dst_port_len),
    3'b0,
    5'(lens.src_port_len),
    8'(lens.dst_len),
    8'(lens.src_len)
  };
  args[2] = seed0[31:0];
  args[3] = seed0[63:32];
  args[4] = seed1[31:0];
  args[5] = seed1[63:32];
  return args;
endfunction

// Adds a policy in a batch of its own, so a refusal costs only this policy, and
// returns how many of its entries went to the stash.
static task automatic revisit_add(input ref_policy_t policy, input string what,
                                  output int unsigned stashed);
  cpl_t cpl;
  add_run(policy, cpl);
  stashed = 0;
  if (cpl.code == CODE_OK) begin
    stashed = cpl.data[2];
    commit({"commit ", what});
  end else begin
    $display("%s: %s, entries %0d without a tuple", what, ref_model::code_text(cpl.code),
             ref_model::ref_homeless_entries(policy.selector));
    abort({"abort ", what});
  end
endtask

static task automatic revisit_expect(input revisit_key_t key, input logic [15:0] offset,
                                     input logic [31:0] dst, input reason_e reason,
                                     input int unsigned id, input string what);
  sel_req_t req = base_request(key.vrf, {key.prefix, offset}, dst, 6, 1000, 2000);
  expect_lookup(ChannelOut, req, reason, id, what);
endtask

// the entries A to E of the case, by the policies the case expects to match them
static task automatic revisit_lookups(input int unsigned d_owner, input string what);
  revisit_key_t next_k1 = '{vrf: revisit_k1.vrf, prefix: revisit_k1.prefix + 16'd1};
  revisit_key_t past_k2 = '{vrf: revisit_k2.vrf, prefix: revisit_k2.prefix + 16'd1};
  revisit_expect(revisit_k0, 16'h1234, 32'h0c00_0001, REASON_MATCH, 0, {what, ", A"});
  revisit_expect(revisit_k2, 16'h4321, 32'h0c00_0001, REASON_MATCH, 0, {what, ", B"});
  revisit_expect(revisit_k1, 16'h0101, 32'h0c00_0001, REASON_MATCH, 1, {what, ", C"});
  revisit_expect(revisit_k0, 16'h00ff, RevisitDst | 32'h77, REASON_MATCH, d_owner, {what, ", D"});
  revisit_expect(next_k1, 16'hf00d, 32'h0c00_0001, REASON_MATCH, 1, {what, ", E"});
  revisit_expect(past_k2, 16'h0001, 32'h0c00_0001, REASON_NO_MATCH, 0, {what, ", not G"});
endtask

// One round: fillers on the two shared buckets, then the policies of the case in
// its order, with the stash one short of full before policy 1.
static task automatic revisit_round(input int unsigned fillers);
  ref_policy_t policy;
  int unsigned stashed;
  int unsigned stash_held = 0;
  int unsigned id;
  cpl_t cpl;

  start_dut();
  cmd_expect(OP_TUPLE_SET, tuple_seed_args(0, RevisitT0), CODE_OK, "tuple 0");
  cmd_expect(OP_TUPLE_SET, tuple_seed_args(1, RevisitT1), CODE_OK, "tuple 1");
  for (int unsigned tuple = 2; tuple < NumTuples; tuple++) begin
    cmd_expect(OP_TUPLE_SET, tuple_seed_args(tuple, RevisitExact), CODE_OK, "exact tuple");
  end
  set_traffic(60, 80);
  start_feeders();
  allow_table_full = 1'b1;

  // Fillers in tuple 0 on k0 and k1, each on one destination port so that it comes
  // first in its own part of the key's space.
  for (int unsigned index = 0; index < fillers; index++) begin
    policy = revisit_policy(RevisitFillerId + index, index % 2 == 0 ? revisit_k0 : revisit_k1,
                            prefix_base(index % 2 == 0 ? revisit_k0 : revisit_k1),
                            prefix_top(index % 2 == 0 ? revisit_k0 : revisit_k1, 32'hffff), 1);
    policy.selector.dst_port_lo = 16'(3000 + index);
    policy.selector.dst_port_hi = 16'(3000 + index);
    revisit_add(policy, $sformatf("filler %0d", index), stashed);
    stash_held += stashed;
  end

  // policy 0: A on k0 and B on k2, both in tuple 0 only
  policy = revisit_policy(0, revisit_k0, prefix_base(revisit_k0), prefix_top(revisit_k2, 32'hffff),
                          3);
  check(ref_model::ref_entry_count(policy.selector) == 2 && ref_model::ref_homeless_entries(policy.selector) == 0,
        "stimulus: policy 0 is A and B");
  revisit_add(policy, "policy 0", stashed);
  stash_held += stashed;

  // The stash is filled to one below full with entries of a /15 source, which no
  // tuple holds, 30 destination port prefixes at a time, then one at a time.
  id = RevisitStashId;
  while (stash_held < StashSlots - 1 && id < RevisitStashId + 2 * StashSlots) begin
    policy = wide_policy(id, DIR_OUT, RevisitStashVrf, ACTION_DISCARD, 4);
    policy.selector.src_lo = v4(32'h2000_0000 + (id - RevisitStashId) * 32'h0002_0000);
    policy.selector.src_hi = v4_top(v4_of(policy.selector.src_lo) | 32'h0001_ffff);
    if (StashSlots - 1 - stash_held >= 30) begin
      policy.selector.dst_port_lo = 16'd1;
      policy.selector.dst_port_hi = 16'd65534;
    end
    revisit_add(policy, $sformatf("stash filler %0d", id), stashed);
    stash_held += stashed;
    id++;
  end

  // policy 1: C on k1 in tuple 0 only, E in the last stash slot; policy 3: D on k0,
  // in tuple 0 or 1
  policy = revisit_policy(1, revisit_k1, prefix_base(revisit_k1),
                          prefix_top(revisit_k1, 32'h0002_ffff), 3);
  check(ref_model::ref_entry_count(policy.selector) == 2 && ref_model::ref_homeless_entries(policy.selector) == 1,
        "stimulus: policy 1 is C and E");
  revisit_add(policy, "policy 1", stashed);
  stash_held += stashed;
  policy = revisit_policy(3, revisit_k0, prefix_base(revisit_k0), prefix_top(revisit_k0, 32'hffff),
                          2);
  policy.selector.dst_lo = v4(RevisitDst);
  policy.selector.dst_hi = v4_top(RevisitDst | 32'hffff);
  revisit_add(policy, "policy 3 (D)", stashed);
  stash_held += stashed;
  $display("round with %0d fillers: %0d entries held, %0d of them in the stash", fillers,
           ref_model::ref_entries_held(), stash_held);
  check(stash_held == StashSlots, $sformatf(
        "setup: %0d stash entries before policy 2, the case needs a full stash", stash_held));
  revisit_lookups(3, "before policy 2");

  // Policy 2: F on k0 finds both tuple 0 buckets full and needs a move path, and G has
  // no tuple and finds the stash full, so the policy is rolled back.
  policy = revisit_policy(2, revisit_k0, prefix_base(revisit_k0),
                          prefix_top(revisit_k2, 32'h0001_ffff), 3);
  check(ref_model::ref_entry_count(policy.selector) == 2 && ref_model::ref_homeless_entries(policy.selector) == 1,
        "stimulus: policy 2 is F and G");
  add_run(policy, cpl);
  if (stash_held == StashSlots) begin
    check(cpl.code == CODE_TABLE_FULL, $sformatf(
          "policy 2 with G for a full stash: %s, expected TABLE_FULL", ref_model::code_text(cpl.code)));
  end
  cmd_expect(OP_POLICY_MODIFY, modify_args(0, 1'b0, ACTION_BYPASS, 1'b0, '0, 1'b1, 1), CODE_OK,
             "modify of policy 0 after the rollback");
  abort("abort after policy 2");
  allow_table_full = 1'b0;
  revisit_lookups(3, "after the rollback");

  // Policy 0 moves ahead of D. Every entry of it must still be found in place.
  cmd_expect(OP_POLICY_MODIFY, modify_args(0, 1'b0, ACTION_BYPASS, 1'b0, '0, 1'b1, 1), CODE_OK,
             "modify of policy 0");
  commit("commit the modify");
  revisit_lookups(0, "after the modify");
  stop_feeders("revisit round");
  for (int unsigned id = 0; id < RevisitStashId + 2 * StashSlots; id++) begin
    if (!ref_model::ref_is_free(id)) cmd_run(OP_POLICY_READ, id_args(id), cpl);
  end
  $display("round with %0d fillers done in cycle %0d", fillers, cycle);
endtask

static task automatic test_path_revisit();
  check_hash_example();
  $display("hash example checked in cycle %0d", cycle);
  if (!find_revisit_keys()) fail_now("no keys with the bucket collisions of the case");
  $display("k0 vrf %0d src %04x/16, k1 vrf %0d src %04x/16, k2 vrf %0d src %04x/16",
           revisit_k0.vrf, revisit_k0.prefix, revisit_k1.vrf, revisit_k1.prefix, revisit_k2.vrf,
           revisit_k2.prefix);
  for (int unsigned fillers = 4; fillers <= 6; fillers++) revisit_round(fillers);
endtask
