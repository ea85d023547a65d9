// Lookups that meet bank and stash entries at once, and entries valid in one epoch only

// -----------------------------------------------------------------------------
// Set-up
// -----------------------------------------------------------------------------

static function automatic int unsigned stash_id(input int unsigned id, input int unsigned channel);
  return channel == ChannelOut ? id : id + StashInboundOffset;
endfunction

// A policy with wildcard addresses and protocol on the test's VRF of its direction.
static function automatic ref_policy_t stash_policy(input int unsigned id, input int unsigned channel,
                                                    input logic [15:0] src_port_lo,
                                                    input logic [15:0] src_port_hi,
                                                    input logic [15:0] dst_port_lo,
                                                    input logic [15:0] dst_port_hi,
                                                    input int unsigned prio);
  ref_policy_t policy = wide_policy(stash_id(id, channel), channel == ChannelOut ? DIR_OUT : DIR_IN,
                                    channel == ChannelOut ? StashVrf : stash_inbound_vrf,
                                    ACTION_BYPASS, prio);
  policy.selector.src_port_lo = src_port_lo;
  policy.selector.src_port_hi = src_port_hi;
  policy.selector.dst_port_lo = dst_port_lo;
  policy.selector.dst_port_hi = dst_port_hi;
  return policy;
endfunction

// key of the tuple 0 group of a direction, for the model's hash
static function automatic key_t stash_group_key(input dir_e dir, input int unsigned vrf);
  sel_req_t req = base_request(vrf, 32'h0a00_0001, 32'h0b00_0001, 17, 1, 1);
  return ref_model::ref_request_key(dir, req);
endfunction

