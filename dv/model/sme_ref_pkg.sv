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

  // one SA row; top is the last number issued (outbound) or the window top T (inbound)
  typedef struct packed {
    logic                    valid;
    logic                    inbound;
    logic                    esn;
    logic                    stopped;
    logic [SaGenWidth-1:0]   gen;
    policy_ref_t             owner;
    sa_key_t                 key;
    logic [63:0]             top;
    logic [ReplayWindow-1:0] window;
    logic [63:0]             packets;
    logic [63:0]             bytes;
    ref_sa_limits_t          limits;
    logic                    soft_crossed;
    logic                    hard_crossed;
    logic                    exhausted;
  } ref_sa_t;

  // An inbound SA from its SA_ADD push to its SA_DELETE completion, with the cycles
  // that bound when checks may and must find its key. Never is all ones.
  typedef struct packed {
    sa_handle_t      handle;
    sa_key_t         key;
    policy_ref_t     owner;
    logic            esn;
    longint unsigned add_push;
    longint unsigned add_done;
    longint unsigned delete_push;
    longint unsigned delete_done;
  } ref_sa_life_t;

  // window state of an inbound SA after a number of commit responses
  typedef struct packed {
    int unsigned             responses;
    logic                    stopped;
    logic [63:0]             top;
    logic [ReplayWindow-1:0] window;
  } ref_sa_snapshot_t;

  // an SA command pushed and not yet completed, applied early when the traffic shows it
  typedef struct packed {
    cmd_t            cmd;
    longint unsigned push_cycle;
    logic            applied;
    cpl_t            expected;
    logic [CplDataWords-1:0][31:0] mask;
    int              life;
  } ref_sa_pending_t;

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

  // SA side. ref_sa_built is set by testbenches of a build that holds the SA units;
  // without it the SA commands complete with NOT_BUILT and policies keep any SA handle.
  bit ref_sa_built = 1'b0;
  bit ref_sa_allow_table_full = 1'b0;
  longint unsigned ref_cycle = 0;
  ref_sa_t sa_table[int unsigned];
  logic [SaGenWidth-1:0] sa_generation[int unsigned];
  bit engine_synced;
  ref_sa_pending_t sa_pending[$];
  ref_sa_life_t sa_lives[$];
  ref_sa_snapshot_t sa_history[int unsigned][$];
  int unsigned sa_commit_responses = 0;

  // limit events the model raised, in order, and the entries read, by type and handle
  evt_t ref_events[$];
  int unsigned sa_events_seen[int unsigned];

  // one allocation or commit, with the block's outcome
  typedef struct packed {
    logic                   is_commit;
    commit_req_t            commit;
    commit_status_e         status;
    sel_res_t               classified;
    sel_res_t               seen;
    logic [LengthWidth-1:0] length;
    longint unsigned        accept_cycle;
  } ref_sa_step_t;

  // SA state that a trial or a journal rolls back to
  class ref_sa_copy;
    ref_sa_t rows[int unsigned];
    logic [SaGenWidth-1:0] generation[int unsigned];
    bit synced;
    ref_sa_life_t lives[$];
    ref_sa_snapshot_t history[int unsigned][$];
    evt_t events[$];
    int unsigned responses;
  endclass

  // A command takes effect somewhere between its push and its completion, and a
  // result can show that only later, when two orders gave the same outcome until
  // then. The journal keeps the state at the push of the oldest command not yet
  // applied, and every step since, so the command can be put in front of any of
  // them. It stays open for JournalMargin cycles after that command completes.
  localparam longint unsigned JournalMargin = 2000;

  bit journal_open = 1'b0;
  cmd_t journal_cmd;
  longint unsigned journal_push = 0;
  bit journal_completed = 1'b0;
  longint unsigned journal_done = 0;
  ref_sa_step_t journal[$];

  ref_sa_copy journal_state;

  // A command pushed while the journal's command has completed opens a journal of its
  // own. The completed one is kept as the previous journal, because commits accepted
  // before its completion can still be answered, until the new command is applied or the
  // margin runs out. It only ever replays steps that matched the state as it was.
  bit previous_open = 1'b0;
  cmd_t previous_cmd;
  longint unsigned previous_push = 0;
  longint unsigned previous_done = 0;
  ref_sa_step_t previous[$];

  ref_sa_copy previous_state;

  // A tuple holds at most this many entries that agree on its masked key, because
  // they share the same two buckets.
  localparam int unsigned GroupLimit = 2 * BucketSlots;

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------

  // The testbench tells the model where it left uncorrectable words, and what the
  // word held, so that SLOT_CLEAR of it loses that entry for good.
  typedef struct packed {
    logic          holds_entry;
    policy_ref_t   policy;
    prefix_entry_t entry;
  } ref_poison_t;

  localparam int unsigned HashWidth = (($bits(key_t) + 3) / 4) * 4;

  // PRESENT S-box, entry x in bits 4x+3:4x
  localparam logic [63:0] HashSbox = 64'h2174_8fe3_da09_b65c;

  typedef logic [HashWidth-1:0] ref_hash_state_t;

  logic [SeedWidth-1:0] tuple_seeds[NumTuples][2];
  ref_poison_t poisoned_slots[int unsigned];
  ref_poison_t poisoned_stash[int unsigned];
  bit poisoned_actions[int unsigned];
  bit poisoned_counters[int unsigned];
  bit poisoned_descriptors[int unsigned];
  prefix_entry_t lost_entries[policy_ref_t][$];

  // Clear this to predict the answers of a design without the whole-row writes of
  // POLICY_MODIFY, POLICY_DELETE and SLOT_CLEAR, which are ECC_ERROR or NOT_BUILT.
  bit ref_repair_built = 1'b1;

  // A repaired action row has its committed copy absent, so lookups of the committed
  // lists up to this version still fail closed on the policy's entries.
  int unsigned repaired_actions[int unsigned];

  // A repair in the open batch of a policy that has entries in the tables. ABORT leaves
  // such a policy absent in both copies with its entries in place: it still counts as
  // present, its lookups fail closed, and only another repair removes or revives it.
  bit repaired_in_batch[int unsigned];
  bit stranded_actions[int unsigned];

  // Error log: one entry per address in order of first report, one event each
  typedef struct packed {
    logic [3:0]  table_id;
    logic [31:0] address;
    logic        optional;
  } ref_log_entry_t;

  ref_log_entry_t ref_log_words[$];

  // ---------------------------------------------------------------------------
  // SA state
  // ---------------------------------------------------------------------------

  localparam longint unsigned Never = 64'hffff_ffff_ffff_ffff;
  localparam logic [63:0] LastPlainNumber = 64'h0000_0000_ffff_ffff;
  localparam logic [63:0] LastExtendedNumber = 64'hffff_ffff_ffff_ffff;

  // ---------------------------------------------------------------------------
  // Trial application of pending commands
  // ---------------------------------------------------------------------------

  ref_sa_copy saved_state;
  ref_sa_pending_t saved_pending[$];

  class ref_model;

    // ---------------------------------------------------------------------------
    // Prefix covers
    // ---------------------------------------------------------------------------

    // prefix lengths of the smallest prefix cover of [low, high] in a width-bit field
    static function automatic void ref_prefix_cover(input logic [127:0] low, input logic [127:0] high,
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

    static function automatic int unsigned ref_prefix_count(
        input logic [127:0] low, input logic [127:0] high, input int unsigned width);
      int unsigned lengths[$];
      ref_prefix_cover(low, high, width, lengths);
      return lengths.size();
    endfunction

    // cross product of the four covers, not saturated
    static function automatic longint unsigned ref_entry_count(input selector_t selector);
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
    static function automatic int unsigned ref_homeless_entries(input selector_t selector);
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

    // smallest prefix cover of [low, high] as values and lengths, lowest first
    static function automatic void ref_prefix_values(input logic [127:0] low, input logic [127:0] high,
                                              input int unsigned width,
                                              output logic [127:0] values[$],
                                              output int unsigned lengths[$]);
      logic [128:0] current;
      int unsigned size_log;

      values.delete();
      ref_prefix_cover(low, high, width, lengths);
      current = {1'b0, low};
      foreach (lengths[k]) begin
        values.push_back(current[127:0]);
        size_log = width - lengths[k];
        current += 129'(1) << size_log;
      end
    endfunction

    // the entries of a policy, source outermost and destination port innermost
    static function automatic void ref_expand(input selector_t selector, output prefix_entry_t entries[$]);
      logic [127:0] values[4][$];
      int unsigned lengths[4][$];
      prefix_entry_t entry = '0;

      entries.delete();
      ref_prefix_values(128'(selector.src_lo), 128'(selector.src_hi), AddrWidth, values[0],
                        lengths[0]);
      ref_prefix_values(128'(selector.dst_lo), 128'(selector.dst_hi), AddrWidth, values[1],
                        lengths[1]);
      ref_prefix_values(128'(selector.src_port_lo), 128'(selector.src_port_hi), PortWidth,
                        values[2], lengths[2]);
      ref_prefix_values(128'(selector.dst_port_lo), 128'(selector.dst_port_hi), PortWidth,
                        values[3], lengths[3]);
      entry.key.dir = selector.dir;
      entry.key.vrf = selector.vrf;
      entry.key.family = selector.family;
      entry.key.proto = selector.proto_any ? '0 : selector.proto;
      entry.lens.proto_exact = !selector.proto_any;
      for (int unsigned s = 0; s < values[0].size(); s++) begin
        for (int unsigned d = 0; d < values[1].size(); d++) begin
          for (int unsigned sp = 0; sp < values[2].size(); sp++) begin
            for (int unsigned dp = 0; dp < values[3].size(); dp++) begin
              entry.key.src_addr = AddrWidth'(values[0][s]);
              entry.key.dst_addr = AddrWidth'(values[1][d]);
              entry.key.src_port = PortWidth'(values[2][sp]);
              entry.key.dst_port = PortWidth'(values[3][dp]);
              entry.lens.src_len = AddrLenWidth'(lengths[0][s]);
              entry.lens.dst_len = AddrLenWidth'(lengths[1][d]);
              entry.lens.src_port_len = PortLenWidth'(lengths[2][sp]);
              entry.lens.dst_port_len = PortLenWidth'(lengths[3][dp]);
              entries.push_back(entry);
            end
          end
        end
      end
    endfunction

    // POLICY_ADD tries the tuples an entry fits by this sum, largest first, and
    // on equal sums the lower tuple first
    static function automatic int unsigned ref_specificity(input lens_t lens);
      return int'(lens.src_len) + int'(lens.dst_len) + (lens.proto_exact ? ProtoWidth : 0) +
          int'(lens.src_port_len) + int'(lens.dst_port_len);
    endfunction

    // An entry is crowded when, in every tuple it fits, more entries of its policy
    // share its masked key than GroupLimit times the number of tuples with the same
    // lengths. On tables that hold no entries, only a policy with more crowded
    // entries than stash slots may be refused with TABLE_FULL.
    static function automatic int unsigned ref_crowded_entries(input selector_t selector);
      prefix_entry_t entries[$];
      int unsigned copies[lens_t];
      int unsigned group_size[logic [$bits(lens_t)+$bits(key_t)-1:0]];
      logic [$bits(lens_t)+$bits(key_t)-1:0] group;
      int unsigned crowded = 0;
      bit roomy;

      foreach (tuple_lens[t]) begin
        copies[tuple_lens[t]] = copies.exists(tuple_lens[t]) ? copies[tuple_lens[t]] + 1 : 1;
      end
      ref_expand(selector, entries);
      foreach (entries[k]) begin
        foreach (copies[lens]) begin
          if (!lens_cover(entries[k].lens, lens)) continue;
          group = {lens, mask_key(entries[k].key, lens)};
          group_size[group] = group_size.exists(group) ? group_size[group] + 1 : 1;
        end
      end
      foreach (entries[k]) begin
        roomy = 1'b0;
        foreach (copies[lens]) begin
          if (!lens_cover(entries[k].lens, lens)) continue;
          group = {lens, mask_key(entries[k].key, lens)};
          if (group_size[group] <= GroupLimit * copies[lens]) roomy = 1'b1;
        end
        if (!roomy) crowded++;
      end
      return crowded;
    endfunction

    // ---------------------------------------------------------------------------
    // Reset and bookkeeping
    // ---------------------------------------------------------------------------

    static function automatic lens_t ref_reset_tuple(input int unsigned tuple);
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

    static function automatic void refresh_live_ids();
      ref_live_ids.delete();
      for (int unsigned id = 0; id < NumPolicies; id++) begin
        if (policies[0][id].present || policies[1][id].present || stranded_actions.exists(id)) begin
          ref_live_ids.push_back(id);
        end
      end
    endfunction

    static function automatic void push_snapshot();
      ref_snapshot_t snapshot;
      snapshot.version = ref_version;
      for (int unsigned id = 0; id < NumPolicies; id++) begin
        if (policies[epoch][id].present) snapshot.list.push_back(policies[epoch][id]);
        else if (stranded_actions.exists(id)) begin
          // its entries still match, and fail closed on the absent copy
          ref_policy_t stranded = policies[epoch][id];
          stranded.present = 1'b1;
          snapshot.list.push_back(stranded);
        end
      end
      snapshot.list.sort() with ({item.prio, item.id});
      snapshots.push_back(snapshot);
    endfunction

    // The reset loses every command not yet completed, including pushed COMMITs,
    // so the version restarts at the push count.
    static function automatic void ref_reset();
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
      ref_errors_reset();
      ref_live_ids.delete();
      ref_version = ref_commits_pushed;
      snapshots.delete();
      push_snapshot();
      sa_table.delete();
      sa_generation.delete();
      engine_synced = 1'b0;
      sa_pending.delete();
      sa_lives.delete();
      sa_history.delete();
      sa_commit_responses = 0;
      ref_events.delete();
      sa_events_seen.delete();
      journal_open = 1'b0;
      journal.delete();
      previous_open = 1'b0;
      previous.delete();
    endfunction

    // called just before a COMMIT is pushed
    static function automatic void ref_note_commit_push();
      ref_commits_pushed++;
    endfunction

    static function automatic void ref_prune(input int unsigned oldest_version);
      while (snapshots.size() > 1 && snapshots[0].version < oldest_version)
      void'(snapshots.pop_front());
    endfunction

    static function automatic bit ref_have_version(input int unsigned version);
      return snapshots.size() != 0 && version >= snapshots[0].version &&
          version <= snapshots[$].version;
    endfunction

    static function automatic ref_policy_t ref_committed(input int unsigned id);
      return policies[epoch][id];
    endfunction

    static function automatic ref_policy_t ref_staged(input int unsigned id);
      return policies[!epoch][id];
    endfunction

    static function automatic bit ref_is_free(input int unsigned id);
      return !policies[0][id].present && !policies[1][id].present && !stranded_actions.exists(id);
    endfunction

    static function automatic bit ref_is_stranded(input int unsigned id);
      return stranded_actions.exists(id);
    endfunction

    // the staged copy of a live policy, or the committed one while a delete is staged
    static function automatic ref_policy_t ref_current(input int unsigned id);
      return policies[!epoch][id].present ? policies[!epoch][id] : policies[epoch][id];
    endfunction

    static function automatic bit ref_is_staged(input int unsigned id);
      return policies[!epoch][id].present;
    endfunction

    static function automatic bit ref_epoch();
      return epoch;
    endfunction

    static function automatic bit ref_batch_failed();
      return batch_failed;
    endfunction

    static function automatic lens_t ref_tuple(input int unsigned tuple);
      return tuple_lens[tuple];
    endfunction

    // committed and staged entries together, as the tables hold them
    static function automatic int unsigned ref_entries_held();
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

    static function automatic logic [SeedWidth-1:0] ref_reset_seed(input int unsigned bank);
      logic [SeedWidth-1:0] seeds[NumBanks] = '{
          64'h243f6a8885a308d3, 64'h13198a2e03707344, 64'ha4093822299f31d0, 64'h082efa98ec4e6c89,
          64'h452821e638d01377, 64'hbe5466cf34e90c6c, 64'hc0ac29b7c97c50dd, 64'h3f84d5b5b5470917,
          64'h9216d5d98979fb1b, 64'hd1310ba698dfb5ac, 64'h2ffd72dbd01adfb7, 64'hb8e1afed6a267e96,
          64'hba7c9045f12c7f99, 64'h24a19947b3916cf7, 64'h0801f2e2858efc16, 64'h636920d871574e69};
      return seeds[bank];
    endfunction

    static function automatic ref_hash_state_t ref_hash_sbox(input ref_hash_state_t state);
      ref_hash_state_t result;
      for (int unsigned nibble = 0; nibble < HashWidth / 4; nibble++) begin
        result[4*nibble+:4] = HashSbox[4*state[4*nibble+:4]+:4];
      end
      return result;
    endfunction

    static function automatic ref_hash_state_t ref_hash_rotate(input ref_hash_state_t state,
                                                        input int unsigned distance);
      return (state >> distance) | (state << (HashWidth - distance));
    endfunction

    static function automatic ref_hash_state_t ref_hash_diffuse(input ref_hash_state_t state);
      return state ^ ref_hash_rotate(state, 11) ^ ref_hash_rotate(state, 22) ^
          ref_hash_rotate(state, 47) ^ ref_hash_rotate(state, 55);
    endfunction

    static function automatic ref_hash_state_t ref_round_key(input logic [SeedWidth-1:0] seed,
                                                      input int unsigned round);
      ref_hash_state_t key;
      for (int unsigned i = 0; i < HashWidth; i++) key[i] = seed[(i+23*round)%SeedWidth];
      return key;
    endfunction

    // row of a key in a bank, masked by the bank's tuple
    static function automatic int unsigned ref_bucket_row(input int unsigned bank, input key_t key);
      ref_hash_state_t state;
      logic [SeedWidth-1:0] seed = tuple_seeds[bank/2][bank%2];
      logic [BankRowWidth-1:0] row = '0;
      state = HashWidth'(mask_key(key, tuple_lens[bank/2]));
      state = ref_hash_sbox(state ^ ref_round_key(seed, 0));
      state = ref_hash_sbox(ref_hash_diffuse(state) ^ ref_round_key(seed, 1));
      state = ref_hash_sbox(ref_hash_diffuse(state));
      for (int unsigned i = 0; i < HashWidth; i++) row[i%BankRowWidth] ^= state[i];
      return int'(row);
    endfunction

    static function automatic key_t ref_request_key(input dir_e dir, input sel_req_t req);
      key_t key;
      key.dir = dir;
      key.vrf = req.vrf;
      key.family = req.family;
      key.src_addr = req.src_addr;
      key.dst_addr = req.dst_addr;
      key.proto = req.proto;
      key.src_port = req.src_port;
      key.dst_port = req.dst_port;
      return key;
    endfunction

    static function automatic int unsigned slot_key(input int unsigned bank, input int unsigned row,
                                             input int unsigned slot);
      return (bank * BankRows + row) * BucketSlots + slot;
    endfunction

    static function automatic void ref_poison_slot(input int unsigned bank, input int unsigned row,
                                            input int unsigned slot, input ref_poison_t content);
      poisoned_slots[slot_key(bank, row, slot)] = content;
    endfunction

    static function automatic void ref_poison_stash(input int unsigned slot, input ref_poison_t content);
      poisoned_stash[slot] = content;
    endfunction

    static function automatic void ref_poison_action(input int unsigned id);
      poisoned_actions[id] = 1'b1;
    endfunction

    // Counter and descriptor rows are not read for a result. A command that reads its
    // own row answers ECC_ERROR.
    static function automatic void ref_poison_counter(input int unsigned id);
      poisoned_counters[id] = 1'b1;
    endfunction

    static function automatic void ref_poison_descriptor(input int unsigned id);
      poisoned_descriptors[id] = 1'b1;
    endfunction

    // An optional entry is a word that may or may not have been reported yet, such as the
    // second copy of an SA hash slot before the scrubber has reached it.
    static function automatic void ref_log_report(input int unsigned table_id, input logic [31:0] address,
                                           input bit optional = 1'b0);
      foreach (ref_log_words[k]) begin
        if (ref_log_words[k].table_id == table_id && ref_log_words[k].address == address) begin
          if (!optional) ref_log_words[k].optional = 1'b0;
          return;
        end
      end
      ref_log_words.push_back('{table_id: table_id, address: address, optional: optional});
    endfunction

    static function automatic void ref_log_require(input int unsigned table_id);
      foreach (ref_log_words[k]) begin
        if (ref_log_words[k].table_id == table_id) ref_log_words[k].optional = 1'b0;
      end
    endfunction

    static function automatic void ref_log_clear();
      ref_log_words.delete();
    endfunction

    // The log read back must hold every required word, may hold the optional ones, and
    // holds nothing else. Each word has one entry.
    static function automatic string ref_log_compare(input int unsigned level, input logic [31:0] info[16],
                                              input logic [31:0] address[16]);
      bit used[16];
      int unsigned required = 0;
      int unsigned least;
      int unsigned most = ref_log_words.size() > 16 ? 16 : ref_log_words.size();
      foreach (ref_log_words[k]) if (!ref_log_words[k].optional) required++;
      least = required > 16 ? 16 : required;
      if (level < least || level > most) begin
        return $sformatf("ECC_LOG_LEVEL %0d, expected %0d to %0d", level, least, most);
      end
      for (int unsigned entry = 0; entry < 16; entry++) begin
        used[entry] = 1'b0;
        if ((entry < level) != info[entry][31]) return $sformatf("log entry %0d in use bit wrong", entry);
        if (entry >= level && (info[entry] != 0 || address[entry] != 0)) begin
          return $sformatf("log entry %0d not in use but reads 0x%08x 0x%08x", entry, info[entry],
                           address[entry]);
        end
      end
      for (int unsigned entry = 0; entry < level; entry++) begin
        bit known = 1'b0;
        for (int unsigned other = 0; other < entry; other++) begin
          if (info[other][19:16] == info[entry][19:16] && address[other] == address[entry]) begin
            return $sformatf("log entries %0d and %0d both hold table %0d address 0x%08x", other,
                             entry, info[entry][19:16], address[entry]);
          end
        end
        foreach (ref_log_words[k]) begin
          if (info[entry][19:16] == ref_log_words[k].table_id &&
              address[entry] == ref_log_words[k].address) begin
            known = 1'b1;
          end
        end
        if (!known) begin
          return $sformatf("log entry %0d holds table %0d address 0x%08x, which was not reported",
                           entry, info[entry][19:16], address[entry]);
        end
      end
      foreach (ref_log_words[k]) begin
        bit found = 1'b0;
        if (ref_log_words[k].optional) continue;
        for (int unsigned entry = 0; entry < level && !found; entry++) begin
          if (info[entry][19:16] == ref_log_words[k].table_id &&
              address[entry] == ref_log_words[k].address) begin
            found = 1'b1;
          end
        end
        if (!found && k < 16) begin
          return $sformatf("table %0d address 0x%08x not in the log", ref_log_words[k].table_id,
                           ref_log_words[k].address);
        end
      end
      return "";
    endfunction

    static function automatic bit ref_bucket_poisoned(input int unsigned bank, input int unsigned row);
      for (int unsigned slot = 0; slot < BucketSlots; slot++) begin
        if (poisoned_slots.exists(slot_key(bank, row, slot))) return 1'b1;
      end
      return 1'b0;
    endfunction

    static function automatic bit ref_slot_poisoned(input int unsigned bank, input int unsigned row,
                                             input int unsigned slot);
      return poisoned_slots.exists(slot_key(bank, row, slot));
    endfunction

    // every bucket of the key's two rows per tuple, and the whole stash
    static function automatic bit ref_lookup_poisoned(input dir_e dir, input sel_req_t req);
      key_t key = ref_request_key(dir, req);
      if (poisoned_stash.size() != 0) return 1'b1;
      if (poisoned_slots.size() == 0) return 1'b0;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (ref_bucket_poisoned(bank, ref_bucket_row(bank, key))) return 1'b1;
      end
      return 1'b0;
    endfunction

    // every slot where one of the policy's entries could be, and its action row
    static function automatic bit ref_policy_poisoned(input int unsigned id);
      return poisoned_actions.exists(id) || ref_entries_poisoned(id);
    endfunction

    // what a repair of the action row still reads: the descriptor and the entries
    static function automatic bit ref_entries_poisoned(input int unsigned id);
      prefix_entry_t entries[$];
      if (poisoned_descriptors.exists(id) || poisoned_stash.size() != 0) begin
        return 1'b1;
      end
      if (poisoned_slots.size() == 0) return 1'b0;
      ref_expand(ref_current(id).selector, entries);
      foreach (entries[k]) begin
        for (int unsigned bank = 0; bank < NumBanks; bank++) begin
          if (lens_cover(entries[k].lens, tuple_lens[bank/2]) &&
              ref_bucket_poisoned(bank, ref_bucket_row(bank, entries[k].key))) begin
            return 1'b1;
          end
        end
      end
      return 1'b0;
    endfunction

    static function automatic bit ref_entry_lost(input ref_policy_t policy, input key_t key);
      policy_ref_t owner = '{id: policy.id, gen: policy.gen};
      if (!lost_entries.exists(owner)) return 1'b0;
      for (int unsigned k = 0; k < lost_entries[owner].size(); k++) begin
        if (mask_key(key, lost_entries[owner][k].lens) == lost_entries[owner][k].key) return 1'b1;
      end
      return 1'b0;
    endfunction

    // SLOT_CLEAR of a poisoned word frees it, and the entry it held is gone
    static function automatic void lose_content(input ref_poison_t content);
      if (content.holds_entry) lost_entries[content.policy].push_back(content.entry);
    endfunction

    static function automatic void ref_errors_reset();
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        tuple_seeds[bank/2][bank%2] = ref_reset_seed(bank);
      end
      poisoned_slots.delete();
      poisoned_stash.delete();
      poisoned_actions.delete();
      poisoned_counters.delete();
      poisoned_descriptors.delete();
      repaired_actions.delete();
      repaired_in_batch.delete();
      stranded_actions.delete();
      ref_log_words.delete();
      lost_entries.delete();
    endfunction

    // ---------------------------------------------------------------------------
    // Classification
    // ---------------------------------------------------------------------------

    static function automatic bit ref_matches(input ref_policy_t policy, input dir_e dir,
                                       input sel_req_t req);
      selector_t sel = policy.selector;
      return policy.present && sel.dir == dir && sel.vrf == req.vrf && sel.family == req.family &&
          req.src_addr >= sel.src_lo && req.src_addr <= sel.src_hi &&
          req.dst_addr >= sel.dst_lo && req.dst_addr <= sel.dst_hi &&
          (sel.proto_any || sel.proto == req.proto) &&
          req.src_port >= sel.src_port_lo && req.src_port <= sel.src_port_hi &&
          req.dst_port >= sel.dst_port_lo && req.dst_port <= sel.dst_port_hi &&
          !ref_entry_lost(policy, ref_request_key(dir, req));
    endfunction

    // result of a first match, with the inbound owner rules
    static function automatic sel_res_t ref_result(input bit found, input ref_policy_t policy,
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
    static function automatic sel_res_t ref_classify(input int unsigned version, input dir_e dir,
                                              input sel_req_t req);
      int unsigned index = version - snapshots[0].version;
      sel_res_t ecc = '0;
      ecc.tag = req.tag;
      ecc.action = ACTION_DISCARD;
      ecc.reason = REASON_ECC;
      if (ref_lookup_poisoned(dir, req)) return ecc;
      foreach (snapshots[index].list[k]) begin
        if (ref_matches(snapshots[index].list[k], dir, req)) begin
          if (poisoned_actions.exists(snapshots[index].list[k].id)) return ecc;
          if (repaired_actions.exists(snapshots[index].list[k].id) &&
              version <= repaired_actions[snapshots[index].list[k].id]) begin
            return ecc;
          end
          return ref_result(1'b1, snapshots[index].list[k], dir, req);
        end
      end
      return ref_result(1'b0, '0, dir, req);
    endfunction

    // a result as the block produced it, counted by its own policy field
    static function automatic void ref_count_result(input sel_res_t res, input logic [15:0] length);
      if (!res.matched) return;
      counted_packets[res.policy.id] += 1;
      counted_bytes[res.policy.id] += 64'(length);
    endfunction

    static function automatic logic [63:0] ref_counted_packets(input int unsigned id);
      return counted_packets[id] - taken_packets[id];
    endfunction

    static function automatic logic [63:0] ref_counted_bytes(input int unsigned id);
      return counted_bytes[id] - taken_bytes[id];
    endfunction


    // ---------------------------------------------------------------------------
    // Commands
    // ---------------------------------------------------------------------------

    static function automatic logic [AddrWidth-1:0] arg_address(input cmd_t cmd, input int unsigned first);
      logic [AddrArgWords*32-1:0] field;
      for (int unsigned word = 0; word < AddrArgWords; word++) begin
        field[(AddrArgWords-word)*32-1-:32] = cmd.args[first+word];
      end
      return field[AddrArgWords*32-1-:AddrWidth];
    endfunction

    static function automatic ref_policy_t ref_decode_add(input cmd_t cmd);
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
    static function automatic logic [CmdArgWords-1:0][31:0] ref_encode_add(input ref_policy_t policy);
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
    static function automatic ref_counter_bound_t ref_counter_floor(input int unsigned id);
      ref_counter_bound_t bound = '0;
      bound.packets_lower = counted_packets[id];
      bound.bytes_lower   = counted_bytes[id];
      return bound;
    endfunction

    static function automatic logic [31:0] read_word(input ref_policy_t policy);
      return {policy.present, 5'h0, policy.action, 16'h0, policy.gen};
    endfunction

    static function automatic string code_text(input logic [7:0] code);
      code_e named = code_e'(code);
      return named.name() == "" ? $sformatf("0x%02x", code) : named.name();
    endfunction

    static function automatic string op_text(input cmd_t cmd);
      opcode_e named = cmd.opcode;
      string   name = named.name() == "" ? $sformatf("opcode 0x%02x", cmd.opcode) : named.name();
      return $sformatf("%s tag 0x%04x id %0d", name, cmd.tag, cmd.args[0][PolicyIdWidth-1:0]);
    endfunction

    static function automatic void stage_failure();
      batch_failed = 1'b1;
    endfunction

    // POLICY_ADD checks in the order of the command table
    static function automatic code_e add_code(input ref_policy_t policy, input cmd_t cmd,
                                       output longint unsigned count);
      selector_t sel = policy.selector;
      count = 0;
      if (cmd.args[0][11:0] >= NumPolicies) return CODE_BAD_ID;
      if (cmd.args[0][17:16] > 2 || (sel.family == FAMILY_IPV6 && !DualStack) ||
          sel.src_lo > sel.src_hi || sel.dst_lo > sel.dst_hi ||
          sel.src_port_lo > sel.src_port_hi || sel.dst_port_lo > sel.dst_port_hi) begin
        return CODE_BAD_FIELD;
      end
      if (poisoned_actions.exists(policy.id)) return CODE_ECC_ERROR;
      if (policies[0][policy.id].present || policies[1][policy.id].present ||
          stranded_actions.exists(policy.id)) begin
        return CODE_ID_IN_USE;
      end
      if (ref_sa_built && sel.dir == DIR_OUT && policy.action == ACTION_PROTECT &&
          policy_handle_code(policy.sa) != CODE_OK) begin
        return policy_handle_code(policy.sa);
      end
      count = ref_entry_count(sel);
      if (count > MaxExpansion) return CODE_TOO_MANY_ENTRIES;
      if (ref_homeless_entries(sel) > StashSlots) return CODE_TABLE_FULL;
      return CODE_OK;
    endfunction

    // POLICY_MODIFY and POLICY_DELETE of a policy whose action row is uncorrectable
    static function automatic bit repairs_action(input int unsigned id);
      return ref_repair_built && (poisoned_actions.exists(id) || stranded_actions.exists(id));
    endfunction

    // Both copies are written absent with the given generation. Lookups of the lists
    // committed so far still match the policy's entries and fail closed.
    static function automatic void rewrite_action(input int unsigned id,
                                                  input logic [PolicyGenWidth-1:0] gen);
      if (policies[0][id].present || policies[1][id].present || stranded_actions.exists(id)) begin
        repaired_actions[id] = ref_version;
      end
      stranded_actions.delete(id);
      poisoned_actions.delete(id);
      for (int unsigned copy = 0; copy < 2; copy++) begin
        policies[copy][id].present = 1'b0;
        policies[copy][id].gen = gen;
      end
      generation[id] = gen;
    endfunction

    // SLOT_CLEAR of an action or counter row
    static function automatic code_e clear_row(input bit action_row, input int unsigned id,
                                               input logic [PolicyGenWidth-1:0] gen);
      if (id >= NumPolicies) return CODE_BAD_FIELD;
      if (action_row ? !poisoned_actions.exists(id) : !poisoned_counters.exists(id)) begin
        return CODE_NOT_POISONED;
      end
      if (!ref_repair_built) return CODE_NOT_BUILT;
      if (action_row) begin
        // entries left behind match an absent copy in every later list as well
        if (policies[0][id].present || policies[1][id].present) begin
          rewrite_action(id, gen);
          repaired_actions[id] = '1;
        end else begin
          rewrite_action(id, gen);
        end
      end else begin
        poisoned_counters.delete(id);
        taken_packets[id] = counted_packets[id];
        taken_bytes[id] = counted_bytes[id];
      end
      return CODE_OK;
    endfunction

    // Checks a completion against the command and applies the command. A TABLE_FULL
    // that the model cannot rule out is taken as the outcome. Returns 0 with a message
    // on a mismatch; the model then follows its own prediction.
    static function automatic bit ref_complete(input cmd_t cmd, input cpl_t seen,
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
            if (seen.code == CODE_TABLE_FULL && ref_live_ids.size() == 0 &&
                ref_crowded_entries(policy.selector) <= StashSlots) begin
              message = $sformatf(
                  "%s: TABLE_FULL on empty tables with %0d crowded entries, at most %0d may be",
                  op_text(cmd), ref_crowded_entries(policy.selector), StashSlots);
            end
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
            poisoned_counters.delete(id);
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
          else if (repairs_action(id)) begin
            if (ref_entries_poisoned(id)) expected.code = CODE_ECC_ERROR;
          end
          else if (!policies[!epoch][id].present) expected.code = CODE_NO_POLICY;
          else if (ref_policy_poisoned(id)) expected.code = CODE_ECC_ERROR;
          if (expected.code == CODE_OK && repairs_action(id)) begin
            if (!ref_is_free(id)) repaired_in_batch[id] = 1'b1;
            rewrite_action(id, cmd.args[2][PolicyGenWidth-1:0]);
            policies[!epoch][id].present = 1'b0;
            deleted_in_batch[id] = 1'b1;
            staged_changes++;
          end else if (expected.code == CODE_OK) begin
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
          else if (!policies[!epoch][id].present && !repairs_action(id)) expected.code = CODE_NO_POLICY;
          // a repair writes the whole row, so it needs both the action and the SA handle
          else if (repairs_action(id) && cmd.args[0][29:28] != 2'b11) expected.code = CODE_ECC_ERROR;
          if (expected.code == CODE_OK && ref_sa_built) begin
            policy = policies[!epoch][id];
            if (cmd.args[0][28]) policy.action = action_e'(cmd.args[0][17:16]);
            if (cmd.args[0][29]) policy.sa = cmd.args[3][21:0];
            if (policy.selector.dir == DIR_OUT && policy.action == ACTION_PROTECT &&
                cmd.args[0][29:28] != 0) begin
              expected.code = policy_handle_code(policy.sa);
            end
          end
          if (expected.code == CODE_OK && repairs_action(id)) begin
            if (ref_entries_poisoned(id)) expected.code = CODE_ECC_ERROR;
          end else if (expected.code == CODE_OK && ref_policy_poisoned(id)) begin
            expected.code = CODE_ECC_ERROR;
          end
          if (expected.code == CODE_OK && repairs_action(id)) begin
            if (!ref_is_free(id)) repaired_in_batch[id] = 1'b1;
            rewrite_action(id, cmd.args[2][PolicyGenWidth-1:0]);
            policies[!epoch][id].present = 1'b1;
          end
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
            repaired_in_batch.delete();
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
          foreach (repaired_in_batch[policy_id]) begin
            stranded_actions[policy_id] = 1'b1;
            repaired_actions[policy_id] = '1;
          end
          repaired_in_batch.delete();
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
            tuple_seeds[cmd.args[0][2:0]][0] = {cmd.args[3], cmd.args[2]};
            tuple_seeds[cmd.args[0][2:0]][1] = {cmd.args[5], cmd.args[4]};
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
          end else if (poisoned_actions.exists(id)) begin
            expected.code = CODE_ECC_ERROR;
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
          end else if (poisoned_counters.exists(id) && cmd.args[0][31]) begin
            // The clearing read writes the row whole. The specification does not say
            // what it returns for the unreadable counts, so either code is taken.
            expected.code = seen.code == CODE_OK ? CODE_OK : CODE_ECC_ERROR;
            poisoned_counters.delete(id);
            taken_packets[id] = counted_packets[id];
            taken_bytes[id] = counted_bytes[id];
          end else if (poisoned_counters.exists(id)) begin
            expected.code = CODE_ECC_ERROR;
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
          if (cmd.args[0][2:1] == 2'd3) begin
            expected.code = CODE_BAD_FIELD;
          end else if (cmd.args[0][2:1] != 2'd0) begin
            expected.code = clear_row(cmd.args[0][2:1] == 2'd1, cmd.args[1][11:0],
                                      cmd.args[2][PolicyGenWidth-1:0]);
          end else if (cmd.args[0][0] ? cmd.args[3] >= StashSlots :
                               (cmd.args[2] >= BankRows || cmd.args[3] >= BucketSlots)) begin
            expected.code = CODE_BAD_FIELD;
          end else if (cmd.args[0][0] && poisoned_stash.exists(cmd.args[3])) begin
            lose_content(poisoned_stash[cmd.args[3]]);
            poisoned_stash.delete(cmd.args[3]);
          end else if (!cmd.args[0][0] &&
                       ref_slot_poisoned(cmd.args[1][3:0], cmd.args[2], cmd.args[3])) begin
            lose_content(poisoned_slots[slot_key(cmd.args[1][3:0], cmd.args[2], cmd.args[3])]);
            poisoned_slots.delete(slot_key(cmd.args[1][3:0], cmd.args[2], cmd.args[3]));
          end else begin
            expected.code = CODE_NOT_POISONED;
          end
        end

        OP_SA_ADD, OP_SA_DELETE, OP_SA_READ, OP_ENGINE_SYNC, OP_SA_MODIFY: begin
          if (!ref_sa_built) begin
            expected.code = cmd.opcode == OP_SA_MODIFY ? CODE_BAD_OPCODE : CODE_NOT_BUILT;
          end else begin
            sa_complete(cmd, seen, expected, data_mask, table_full_possible);
          end
        end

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

    // the testbench cycle, which dates command pushes and completions
    static function automatic void ref_sa_clock(input longint unsigned cycle);
      ref_cycle = cycle;
    endfunction

    static function automatic bit is_sa_opcode(input logic [7:0] opcode);
      return opcode inside {OP_SA_ADD, OP_SA_DELETE, OP_SA_READ, OP_ENGINE_SYNC, OP_SA_MODIFY};
    endfunction

    static function automatic logic [SaGenWidth-1:0] generation_of(input int unsigned index);
      return sa_generation.exists(index) ? sa_generation[index] : '0;
    endfunction

    // the row of an index, or an unused row with the index's next generation
    static function automatic ref_sa_t sa_row(input int unsigned index);
      ref_sa_t sa = '0;
      if (sa_table.exists(index)) return sa_table[index];
      sa.gen = generation_of(index);
      return sa;
    endfunction

    static function automatic bit ref_sa_live(input sa_handle_t handle);
      ref_sa_t sa = sa_row(handle.index);
      return sa.valid && sa.gen == handle.gen;
    endfunction

    static function automatic ref_sa_t ref_sa_state(input sa_handle_t handle);
      return sa_row(handle.index);
    endfunction

    static function automatic bit ref_sa_synced();
      return engine_synced;
    endfunction

    // The last number issued by an outbound SA, set where a test has put it into the block
    // by backdoor. We refuse while an SA command is open, because a journal kept from before
    // the change could replay steps over the old number.
    static function automatic bit ref_sa_set_last_number(input sa_handle_t handle,
                                                         input logic [63:0] number);
      if (sa_pending.size() != 0 || !ref_sa_live(handle) || sa_table[handle.index].inbound) begin
        return 1'b0;
      end
      sa_table[handle.index].top = number;
      previous_open = 1'b0;
      journal_reset();
      return 1'b1;
    endfunction

    // ---------------------------------------------------------------------------
    // Limit events
    // ---------------------------------------------------------------------------

    static function automatic int unsigned event_key(input event_e kind, input sa_handle_t handle);
      return {2'b0, kind, handle};
    endfunction

    static function automatic string event_text(input evt_t entry);
      event_e kind = entry.kind;
      sa_handle_t handle = entry.data[0][SaIndexWidth+SaGenWidth-1:0];
      return $sformatf("%s for SA %0d/%0d", kind.name() == "" ? $sformatf("event 0x%02x", entry.kind) :
                       kind.name(), handle.index, handle.gen);
    endfunction

    // The model logs the events it raises. What the block owes follows from the rows:
    // every crossed limit of a live SA needs exactly one event entry, read in any order
    // and at any time, so the entries read are only counted against the rows.
    static function automatic void owe_event(input event_e kind, input sa_handle_t handle);
      evt_t entry = '0;
      entry.kind = kind;
      entry.data[0] = 32'(handle);
      ref_events.push_back(entry);
    endfunction

    static function automatic void owe_events(input logic [2:0] events, input sa_handle_t handle);
      if (events[0]) owe_event(EVENT_SA_SOFT_LIMIT, handle);
      if (events[1]) owe_event(EVENT_SA_HARD_LIMIT, handle);
      if (events[2]) owe_event(EVENT_SA_SEQ_EXHAUSTED, handle);
    endfunction

    // an event entry read from the queue
    static function automatic void ref_sa_event_seen(input evt_t entry);
      sa_handle_t handle = entry.data[0][SaIndexWidth+SaGenWidth-1:0];
      int unsigned key = event_key(event_e'(entry.kind), handle);
      if (sa_events_seen.exists(key)) sa_events_seen[key]++;
      else sa_events_seen[key] = 1;
    endfunction

    static function automatic bit row_crossed(input ref_sa_t sa, input event_e kind);
      case (kind)
        EVENT_SA_SOFT_LIMIT: return sa.soft_crossed;
        EVENT_SA_HARD_LIMIT: return sa.hard_crossed;
        EVENT_SA_SEQ_EXHAUSTED: return sa.exhausted;
        default: return 1'b0;
      endcase
    endfunction

    static function automatic evt_t key_event(input int unsigned key);
      evt_t entry = '0;
      entry.kind = event_e'(key[29:22]);
      entry.data[0] = 32'(key[21:0]);
      return entry;
    endfunction

    // crossed limits of live SAs whose event has not been read
    static function automatic string ref_sa_events_owed_text();
      string text = "";
      event_e kinds[3] = '{EVENT_SA_SOFT_LIMIT, EVENT_SA_HARD_LIMIT, EVENT_SA_SEQ_EXHAUSTED};
      int unsigned key;
      foreach (sa_table[index]) begin
        if (!sa_table[index].valid) continue;
        foreach (kinds[k]) begin
          key = event_key(kinds[k], '{index: SaIndexWidth'(index), gen: sa_table[index].gen});
          if (row_crossed(sa_table[index], kinds[k]) && !sa_events_seen.exists(key)) begin
            text = {text, text == "" ? "" : ", ", event_text(key_event(key))};
          end
        end
      end
      return text;
    endfunction

    static function automatic int unsigned ref_sa_events_owed();
      event_e kinds[3] = '{EVENT_SA_SOFT_LIMIT, EVENT_SA_HARD_LIMIT, EVENT_SA_SEQ_EXHAUSTED};
      int unsigned count = 0;
      foreach (sa_table[index]) begin
        if (!sa_table[index].valid) continue;
        foreach (kinds[k]) begin
          if (row_crossed(sa_table[index], kinds[k]) &&
              !sa_events_seen.exists(event_key(kinds[k], '{index: SaIndexWidth'(index),
                                                          gen: sa_table[index].gen}))) begin
            count++;
          end
        end
      end
      return count;
    endfunction

    // Entries read twice, or for a live SA whose limit the model has not crossed. An
    // entry for a deleted SA cannot be told apart and passes.
    static function automatic string ref_sa_events_unexpected();
      string text = "";
      sa_handle_t handle;
      ref_sa_t sa;
      foreach (sa_events_seen[key]) begin
        handle = key[21:0];
        sa = sa_row(handle.index);
        if (sa_events_seen[key] > 1) begin
          text = {text, text == "" ? "" : ", ", event_text(key_event(key)), " read twice"};
        end else if (sa.valid && sa.gen == handle.gen && !row_crossed(sa, event_e'(key[29:22]))) begin
          text = {text, text == "" ? "" : ", ", event_text(key_event(key)), " never raised"};
        end
      end
      return text;
    endfunction

    static function automatic bit reached(input logic [63:0] count, input logic [63:0] limit);
      return limit != 0 && count >= limit;
    endfunction

    // After a counted operation. Each event is raised once in the life of the SA, and
    // a hard limit stops it.
    static function automatic void apply_limits(inout ref_sa_t sa, output logic [2:0] events);
      events = '0;
      if (!sa.soft_crossed && (reached(sa.packets, sa.limits.soft_packets) ||
                               reached(sa.bytes, sa.limits.soft_bytes) ||
                               reached(sa.top, sa.limits.soft_seq))) begin
        sa.soft_crossed = 1'b1;
        events[0] = 1'b1;
      end
      if (!sa.hard_crossed && (reached(sa.packets, sa.limits.hard_packets) ||
                               reached(sa.bytes, sa.limits.hard_bytes) ||
                               reached(sa.top, sa.limits.hard_seq))) begin
        sa.hard_crossed = 1'b1;
        sa.stopped = 1'b1;
        events[1] = 1'b1;
      end
    endfunction

    // ---------------------------------------------------------------------------
    // Window and numbering
    // ---------------------------------------------------------------------------

    // RFC 4303 Appendix A with W = 256, modulo 2^32. Returns 0 when the high half would
    // fall below 0 or past 2^32-1.
    static function automatic bit ref_sa_infer(input logic [63:0] top, input logic [31:0] seq_low,
                                        input bit esn, output logic [63:0] seq);
      logic [31:0] top_low = top[31:0];
      logic [31:0] top_high = top[63:32];
      logic [31:0] bottom = top_low - 32'(ReplayWindow) + 32'd1;
      logic [31:0] high;
      seq = {32'h0, seq_low};
      if (!esn) return 1'b1;
      if (top_low >= ReplayWindow - 1) begin
        if (seq_low >= bottom) begin
          high = top_high;
        end else begin
          if (top_high == '1) return 1'b0;
          high = top_high + 32'd1;
        end
      end else begin
        if (seq_low >= bottom) begin
          if (top_high == '0) return 1'b0;
          high = top_high - 32'd1;
        end else begin
          high = top_high;
        end
      end
      seq = {high, seq_low};
      return 1'b1;
    endfunction

    static function automatic verdict_e window_verdict(input ref_sa_t sa, input logic [63:0] seq);
      if (seq > sa.top) return VERDICT_PASS;
      if (sa.top - seq >= ReplayWindow) return VERDICT_TOO_OLD;
      return sa.window[sa.top-seq] ? VERDICT_REPLAY : VERDICT_PASS;
    endfunction

    // the result of a check that found this SA in this state; the tag is the caller's
    static function automatic sa_res_t check_on(input ref_sa_t sa, input sa_handle_t handle,
                                         input logic [31:0] seq_low);
      sa_res_t res = '0;
      logic [63:0] seq;
      res.sa = handle;
      res.owner = sa.owner;
      if (sa.stopped) begin
        res.verdict = VERDICT_STOPPED;
        return res;
      end
      if (!ref_sa_infer(sa.top, seq_low, sa.esn, seq)) begin
        res.verdict = VERDICT_TOO_OLD;
        return res;
      end
      res.verdict = window_verdict(sa, seq);
      if (res.verdict != VERDICT_TOO_OLD) res.seq = seq;
      return res;
    endfunction

    // one outbound allocation on a row
    static function automatic reason_e allocate_on(inout ref_sa_t sa, input sa_handle_t handle,
                                            input logic [LengthWidth-1:0] length,
                                            output logic [63:0] seq, output logic [2:0] events);
      seq = '0;
      events = '0;
      if (!sa.valid || sa.gen != handle.gen || sa.inbound) return REASON_SA_STALE;
      if (sa.stopped) return REASON_SA_STOPPED;
      if (sa.top == (sa.esn ? LastExtendedNumber : LastPlainNumber)) begin
        sa.stopped = 1'b1;
        if (!sa.exhausted) events[2] = 1'b1;
        sa.exhausted = 1'b1;
        return REASON_SA_STOPPED;
      end
      sa.top += 1;
      sa.packets += 1;
      sa.bytes += 64'(length);
      seq = sa.top;
      apply_limits(sa, events);
      return REASON_MATCH;
    endfunction

    // one commit on a row, judged in the order STALE, STOPPED, ICV_FAIL, window
    static function automatic commit_status_e commit_on(inout ref_sa_t sa, input commit_req_t req,
                                                 output logic [2:0] events);
      logic [63:0] shift;
      events = '0;
      if (!engine_synced || !sa.valid || !sa.inbound || sa.gen != req.sa.gen) return COMMIT_STALE;
      if (sa.stopped) return COMMIT_STOPPED;
      if (!req.icv_ok) return COMMIT_ICV_FAIL;
      case (window_verdict(
          sa, req.seq
      ))
        VERDICT_REPLAY: return COMMIT_DUPLICATE;
        VERDICT_TOO_OLD: return COMMIT_TOO_OLD;
        default: ;
      endcase
      if (req.seq > sa.top) begin
        shift = req.seq - sa.top;
        sa.window = shift >= ReplayWindow ? '0 : sa.window << shift;
        sa.window[0] = 1'b1;
        sa.top = req.seq;
      end else begin
        sa.window[sa.top-req.seq] = 1'b1;
      end
      sa.packets += 1;
      sa.bytes += 64'(req.length);
      apply_limits(sa, events);
      return COMMIT_OK;
    endfunction

    // ---------------------------------------------------------------------------
    // Inbound lives and their window history
    // ---------------------------------------------------------------------------

    static function automatic int find_life(input sa_handle_t handle);
      for (int k = sa_lives.size() - 1; k >= 0; k--) begin
        if (sa_lives[k].handle == handle) return k;
      end
      return -1;
    endfunction

    static function automatic void record_snapshot(input sa_handle_t handle, input ref_sa_t sa);
      int life = find_life(handle);
      ref_sa_snapshot_t snapshot;
      if (life < 0) return;
      snapshot.responses = sa_commit_responses;
      snapshot.stopped = sa.stopped;
      snapshot.top = sa.top;
      snapshot.window = sa.window;
      sa_history[life].push_back(snapshot);
      if (sa_history[life].size() > 1024) void'(sa_history[life].pop_front());
    endfunction

    static function automatic ref_sa_copy sa_capture();
      ref_sa_copy state = new;
      state.rows = sa_table;
      state.generation = sa_generation;
      state.synced = engine_synced;
      state.lives = sa_lives;
      state.history = sa_history;
      state.events = ref_events;
      state.responses = sa_commit_responses;
      return state;
    endfunction

    static function automatic void sa_return(input ref_sa_copy state);
      sa_table = state.rows;
      sa_generation = state.generation;
      engine_synced = state.synced;
      sa_lives = state.lives;
      sa_history = state.history;
      ref_events = state.events;
      sa_commit_responses = state.responses;
    endfunction

    static function automatic void sa_save();
      saved_state = sa_capture();
      saved_pending = sa_pending;
    endfunction

    static function automatic void sa_restore();
      sa_return(saved_state);
      sa_pending = saved_pending;
    endfunction

    static function automatic int first_unapplied();
      foreach (sa_pending[k]) if (!sa_pending[k].applied) return k;
      return sa_pending.size();
    endfunction

    // ---------------------------------------------------------------------------
    // SA commands
    // ---------------------------------------------------------------------------

    static function automatic sa_key_t sa_key_of(input cmd_t cmd);
      sa_key_t key;
      key.vrf = cmd.args[2][VrfWidth-1:0];
      key.family = family_e'(cmd.args[2][16]);
      key.dst_addr = arg_address(cmd, 4);
      key.spi = cmd.args[1];
      return key;
    endfunction

    static function automatic ref_sa_limits_t sa_limits_of(input cmd_t cmd);
      ref_sa_limits_t limits;
      limits.soft_packets = {cmd.args[9], cmd.args[8]};
      limits.hard_packets = {cmd.args[11], cmd.args[10]};
      limits.soft_bytes = {cmd.args[13], cmd.args[12]};
      limits.hard_bytes = {cmd.args[15], cmd.args[14]};
      limits.soft_seq = {cmd.args[17], cmd.args[16]};
      limits.hard_seq = {cmd.args[19], cmd.args[18]};
      return limits;
    endfunction

    static function automatic bit key_held(input sa_key_t key);
      foreach (sa_table[index]) begin
        if (sa_table[index].valid && sa_table[index].inbound && sa_table[index].key == key) return 1'b1;
      end
      return 1'b0;
    endfunction

    // the SA handle checks of POLICY_ADD and POLICY_MODIFY
    static function automatic code_e policy_handle_code(input sa_handle_t handle);
      ref_sa_t sa = sa_row(handle.index);
      if (!sa.valid || sa.gen != handle.gen) return CODE_STALE_HANDLE;
      if (sa.inbound) return CODE_WRONG_DIRECTION;
      return CODE_OK;
    endfunction

    // SA_ADD checks up to the SA hash, which only the block can answer
    static function automatic code_e sa_add_code(input cmd_t cmd);
      int unsigned index = cmd.args[0][SaIndexWidth-1:0];
      bit inbound = cmd.args[0][16];
      if (index >= NumSas) return CODE_BAD_ID;
      if (inbound && cmd.args[2][16] && !DualStack) return CODE_BAD_FIELD;
      if (!engine_synced) return CODE_ENGINE_NOT_SYNCED;
      if (sa_row(index).valid) return CODE_ID_IN_USE;
      if (inbound && key_held(sa_key_of(cmd))) return CODE_KEY_IN_USE;
      return CODE_OK;
    endfunction

    // Executes one SA command on the model. life is the inbound life it opened or ended.
    static function automatic void run_sa_command(input cmd_t cmd, input longint unsigned push_cycle,
                                           output cpl_t expected,
                                           output logic [CplDataWords-1:0][31:0] mask,
                                           output int life);
      sa_handle_t handle = cmd.args[0][SaIndexWidth+SaGenWidth-1:0];
      int unsigned index = cmd.args[0][SaIndexWidth-1:0];
      ref_sa_t sa = sa_row(handle.index);
      ref_sa_life_t opened;
      ref_sa_snapshot_t snapshot;

      expected = '0;
      expected.code = CODE_OK;
      mask = '0;
      life = -1;
      case (cmd.opcode)
        OP_ENGINE_SYNC: engine_synced = 1'b1;

        OP_SA_ADD: begin
          expected.code = sa_add_code(cmd);
          if (expected.code == CODE_OK) begin
            sa = '0;
            sa.valid = 1'b1;
            sa.inbound = cmd.args[0][16];
            sa.esn = cmd.args[0][17];
            sa.gen = generation_of(index);
            if (sa.inbound) begin
              sa.owner = '{id: cmd.args[3][PolicyIdWidth-1:0], gen: cmd.args[3][23:16]};
              sa.key = sa_key_of(cmd);
            end
            sa.window = ReplayWindow'(1);
            sa.limits = sa_limits_of(cmd);
            sa_table[index] = sa;
            expected.data[0] = {10'h0, SaIndexWidth'(index), sa.gen};
            mask[0] = 32'h003f_ffff;
            if (sa.inbound) begin
              opened.handle = '{index: SaIndexWidth'(index), gen: sa.gen};
              opened.key = sa.key;
              opened.owner = sa.owner;
              opened.esn = sa.esn;
              opened.add_push = push_cycle;
              opened.add_done = Never;
              opened.delete_push = Never;
              opened.delete_done = Never;
              sa_lives.push_back(opened);
              life = sa_lives.size() - 1;
              snapshot.responses = sa_commit_responses;
              snapshot.stopped = 1'b0;
              snapshot.top = '0;
              snapshot.window = sa.window;
              sa_history[life] = {snapshot};
            end
          end
        end

        OP_SA_DELETE: begin
          if (handle.index >= NumSas) expected.code = CODE_BAD_ID;
          else if (!sa.valid || sa.gen != handle.gen) expected.code = CODE_STALE_HANDLE;
          else if (sa.inbound && sa_key_of(cmd) != sa.key) expected.code = CODE_BAD_FIELD;
          if (expected.code == CODE_OK) begin
            sa_table.delete(handle.index);
            sa_generation[handle.index] = handle.gen + SaGenWidth'(1);
            if (sa.inbound) begin
              life = find_life(handle);
              if (life >= 0) sa_lives[life].delete_push = push_cycle;
            end
          end
        end

        OP_SA_MODIFY: begin
          if (handle.index >= NumSas) expected.code = CODE_BAD_ID;
          else if (!sa.valid || sa.gen != handle.gen) expected.code = CODE_STALE_HANDLE;
          if (expected.code == CODE_OK) begin
            sa.limits = sa_limits_of(cmd);
            sa_table[handle.index] = sa;
          end
        end

        OP_SA_READ: begin
          if (handle.index >= NumSas) expected.code = CODE_BAD_ID;
          else if (!sa.valid || sa.gen != handle.gen) expected.code = CODE_STALE_HANDLE;
          if (expected.code == CODE_OK) begin
            mask = '1;
            if (cmd.args[1][0]) begin
              expected.data[0] = sa.packets[31:0];
              expected.data[1] = sa.packets[63:32];
              expected.data[2] = sa.bytes[31:0];
              expected.data[3] = sa.bytes[63:32];
            end else begin
              expected.data[0] = {sa.valid, sa.inbound, sa.esn, sa.stopped, 20'h0, sa.gen};
              expected.data[1] = {8'h0, sa.owner.gen, 4'h0, sa.owner.id};
              expected.data[2] = sa.top[31:0];
              expected.data[3] = sa.top[63:32];
              // an outbound SA has no owner
              if (!sa.inbound) mask[1] = '0;
            end
          end
        end

        default: ;
      endcase
    endfunction

    // called when an SA command is pushed, so traffic may show it before its completion
    static function automatic void ref_sa_note_push(input cmd_t cmd);
      ref_sa_pending_t entry = '0;
      if (!ref_sa_built || !is_sa_opcode(cmd.opcode)) return;
      entry.cmd = cmd;
      entry.push_cycle = ref_cycle;
      sa_pending.push_back(entry);
      if (!journal_open || journal_completed) begin
        if (journal_open && ref_cycle <= journal_done + JournalMargin) keep_previous();
        journal_reset();
      end
    endfunction

    static function automatic void apply_pending(input int unsigned position);
      ref_sa_pending_t entry = sa_pending[position];
      int life;
      run_sa_command(entry.cmd, entry.push_cycle, entry.expected, entry.mask, life);
      entry.applied = 1'b1;
      entry.life = life;
      sa_pending[position] = entry;
    endfunction

    // SA commands pushed in or before this cycle whose completions are not read yet
    static function automatic bit ref_sa_commands_open(input longint unsigned cycle);
      return sa_pending.size() != 0 && sa_pending[0].push_cycle <= cycle;
    endfunction

    static function automatic int unsigned ref_sa_commands_pending();
      return sa_pending.size();
    endfunction

    // The completion of an SA command, applied now unless the traffic already showed it.
    // TABLE_FULL of an inbound add depends on the SA hash and is taken when allowed.
    static function automatic void sa_complete(input cmd_t cmd, input cpl_t seen, output cpl_t expected,
                                        output logic [CplDataWords-1:0][31:0] mask,
                                        output bit table_full_possible);
      ref_sa_pending_t entry = '0;
      int life = -1;
      table_full_possible = 1'b0;
      if (sa_pending.size() != 0 && sa_pending[0].cmd.opcode == cmd.opcode &&
          sa_pending[0].cmd.args == cmd.args) begin
        entry = sa_pending.pop_front();
        if (entry.applied) life = entry.life;
      end else begin
        entry.cmd = cmd;
        entry.push_cycle = ref_cycle;
      end
      if (!entry.applied) begin
        if (cmd.opcode == OP_SA_ADD && cmd.args[0][16] && sa_add_code(cmd) == CODE_OK &&
            ref_sa_allow_table_full) begin
          table_full_possible = 1'b1;
          if (seen.code == CODE_TABLE_FULL) begin
            expected = '0;
            expected.code = CODE_TABLE_FULL;
            mask = '0;
            return;
          end
        end
        run_sa_command(entry.cmd, entry.push_cycle, entry.expected, entry.mask, life);
        previous_open = 1'b0;
      end
      expected = entry.expected;
      mask = entry.mask;
      if (life >= 0 && cmd.opcode == OP_SA_ADD) sa_lives[life].add_done = ref_cycle;
      if (life >= 0 && cmd.opcode == OP_SA_DELETE) sa_lives[life].delete_done = ref_cycle;

      // The journal of this command stays open for a while, because results accepted
      // before its completion can still show where it took effect.
      if (journal_open && !journal_completed && !entry.applied && journal_cmd == entry.cmd) begin
        journal_completed = 1'b1;
        journal_done = ref_cycle;
      end
    endfunction

    // ---------------------------------------------------------------------------
    // Traffic
    // ---------------------------------------------------------------------------

    static function automatic sel_res_t allocation_now(input sel_res_t classified,
                                                input logic [LengthWidth-1:0] length,
                                                input bit apply);
      sel_res_t res = classified;
      ref_sa_t sa = sa_row(classified.sa.index);
      logic [63:0] seq;
      logic [2:0] events;
      reason_e reason = allocate_on(sa, classified.sa, length, seq, events);
      if (reason == REASON_MATCH) begin
        res.seq = seq;
      end else begin
        res.reason = reason;
        res.action = ACTION_DISCARD;
      end
      if (apply && reason != REASON_SA_STALE) begin
        sa_table[classified.sa.index] = sa;
        owe_events(events, classified.sa);
      end
      return res;
    endfunction

    static function automatic bit allocates(input dir_e dir, input sel_res_t classified);
      return ref_sa_built && dir == DIR_OUT && classified.action == ACTION_PROTECT &&
          classified.reason == REASON_MATCH;
    endfunction

    // ---------------------------------------------------------------------------
    // Steps and the journal of a command in progress
    // ---------------------------------------------------------------------------

    static function automatic void journal_save();
      journal_state = sa_capture();
    endfunction

    static function automatic void journal_restore();
      sa_return(journal_state);
    endfunction

    // Opens a journal for the oldest command not applied yet, from the state now, or
    // closes it when there is none.
    static function automatic void journal_reset();
      int first = first_unapplied();
      journal.delete();
      journal_completed = 1'b0;
      journal_open = first < sa_pending.size();
      if (!journal_open) return;
      journal_cmd = sa_pending[first].cmd;
      journal_push = sa_pending[first].push_cycle;
      journal_save();
    endfunction

    static function automatic void keep_previous();
      previous_open = 1'b1;
      previous_cmd = journal_cmd;
      previous_push = journal_push;
      previous_done = journal_done;
      previous = journal;
      previous_state = journal_state;
    endfunction

    static function automatic void previous_restore();
      sa_return(previous_state);
    endfunction

    // Puts the previous journal's command in front of one of its steps, replays the rest
    // and then the new step. Returns 1 with the state of the first order that explains it.
    static function automatic bit previous_resolve(input ref_sa_step_t step);
      cpl_t expected;
      logic [CplDataWords-1:0][31:0] mask;
      int life;
      bit replayed;
      if (!previous_open || previous.size() == 0) return 1'b0;
      sa_save();
      for (int point = 0; point < previous.size(); point++) begin
        if (point > 0 && previous[point-1].accept_cycle > previous_done) break;
        previous_restore();
        replayed = 1'b1;
        for (int k = 0; k < point && replayed; k++) replayed = step_replay(previous[k]);
        if (replayed) begin
          run_sa_command(previous_cmd, previous_push, expected, mask, life);
          if (life >= 0 && previous_cmd.opcode == OP_SA_ADD) sa_lives[life].add_done = previous_done;
          if (life >= 0 && previous_cmd.opcode == OP_SA_DELETE) begin
            sa_lives[life].delete_done = previous_done;
          end
          for (int k = point; k < previous.size() && replayed; k++) replayed = step_replay(previous[k]);
          if (replayed && step_replay(step)) begin
            previous_open = 1'b0;
            journal_reset();
            return 1'b1;
          end
        end
      end
      sa_restore();
      return 1'b0;
    endfunction

    static function automatic void journal_add(input ref_sa_step_t step);
      if (previous_open) begin
        if (ref_cycle > previous_done + JournalMargin) previous_open = 1'b0;
        else previous.push_back(step);
      end
      if (!journal_open) return;
      if (journal_completed && ref_cycle > journal_done + JournalMargin) begin
        journal_reset();
        if (!journal_open) return;
      end
      journal.push_back(step);
    endfunction

    static function automatic bit step_matches(input ref_sa_step_t step);
      if (step.is_commit) return commit_now(step.commit, 1'b0) == step.status;
      return allocation_now(step.classified, step.length, 1'b0) == step.seen;
    endfunction

    static function automatic void step_apply(input ref_sa_step_t step);
      if (step.is_commit) begin
        sa_commit_responses++;
        void'(commit_now(step.commit, 1'b1));
      end else begin
        void'(allocation_now(step.classified, step.length, 1'b1));
      end
    endfunction

    static function automatic bit step_replay(input ref_sa_step_t step);
      if (!step_matches(step)) return 1'b0;
      step_apply(step);
      return 1'b1;
    endfunction

    // the journal's command, taking effect now
    static function automatic void journal_command();
      cpl_t expected;
      logic [CplDataWords-1:0][31:0] mask;
      int life;
      if (!journal_completed) begin
        apply_pending(first_unapplied());
        return;
      end
      run_sa_command(journal_cmd, journal_push, expected, mask, life);
      if (life >= 0 && journal_cmd.opcode == OP_SA_ADD) sa_lives[life].add_done = journal_done;
      if (life >= 0 && journal_cmd.opcode == OP_SA_DELETE) sa_lives[life].delete_done = journal_done;
    endfunction

    // Applies a step whose outcome the current state gives, or else the one that pending
    // commands applied now give, or else the one that the journal's command put before
    // an earlier step gives. When none does, the step is applied as the model predicts
    // it with fall_back set, and left out otherwise.
    static function automatic bit resolve_step(input ref_sa_step_t step, input bit fall_back);
      bit replayed;
      if (step_matches(step)) begin
        step_apply(step);
        journal_add(step);
        return 1'b1;
      end
      if (first_unapplied() < sa_pending.size()) begin
        sa_save();
        for (int position = first_unapplied(); position < sa_pending.size(); position++) begin
          apply_pending(position);
          if (step_matches(step)) begin
            step_apply(step);
            previous_open = 1'b0;
            journal_reset();
            return 1'b1;
          end
        end
        sa_restore();
      end
      if (previous_resolve(step)) return 1'b1;
      if (journal_open && journal.size() != 0) begin
        sa_save();
        for (int point = 0; point < journal.size(); point++) begin
          // a step accepted after the completion was read must see the command
          if (point > 0 && journal_completed && journal[point-1].accept_cycle > journal_done) break;
          journal_restore();
          replayed = 1'b1;
          for (int k = 0; k < point && replayed; k++) replayed = step_replay(journal[k]);
          if (replayed) begin
            journal_command();
            for (int k = point; k < journal.size() && replayed; k++) replayed = step_replay(journal[k]);
            if (replayed && step_replay(step)) begin
              previous_open = 1'b0;
              journal_reset();
              return 1'b1;
            end
          end
          sa_restore();
        end
      end
      if (fall_back) begin
        step_apply(step);
        journal_add(step);
      end
      return 1'b0;
    endfunction

    // An outbound result against one classification of its lookup. A protect match
    // allocates from its SA, in the order results leave, and is applied only when the
    // result agrees, so that another classification can still be tried.
    static function automatic bit ref_sa_outbound_match(input dir_e dir, input sel_res_t classified,
                                                 input sel_res_t seen,
                                                 input logic [LengthWidth-1:0] length,
                                                 input longint unsigned accept_cycle,
                                                 output sel_res_t expected);
      ref_sa_step_t step = '0;
      expected = classified;
      if (!allocates(dir, classified)) return seen == classified;
      expected = allocation_now(classified, length, 1'b0);
      if (seen.sa != classified.sa || seen.policy != classified.policy ||
          seen.matched != classified.matched) begin
        return 1'b0;
      end
      step.classified = classified;
      step.seen = seen;
      step.length = length;
      step.accept_cycle = accept_cycle;
      return resolve_step(step, 1'b0);
    endfunction

    static function automatic commit_status_e commit_now(input commit_req_t req, input bit apply);
      ref_sa_t sa = sa_row(req.sa.index);
      logic [2:0] events;
      commit_status_e status = commit_on(sa, req, events);
      if (apply && status != COMMIT_STALE) begin
        sa_table[req.sa.index] = sa;
        owe_events(events, req.sa);
        if (status == COMMIT_OK) record_snapshot(req.sa, sa);
      end
      return status;
    endfunction

    // A commit response, in channel order. Returns 0 with a message when the status is
    // not one the specification allows; the model then follows its own prediction.
    static function automatic bit ref_sa_commit_response(input commit_req_t req, input commit_status_e seen,
                                                  input longint unsigned accept_cycle,
                                                  output commit_status_e expected,
                                                  output string message);
      ref_sa_step_t step = '0;
      message = "";
      expected = commit_now(req, 1'b0);
      step.is_commit = 1'b1;
      step.commit = req;
      step.status = seen;
      step.accept_cycle = accept_cycle;
      if (resolve_step(step, 1'b1)) begin
        expected = seen;
        return 1'b1;
      end
      message = $sformatf(
          "commit tag 0x%04x SA %0d/%0d seq 0x%016x icv_ok %0d: %s, expected %s",
          req.tag,
          req.sa.index,
          req.sa.gen,
          req.seq,
          req.icv_ok,
          seen.name(),
          expected.name()
      );
      return 1'b0;
    endfunction

    static function automatic int unsigned ref_sa_responses();
      return sa_commit_responses;
    endfunction

    // the last snapshot of a life taken within the first responses, or its first one
    static function automatic int unsigned history_start(input int life, input int unsigned responses);
      int unsigned start = 0;
      for (int h = 0; h < sa_history[life].size(); h++) begin
        if (sa_history[life][h].responses <= responses) start = h;
      end
      return start;
    endfunction

    // A check accepted in accept_cycle whose result was taken in result_cycle. It must
    // see the first must_see commits, those answered before it was accepted, and may see
    // any number up to may_see, those accepted before its result. It must find a key
    // whose SA_ADD completed before it was accepted, unless an SA_DELETE was pushed
    // before its result, and may find one from the add's push to the delete's completion.
    // Call it once every command pushed up to result_cycle has completed and every commit
    // up to may_see has been answered.
    static function automatic bit ref_sa_check_verify(input sa_req_t req, input sa_res_t seen,
                                               input int unsigned must_see,
                                               input int unsigned may_see,
                                               input longint unsigned accept_cycle,
                                               input longint unsigned result_cycle,
                                               output sa_res_t expected, output string message);
      sa_key_t key = '{vrf: req.vrf, family: req.family, dst_addr: req.dst_addr, spi: req.spi};
      sa_res_t candidate;
      ref_sa_t sa;
      bit must_find = 1'b0;
      bit matched = 1'b0;
      int unsigned start;
      ref_sa_life_t life;

      expected = '0;
      expected.tag = req.tag;
      expected.verdict = VERDICT_NO_SA;
      message = "";
      foreach (sa_lives[k]) begin
        life = sa_lives[k];
        if (life.key != key) continue;
        if (life.add_done < accept_cycle && life.delete_push > result_cycle) begin
          must_find = 1'b1;
          sa = '0;
          sa.valid = 1'b1;
          sa.inbound = 1'b1;
          sa.esn = life.esn;
          sa.owner = life.owner;
          start = history_start(k, must_see);
          sa.stopped = sa_history[k][start].stopped;
          sa.top = sa_history[k][start].top;
          sa.window = sa_history[k][start].window;
          expected = check_on(sa, life.handle, req.seq_low);
          expected.tag = req.tag;
        end
        if (seen.verdict == VERDICT_NO_SA || seen.sa != life.handle) continue;
        if (life.add_push > result_cycle || life.delete_done < accept_cycle) continue;
        sa = '0;
        sa.valid = 1'b1;
        sa.inbound = 1'b1;
        sa.esn = life.esn;
        sa.owner = life.owner;
        start = history_start(k, must_see);
        for (int h = start; h < sa_history[k].size(); h++) begin
          if (h != start && sa_history[k][h].responses > may_see) break;
          sa.stopped = sa_history[k][h].stopped;
          sa.top = sa_history[k][h].top;
          sa.window = sa_history[k][h].window;
          candidate = check_on(sa, life.handle, req.seq_low);
          candidate.tag = req.tag;
          if (candidate == seen) matched = 1'b1;
        end
      end
      if (seen.verdict == VERDICT_NO_SA) begin
        candidate = '0;
        candidate.tag = req.tag;
        candidate.verdict = VERDICT_NO_SA;
        matched = !must_find && seen == candidate;
      end
      if (!matched) begin
        message = $sformatf(
            "check tag 0x%04x spi 0x%08x seq_low 0x%08x: %s SA %0d/%0d seq 0x%016x owner %0d/%0d, expected %s SA %0d/%0d seq 0x%016x%s",
            req.tag,
            req.spi,
            req.seq_low,
            seen.verdict.name(),
            seen.sa.index,
            seen.sa.gen,
            seen.seq,
            seen.owner.id,
            seen.owner.gen,
            expected.verdict.name(),
            expected.sa.index,
            expected.sa.gen,
            expected.seq,
            must_see != may_see ? $sformatf(" or a state up to %0d commits later", may_see - must_see) :
                                  ""
        );
      end
      return matched;
    endfunction

  endclass

endpackage
