// Rule-set families, tuple choice, placement order and fill by family

static function automatic string family_name(input rule_family_e family);
  case (family)
    FamilyHost: return "host";
    FamilySubnet: return "subnet";
    default: return "range";
  endcase
endfunction

static function automatic logic [AddrWidth-1:0] prefix_low(input logic [AddrWidth-1:0] address,
                                                           input int unsigned length);
  return address & addr_mask(AddrLenWidth'(length));
endfunction

static function automatic logic [AddrWidth-1:0] prefix_high(input logic [AddrWidth-1:0] address,
                                                            input int unsigned length);
  return address | ~addr_mask(AddrLenWidth'(length));
endfunction

static function automatic ref_policy_t family_base(input int unsigned id, input int unsigned vrfs);
  ref_policy_t policy = '0;
  policy.present = 1'b1;
  policy.id = PolicyIdWidth'(id);
  policy.action = action_e'(random_below(3));
  policy.prio = PrioWidth'(random_word());
  policy.sa = outbound_sa(random_word() + random_word());
  policy.selector.dir = dir_e'(random_below(2));
  policy.selector.vrf = VrfWidth'(random_below(vrfs));
  policy.selector.src_hi = '1;
  policy.selector.dst_hi = '1;
  policy.selector.src_port_hi = '1;
  policy.selector.dst_port_hi = '1;
  return policy;
endfunction

// Host and service policies: a host or any source to a server host, TCP or UDP
// mostly, on one service port or a port range of 1 to 15 prefixes.
static function automatic ref_policy_t host_policy(input int unsigned id);
  ref_policy_t policy = family_base(id, 64);
  logic [AddrWidth-1:0] address;
  logic [63:0] low;
  logic [63:0] high;

  policy.selector.proto_any = chance(10);
  policy.selector.proto = chance(60) ? 8'd6 : 8'd17;
  if (!chance(30)) begin
    address = v4({8'd10, 24'(random_word())});
    policy.selector.src_lo = address;
    policy.selector.src_hi = prefix_high(address, Ipv4Width);
  end
  address = v4({12'hac1, 20'(random_word())});
  policy.selector.dst_lo = address;
  policy.selector.dst_hi = prefix_high(address, Ipv4Width);
  if (chance(40)) begin
    policy.selector.dst_port_lo = chance(50) ? popular_port() : 16'(random_word());
    policy.selector.dst_port_hi = policy.selector.dst_port_lo;
  end else begin
    range_of(PortWidth, 2 + random_below(14), low, high);
    policy.selector.dst_port_lo = 16'(low) ^ 16'(random_below(16) << 12);
    policy.selector.dst_port_hi = 16'(high) ^ 16'(random_below(16) << 12);
    if (policy.selector.dst_port_lo > policy.selector.dst_port_hi) begin
      policy.selector.dst_port_lo = 16'(low);
      policy.selector.dst_port_hi = 16'(high);
    end
  end
  return policy;
endfunction

// prefix lengths of site subnets, most between /8 and /32 with many /16 and /24
static function automatic int unsigned subnet_length();
  int unsigned pick = random_below(100);
  if (pick < 1) return 0;
  if (pick < 5) return 8;
  if (pick < 15) return 9 + random_below(7);
  if (pick < 40) return 16;
  if (pick < 50) return 17 + random_below(7);
  if (pick < 80) return 24;
  if (pick < 90) return 25 + random_below(7);
  return 32;
endfunction

// Site-to-site subnet pairs between sites drawn from a pool of /16 blocks, any
// protocol or an exact one, ports any or one destination port.
static function automatic ref_policy_t subnet_policy(input int unsigned id);
  ref_policy_t policy = family_base(id, 16);
  logic [AddrWidth-1:0] address;
  int unsigned length;

  policy.selector.proto_any = chance(50);
  case (random_below(4))
    0: policy.selector.proto = 8'd6;
    1: policy.selector.proto = 8'd17;
    2: policy.selector.proto = 8'd50;
    default: policy.selector.proto = 8'd1;
  endcase
  address = family_sites[random_below(FamilySites)] | v4(32'(16'(random_word())));
  length = subnet_length();
  policy.selector.src_lo = prefix_low(address, length);
  policy.selector.src_hi = prefix_high(address, length);
  address = family_sites[random_below(FamilySites)] | v4(32'(16'(random_word())));
  length = subnet_length();
  policy.selector.dst_lo = prefix_low(address, length);
  policy.selector.dst_hi = prefix_high(address, length);
  if (!policy.selector.proto_any && chance(40)) begin
    policy.selector.dst_port_lo = 16'(random_word());
    policy.selector.dst_port_hi = policy.selector.dst_port_lo;
  end
  return policy;