// Tuple 0 holds the wildcard groups, tuples 1 to 3 the destination port prefixes. The
// inbound VRF is chosen so that the two tuple 0 groups share no bucket, because each
// group needs all 8 slots of its two buckets.
static task automatic stash_tuples();
  lens_t host = lens_of(AddrWidth, AddrWidth, 1, PortWidth, PortWidth);
  key_t out_key;
  key_t in_key;
  cmd_expect(OP_TUPLE_SET, tuple_set_args(0, lens_of(0, 0, 0, 0, 0), 64'h0123_4567_89ab_cdef,
                                          64'hfedc_ba98_7654_3210), CODE_OK, "wildcard tuple");
  cmd_expect(OP_TUPLE_SET, tuple_set_args(1, lens_of(0, 0, 0, 0, 8), 64'h1111, 64'h2222), CODE_OK,
             "destination port /8 tuple");
  cmd_expect(OP_TUPLE_SET, tuple_set_args(2, lens_of(0, 0, 0, 0, 12), 64'h3333, 64'h4444),
             CODE_OK, "destination port /12 tuple");
  cmd_expect(OP_TUPLE_SET, tuple_set_args(3, lens_of(0, 0, 0, 0, 16), 64'h5555, 64'h6666),
             CODE_OK, "destination port /16 tuple");
  for (int unsigned t = 4; t < NumTuples; t++) begin
    cmd_expect(OP_TUPLE_SET, tuple_set_args(t, host, 64'(2 * t + 1), 64'(2 * t + 2)), CODE_OK,
               "host tuple");
  end
  out_key = stash_group_key(DIR_OUT, StashVrf);
  for (int unsigned vrf = StashVrf + 1; vrf < StashVrf + 200; vrf++) begin
    in_key = stash_group_key(DIR_IN, vrf);
    if (ref_model::ref_bucket_row(0, in_key) != ref_model::ref_bucket_row(0, out_key) &&
        ref_model::ref_bucket_row(1, in_key) != ref_model::ref_bucket_row(1, out_key)) begin
      stash_inbound_vrf = vrf;
      break;
    end
  end
  if (stash_inbound_vrf == StashVrf) fail_now("no inbound VRF whose group has buckets of its own");
  $display("outbound VRF %0d rows %02x %02x, inbound VRF %0d rows %02x %02x", StashVrf,
           ref_model::ref_bucket_row(0, out_key), ref_model::ref_bucket_row(1, out_key),
           stash_inbound_vrf, ref_model::ref_bucket_row(0, stash_group_key(DIR_IN, stash_inbound_vrf)),
           ref_model::ref_bucket_row(1, stash_group_key(DIR_IN, stash_inbound_vrf)));
endtask

// Adds the policy in both directions and checks how many entries went to the stash.
static task automatic stash_add(input int unsigned id, input logic [15:0] src_port_lo,
                                input logic [15:0] src_port_hi, input logic [15:0] dst_port_lo,
                                input logic [15:0] dst_port_hi, input int unsigned prio,
                                input int unsigned stashed, input string what);
  cpl_t cpl;
  for (int unsigned channel = 0; channel < 2; channel++) begin
    add_expect(stash_policy(id, channel, src_port_lo, src_port_hi, dst_port_lo, dst_port_hi, prio),
               CODE_OK, what, cpl);
    check(cpl.data[2] == stashed, $sformatf("%s (policy %0d): %0d of %0d entries in the stash, expected %0d",
                                            what, stash_id(id, channel), cpl.data[2], cpl.data[1],
                                            stashed));
  end
endtask

// A one-entry policy with a wildcard destination port, which fits tuple 0 only. It
// takes a bank slot while its group has fewer than 8 entries, and the stash otherwise.
static task automatic group_add(input int unsigned id, input logic [15:0] src_port_lo,
                                input logic [15:0] src_port_hi, input int unsigned prio,
                                input string what);
  bit to_stash = stash_group_used >= GroupLimit;
  stash_add(id, src_port_lo, src_port_hi, 16'h0000, 16'hffff, prio, to_stash, what);
  if (!to_stash) begin
    stash_group_used++;
    stash_group_added++;
  end
endtask

static task automatic stash_delete(input int unsigned id, input bit in_bank, input string what);
  for (int unsigned channel = 0; channel < 2; channel++) begin
    cmd_expect(OP_POLICY_DELETE, id_args(stash_id(id, channel)), CODE_OK, what);
  end
  if (in_bank) stash_group_freed++;
endtask

static task automatic stash_priority(input int unsigned id, input int unsigned prio, input string what);
  for (int unsigned channel = 0; channel < 2; channel++) begin
    cmd_expect(OP_POLICY_MODIFY, modify_args(stash_id(id, channel), 1'b0, ACTION_BYPASS, 1'b0, '0,
                                             1'b1, prio), CODE_OK, what);
  end
endtask

static task automatic stash_commit(input string what);
  commit(what);
  stash_group_used -= stash_group_freed;
  stash_group_freed = 0;
  stash_group_added = 0;
endtask

static task automatic stash_abort(input string what);
  abort(what);
  stash_group_used -= stash_group_added;
  stash_group_freed = 0;
  stash_group_added = 0;
endtask

// the fillers of the tuple 0 group, which no probe of these tests matches
static task automatic add_fillers(input int unsigned count);
  for (int unsigned k = 0; k < count; k++) begin
    group_add(StashFillerId + k, StashFillerPorts, 16'hffff, 5000 + k, "filler");
  end
endtask

// -----------------------------------------------------------------------------
// Probes
// -----------------------------------------------------------------------------

// a lookup with the given ports, random addresses, protocol and length
static function automatic sel_req_t stash_request(input int unsigned channel, input logic [15:0] src_port,
                                                  input logic [15:0] dst_port);
  sel_req_t req = '0;
  req.vrf = VrfWidth'(channel == ChannelOut ? StashVrf : stash_inbound_vrf);
  req.family = FAMILY_IPV4;
  req.src_addr = v4(random_word()) | v4_noise();
  req.dst_addr = v4(random_word()) | v4_noise();
  req.proto = 8'(random_word());
  req.src_port = src_port;
  req.dst_port = dst_port;
  req.length = 16'(64 + random_below(1400));
  return req;
endfunction

// the outbound id that the candidates give for the ports, smallest priority then id
static function automatic int unsigned stash_winner(input logic [15:0] src_port, input logic [15:0] dst_port,
                                                    output bit found);
  int unsigned best = 0;
  found = 1'b0;
  foreach (stash_cands[k]) begin
    if (src_port < stash_cands[k].src_port_lo || src_port > stash_cands[k].src_port_hi ||
        dst_port < stash_cands[k].dst_port_lo || dst_port > stash_cands[k].dst_port_hi) begin
      continue;
    end
    if (!found || stash_cands[k].prio < stash_cands[best].prio ||
        (stash_cands[k].prio == stash_cands[best].prio && stash_cands[k].id < stash_cands[best].id)) begin
      best = k;
    end
    found = 1'b1;
  end
  return found ? stash_cands[best].id : 0;
endfunction

// Both channels look up the ports twice, and the result must name the winner that the
// test works out for itself, on top of the model's check.
static task automatic stash_probe(input logic [15:0] src_port, input logic [15:0] dst_port,
                                  input string what);
  bit found;
  int unsigned winner = stash_winner(src_port, dst_port, found);
  for (int unsigned round = 0; round < 4; round++) begin
    int unsigned channel = round % 2;
    sel_req_t req = stash_request(channel, src_port, dst_port);
    if (found) begin
      expect_lookup(channel, req, REASON_MATCH, stash_id(winner, channel), $sformatf(
                    "%s, ports %0d and %0d", what, src_port, dst_port));
    end else begin
      expect_lookup(channel, req, REASON_NO_MATCH, 0, $sformatf("%s, ports %0d and %0d", what,
                                                                 src_port, dst_port));
    end
  end
endtask

// -----------------------------------------------------------------------------
// cls_stash_priority
// -----------------------------------------------------------------------------

static function automatic stash_cand_t stash_cand(input int unsigned id, input int unsigned prio,
                                                  input logic [15:0] src_port_lo,
                                                  input logic [15:0] src_port_hi,
                                                  input logic [15:0] dst_port_lo,
                                                  input logic [15:0] dst_port_hi, input bit stash);
  return '{id: PolicyIdWidth'(id), prio: PrioWidth'(prio), src_port_lo: src_port_lo,
           src_port_hi: src_port_hi, dst_port_lo: dst_port_lo, dst_port_hi: dst_port_hi,
           stash: stash};
endfunction

static function automatic int unsigned cand_index(input int unsigned id);
  foreach (stash_cands[k]) if (stash_cands[k].id == id) return k;
  return 0;
endfunction

// New priorities for every candidate, committed while random lookups run.
static task automatic rank_candidates(input int unsigned prios[6], input string what);
  int unsigned ids[6] = '{CandS1, CandA, CandB, CandC, CandD, CandS2};
  start_feeders();
  foreach (ids[k]) begin
    stash_priority(ids[k], prios[k], what);
    stash_cands[cand_index(ids[k])].prio = PrioWidth'(prios[k]);
  end
  commit(what);
  stop_feeders(what);
endtask

static task automatic probe_all(input string what);
  logic [15:0] probes[10][2] = '{
      '{16'h5000, 16'd1000},
      '{16'h5000, 16'd1001},
      '{16'h5000, 16'h03f0},
      '{16'h5000, 16'h0400},
      '{16'h1000, 16'h0400},
      '{16'h0000, 16'h0400},
      '{16'h7fff, 16'h0400},
      '{16'h0001, 16'h0400},
      '{16'h1000, 16'd1000},
      '{16'h9000, 16'd1000}
  };
  foreach (probes[p]) stash_probe(probes[p][0], probes[p][1], what);
endtask

static task automatic test_stash_priority();
  int unsigned prios[6];
  cpl_t cpl;

  start_dut();
  stash_tuples();
  stash_cands.delete();
  stash_group_used = 0;
  stash_group_freed = 0;

  // A and the fillers fill the tuple 0 group, so S1 and S2 go to the stash. B, C and D
  // go to the first tuple their destination port fits, in banks of their own.
  group_add(CandA, 16'h4000, 16'h7fff, 300, "A, tuple 0");
  add_fillers(StashFillers);
  group_add(CandS1, 16'h0000, 16'h7fff, 300, "S1, group full");
  for (int unsigned channel = 0; channel < 2; channel++) begin
    add_expect(stash_policy(CandS2, channel, 16'h0001, 16'h7ffe, 16'h0000, 16'hffff, 300), CODE_OK,
               "S2, group full", cpl);
    check(cpl.data[1] == 28 && cpl.data[2] == 28, $sformatf(
          "S2 of channel %0d: %0d of %0d entries in the stash, expected all of 28", channel,
          cpl.data[2], cpl.data[1]));
  end
  stash_add(CandB, 16'h0000, 16'hffff, 16'h0300, 16'h03ff, 300, 0, "B, tuple 1");
  stash_add(CandC, 16'h0000, 16'hffff, 16'h03e0, 16'h03ef, 300, 0, "C, tuple 2");
  stash_add(CandD, 16'h0000, 16'hffff, 16'd1000, 16'd1000, 300, 0, "D, tuple 3");
  commit("commit the candidates");

  stash_cands.push_back(stash_cand(CandS1, 300, 16'h0000, 16'h7fff, 16'h0000, 16'hffff, 1'b1));
  stash_cands.push_back(stash_cand(CandA, 300, 16'h4000, 16'h7fff, 16'h0000, 16'hffff, 1'b0));
  stash_cands.push_back(stash_cand(CandB, 300, 16'h0000, 16'hffff, 16'h0300, 16'h03ff, 1'b0));
  stash_cands.push_back(stash_cand(CandC, 300, 16'h0000, 16'hffff, 16'h03e0, 16'h03ef, 1'b0));
  stash_cands.push_back(stash_cand(CandD, 300, 16'h0000, 16'hffff, 16'd1000, 16'd1000, 1'b0));
  stash_cands.push_back(stash_cand(CandS2, 300, 16'h0001, 16'h7ffe, 16'h0000, 16'hffff, 1'b1));
  for (int unsigned k = 0; k < StashFillers; k++) begin
    stash_cands.push_back(stash_cand(StashFillerId + k, 5000 + k, StashFillerPorts, 16'hffff, 16'h0000,
                                     16'hffff, 1'b0));
  end

  // every candidate alone ahead, then ties decided by id
  probe_all("all at priority 300");
  for (int unsigned lead = 0; lead < 6; lead++) begin
    foreach (prios[k]) prios[k] = k == lead ? 100 : 200 + 10 * k;
    rank_candidates(prios, $sformatf("candidate %0d ahead", lead));
    probe_all($sformatf("candidate %0d ahead", lead));
  end
  prios = '{100, 300, 300, 300, 100, 300};
  rank_candidates(prios, "S1 ties D");
  probe_all("S1 ties D");
  prios = '{300, 300, 100, 300, 300, 100};
  rank_candidates(prios, "S2 ties B");
  probe_all("S2 ties B");
  prios = '{300, 100, 300, 100, 300, 100};
  rank_candidates(prios, "A, C and S2 tie");
  probe_all("A, C and S2 tie");
  prios = '{100, 300, 300, 300, 300, 100};
  rank_candidates(prios, "S1 ties S2");
  probe_all("S1 ties S2");
  prios = '{(1 << PrioWidth) - 1, (1 << PrioWidth) - 1, (1 << PrioWidth) - 1, (1 << PrioWidth) - 1,
            (1 << PrioWidth) - 1, 0};
  rank_candidates(prios, "S2 at 0, the rest at the largest priority");
  probe_all("S2 at 0, the rest at the largest priority");

  // the banks alone once the stash candidates are gone
  stash_delete(CandS1, 1'b0, "delete S1");
  stash_delete(CandS2, 1'b0, "delete S2");
  commit("commit the stash deletes");
  stash_cands.delete(cand_index(CandS2));
  stash_cands.delete(cand_index(CandS1));
  probe_all("stash candidates deleted");
  set_traffic(70, 80);
  random_lookups(400, "random lookups");
endtask

// -----------------------------------------------------------------------------
// cls_stash_epoch
// -----------------------------------------------------------------------------

// keeps a channel fed with lookups of K, recording their tags
static task automatic stash_feed(input int unsigned channel);
  logic [TagWidth-1:0] tag;
  while (!stash_feed_stop) begin
    if (backlog(channel) < 4) begin
      watched[channel][next_lookup_tag[channel]] = 1'b1;
      send_lookup(channel, stash_request(channel, EpochSrcPort, EpochDstPort), tag);
      stash_tags[channel].push_back(tag);
    end else begin
      @(posedge clk);
    end
  end
endtask

// K on both channels, directed, with the outcome stated
static task automatic expect_key(input int unsigned id, input string what);
  for (int unsigned channel = 0; channel < 2; channel++) begin
    expect_lookup(channel, stash_request(channel, EpochSrcPort, EpochDstPort), REASON_MATCH,
                  stash_id(id, channel), what);
  end
endtask

// A COMMIT while both channels look up K in every cycle they can. Each result must name
// the old or the new winner, and every lookup that saw the new one must have been
// accepted after every lookup that saw the old one, on both channels together.
static task automatic commit_under_key(input int unsigned old_id, input int unsigned new_id,
                                       input string what);
  longint unsigned last_old = 0;
  longint unsigned first_new = '1;
  int unsigned olds = 0;
  int unsigned news = 0;

  set_traffic(100, 100);
  stash_tags[0].delete();
  stash_tags[1].delete();
  stash_accept_cycle[0].delete();
  stash_accept_cycle[1].delete();
  stash_watch_accepts = 1'b1;
  stash_feed_stop = 1'b0;
  fork
    stash_feed(ChannelOut);
    stash_feed(ChannelIn);
  join_none
  repeat (40) @(posedge clk);
  stash_commit(what);
  repeat (150) @(posedge clk);
  stash_feed_stop = 1'b1;
  @(posedge clk);
  drain(what);
  stash_watch_accepts = 1'b0;

  for (int unsigned channel = 0; channel < 2; channel++) begin
    bit seen_new = 1'b0;
    for (int unsigned k = 0; k < stash_tags[channel].size(); k++) begin
      logic [TagWidth-1:0] tag = stash_tags[channel][k];
      sel_res_t res;
      longint unsigned accepted_at;
      if (!verified[channel].exists(tag) || !stash_accept_cycle[channel].exists(tag)) begin
        note_error($sformatf("%s: lookup tag 0x%04x has no checked result or no acceptance", what, tag));
        continue;
      end
      res = verified[channel][tag];
      verified[channel].delete(tag);
      accepted_at = stash_accept_cycle[channel][tag];
      if (!res.matched || res.reason != REASON_MATCH ||
          (res.policy.id != stash_id(old_id, channel) && res.policy.id != stash_id(new_id, channel))) begin
        note_error($sformatf("%s: lookup accepted in cycle %0d gave %s, expected policy %0d or %0d", what,
                             accepted_at, result_text(res), stash_id(old_id, channel),
                             stash_id(new_id, channel)));
      end else if (res.policy.id == stash_id(new_id, channel)) begin
        seen_new = 1'b1;
        news++;
        if (accepted_at < first_new) first_new = accepted_at;
      end else begin
        if (seen_new) begin
          note_error($sformatf("%s: channel %0d lookup accepted in cycle %0d used the old list after a new one",
                               what, channel, accepted_at));
        end
        olds++;
        if (accepted_at > last_old) last_old = accepted_at;
      end
    end
  end
  $display("%s: %0d lookups of the old list, the last accepted in cycle %0d, %0d of the new, the first in cycle %0d",
           what, olds, last_old, news, first_new);
  check(olds != 0 && news != 0, $sformatf("%s: the lookups did not span the flip", what));
  check(olds == 0 || news == 0 || last_old < first_new, $sformatf(
        "%s: a lookup accepted in cycle %0d used the old list after one accepted in cycle %0d used the new",
        what, last_old, first_new));
  expect_key(new_id, {what, ", after the COMMIT"});
endtask

// An ABORT while both channels look up K: every result must name the committed winner.
static task automatic abort_under_key(input int unsigned id, input string what);
  int unsigned seen = 0;
  set_traffic(100, 100);
  stash_tags[0].delete();
  stash_tags[1].delete();
  stash_feed_stop = 1'b0;
  fork
    stash_feed(ChannelOut);
    stash_feed(ChannelIn);
  join_none
  repeat (40) @(posedge clk);
  stash_abort(what);
  wait_idle_status(what);
  repeat (40) @(posedge clk);
  stash_feed_stop = 1'b1;
  @(posedge clk);
  drain(what);
  for (int unsigned channel = 0; channel < 2; channel++) begin
    for (int unsigned k = 0; k < stash_tags[channel].size(); k++) begin
      logic [TagWidth-1:0] tag = stash_tags[channel][k];
      sel_res_t res;
      if (!verified[channel].exists(tag)) begin
        note_error($sformatf("%s: lookup tag 0x%04x has no checked result", what, tag));
        continue;
      end
      res = verified[channel][tag];
      verified[channel].delete(tag);
      seen++;
      check(res.matched && res.reason == REASON_MATCH && res.policy.id == stash_id(id, channel), $sformatf(
            "%s: %s, expected policy %0d", what, result_text(res), stash_id(id, channel)));
    end
  end
  $display("%s: %0d lookups across the ABORT", what, seen);
  check(seen != 0, $sformatf("%s: no lookup ran across the ABORT", what));
  expect_key(id, {what, ", after the ABORT"});
endtask

// ABORT's scan has ended once BUSY is clear.
static task automatic wait_idle_status(input string what);
  logic [31:0] status;
  longint unsigned deadline = cycle + command_timeout;
  do begin
    read_status(status);
    if (cycle > deadline) fail_now($sformatf("%s: BUSY still set", what));
  end while (status[StatusBusy]);
endtask

static task automatic test_stash_epoch();
  start_dut();
  stash_tuples();
  stash_group_used = 0;
  stash_group_freed = 0;

  // Z in tuple 3, the fillers and A in the tuple 0 group
  stash_add(EpochZ, 16'h0000, 16'hffff, EpochDstPort, EpochDstPort, 1000000, 0, "Z, tuple 3");
  add_fillers(StashFillers);
  group_add(10, 16'h0000, 16'h7fff, 50, "A");
  stash_commit("commit A, Z and the fillers");
  expect_key(10, "A");

  // a stash entry present in the new epoch only, then in the old epoch only
  group_add(11, 16'h0000, 16'h7fff, 10, "S, group full");
  expect_key(10, "S staged");
  commit_under_key(10, 11, "S added");
  stash_delete(11, 1'b0, "delete S");
  expect_key(11, "S delete staged");
  commit_under_key(11, 10, "S deleted");

  // Old list C (stash, 10) and A (bank, 20), new list B (stash, 30) and Z. A lookup that
  // took the banks from the old epoch and the stash from the new one would give A.
  stash_priority(10, 20, "A to 20");
  group_add(12, 16'h0000, 16'h7fff, 10, "C, group full");
  commit_under_key(10, 12, "C added");
  stash_delete(12, 1'b0, "delete C");
  stash_delete(10, 1'b1, "delete A");
  group_add(13, 16'h0000, 16'h7fff, 30, "B, group full while A holds its slot");
  expect_key(12, "old list staged over");
  commit_under_key(12, 13, "bank and stash entry swapped for a stash entry");

  // Old list A2 (bank, 10) and C2 (stash, 20), new list D (bank, 30). A lookup that took
  // the banks from the new epoch and the stash from the old one would give C2.
  stash_delete(StashFillerId + StashFillers - 1, 1'b1, "delete the last filler");
  group_add(14, 16'h0000, 16'h7fff, 10, "A2, the slot A left");
  group_add(15, 16'h0000, 16'h7fff, 20, "C2, group full while the filler holds its slot");
  stash_delete(13, 1'b0, "delete B");
  commit_under_key(13, 14, "A2 and C2 added, B deleted");
  stash_delete(14, 1'b1, "delete A2");
  stash_delete(15, 1'b0, "delete C2");
  group_add(16, 16'h0000, 16'h7fff, 30, "D, the slot the filler left");
  commit_under_key(14, 16, "bank and stash entry swapped for a bank entry");

  // The same selector moves from a bank to the stash and back under a new id each time.
  group_add(StashFillerId + StashFillers, StashFillerPorts, 16'hffff, 5000, "filler in the free slot");
  stash_delete(16, 1'b1, "delete D");
  group_add(17, 16'h0000, 16'h7fff, 30, "D1, the same selector, group full");
  commit_under_key(16, 17, "bank to stash");
  stash_delete(17, 1'b0, "delete D1");
  group_add(18, 16'h0000, 16'h7fff, 30, "D2, the slot D left");
  commit_under_key(17, 18, "stash to bank");

  // priorities that differ between the epochs, changed in place
  group_add(19, 16'h0000, 16'h7fff, 40, "S3, group full");
  stash_commit("commit S3");
  expect_key(18, "S3 behind D2");
  stash_priority(19, 5, "S3 to 5");
  expect_key(18, "S3 to 5 staged");
  commit_under_key(18, 19, "stash entry moved ahead in place");
  stash_priority(18, 1, "D2 to 1");
  commit_under_key(19, 18, "bank entry moved ahead in place");

  // D2 deleted, then the id added again into the stash with the next generation
  stash_delete(18, 1'b1, "delete D2");
  commit_under_key(18, 19, "D2 deleted");
  group_add(StashFillerId + StashFillers + 1, StashFillerPorts, 16'hffff, 5001, "filler in D2's slot");
  group_add(18, 16'h0000, 16'h7fff, 1, "D2 again, group full");
  commit_under_key(19, 18, "D2 again, from the stash");

  // ABORTs of a stash add, a stash delete and a priority change, and of a bank add,
  // whose slot must be free again afterwards
  group_add(40, 16'h0000, 16'h7fff, 0, "S4, group full");
  stash_delete(18, 1'b0, "delete D2");
  stash_priority(19, 0, "S3 to 0");
  expect_key(18, "stash changes staged");
  abort_under_key(18, "stash changes aborted");
  stash_delete(StashFillerId + StashFillers, 1'b1, "delete a filler");
  stash_commit("commit the filler delete");
  group_add(41, 16'h0000, 16'h7fff, 0, "bank add into the free slot");
  abort_under_key(18, "bank add aborted");
  group_add(42, 16'h0000, 16'h7fff, 0, "bank add into the slot the aborted add left");
  commit_under_key(18, 42, "bank add after the ABORT");
  set_traffic(70, 80);
  random_lookups(400, "random lookups");
  read_back_policies(StashInboundOffset + 40);
endtask

// -----------------------------------------------------------------------------
// cls_stash_slots
// -----------------------------------------------------------------------------

// Every tuple takes destination ports only, from 16 bits down to none, so one exact
// destination port fits all eight. Copies of one policy fill its group in each tuple in
// turn, 8 each, which uses all four slots of its row in all 16 banks, and the next 64
// fill the stash. Every one of the 128 candidate places of a lookup then holds a match.
static task automatic slot_tuples();
  int unsigned lengths[NumTuples] = '{16, 14, 12, 10, 8, 6, 4, 0};
  for (int unsigned t = 0; t < NumTuples; t++) begin
    cmd_expect(OP_TUPLE_SET, tuple_set_args(t, lens_of(0, 0, 0, 0, lengths[t]), 64'(3 * t + 101),
                                            64'(5 * t + 203)), CODE_OK, "destination port tuple");
  end
endtask

static function automatic ref_policy_t slot_copy(input int unsigned id);
  ref_policy_t policy = wide_policy(id, DIR_OUT, SlotVrf, ACTION_BYPASS, slot_prio[id]);
  policy.selector.dst_port_lo = SlotDstPort;
  policy.selector.dst_port_hi = SlotDstPort;
  return policy;
endfunction

static task automatic slot_set(input int unsigned id, input int unsigned prio);
  if (slot_prio[id] == prio) return;
  cmd_expect(OP_POLICY_MODIFY, modify_args(id, 1'b0, ACTION_BYPASS, 1'b0, '0, 1'b1, prio), CODE_OK,
             $sformatf("priority of copy %0d", id));
  slot_prio[id] = prio;
endtask

static task automatic slot_expect(input int unsigned id, input string what);
  for (int unsigned round = 0; round < 2; round++) begin
    sel_req_t req = base_request(SlotVrf, random_word(), random_word(), random_below(256),
                                 random_below(65536), SlotDstPort);
    req.length = 16'(64 + random_below(1400));
    expect_lookup(ChannelOut, req, REASON_MATCH, id, what);
  end
endtask

// Each copy in turn takes the smallest priority together with the next id, which
// loses the tie, so the winner walks through every bank slot and stash slot of the
// minimum tree with a partner beside it.
static task automatic test_stash_slots();
  cpl_t cpl;
  int unsigned winner;
  int unsigned partner;

  start_dut();
  slot_tuples();
  for (int unsigned id = 0; id < SlotCopies; id++) slot_prio[id] = SlotPrioBase + (id * 37) % SlotCopies;

  for (int unsigned k = 0; k < SlotCopies; k++) begin
    int unsigned id = k < SlotBankIdBase ? SlotBankIdBase + k : k - SlotBankIdBase;
    add_expect(slot_copy(id), CODE_OK, "copy", cpl);
    check(cpl.data[2] == (k < SlotBankIdBase ? 0 : 1), $sformatf(
          "copy %0d, add %0d: %0d entries in the stash, expected %0d", id, k, cpl.data[2],
          k < SlotBankIdBase ? 0 : 1));
  end
  commit("commit the copies");

  // No place is left for another copy. Its add runs a full move search first, which
  // the specification puts no time bound on, so the command gets longer than usual.
  allow_table_full = 1'b1;
  begin
    ref_policy_t extra = slot_copy(0);
    int unsigned usual = command_timeout;
    longint unsigned started = cycle;
    extra.id = PolicyIdWidth'(SlotCopies + 10);
    command_timeout = SlotFullAddTimeout;
    add_expect(extra, CODE_TABLE_FULL, "copy with every group and the stash full", cpl);
    command_timeout = usual;
    $display("the refused add took %0d cycles", cycle - started);
  end
  allow_table_full = 1'b0;
  abort("abort the refused copy");

  winner = 0;
  slot_expect(winner, "copies at their first priorities");
  for (int unsigned id = 0; id < SlotCopies; id++) begin
    if (id != 0) begin
      slot_set(id - 1, SlotPrioBase + ((id - 1) * 37) % SlotCopies);
      slot_set(id, SlotPrioBase + (id * 37) % SlotCopies);
    end
    partner = id + 1 < SlotCopies ? id + 1 : 0;
    slot_set(id, 1);
    if (partner > id) slot_set(partner, 1);
    commit($sformatf("copy %0d ahead", id));
    slot_expect(id, $sformatf("copy %0d ahead, %s", id, id < SlotBankIdBase ? "stash" : "bank"));
  end

  // a stash copy deleted frees its slot for a new one after the retire
  cmd_expect(OP_POLICY_DELETE, id_args(5), CODE_OK, "delete a stash copy");
  commit("commit the delete");
  begin
    ref_policy_t extra = slot_copy(0);
    extra.id = PolicyIdWidth'(SlotCopies + 10);
    extra.prio = 0;
    add_expect(extra, CODE_OK, "copy into the freed stash slot", cpl);
    check(cpl.data[2] == 1, $sformatf("copy into the freed slot: %0d entries in the stash", cpl.data[2]));
  end
  commit("commit the new copy");
  slot_expect(SlotCopies + 10, "new copy ahead");
  set_traffic(70, 80);
  random_lookups(300, "random lookups");
endtask

// -----------------------------------------------------------------------------
// cls_stash_fields
// -----------------------------------------------------------------------------

// A policy on the field test's VRF of its direction, IPv4 bounds given as 32-bit values.
static function automatic ref_policy_t field_policy(input int unsigned id, input int unsigned channel,
                                                    input logic [31:0] src_lo, input logic [31:0] src_hi,
                                                    input logic [31:0] dst_lo, input logic [31:0] dst_hi,
                                                    input bit proto_any, input logic [7:0] proto,
                                                    input logic [15:0] src_port_lo,
                                                    input logic [15:0] src_port_hi,
                                                    input logic [15:0] dst_port_lo,
                                                    input logic [15:0] dst_port_hi,
                                                    input int unsigned prio);
  ref_policy_t policy = wide_policy(stash_id(id, channel), channel == ChannelOut ? DIR_OUT : DIR_IN,
                                    channel == ChannelOut ? FieldVrfOut : FieldVrfIn, ACTION_BYPASS, prio);
  policy.selector.src_lo = v4(src_lo);
  policy.selector.src_hi = v4_top(src_hi);
  policy.selector.dst_lo = v4(dst_lo);
  policy.selector.dst_hi = v4_top(dst_hi);
  policy.selector.proto_any = proto_any;
  policy.selector.proto = proto;
  policy.selector.src_port_lo = src_port_lo;
  policy.selector.src_port_hi = src_port_hi;
  policy.selector.dst_port_lo = dst_port_lo;
  policy.selector.dst_port_hi = dst_port_hi;
  return policy;
endfunction

// Every entry of the policy must go to the stash, because no tuple fits it.
static task automatic field_add(input ref_policy_t policy, input int unsigned entries, input string what);
  cpl_t cpl;
  add_expect(policy, CODE_OK, what, cpl);
  check(cpl.data[1] == entries && cpl.data[2] == entries, $sformatf(
        "%s (policy %0d): %0d of %0d entries in the stash, expected all of %0d", what, policy.id,
        cpl.data[2], cpl.data[1], entries));
endtask

static task automatic field_lookup(input int unsigned channel, input sel_req_t req);
  sel_res_t res;
  lookup(channel, req, res);
  if (res.matched) field_matches[res.policy.id]++;
  else field_misses++;
endtask

// Lookups inside the policy, on each bound of each range and one step outside it, with
// another protocol, VRF and family. The model decides each result, with no COMMIT
// in flight.
static task automatic field_probes(input ref_policy_t policy, input int unsigned channel);
  selector_t sel = policy.selector;
  sel_req_t base = '0;
  sel_req_t req;
  logic [31:0] src_lo = v4_of(sel.src_lo);
  logic [31:0] src_hi = v4_of(sel.src_hi);
  logic [31:0] dst_lo = v4_of(sel.dst_lo);
  logic [31:0] dst_hi = v4_of(sel.dst_hi);

  base.vrf = sel.vrf;
  base.family = FAMILY_IPV4;
  base.src_addr = v4(32'(random_between(64'(src_lo), 64'(src_hi))));
  base.dst_addr = v4(32'(random_between(64'(dst_lo), 64'(dst_hi))));
  base.proto = sel.proto_any ? 8'(random_word()) : sel.proto;
  base.src_port = 16'(random_between(64'(sel.src_port_lo), 64'(sel.src_port_hi)));
  base.dst_port = 16'(random_between(64'(sel.dst_port_lo), 64'(sel.dst_port_hi)));
  base.length = 16'd100;
  field_lookup(channel, base);

  for (int unsigned bound = 0; bound < 16; bound++) begin
    req = base;
    case (bound)
      0: req.src_addr = v4(src_lo);
      1: req.src_addr = v4(src_hi);
      2: if (src_lo != 0) req.src_addr = v4(src_lo - 1); else continue;
      3: if (src_hi != '1) req.src_addr = v4(src_hi + 1); else continue;
      4: req.dst_addr = v4(dst_lo);
      5: req.dst_addr = v4(dst_hi);
      6: if (dst_lo != 0) req.dst_addr = v4(dst_lo - 1); else continue;
      7: if (dst_hi != '1) req.dst_addr = v4(dst_hi + 1); else continue;
      8: if (sel.src_port_lo != 0) req.src_port = sel.src_port_lo - 1; else continue;
      9: if (sel.src_port_hi != '1) req.src_port = sel.src_port_hi + 1; else continue;
      10: if (sel.dst_port_lo != 0) req.dst_port = sel.dst_port_lo - 1; else continue;
      11: if (sel.dst_port_hi != '1) req.dst_port = sel.dst_port_hi + 1; else continue;
      12: if (!sel.proto_any) req.proto = sel.proto + 8'd1; else continue;
      13: req.vrf = sel.vrf + VrfWidth'(2);
      14: req.family = FAMILY_IPV6;
      default: begin
        req.src_port = sel.src_port_hi;
        req.dst_port = sel.dst_port_lo;
      end
    endcase
    req.src_addr |= v4_noise();
    req.dst_addr |= v4_noise();
    field_lookup(channel, req);
  end
endtask

// The same for an IPv6 policy, with the IPv4 family in place of IPv6.
static task automatic field_probes_v6(input ref_policy_t policy, input int unsigned channel);
  selector_t sel = policy.selector;
  sel_req_t base = '0;
  sel_req_t req;
  base.vrf = sel.vrf;
  base.family = FAMILY_IPV6;
  base.src_addr = wide_between(sel.src_lo, sel.src_hi);
  base.dst_addr = wide_between(sel.dst_lo, sel.dst_hi);
  base.proto = sel.proto;
  base.src_port = 16'(random_between(64'(sel.src_port_lo), 64'(sel.src_port_hi)));
  base.dst_port = 16'(random_between(64'(sel.dst_port_lo), 64'(sel.dst_port_hi)));
  base.length = 16'd100;
  field_lookup(channel, base);
  for (int unsigned bound = 0; bound < 12; bound++) begin
    req = base;
    case (bound)
      0: req.src_addr = sel.src_lo;
      1: req.src_addr = sel.src_hi;
      2: req.src_addr = sel.src_lo - 1;
      3: req.src_addr = sel.src_hi + 1;
      4: req.dst_addr = sel.dst_lo;
      5: req.dst_addr = sel.dst_hi;
      6: req.dst_addr = sel.dst_lo - 1;
      7: req.dst_addr = sel.dst_hi + 1;
      8: req.dst_port = sel.dst_port_lo - 1;
      9: req.dst_port = sel.dst_port_hi + 1;
      10: req.proto = sel.proto + 8'd1;
      default: req.family = FAMILY_IPV4;
    endcase
    field_lookup(channel, req);
  end
endtask

// With every tuple an exact 5-tuple, policies of shorter prefixes, protocol wildcards
// and port ranges fit no tuple and live in the stash alone, so each field of the stash
// compare decides these lookups.
static task automatic test_stash_fields();
  ref_policy_t policies[2][$];
  lens_t host = lens_of(AddrWidth, AddrWidth, 1, PortWidth, PortWidth);

  start_dut();
  for (int unsigned t = 0; t < NumTuples; t++) begin
    cmd_expect(OP_TUPLE_SET, tuple_set_args(t, host, 64'(7 * t + 1), 64'(11 * t + 2)), CODE_OK,
               "host tuple");
  end
  field_matches.delete();
  field_misses = 0;

  for (int unsigned channel = 0; channel < 2; channel++) begin
    policies[channel].push_back(field_policy(1, channel, 32'h0a01_0200, 32'h0a01_02ff, 32'hac10_0000,
                                             32'hac1f_ffff, 1'b0, 8'd6, 16'h0000, 16'hffff, 16'd443,
                                             16'd443, 30));
    policies[channel].push_back(field_policy(2, channel, 32'h0a01_0280, 32'h0a01_02ff, 32'h0000_0000,
                                             32'hffff_ffff, 1'b1, 8'd0, 16'h0000, 16'hffff, 16'd440,
                                             16'd447, 20));
    policies[channel].push_back(field_policy(3, channel, 32'hc0a8_0000, 32'hc0a8_0009, 32'h0a00_0001,
                                             32'h0a00_0001, 1'b0, 8'd17, 16'd5000, 16'd5007, 16'd53,
                                             16'd53, 10));
    policies[channel].push_back(field_policy(4, channel, 32'h0000_0000, 32'hffff_ffff, 32'hcb00_7100,
                                             32'hcb00_71ff, 1'b1, 8'd0, 16'd1024, 16'hffff, 16'd0,
                                             16'd1023, 40));
    field_add(policies[channel][0], 1, "/24 source, /12 destination, TCP, one port");
    field_add(policies[channel][1], 1, "/25 source over the /24, eight ports");
    field_add(policies[channel][2], 2, "source range, host destination, UDP, port ranges");
    field_add(policies[channel][3], 6, "any source, /24 destination, source ports 1024 up");
  end
  commit("commit the stash policies");
  for (int unsigned round = 0; round < 3; round++) begin
    for (int unsigned channel = 0; channel < 2; channel++) begin
      for (int unsigned k = 0; k < policies[channel].size(); k++) field_probes(policies[channel][k], channel);
    end
  end
  for (int unsigned k = 0; k < policies[0].size(); k++) begin
    check(field_matches.exists(policies[0][k].id) && field_matches.exists(policies[1][k].id), $sformatf(
          "policy %0d or %0d never matched", policies[0][k].id, policies[1][k].id));
  end
  check(field_misses != 0, "no lookup missed");

  // a wildcard of each direction behind them, also in the stash
  for (int unsigned channel = 0; channel < 2; channel++) begin
    policies[channel].push_back(field_policy(5, channel, 32'h0, 32'hffff_ffff, 32'h0, 32'hffff_ffff, 1'b1,
                                             8'd0, 16'h0000, 16'hffff, 16'h0000, 16'hffff, 50));
    field_add(policies[channel][4], 1, "wildcard");
  end
  commit("commit the wildcards");
  for (int unsigned channel = 0; channel < 2; channel++) begin
    for (int unsigned k = 0; k < policies[channel].size(); k++) field_probes(policies[channel][k], channel);
  end
  check(field_matches.exists(5) && field_matches.exists(5 + StashInboundOffset), "the wildcards never matched");

  // In a dual-stack build, an IPv6 /48 source to a range of three prefixes ahead of them
  if (DualStack) begin
    for (int unsigned channel = 0; channel < 2; channel++) begin
      ref_policy_t policy = wide_policy(stash_id(6, channel), channel == ChannelOut ? DIR_OUT : DIR_IN,
                                        channel == ChannelOut ? FieldVrfOut : FieldVrfIn, ACTION_BYPASS, 5);
      policy.selector.family = FAMILY_IPV6;
      policy.selector.src_lo = AddrWidth'(128'h2001_0db8_000a_0000_0000_0000_0000_0000);
      policy.selector.src_hi = AddrWidth'(128'h2001_0db8_000a_ffff_ffff_ffff_ffff_ffff);
      policy.selector.dst_lo = AddrWidth'(128'h2001_0db8_0001_0000_0000_0000_0000_0005);
      policy.selector.dst_hi = AddrWidth'(128'h2001_0db8_0001_0000_0000_0000_0000_0009);
      policy.selector.proto_any = 1'b0;
      policy.selector.proto = 8'd17;
      policy.selector.dst_port_lo = 16'd500;
      policy.selector.dst_port_hi = 16'd500;
      field_add(policy, 3, "IPv6 /48 source to a range of three prefixes");
      policies[channel].push_back(policy);
    end
    commit("commit the IPv6 policies");
    for (int unsigned round = 0; round < 3; round++) begin
      for (int unsigned channel = 0; channel < 2; channel++) field_probes_v6(policies[channel][5], channel);
    end
    check(field_matches.exists(6) && field_matches.exists(6 + StashInboundOffset),
          "the IPv6 policies never matched");
  end
  $display("%0d lookups missed, matches by policy:", field_misses);
  foreach (field_matches[id]) $display("  policy %0d: %0d", id, field_matches[id]);
  set_traffic(70, 80);
  random_lookups(300, "random lookups");
endtask
