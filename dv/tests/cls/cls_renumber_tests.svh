// Priority renumbering of a large batch at high fill, under full lookup load

static function automatic logic [PrioWidth-1:0] renumbered_prio(input int unsigned id);
  return RenumberNewBase + PrioWidth'(RenumberGap * id);
endfunction

static function automatic ref_policy_t renumber_twin(input ref_policy_t policy);
  ref_policy_t twin = policy;
  twin.id = PolicyIdWidth'(RenumberTwinId + policy.id);
  twin.prio = RenumberTwinBase + PrioWidth'(policy.id);
  twin.action = policy.action == ACTION_DISCARD ? ACTION_BYPASS : ACTION_DISCARD;
  twin.selector.src_lo = v4(v4_of(policy.selector.src_lo) & ~32'hff);
  twin.selector.src_hi = v4_top(v4_of(policy.selector.src_lo) | 32'hff);
  return twin;
endfunction

// a lookup on the first entry of a renumbered policy
static function automatic sel_req_t renumber_request(input ref_policy_t policy);
  sel_req_t req = base_request(policy.selector.vrf, v4_of(policy.selector.src_lo),
                               v4_of(policy.selector.dst_lo), policy.selector.proto, 1234,
                               policy.selector.dst_port_lo);
  return req;
endfunction

// Adds the policies in batches of 32. A batch with a TABLE_FULL is aborted and added
// again without the refused policies. Returns the entries committed.
static task automatic renumber_fill(ref ref_policy_t policies[$], inout int unsigned held);
  ref_policy_t pending[$];
  ref_policy_t placed[$];
  int unsigned batch_entries;
  cpl_t cpl;
  bit failed;

  while (policies.size() != 0) begin
    pending.delete();
    while (pending.size() < 32 && policies.size() != 0) pending.push_back(policies.pop_front());
    forever begin
      placed.delete();
      failed = 1'b0;
      batch_entries = 0;
      foreach (pending[k]) begin
        add_run(pending[k], cpl);
        if (cpl.code == CODE_TABLE_FULL) begin
          failed = 1'b1;
        end else if (cpl.code == CODE_OK) begin
          placed.push_back(pending[k]);
          batch_entries += int'(ref_model::ref_entry_count(pending[k].selector));
        end else begin
          note_error($sformatf("add of policy %0d: %s", pending[k].id, ref_model::code_text(cpl.code)));
        end
      end
      if (!failed) break;
      abort("abort a batch with a refused add");
      pending = placed;
    end
    commit("commit a fill batch");
    held += batch_entries;
  end
endtask

static task automatic test_renumber();
  int unsigned fill_percent = 80;
  // 512 policies and their twins hold about half of the 16,384 gw4 entries, and
  // other builds renumber the same share of their own.
  int unsigned renumber_count = (512 * ExpandedEntries) / 16384;
  int unsigned target;
  int unsigned held = 0;
  int unsigned next_fill = RenumberFillId;
  int unsigned renumbered = 0;
  int unsigned probes[$];
  longint unsigned commit_pushed;
  longint unsigned overlapped_before;
  ref_policy_t policies[$];
  ref_policy_t policy;
  sel_res_t res;

  void'($value$plusargs("renumber_fill=%d", fill_percent));
  void'($value$plusargs("renumber=%d", renumber_count));
  if (renumber_count > RenumberTwinId) renumber_count = RenumberTwinId;
  target = (ExpandedEntries * fill_percent) / 100;
  if (!$value$plusargs("command_timeout=%d", command_timeout)) command_timeout = 500_000;
  start_dut();
  allow_table_full = 1'b1;

  // The policies to renumber and their twins hold consecutive priorities, so no
  // policy fits between them, then random policies fill the table to the target.
  for (int unsigned id = 0; id < renumber_count; id++) begin
    policy = fill_policy(id);
    policy.action = id % 2 == 0 ? ACTION_BYPASS : ACTION_DISCARD;
    policy.prio = RenumberOldBase + PrioWidth'(id);
    policies.push_back(policy);
    policies.push_back(renumber_twin(policy));
  end
  renumber_fill(policies, held);
  while (held < target && next_fill < NumPolicies) begin
    while (policies.size() < 32 && next_fill < NumPolicies) begin
      policy = fill_policy(next_fill);
      policy.action = next_fill % 2 == 0 ? ACTION_BYPASS : ACTION_DISCARD;
      policy.prio = RenumberFillBase + PrioWidth'(next_fill);
      policies.push_back(policy);
      next_fill++;
    end
    renumber_fill(policies, held);
  end
  allow_table_full = 1'b0;
  check(held == ref_model::ref_entries_held(), $sformatf(
        "testbench counted %0d entries, the model %0d", held, ref_model::ref_entries_held()));
  check(held >= target, $sformatf("filled %0d of %0d entries, target %0d", held,
                                  ExpandedEntries, target));
  figure("cls_renumber_fill", $sformatf("%.4f", real'(held) / real'(ExpandedEntries)));
  $display("renumber: %0d policies, %0d entries held, cycle %0d", ref_live_ids.size(), held,
           cycle);

  // a few outbound policies whose lookups must move to their twins
  for (int unsigned id = 0; id < renumber_count && probes.size() < 8; id++) begin
    if (!ref_model::ref_is_free(id) && !ref_model::ref_is_free(RenumberTwinId + id) &&
        ref_model::ref_committed(id).selector.dir == DIR_OUT)
      probes.push_back(id);
  end
  check(probes.size() != 0, "no policy placed together with its twin");
  foreach (probes[k]) begin
    expect_lookup(ChannelOut, renumber_request(ref_model::ref_committed(probes[k])), REASON_MATCH, probes[k],
                  "before the renumbering");
  end

  // Every present policy of the block gets a new priority with gaps, in one batch,
  // while both channels are always valid and the results see random backpressure.
  set_traffic(100, 70);
  start_feeders();
  repeat (2000) @(posedge clk);
  for (int unsigned id = 0; id < renumber_count; id++) begin
    if (ref_model::ref_is_free(id)) continue;
    cmd_expect(OP_POLICY_MODIFY, modify_args(id, 1'b0, ACTION_BYPASS, 1'b0, '0, 1'b1,
                                             renumbered_prio(id)), CODE_OK,
               $sformatf("renumber policy %0d", id));
    renumbered++;
  end
  overlapped_before = during_commit;
  commit_pushed = cycle;
  commit("commit the renumbering");
  $display("renumber: %0d policies renumbered, commit completed %0d cycles after its push",
           renumbered, cycle - commit_pushed);
  repeat (2000) @(posedge clk);
  stop_feeders("renumbering");
  check(renumbered >= renumber_count / 2, $sformatf("only %0d policies renumbered", renumbered));
  check(during_commit > overlapped_before, "no lookup was in flight across the commit");

  foreach (probes[k]) begin
    expect_lookup(ChannelOut, renumber_request(ref_model::ref_committed(probes[k])), REASON_MATCH,
                  RenumberTwinId + probes[k], "after the renumbering");
  end
  set_traffic(100, 90);
  random_lookups(300, "lookups after the renumbering");
endtask