endfunction

// Range-heavy policies of three kinds: wildcard addresses with an ephemeral source
// port range to one service port, wildcard addresses with an ephemeral source range
// and a destination port range, and a source or destination address range that is
// not a prefix between hosts.
static function automatic ref_policy_t range_policy(input int unsigned id);
  ref_policy_t policy;
  logic [AddrWidth-1:0] address;
  logic [PortWidth-1:0] port;
  int unsigned kind;

  do begin
    policy = family_base(id, 256);
    policy.selector.proto_any = chance(20);
    policy.selector.proto = chance(50) ? 8'd6 : 8'd17;
    kind = random_below(10);
    port = 16'(random_below(65000));
    if (kind < 7) begin
      case (random_below(4))
        0: begin
          policy.selector.src_port_lo = 16'd1024;
          policy.selector.src_port_hi = 16'd65535;
        end
        1: begin
          policy.selector.src_port_lo = 16'd32768;
          policy.selector.src_port_hi = 16'd60999;
        end
        2: begin
          policy.selector.src_port_lo = 16'd49152;
          policy.selector.src_port_hi = 16'd65535;
        end
        default: begin
          policy.selector.src_port_lo = 16'd1024;
          policy.selector.src_port_hi = 16'd5000;
        end
      endcase
      policy.selector.dst_port_lo = port;
      policy.selector.dst_port_hi = kind < 4 ? port : port + 16'(1 + random_below(500));
    end else begin
      address = v4({8'd10, 24'(random_word())});
      policy.selector.src_lo = address;
      policy.selector.src_hi = prefix_high(address, Ipv4Width);
      address = v4({8'd11, 24'(random_word())});
      policy.selector.dst_lo = address;
      policy.selector.dst_hi = prefix_high(address, Ipv4Width);
      if (chance(50)) begin
        policy.selector.src_hi = v4_top(v4_of(policy.selector.src_lo) + 32'(2 + random_below(300)));
      end else begin
        policy.selector.dst_hi = v4_top(v4_of(policy.selector.dst_lo) + 32'(2 + random_below(300)));
      end
      if (chance(60)) begin
        policy.selector.dst_port_lo = port;
        policy.selector.dst_port_hi = port;
      end
    end
  end while (ref_model::ref_entry_count(policy.selector) > MaxExpansion);
  return policy;
endfunction

static function automatic ref_policy_t family_policy(input rule_family_e family, input int unsigned id);
  case (family)
    FamilyHost: return host_policy(id);
    FamilySubnet: return subnet_policy(id);
    default: return range_policy(id);
  endcase
endfunction

// Policies on ids 0 up until they hold 110 % of the bank entries or the ids run out.
static function automatic void family_rule_set(input rule_family_e family, output ref_policy_t policies[$],
                                               output int unsigned entries);
  foreach (family_sites[k]) begin
    family_sites[k] = v4({8'(1 + random_below(223)), 8'(random_word()), 16'h0});
  end
  policies.delete();
  entries = 0;
  while (entries < RuleSetEntries && policies.size() < NumPolicies) begin
    policies.push_back(family_policy(family, policies.size()));
    entries += int'(ref_model::ref_entry_count(policies[$].selector));
  end
endfunction

// -----------------------------------------------------------------------------
// Tuple sets
// -----------------------------------------------------------------------------

static function automatic args_t tuple_set_args(input int unsigned tuple, input lens_t lens,
                                                input logic [SeedWidth-1:0] seed0,
                                                input logic [SeedWidth-1:0] seed1);
  args_t args = '0;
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
  {args[3], args[2]} = seed0;
  {args[5], args[4]} = seed1;
  return args;
endfunction

static function automatic string lens_text(input lens_t lens);
  return $sformatf("(%0d, %0d, %s, %0d, %0d)", lens.src_len, lens.dst_len,
                   lens.proto_exact ? "exact" : "any", lens.src_port_len, lens.dst_port_len);
endfunction

static function automatic string selector_text(input selector_t sel);
  return $sformatf(
      "dir %0d vrf %0d proto %s src %0h-%0h dst %0h-%0h ports %0d-%0d %0d-%0d",
      sel.dir, sel.vrf, sel.proto_any ? "any" : $sformatf("%0d", sel.proto), sel.src_lo, sel.src_hi,
      sel.dst_lo, sel.dst_hi, sel.src_port_lo, sel.src_port_hi, sel.dst_port_lo, sel.dst_port_hi);
endfunction

// chooses the tuples for the rule set and programs them on the empty tables
static task automatic apply_tuple_set(input ref_policy_t policies[$],
                                      output cls_tuple_pkg::tuple_set_t set);
  cls_tuple_pkg::tuple_choice::choose_tuples(policies, {random_word(), random_word()}, set);
  foreach (set.lens[t]) begin
    $display("tuple %0d %s specificity %0d seeds %016x %016x", t, lens_text(set.lens[t]),
             ref_model::ref_specificity(set.lens[t]), set.seed[t][0], set.seed[t][1]);
    cmd_expect(OP_TUPLE_SET, tuple_set_args(t, set.lens[t], set.seed[t][0], set.seed[t][1]),
               CODE_OK, $sformatf("tuple %0d of the chosen set", t));
  end
endtask

// -----------------------------------------------------------------------------
// Stash use by cause
// -----------------------------------------------------------------------------

// A shadow of the masked-key groups, filled in the order POLICY_ADD tries the
// tuples and without bucket limits. The stash count of each add is laid first to
// entries that fit no tuple, then to entries whose every group is full in the
// shadow, and the rest to full buckets or the move bound.
static function automatic void shadow_add(input ref_policy_t policy, input int unsigned stashed);
  prefix_entry_t entries[$];
  lens_t tuples[$];
  int unsigned order[$];
  cls_tuple_pkg::group_t group;
  int unsigned homeless = 0;
  int unsigned group_full = 0;
  int unsigned share;
  bit fits;
  bit placed;

  for (int unsigned t = 0; t < NumTuples; t++) tuples.push_back(ref_model::ref_tuple(t));
  cls_tuple_pkg::tuple_choice::try_order(tuples, order);
  ref_model::ref_expand(policy.selector, entries);
  foreach (entries[k]) begin
    fits   = 1'b0;
    placed = 1'b0;
    foreach (order[o]) begin
      if (!lens_cover(entries[k].lens, tuples[order[o]])) continue;
      fits  = 1'b1;
      group = {TupleWidth'(order[o]), mask_key(entries[k].key, tuples[order[o]])};
      if (!shadow_groups.exists(group)) shadow_groups[group] = 0;
      if (shadow_groups[group] >= GroupLimit) continue;
      shadow_groups[group]++;
      batch_groups.push_back(group);
      placed = 1'b1;
      break;
    end
    if (!fits) homeless++;
    else if (!placed) group_full++;
  end
  share = stashed < homeless ? stashed : homeless;
  stash_batch[StashNoTuple] += share;
  stashed -= share;
  share = stashed < group_full ? stashed : group_full;
  stash_batch[StashGroupFull] += share;
  stash_batch[StashBuckets] += stashed - share;
endfunction

static function automatic void shadow_close(input bit committed);
  foreach (stash_batch[cause]) begin
    if (committed) stash_committed[cause] += stash_batch[cause];
    stash_batch[cause] = 0;
  end
  if (!committed) foreach (batch_groups[k]) shadow_groups[batch_groups[k]]--;
  batch_groups.delete();
endfunction

static function automatic int unsigned stash_total();
  return stash_committed[StashNoTuple] + stash_committed[StashGroupFull] +
      stash_committed[StashBuckets];
endfunction

// -----------------------------------------------------------------------------
// Fill by family
// -----------------------------------------------------------------------------

// Adds the rule set in batches until the first TABLE_FULL, and on to 85 % of the
// bank entries if that came earlier. A batch with a refusal is aborted and added
// again without the refused policies. With +fill_stop=P the adds stop at P percent.
static task automatic fill_rule_set(input string name, input ref_policy_t policies[$],
                                    input int unsigned rule_set_entries);
  int unsigned batch = 32;
  int unsigned stop_percent = 0;
  int unsigned stop_entries;
  int unsigned target = (ExpandedEntries * 85) / 100;
  int unsigned attempts = 0;
  int unsigned rejected = 0;
  int unsigned attempts_to_target = 0;
  int unsigned rejected_to_target = 0;
  int unsigned first_full = 0;
  int unsigned stash_at_first_full = 0;
  bit full_seen = 1'b0;
  int unsigned next = 0;
  int unsigned committed_entries = 0;
  int unsigned batch_entries;
  int unsigned held;
  int unsigned entries;
  longint unsigned started;
  longint unsigned add_started, longest_add = 0, near_cycles = 0;
  int unsigned near_adds = 0;
  ref_policy_t pending[$];
  ref_policy_t placed[$];
  cpl_t cpl;
  bit failed;

  void'($value$plusargs("fill_batch=%d", batch));
  void'($value$plusargs("fill_stop=%d", stop_percent));
  stop_entries = (ExpandedEntries * stop_percent) / 100;
  if (!$value$plusargs("command_timeout=%d", command_timeout)) command_timeout = 500_000;
  started = cycle;
  allow_table_full = 1'b1;

  while (next < policies.size() && (!full_seen || committed_entries < target) &&
         (stop_percent == 0 || committed_entries < stop_entries)) begin
    pending.delete();
    while (pending.size() < batch && next < policies.size()) pending.push_back(policies[next++]);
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
          if (!full_seen) begin
            first_full = held;
            stash_at_first_full = stash_total() + stash_batch[StashNoTuple] +
                stash_batch[StashGroupFull] + stash_batch[StashBuckets];
            $display("%s: first TABLE_FULL at %0d entries, policy %0d of %0d entries, %0d crowded: %s",
                     name, held, pending[k].id, entries, ref_model::ref_crowded_entries(pending[k].selector),
                     selector_text(pending[k].selector));
          end
          full_seen = 1'b1;
          failed = 1'b1;
        end else if (cpl.code == CODE_OK) begin
          placed.push_back(pending[k]);
          batch_entries += entries;
          shadow_add(pending[k], cpl.data[2]);
        end else begin
          note_error($sformatf("%s add of policy %0d: %s", name, pending[k].id, ref_model::code_text(cpl.code)));
        end
      end
      if (!failed) break;
      abort("abort a batch with a refused add");
      shadow_close(1'b0);
      pending = placed;
    end
    commit("commit a fill batch");
    shadow_close(1'b1);
    committed_entries += batch_entries;
    if (next % 512 < batch) begin
      $display("%s: %0d policies, %0d entries held, %0d in the stash, %0d of %0d adds refused, cycle %0d",
               name, ref_live_ids.size(), committed_entries, stash_total(), rejected, attempts,
               cycle - started);
    end
  end
  allow_table_full = 1'b0;

  held = committed_entries;
  check(held == ref_model::ref_entries_held(), $sformatf(
        "testbench counted %0d entries, the model %0d", held, ref_model::ref_entries_held()));
  $display("%s: %0d policies committed, %0d entries, %0d of %0d adds refused in %0d cycles", name,
           ref_live_ids.size(), held, rejected, attempts, cycle - started);
  $display("%s: stash %0d entries, %0d without a tuple, %0d with every group full, %0d for full buckets or the move bound",
           name, stash_total(), stash_committed[StashNoTuple], stash_committed[StashGroupFull],
           stash_committed[StashBuckets]);
  if (stop_percent != 0) begin
    $display("%s: stopped at %0d%% by +fill_stop, the first TABLE_FULL and the 85%% target were not measured",
             name, stop_percent);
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
    figure({name, "_stash_no_tuple"}, $sformatf("%0d", stash_committed[StashNoTuple]));
    figure({name, "_stash_group_full"}, $sformatf("%0d", stash_committed[StashGroupFull]));
    figure({name, "_stash_buckets"}, $sformatf("%0d", stash_committed[StashBuckets]));
    figure({name, "_stash_at_first_full"}, full_seen ? $sformatf("%0d", stash_at_first_full) :
           "none");
    check(
        rejected_to_target * 1000 < attempts_to_target, $sformatf(
        "%0d of %0d adds refused below %0d entries", rejected_to_target, attempts_to_target, target
        ));
    // A rule set that cannot reach the target, because every policy id is used
    // first, must be held whole.
    if (rule_set_entries >= target) begin
      check(held >= target, $sformatf(
            "filled %0d of %0d expanded entries, target %0d", held, ExpandedEntries, target));
      check(full_seen, "no TABLE_FULL before the rule set ran out");
    end else begin
      check(held == rule_set_entries, $sformatf(
            "%0d of the rule set's %0d entries held", held, rule_set_entries));
    end
  end

  set_traffic(100, 90);
  random_lookups(300, "lookups on a full table");
endtask

static task automatic test_fill_family(input rule_family_e family);
  ref_policy_t policies[$];
  cls_tuple_pkg::tuple_set_t set;
  int unsigned entries;

  start_dut();
  family_rule_set(family, policies, entries);
  $display("%s rule set: %0d policies, %0d entries", family_name(family), policies.size(), entries);
  apply_tuple_set(policies, set);
  fill_rule_set({"cls_fill_", family_name(family)}, policies, entries);
endtask

// -----------------------------------------------------------------------------
// Cross product under the chosen tuples
// -----------------------------------------------------------------------------

static task automatic test_cross_product_tuples();
  ref_policy_t policies[$];
  ref_policy_t policy;
  cls_tuple_pkg::tuple_set_t set;
  logic [63:0] low;
  logic [63:0] high;
  sel_req_t req;
  cpl_t cpl;

  // A policy with many crowded entries may take a long cuckoo search.
  if (!$value$plusargs("command_timeout=%d", command_timeout)) command_timeout = 500_000;
  start_dut();
  policy = wide_policy(20, DIR_OUT, 0, ACTION_BYPASS, 1);
  policy.selector.proto_any = 1'b0;
  policy.selector.proto = 8'd6;
  policy.selector.src_port_lo = 1;
  policy.selector.src_port_hi = 510;
  policy.selector.dst_port_lo = 1;
  policy.selector.dst_port_hi = 510;
  policies.push_back(policy);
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
  policies.push_back(policy);

  apply_tuple_set(policies, set);
  foreach (policies[k]) begin
    $display("policy %0d: %0d crowded entries", policies[k].id,
             ref_model::ref_crowded_entries(policies[k].selector));
    add_expect(policies[k], CODE_OK, $sformatf("policy %0d under the chosen tuples", policies[k].id),
               cpl);
    check(cpl.data[1] == MaxExpansion, $sformatf(
          "policy %0d: %0d entries, expected %0d", policies[k].id, cpl.data[1], MaxExpansion));
    $display("policy %0d: %0d entries in the stash", policies[k].id, cpl.data[2]);
    figure($sformatf("cls_cross_product_tuples_stash_%0d", policies[k].id), $sformatf(
           "%0d", cpl.data[2]));
  end
  commit("commit 256-entry policies");

  req = base_request(0, 32'h0102_0304, 32'h0506_0708, 6, 1, 1);
  expect_lookup(ChannelOut, req, REASON_MATCH, 20, "ports 1 and 1");
  req.src_port = 510;
  req.dst_port = 510;
  expect_lookup(ChannelOut, req, REASON_MATCH, 20, "ports 510 and 510");
  req.src_port = 255;
  req.dst_port = 256;
  expect_lookup(ChannelOut, req, REASON_MATCH, 20, "ports 255 and 256");
  req.src_port = 511;
  expect_lookup(ChannelOut, req, REASON_NO_MATCH, 0, "source port 511");
  req.src_port = 1;
  req.dst_port = 0;
  expect_lookup(ChannelOut, req, REASON_NO_MATCH, 0, "destination port 0");
  req.dst_port = 1;
  req.proto = 17;
  expect_lookup(ChannelOut, req, REASON_NO_MATCH, 0, "UDP");
  req = base_request(0, 32'h0a00_0002, 32'h0b00_0000, 50, low, high);
  expect_lookup(ChannelIn, req, REASON_MATCH, 21, "inbound corner");
  req.src_addr = v4(32'h0a00_0003);
  expect_lookup(ChannelIn, req, REASON_NO_MATCH, 0, "inbound source past the range");
  req = base_request(0, 32'h0a00_0001, 32'h0b00_0002, 50, high + 1, low);
  expect_lookup(ChannelIn, req, REASON_NO_MATCH, 0, "inbound source port past the range");
  set_traffic(70, 80);
  random_lookups(400, "random lookups on the two policies");
  read_back_policies(22);
endtask

// -----------------------------------------------------------------------------
// Placement order and group limit
// -----------------------------------------------------------------------------

// Tuples x and y at indices 0 and 1 (swapped with x_second), the rest fitting none
// of the entries. Nine policies share one masked key in x and differ in y, then a
// last one fits x only. It goes to the stash exactly when x is tried before y,
// because the nine then fill x's group.
static task automatic probe_try_order(input string what, input lens_t x, input lens_t y,
                                      input bit x_second, input ref_policy_t nine[9],
                                      input ref_policy_t last, input bit x_first_expected);
  cpl_t cpl;
  lens_t host = '{src_len: AddrWidth, dst_len: AddrWidth, proto_exact: 1'b1,
                  src_port_len: PortWidth, dst_port_len: PortWidth};
  int unsigned stashed = 0;

  cmd_expect(OP_TUPLE_SET, tuple_set_args(x_second ? 1 : 0, x, 64'h1, 64'h2), CODE_OK, what);
  cmd_expect(OP_TUPLE_SET, tuple_set_args(x_second ? 0 : 1, y, 64'h3, 64'h4), CODE_OK, what);
  for (int unsigned t = 2; t < NumTuples; t++) begin
    cmd_expect(OP_TUPLE_SET, tuple_set_args(t, host, 64'(2 * t + 1), 64'(2 * t + 2)), CODE_OK,
               what);
  end
  foreach (nine[k]) begin
    add_expect(nine[k], CODE_OK, what, cpl);
    stashed += cpl.data[2];
  end
  add_expect(last, CODE_OK, what, cpl);
  check(stashed == 0 && cpl.data[2] == (x_first_expected ? 1 : 0), $sformatf(
        "%s with %s at index %0d and %s at %0d: %0d and %0d entries in the stash, expected %0d and %0d",
        what, lens_text(x), x_second, lens_text(y), !x_second, stashed, cpl.data[2], 0,
        x_first_expected));
  abort(what);
endtask

static function automatic lens_t lens_of(input int unsigned src_len, input int unsigned dst_len,
                                         input bit proto_exact, input int unsigned src_port_len,
                                         input int unsigned dst_port_len);
  return '{src_len: AddrLenWidth'(src_len), dst_len: AddrLenWidth'(dst_len),
           proto_exact: proto_exact, src_port_len: PortLenWidth'(src_port_len),
           dst_port_len: PortLenWidth'(dst_port_len)};
endfunction

static task automatic test_tuple_order();
  ref_policy_t nine[9];
  ref_policy_t last;
  lens_t any_key = lens_of(0, 0, 0, 0, 0);
  lens_t host = lens_of(AddrWidth, AddrWidth, 1, PortWidth, PortWidth);
  cpl_t cpl;

  start_dut();

  // one tuple takes 8 entries of one masked key, the rest go to the stash
  cmd_expect(OP_TUPLE_SET, tuple_set_args(0, any_key, 64'h1, 64'h2), CODE_OK, "wildcard tuple");
  for (int unsigned t = 1; t < NumTuples; t++) begin
    cmd_expect(OP_TUPLE_SET, tuple_set_args(t, host, 64'(2 * t + 1), 64'(2 * t + 2)), CODE_OK,
               "host tuple");
  end
  for (int unsigned id = 0; id < 12; id++) begin
    nine[0] = wide_policy(id, DIR_OUT, 0, ACTION_BYPASS, 1);
    nine[0].selector.dst_port_lo = 16'(100 + id);
    nine[0].selector.dst_port_hi = 16'(100 + id);
    add_expect(nine[0], CODE_OK, "one masked key", cpl);
    check(cpl.data[2] == (id < GroupLimit ? 0 : 1), $sformatf(
          "entry %0d of one masked key: %0d in the stash", id + 1, cpl.data[2]));
  end
  abort("abort the group");

  // a longer destination port before a source prefix, whatever the index
  foreach (nine[k]) begin
    nine[k] = wide_policy(k, DIR_OUT, 0, ACTION_BYPASS, 1);
    nine[k].selector.src_lo = v4(32'h0a00_0000);
    nine[k].selector.src_hi = v4_top(32'h0aff_ffff);
    nine[k].selector.dst_port_lo = 16'(100 + k);
    nine[k].selector.dst_port_hi = 16'(100 + k);
  end
  last = wide_policy(20, DIR_OUT, 0, ACTION_BYPASS, 1);
  last.selector.src_lo = v4(32'h0a00_0000);
  last.selector.src_hi = v4_top(32'h0aff_ffff);
  for (int unsigned x_second = 0; x_second < 2; x_second++) begin
    probe_try_order("source /8 against destination port /16", lens_of(8, 0, 0, 0, 0),
                    lens_of(0, 0, 0, 0, 16), x_second, nine, last, 1'b0);
  end

  // an exact protocol counts as 8 bits of length
  for (int unsigned port_len = 4; port_len <= 12; port_len += 4) begin
    foreach (nine[k]) begin
      nine[k] = wide_policy(k, DIR_OUT, 0, ACTION_BYPASS, 1);
      nine[k].selector.proto_any = 1'b0;
      nine[k].selector.proto = 8'd6;
      nine[k].selector.dst_port_lo = 16'(k << (PortWidth - port_len));
      nine[k].selector.dst_port_hi = 16'(k << (PortWidth - port_len));
    end
    last = wide_policy(20, DIR_OUT, 0, ACTION_BYPASS, 1);
    last.selector.proto_any = 1'b0;
    last.selector.proto = 8'd6;
    for (int unsigned x_second = 0; x_second < 2; x_second++) begin
      probe_try_order($sformatf("exact protocol against destination port /%0d", port_len),
                      lens_of(0, 0, 1, 0, 0), lens_of(0, 0, 0, 0, port_len), x_second, nine,
                      last, port_len < ProtoWidth || (port_len == ProtoWidth && !x_second));
    end
  end

  // equal sums go by index
  foreach (nine[k]) begin
    nine[k] = wide_policy(k, DIR_OUT, 0, ACTION_BYPASS, 1);
    nine[k].selector.src_lo = v4(32'(10 + k) << 24);
    nine[k].selector.src_hi = v4_top((32'(11 + k) << 24) - 1);
    nine[k].selector.dst_lo = v4(32'h0b00_0000);
    nine[k].selector.dst_hi = v4_top(32'h0bff_ffff);
  end
  last = wide_policy(20, DIR_OUT, 0, ACTION_BYPASS, 1);
  last.selector.dst_lo = v4(32'h0b00_0000);
  last.selector.dst_hi = v4_top(32'h0bff_ffff);
  for (int unsigned x_second = 0; x_second < 2; x_second++) begin
    probe_try_order("destination /8 against source /8", lens_of(0, 8, 0, 0, 0),
                    lens_of(8, 0, 0, 0, 0), x_second, nine, last, !x_second);
  end
endtask
