// Reference model of sme_top at the transaction level
package sme_ref_pkg;

  import sme_cfg_pkg::*;
  import sme_pkg::*;

  localparam int unsigned ReplayWindow = 256;
  localparam int unsigned EntryCountSaturation = MaxExpansion + 1;
  localparam int unsigned AddrArgWords = 4;

  // argument word of the first address field of POLICY_ADD
  localparam int unsigned SrcLowArg = 6;
  localparam int unsigned SrcHighArg = 10;
  localparam int unsigned DstLowArg = 14;
  localparam int unsigned DstHighArg = 18;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                      present;
    logic [PolicyIdWidth-1:0]  id;
    logic [PolicyGenWidth-1:0] gen;
    action_e                   action;
    sa_handle_t                sa;
    logic [PrioWidth-1:0]      prio;
    selector_t                 selector;
  } ref_policy_t;

  // one committed list, in classification order
  typedef struct {
    int unsigned version;
    ref_policy_t list[$];
  } ref_snapshot_t;

  // What a COUNTER_READ may return while lookups run. The lower bound is the count
  // when the command was pushed, the slack covers lookups still in flight at its
  // completion. Both are zero for a read on an idle block.
  typedef struct packed {
    logic [63:0] packets_lower;
    logic [63:0] bytes_lower;
    logic [63:0] packets_slack;
    logic [63:0] bytes_slack;
  } ref_counter_bound_t;

  typedef struct packed {
    logic [63:0] soft_packets;
    logic [63:0] hard_packets;
    logic [63:0] soft_bytes;
    logic [63:0] hard_bytes;
    logic [63:0] soft_seq;
    logic [63:0] hard_seq;
  } ref_sa_limits_t;

  typedef struct packed {
    logic                    valid;
    logic                    inbound;
    logic                    esn;
    logic                    stopped;
    logic                    soft_posted;
    logic [SaGenWidth-1:0]   gen;
    logic [63:0]             top;
    logic [ReplayWindow-1:0] window;
    logic [63:0]             packets;
    logic [63:0]             bytes;
    ref_sa_limits_t          limits;
  } ref_sa_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  ref_policy_t policies[2][NumPolicies];
  logic [PolicyGenWidth-1:0] generation[NumPolicies];
  bit deleted_in_batch[NumPolicies];
  bit epoch;
  bit batch_failed;
  int unsigned staged_changes;
  lens_t tuple_lens[NumTuples];

  // counters as seen in results, and what clearing reads took out of them
  logic [63:0] counted_packets[NumPolicies];
  logic [63:0] counted_bytes[NumPolicies];
  logic [63:0] taken_packets[NumPolicies];
  logic [63:0] taken_bytes[NumPolicies];

  // Every COMMIT completion makes a new version of the committed list, flipped or
  // not, so a version number is the count of COMMIT completions seen.
  int unsigned ref_version = 0;
  int unsigned ref_commits_pushed = 0;
  ref_snapshot_t snapshots[$];

  // ids present in either epoch
  int unsigned ref_live_ids[$];

  ref_sa_t sa_table[int unsigned];
  bit engine_synced;
  evt_t ref_events[$];

  // ---------------------------------------------------------------------------
  // Prefix covers
  // ---------------------------------------------------------------------------

  // prefix lengths of the smallest prefix cover of [low, high] in a width-bit field
  function automatic void ref_prefix_cover(input logic [127:0] low, input logic [127:0] high,
                                           input int unsigned width,
                                           output int unsigned lengths[$]);
    logic [128:0] current;
    logic [128:0] last;
    logic [128:0] block;
    int unsigned size_log;

    lengths.delete();
    if (low > high) return;
    current = {1'b0, low};
    last = {1'b0, high};
    while (current <= last) begin
      size_log = width;
      forever begin
        block = 129'(1) << size_log;
        if ((current & (block - 1)) == 0 && current + block - 1 <= last) break;
        size_log--;
      end
      lengths.push_back(width - size_log);
      current += block;
    end
  endfunction

  function automatic int unsigned ref_prefix_count(
      input logic [127:0] low, input logic [127:0] high, input int unsigned width);
    int unsigned lengths[$];
    ref_prefix_cover(low, high, width, lengths);
    return lengths.size();
  endfunction

  // cross product of the four covers, not saturated
  function automatic longint unsigned ref_entry_count(input selector_t selector);
    longint unsigned count;
    count = ref_prefix_count(128'(selector.src_lo), 128'(selector.src_hi), AddrWidth);
    count *= ref_prefix_count(128'(selector.dst_lo), 128'(selector.dst_hi), AddrWidth);
    count *= ref_prefix_count(128'(selector.src_port_lo), 128'(selector.src_port_hi), PortWidth);
    count *= ref_prefix_count(128'(selector.dst_port_lo), 128'(selector.dst_port_hi), PortWidth);
    return count;
  endfunction

  // An entry goes to a tuple only if the tuple is at least as short in every field,
  // and otherwise only to the stash, which needs no tuple. Counts the entries of a
  // policy that no tuple can hold; more of them than stash slots is a sure TABLE_FULL.
  function automatic int unsigned ref_homeless_entries(input selector_t selector);
    int unsigned src_lengths[$];
    int unsigned dst_lengths[$];
    int unsigned src_port_lengths[$];
    int unsigned dst_port_lengths[$];
    int unsigned homeless = 0;
    lens_t lens;
    bit covered;

    ref_prefix_cover(128'(selector.src_lo), 128'(selector.src_hi), AddrWidth, src_lengths);
    ref_prefix_cover(128'(selector.dst_lo), 128'(selector.dst_hi), AddrWidth, dst_lengths);
    ref_prefix_cover(128'(selector.src_port_lo), 128'(selector.src_port_hi), PortWidth,
                     src_port_lengths);
    ref_prefix_cover(128'(selector.dst_port_lo), 128'(selector.dst_port_hi), PortWidth,
                     dst_port_lengths);
    lens.proto_exact = !selector.proto_any;
    foreach (src_lengths[s]) begin
      foreach (dst_lengths[d]) begin
        foreach (src_port_lengths[sp]) begin
          foreach (dst_port_lengths[dp]) begin
            lens.src_len = AddrLenWidth'(src_lengths[s]);
            lens.dst_len = AddrLenWidth'(dst_lengths[d]);
            lens.src_port_len = PortLenWidth'(src_port_lengths[sp]);
            lens.dst_port_len = PortLenWidth'(dst_port_lengths[dp]);
            covered = 1'b0;
            foreach (tuple_lens[t]) covered |= lens_cover(lens, tuple_lens[t]);
            if (!covered) homeless++;
          end
        end
      end
    end
    return homeless;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset and bookkeeping
  // ---------------------------------------------------------------------------

  function automatic lens_t ref_reset_tuple(input int unsigned tuple);
    lens_t lens;
    case (tuple)
      0:
      lens = '{src_len: 32, dst_len: 32, proto_exact: 1, src_port_len: 16, dst_port_len: 16};
      1: lens = '{src_len: 32, dst_len: 32, proto_exact: 1, src_port_len: 0, dst_port_len: 0};
      2: lens = '{src_len: 24, dst_len: 24, proto_exact: 0, src_port_len: 0, dst_port_len: 0};
      3: lens = '{src_len: 16, dst_len: 16, proto_exact: 0, src_port_len: 0, dst_port_len: 0};
      4: lens = '{src_len: 0, dst_len: 0, proto_exact: 1, src_port_len: 0, dst_port_len: 16};
      5: lens = '{src_len: 0, dst_len: 0, proto_exact: 0, src_port_len: 0, dst_port_len: 12};
      6: lens = '{src_len: 0, dst_len: 0, proto_exact: 0, src_port_len: 0, dst_port_len: 6};
      default:
      lens = '{src_len: 0, dst_len: 0, proto_exact: 0, src_port_len: 0, dst_port_len: 0};
    endcase
    return lens;
  endfunction

  function automatic void refresh_live_ids();
    ref_live_ids.delete();
    for (int unsigned id = 0; id < NumPolicies; id++) begin
      if (policies[0][id].present || policies[1][id].present) ref_live_ids.push_back(id);
    end
  endfunction

  function automatic void push_snapshot();
    ref_snapshot_t snapshot;
    snapshot.version = ref_version;
    for (int unsigned id = 0; id < NumPolicies; id++) begin
      if (policies[epoch][id].present) snapshot.list.push_back(policies[epoch][id]);
    end
    snapshot.list.sort() with ({item.prio, item.id});
    snapshots.push_back(snapshot);
  endfunction

  // The reset loses every command not yet completed, including pushed COMMITs,
  // so the version restarts at the push count.
  function automatic void ref_reset();
    for (int unsigned id = 0; id < NumPolicies; id++) begin
      policies[0][id] = '0;
      policies[1][id] = '0;
      generation[id] = '0;
      deleted_in_batch[id] = 1'b0;
      counted_packets[id] = '0;
      counted_bytes[id] = '0;
      taken_packets[id] = '0;
      taken_bytes[id] = '0;
    end
    epoch = 1'b0;
    batch_failed = 1'b0;
    staged_changes = 0;
    foreach (tuple_lens[t]) tuple_lens[t] = ref_reset_tuple(t);
    ref_live_ids.delete();
    ref_version = ref_commits_pushed;
    snapshots.delete();
    push_snapshot();
    sa_table.delete();
    engine_synced = 1'b0;
    ref_events.delete();
  endfunction

  // called just before a COMMIT is pushed
  function automatic void ref_note_commit_push();
    ref_commits_pushed++;
  endfunction

  function automatic void ref_prune(input int unsigned oldest_version);
    while (snapshots.size() > 1 && snapshots[0].version < oldest_version)
    void'(snapshots.pop_front());
  endfunction

  function automatic bit ref_have_version(input int unsigned version);
    return snapshots.size() != 0 && version >= snapshots[0].version &&
        version <= snapshots[$].version;
  endfunction

  function automatic ref_policy_t ref_committed(input int unsigned id);
    return policies[epoch][id];
  endfunction

  function automatic ref_policy_t ref_staged(input int unsigned id);
    return policies[!epoch][id];
  endfunction

  function automatic bit ref_is_free(input int unsigned id);
    return !policies[0][id].present && !policies[1][id].present;
  endfunction

  // the staged copy of a live policy, or the committed one while a delete is staged
  function automatic ref_policy_t ref_current(input int unsigned id);
    return policies[!epoch][id].present ? policies[!epoch][id] : policies[epoch][id];
  endfunction

  function automatic bit ref_is_staged(input int unsigned id);
    return policies[!epoch][id].present;
  endfunction

  function automatic bit ref_epoch();
    return epoch;
  endfunction

  function automatic bit ref_batch_failed();
    return batch_failed;
  endfunction

  function automatic lens_t ref_tuple(input int unsigned tuple);
    return tuple_lens[tuple];
  endfunction

  // committed and staged entries together, as the tables hold them
  function automatic int unsigned ref_entries_held();
    longint unsigned total = 0;
    foreach (ref_live_ids[k]) begin
      if (policies[!epoch][ref_live_ids[k]].present) begin
        total += ref_entry_count(policies[!epoch][ref_live_ids[k]].selector);
      end else begin
        total += ref_entry_count(policies[epoch][ref_live_ids[k]].selector);
      end
    end
    return int'(total);
  endfunction

  // ---------------------------------------------------------------------------
  // Classification
  // ---------------------------------------------------------------------------

  function automatic bit ref_matches(input ref_policy_t policy, input dir_e dir,
                                     input sel_req_t req);
    selector_t sel = policy.selector;
    return policy.present && sel.dir == dir && sel.vrf == req.vrf && sel.family == req.family &&
        req.src_addr >= sel.src_lo && req.src_addr <= sel.src_hi &&
        req.dst_addr >= sel.dst_lo && req.dst_addr <= sel.dst_hi &&
        (sel.proto_any || sel.proto == req.proto) &&
        req.src_port >= sel.src_port_lo && req.src_port <= sel.src_port_hi &&
        req.dst_port >= sel.dst_port_lo && req.dst_port <= sel.dst_port_hi;
  endfunction

  // result of a first match, with the inbound owner rules
  function automatic sel_res_t ref_result(input bit found, input ref_policy_t policy,
                                          input dir_e dir, input sel_req_t req);
    sel_res_t res = '0;
    res.tag = req.tag;
    if (!found) begin
      res.action = ACTION_DISCARD;
      res.reason = REASON_NO_MATCH;
      return res;
    end
    res.matched = 1'b1;
    res.policy  = '{id: policy.id, gen: policy.gen};
    res.action  = policy.action;
    res.reason  = REASON_MATCH;
    if (dir == DIR_IN) begin
      if (req.owner_valid) begin
        if (req.owner != res.policy || policy.action != ACTION_PROTECT) begin
          res.reason = REASON_IB_MISMATCH;
        end
      end else if (policy.action == ACTION_PROTECT) begin
        res.reason = REASON_IB_CLEAR;
      end
      if (res.reason != REASON_MATCH) res.action = ACTION_DISCARD;
    end
    if (res.action == ACTION_PROTECT) res.sa = policy.sa;
    return res;
  endfunction

  // first-match scan of one version of the committed list
  function automatic sel_res_t ref_classify(input int unsigned version, input dir_e dir,
                                            input sel_req_t req);
    int unsigned index = version - snapshots[0].version;
    foreach (snapshots[index].list[k]) begin
      if (ref_matches(snapshots[index].list[k], dir, req)) begin
        return ref_result(1'b1, snapshots[index].list[k], dir, req);
      end
    end
    return ref_result(1'b0, '0, dir, req);
  endfunction

  // a result as the block produced it, counted by its own policy field
  function automatic void ref_count_result(input sel_res_t res, input logic [15:0] length);
    if (!res.matched) return;
    counted_packets[res.policy.id] += 1;
    counted_bytes[res.policy.id] += 64'(length);
  endfunction

  function automatic logic [63:0] ref_counted_packets(input int unsigned id);
    return counted_packets[id] - taken_packets[id];
  endfunction

  function automatic logic [63:0] ref_counted_bytes(input int unsigned id);
    return counted_bytes[id] - taken_bytes[id];
  endfunction

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------

  function automatic logic [AddrWidth-1:0] arg_address(input cmd_t cmd, input int unsigned first);
    logic [AddrArgWords*32-1:0] field;
    for (int unsigned word = 0; word < AddrArgWords; word++) begin
      field[(AddrArgWords-word)*32-1-:32] = cmd.args[first+word];
    end
    return field[AddrArgWords*32-1-:AddrWidth];
  endfunction

  function automatic ref_policy_t ref_decode_add(input cmd_t cmd);
    ref_policy_t policy = '0;
    policy.present = 1'b1;
    policy.id = cmd.args[0][PolicyIdWidth-1:0];
    policy.action = action_e'(cmd.args[0][17:16]);
    policy.prio = cmd.args[1][PrioWidth-1:0];
    policy.sa = cmd.args[3][21:0];
    policy.selector.dir = dir_e'(cmd.args[0][20]);
    policy.selector.family = family_e'(cmd.args[0][21]);
    policy.selector.proto_any = cmd.args[0][24];
    policy.selector.vrf = cmd.args[2][VrfWidth-1:0];
    policy.selector.proto = cmd.args[2][23:16];
    policy.selector.src_port_lo = cmd.args[4][15:0];
    policy.selector.src_port_hi = cmd.args[4][31:16];
    policy.selector.dst_port_lo = cmd.args[5][15:0];
    policy.selector.dst_port_hi = cmd.args[5][31:16];
    policy.selector.src_lo = arg_address(cmd, SrcLowArg);
    policy.selector.src_hi = arg_address(cmd, SrcHighArg);
    policy.selector.dst_lo = arg_address(cmd, DstLowArg);
    policy.selector.dst_hi = arg_address(cmd, DstHighArg);
    return policy;
  endfunction

  // the inverse of ref_decode_add, for building stimulus
  function automatic logic [CmdArgWords-1:0][31:0] ref_encode_add(input ref_policy_t policy);
    logic [CmdArgWords-1:0][31:0] args = '0;
    logic [AddrArgWords*32-1:0] field;
    selector_t sel = policy.selector;
    logic [AddrWidth-1:0] addresses[4];

    args[0] = {
      7'h0, sel.proto_any, 2'h0, sel.family, sel.dir, 2'h0, policy.action, 4'h0, policy.id
    };
    args[1] = 32'(policy.prio);
    args[2] = {8'h0, sel.proto, 4'h0, sel.vrf};
    args[3] = 32'(policy.sa);
    args[4] = {sel.src_port_hi, sel.src_port_lo};
    args[5] = {sel.dst_port_hi, sel.dst_port_lo};
    addresses = '{sel.src_lo, sel.src_hi, sel.dst_lo, sel.dst_hi};
    foreach (addresses[a]) begin
      field = '0;
      field[AddrArgWords*32-1-:AddrWidth] = addresses[a];
      for (int unsigned word = 0; word < AddrArgWords; word++) begin
        args[SrcLowArg+AddrArgWords*a+word] = field[(AddrArgWords-word)*32-1-:32];
      end
    end
    return args;
  endfunction

  // counter values a COUNTER_READ pushed now must at least return
  function automatic ref_counter_bound_t ref_counter_floor(input int unsigned id);
    ref_counter_bound_t bound = '0;
    bound.packets_lower = counted_packets[id];
    bound.bytes_lower   = counted_bytes[id];
    return bound;
  endfunction

  function automatic logic [31:0] read_word(input ref_policy_t policy);
    return {policy.present, 5'h0, policy.action, 16'h0, policy.gen};
  endfunction

  function automatic string code_text(input logic [7:0] code);
    code_e named = code_e'(code);
    return named.name() == "" ? $sformatf("0x%02x", code) : named.name();
  endfunction

  function automatic string op_text(input cmd_t cmd);
    opcode_e named = cmd.opcode;
    string   name = named.name() == "" ? $sformatf("opcode 0x%02x", cmd.opcode) : named.name();
    return $sformatf("%s tag 0x%04x id %0d", name, cmd.tag, cmd.args[0][PolicyIdWidth-1:0]);
  endfunction

  function automatic void stage_failure();
    batch_failed = 1'b1;
  endfunction

  // POLICY_ADD checks in the order of the command table
  function automatic code_e add_code(input ref_policy_t policy, input cmd_t cmd,
                                     output longint unsigned count);
    selector_t sel = policy.selector;
    count = 0;
    if (cmd.args[0][11:0] >= NumPolicies) return CODE_BAD_ID;
    if (cmd.args[0][17:16] > 2 || (sel.family == FAMILY_IPV6 && !DualStack) ||
        sel.src_lo > sel.src_hi || sel.dst_lo > sel.dst_hi ||
        sel.src_port_lo > sel.src_port_hi || sel.dst_port_lo > sel.dst_port_hi) begin
      return CODE_BAD_FIELD;
    end
    if (policies[0][policy.id].present || policies[1][policy.id].present) return CODE_ID_IN_USE;
    count = ref_entry_count(sel);
    if (count > MaxExpansion) return CODE_TOO_MANY_ENTRIES;
    if (ref_homeless_entries(sel) > StashSlots) return CODE_TABLE_FULL;
    return CODE_OK;
  endfunction

  // Checks a completion against the command and applies the command. A TABLE_FULL
  // that the model cannot rule out is taken as the outcome. Returns 0 with a message
  // on a mismatch; the model then follows its own prediction.
  function automatic bit ref_complete(input cmd_t cmd, input cpl_t seen,
                                      input ref_counter_bound_t bound, output string message);
    cpl_t expected = '0;
    logic [CplDataWords-1:0][31:0] data_mask = '0;
    int unsigned id = cmd.args[0][PolicyIdWidth-1:0];
    bit table_full_possible = 1'b0;
    bit ok;
    ref_policy_t policy;
    longint unsigned count;
    logic [63:0] packets_read;
    logic [63:0] bytes_read;

    message = "";
    expected.code = CODE_OK;

    case (cmd.opcode)
      OP_NOP: ;

      OP_POLICY_ADD: begin
        policy = ref_decode_add(cmd);
        expected.code = add_code(policy, cmd, count);
        if (expected.code == CODE_TOO_MANY_ENTRIES) begin
          expected.data[0] = count > EntryCountSaturation ? EntryCountSaturation : 32'(count);
          data_mask[0] = '1;
        end
        if (expected.code == CODE_OK) begin
          table_full_possible = 1'b1;
          if (seen.code == CODE_TABLE_FULL) expected.code = CODE_TABLE_FULL;
        end
        if (expected.code == CODE_OK) begin
          expected.data[0] = 32'(generation[id]);
          expected.data[1] = 32'(count);
          data_mask[0] = 32'hff;
          data_mask[1] = '1;
          if (seen.data[2] > seen.data[1] || seen.data[2] > StashSlots) begin
            message = $sformatf("%s: %0d of %0d entries in the stash", op_text(cmd), seen.data[2],
                                seen.data[1]);
          end
          policy.gen = generation[id];
          policies[!epoch][id] = policy;
          counted_packets[id] = '0;
          counted_bytes[id] = '0;
          taken_packets[id] = '0;
          taken_bytes[id] = '0;
          staged_changes++;
        end else begin
          stage_failure();
        end
      end

      OP_POLICY_DELETE: begin
        if (id >= NumPolicies) expected.code = CODE_BAD_ID;
        else if (!policies[!epoch][id].present) expected.code = CODE_NO_POLICY;
        if (expected.code == CODE_OK) begin
          policies[!epoch][id].present = 1'b0;
          deleted_in_batch[id] = 1'b1;
          staged_changes++;
        end else begin
          stage_failure();
        end
      end

      OP_POLICY_MODIFY: begin
        if (id >= NumPolicies) expected.code = CODE_BAD_ID;
        else if (cmd.args[0][17:16] > 2 || cmd.args[0][30:28] == 0) expected.code = CODE_BAD_FIELD;
        else if (!policies[!epoch][id].present) expected.code = CODE_NO_POLICY;
        if (expected.code == CODE_OK) begin
          if (cmd.args[0][28]) policies[!epoch][id].action = action_e'(cmd.args[0][17:16]);
          if (cmd.args[0][29]) policies[!epoch][id].sa = cmd.args[3][21:0];
          if (cmd.args[0][30]) policies[!epoch][id].prio = cmd.args[1][PrioWidth-1:0];
          staged_changes++;
        end else begin
          stage_failure();
        end
      end

      OP_COMMIT: begin
        if (batch_failed) begin
          expected.code = CODE_BATCH_FAILED;
        end else if (staged_changes != 0) begin
          epoch = !epoch;
          expected.data[0] = 32'(epoch);
          data_mask[0] = 32'h1;
          for (int unsigned policy_id = 0; policy_id < NumPolicies; policy_id++) begin
            policies[!epoch][policy_id] = policies[epoch][policy_id];
            if (deleted_in_batch[policy_id]) generation[policy_id]++;
            deleted_in_batch[policy_id] = 1'b0;
          end
          staged_changes = 0;
        end
        ref_version++;
        push_snapshot();
      end

      OP_ABORT: begin
        for (int unsigned policy_id = 0; policy_id < NumPolicies; policy_id++) begin
          policies[!epoch][policy_id] = policies[epoch][policy_id];
          deleted_in_batch[policy_id] = 1'b0;
        end
        batch_failed   = 1'b0;
        staged_changes = 0;
      end

      OP_TUPLE_SET: begin
        if (cmd.args[1][7:0] > AddrWidth || cmd.args[1][15:8] > AddrWidth ||
            cmd.args[1][20:16] > PortWidth || cmd.args[1][28:24] > PortWidth) begin
          expected.code = CODE_BAD_FIELD;
        end else if (ref_live_ids.size() != 0) begin
          expected.code = CODE_TABLES_NOT_EMPTY;
        end else begin
          tuple_lens[cmd.args[0][2:0]] = '{
              src_len: AddrLenWidth'(cmd.args[1][7:0]),
              dst_len: AddrLenWidth'(cmd.args[1][15:8]),
              proto_exact: cmd.args[1][31],
              src_port_len: PortLenWidth'(cmd.args[1][20:16]),
              dst_port_len: PortLenWidth'(cmd.args[1][28:24])
          };
        end
      end

      OP_POLICY_READ: begin
        if (id >= NumPolicies) begin
          expected.code = CODE_BAD_ID;
        end else begin
          for (int unsigned read_epoch = 0; read_epoch < 2; read_epoch++) begin
            policy = policies[read_epoch][id];
            expected.data[2*read_epoch] = read_word(policy);
            expected.data[2*read_epoch+1] = 32'(policy.sa);
            data_mask[2*read_epoch] = policy.present ? 32'h8300_00ff : 32'h8000_0000;
            data_mask[2*read_epoch+1] = policy.present ? '1 : '0;
          end
        end
      end

      OP_COUNTER_READ: begin
        if (id >= NumPolicies) begin
          expected.code = CODE_BAD_ID;
        end else if (seen.code == CODE_OK) begin
          packets_read = {seen.data[1], seen.data[0]};
          bytes_read   = {seen.data[3], seen.data[2]};
          if (taken_packets[id] + packets_read < bound.packets_lower ||
              taken_packets[id] + packets_read > counted_packets[id] + bound.packets_slack ||
              taken_bytes[id] + bytes_read < bound.bytes_lower ||
              taken_bytes[id] + bytes_read > counted_bytes[id] + bound.bytes_slack) begin
            message = $sformatf(
                "%s: read %0d packets %0d bytes, expected %0d to %0d packets, %0d to %0d bytes",
                op_text(
                    cmd
                ),
                packets_read,
                bytes_read,
                bound.packets_lower - taken_packets[id],
                counted_packets[id] + bound.packets_slack - taken_packets[id],
                bound.bytes_lower - taken_bytes[id],
                counted_bytes[id] + bound.bytes_slack - taken_bytes[id]
            );
          end
          if (cmd.args[0][31]) begin
            taken_packets[id] += packets_read;
            taken_bytes[id] += bytes_read;
          end
        end
      end

      OP_SLOT_CLEAR: begin
        if (cmd.args[0][0] ? cmd.args[3] >= StashSlots :
                             (cmd.args[2] >= BankRows || cmd.args[3] >= BucketSlots)) begin
          expected.code = CODE_BAD_FIELD;
        end else begin
          // without injected errors every slot holds a correctable word
          expected.code = CODE_NOT_POISONED;
        end
      end

      OP_SA_ADD, OP_SA_DELETE, OP_SA_READ, OP_ENGINE_SYNC: expected.code = CODE_NOT_BUILT;

      default: expected.code = CODE_BAD_OPCODE;
    endcase

    refresh_live_ids();

    ok = seen.code == expected.code && (seen.data & data_mask) == (expected.data & data_mask);
    if (!ok) begin
      message = $sformatf(
          "%s: completion %s data %08x %08x %08x %08x, expected %s%s data %08x %08x %08x %08x under mask %08x %08x %08x %08x",
          op_text(
              cmd
          ),
          code_text(
              seen.code
          ),
          seen.data[0],
          seen.data[1],
          seen.data[2],
          seen.data[3],
          code_text(
              expected.code
          ),
          table_full_possible ? " or TABLE_FULL" : "",
          expected.data[0],
          expected.data[1],
          expected.data[2],
          expected.data[3],
          data_mask[0],
          data_mask[1],
          data_mask[2],
          data_mask[3]
      );
    end
    return ok && message == "";
  endfunction

  // ---------------------------------------------------------------------------
  // SA state, ahead of the RTL
  // ---------------------------------------------------------------------------

  function automatic void post_event(input event_e kind, input sa_handle_t handle);
    evt_t event_entry = '0;
    event_entry.kind = kind;
    event_entry.data[0] = 32'(handle);
    ref_events.push_back(event_entry);
  endfunction

  function automatic bit reached(input logic [63:0] count, input logic [63:0] limit);
    return limit != 0 && count >= limit;
  endfunction

  // counts are checked after every counted operation; a hard limit stops the SA
  function automatic void check_limits(input sa_handle_t handle);
    ref_sa_t sa = sa_table[handle.index];
    if (!sa.soft_posted && (reached(
            sa.packets, sa.limits.soft_packets
        ) || reached(
            sa.bytes, sa.limits.soft_bytes
        ) || reached(
            sa.top, sa.limits.soft_seq
        ))) begin
      sa.soft_posted = 1'b1;
      post_event(EVENT_SA_SOFT_LIMIT, handle);
    end
    if (!sa.stopped && (reached(
            sa.packets, sa.limits.hard_packets
        ) || reached(
            sa.bytes, sa.limits.hard_bytes
        ) || reached(
            sa.top, sa.limits.hard_seq
        ))) begin
      sa.stopped = 1'b1;
      post_event(EVENT_SA_HARD_LIMIT, handle);
    end
    sa_table[handle.index] = sa;
  endfunction

  function automatic void ref_sa_sync();
    engine_synced = 1'b1;
  endfunction

  function automatic code_e ref_sa_add(input sa_handle_t handle, input bit inbound, input bit esn,
                                       input ref_sa_limits_t limits);
    ref_sa_t sa = '0;
    if (!engine_synced) return CODE_ENGINE_NOT_SYNCED;
    sa.valid = 1'b1;
    sa.inbound = inbound;
    sa.esn = esn;
    sa.gen = handle.gen;
    sa.window = ReplayWindow'(1);
    sa.limits = limits;
    sa_table[handle.index] = sa;
    return CODE_OK;
  endfunction

  function automatic bit sa_current(input sa_handle_t handle);
    return sa_table.exists(handle.index) && sa_table[handle.index].valid &&
        sa_table[handle.index].gen == handle.gen;
  endfunction

  // high half of a received number, RFC 4303 Appendix A with W = 256, all modulo 2^32
  function automatic logic [63:0] ref_sa_infer(input logic [63:0] top, input logic [31:0] seq_low,
                                               input bit esn);
    logic [31:0] top_low = top[31:0];
    logic [31:0] top_high = top[63:32];
    logic [31:0] bottom = top_low - 32'(ReplayWindow) + 32'd1;
    logic [31:0] high;
    if (!esn) return {32'h0, seq_low};
    if (top_low >= ReplayWindow - 1) high = seq_low >= bottom ? top_high : top_high + 32'd1;
    else high = seq_low >= bottom ? top_high - 32'd1 : top_high;
    return {high, seq_low};
  endfunction

  function automatic verdict_e window_verdict(input ref_sa_t sa, input logic [63:0] seq);
    if (seq > sa.top) return VERDICT_PASS;
    if (sa.top - seq >= ReplayWindow) return VERDICT_TOO_OLD;
    return sa.window[sa.top-seq] ? VERDICT_REPLAY : VERDICT_PASS;
  endfunction

  function automatic verdict_e ref_sa_check(input sa_handle_t handle, input logic [31:0] seq_low,
                                            output logic [63:0] seq);
    ref_sa_t sa;
    seq = '0;
    if (!sa_current(handle)) return VERDICT_NO_SA;
    sa = sa_table[handle.index];
    if (!sa.inbound) return VERDICT_ERROR;
    if (sa.stopped) return VERDICT_STOPPED;
    seq = ref_sa_infer(sa.top, seq_low, sa.esn);
    return window_verdict(sa, seq);
  endfunction

  function automatic commit_status_e ref_sa_commit(input sa_handle_t handle, input logic [63:0] seq,
                                                   input bit icv_ok,
                                                   input logic [LengthWidth-1:0] length);
    ref_sa_t sa;
    logic [63:0] shift;
    if (!engine_synced || !sa_current(handle)) return COMMIT_STALE;
    sa = sa_table[handle.index];
    if (!sa.inbound) return COMMIT_ERROR;
    if (sa.stopped) return COMMIT_STOPPED;
    if (!icv_ok) return COMMIT_ICV_FAIL;
    case (window_verdict(
        sa, seq
    ))
      VERDICT_REPLAY: return COMMIT_DUPLICATE;
      VERDICT_TOO_OLD: return COMMIT_TOO_OLD;
      default: ;
    endcase
    if (seq > sa.top) begin
      shift = seq - sa.top;
      sa.window = shift >= ReplayWindow ? '0 : sa.window << shift;
      sa.window[0] = 1'b1;
      sa.top = seq;
    end else begin
      sa.window[sa.top-seq] = 1'b1;
    end
    sa.packets += 1;
    sa.bytes += 64'(length);
    sa_table[handle.index] = sa;
    check_limits(handle);
    return COMMIT_OK;
  endfunction

  // next outbound number; the last one is 2^32-1, or 2^64-1 with ESN
  function automatic reason_e ref_sa_allocate(
      input sa_handle_t handle, input logic [LengthWidth-1:0] length, output logic [63:0] seq);
    ref_sa_t sa;
    seq = '0;
    if (!sa_current(handle) || sa_table[handle.index].inbound) return REASON_SA_STALE;
    sa = sa_table[handle.index];
    if (sa.stopped) return REASON_SA_STOPPED;
    if (sa.top == (sa.esn ? 64'hffff_ffff_ffff_ffff : 64'h0000_0000_ffff_ffff)) begin
      sa.stopped = 1'b1;
      sa_table[handle.index] = sa;
      post_event(EVENT_SA_SEQ_EXHAUSTED, handle);
      return REASON_SA_STOPPED;
    end
    sa.top += 1;
    sa.packets += 1;
    sa.bytes += 64'(length);
    seq = sa.top;
    sa_table[handle.index] = sa;
    check_limits(handle);
    return REASON_MATCH;
  endfunction

  function automatic ref_sa_t ref_sa_state(input sa_handle_t handle);
    return sa_table.exists(handle.index) ? sa_table[handle.index] : '0;
  endfunction

endpackage
