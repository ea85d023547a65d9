// Tuple choice for a rule set, as software makes it before adding the policies
package cls_tuple_pkg;

  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_ref_pkg::*;

  // The trial keeps a group to one bucket's worth and fills a tuple to 90 % of its
  // 2 x BankRows x 4 slots, so that the cuckoo moves still find room near full.
  localparam int unsigned TrialGroupLimit = BucketSlots;
  localparam int unsigned TrialCapacity = (2 * BankRows * BucketSlots * 9) / 10;
  localparam int unsigned ClusterCandidates = 16;
  localparam int unsigned FrequentVectors = 16;
  localparam int unsigned TrialSample = 4096;

  typedef logic [TupleWidth+$bits(key_t)-1:0] group_t;

  typedef struct {
    lens_t                lens[NumTuples];
    logic [SeedWidth-1:0] seed[NumTuples][2];
  } tuple_set_t;

  typedef struct {
    int unsigned count;
    lens_t       lens;
  } vector_count_t;

  class tuple_choice;

    // tuple indices in the order POLICY_ADD tries them
    static function automatic void try_order(input lens_t tuples[$], output int unsigned order[$]);
      int unsigned position;
      order.delete();
      foreach (tuples[t]) begin
        position = order.size();
        while (position > 0 && ref_model::ref_specificity(tuples[order[position-1]]) <
               ref_model::ref_specificity(tuples[t]))
        position--;
        order.insert(position, t);
      end
    endfunction

    static function automatic lens_t lens_meet(input lens_t a, input lens_t b);
      lens_t meet = a;
      if (b.src_len < meet.src_len) meet.src_len = b.src_len;
      if (b.dst_len < meet.dst_len) meet.dst_len = b.dst_len;
      meet.proto_exact = a.proto_exact && b.proto_exact;
      if (b.src_port_len < meet.src_port_len) meet.src_port_len = b.src_port_len;
      if (b.dst_port_len < meet.dst_port_len) meet.dst_port_len = b.dst_port_len;
      return meet;
    endfunction

    // Places each entry in the first tuple of the try order that it fits, whose group
    // has room and which holds fewer than capacity entries (0 for no limit). Returns
    // how many found no place, and for the groups that refused the most entries
    // first, the meet of the entries each refused.
    static function automatic int unsigned trial(ref prefix_entry_t entries[$],
                                                 input lens_t tuples[$],
                                                 input int unsigned capacity,
                                                 output lens_t meets[$]);
      int unsigned order[$];
      int unsigned load[NumTuples];
      int unsigned group_size[group_t];
      int unsigned refused[group_t];
      lens_t refused_meet[group_t];
      vector_count_t ranked[$];
      group_t group;
      group_t first;
      int unsigned unplaced = 0;
      bit fits;
      bit placed;

      try_order(tuples, order);
      foreach (load[t]) load[t] = 0;
      foreach (entries[k]) begin
        fits   = 1'b0;
        placed = 1'b0;
        foreach (order[o]) begin
          if (!lens_cover(entries[k].lens, tuples[order[o]])) continue;
          group = {TupleWidth'(order[o]), mask_key(entries[k].key, tuples[order[o]])};
          if (!fits) first = group;
          fits = 1'b1;
          if (capacity != 0 && load[order[o]] >= capacity) continue;
          if (!group_size.exists(group)) group_size[group] = 0;
          if (group_size[group] >= TrialGroupLimit) continue;
          group_size[group]++;
          load[order[o]]++;
          placed = 1'b1;
          break;
        end
        if (placed) continue;
        unplaced++;
        if (!fits) continue;
        if (refused.exists(first)) begin
          refused[first]++;
          refused_meet[first] = lens_meet(refused_meet[first], entries[k].lens);
        end else begin
          refused[first] = 1;
          refused_meet[first] = entries[k].lens;
        end
      end

      meets.delete();
      foreach (refused[g]) ranked.push_back('{count: refused[g], lens: refused_meet[g]});
      ranked.rsort() with (item.count);
      foreach (ranked[k]) if (k < ClusterCandidates) meets.push_back(ranked[k].lens);
      return unplaced;
    endfunction

    // the most common length vectors of the entries
    static function automatic void frequent_vectors(ref prefix_entry_t entries[$],
                                                    output lens_t vectors[$]);
      int unsigned count[lens_t];
      vector_count_t ranked[$];

      foreach (entries[k]) begin
        count[entries[k].lens] = count.exists(entries[k].lens) ? count[entries[k].lens] + 1 : 1;
      end
      foreach (count[lens]) ranked.push_back('{count: count[lens], lens: lens});
      ranked.rsort() with (item.count);
      vectors.delete();
      foreach (ranked[k]) if (k < FrequentVectors) vectors.push_back(ranked[k].lens);
    endfunction

    // xorshift64
    static function automatic logic [63:0] next_seed(inout logic [63:0] state);
      if (state == 0) state = 64'h9e37_79b9_7f4a_7c15;
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    // Starts from the meet of all entries and adds, seven times, the candidate that
    // leaves the fewest entries without a group place, then the fewest without any
    // place, then the shorter one. Candidates are the meets of what single groups
    // refused, the tuples already chosen (as copies) and the most common vectors.
    // Large rule sets are tried on every stride-th policy, whole policies because a
    // sample of entries would break up their groups. The tuples are then numbered
    // in try order and every bank gets its own seed.
    static function automatic void choose_tuples(input ref_policy_t policies[$],
                                                 input logic [63:0] seed,
                                                 output tuple_set_t set);
      prefix_entry_t entries[$];
      prefix_entry_t sample[$];
      prefix_entry_t expanded[$];
      lens_t frequent[$];
      lens_t meets[$];
      lens_t candidates[$];
      lens_t chosen[$];
      lens_t trial_set[$];
      lens_t meet;
      int unsigned order[$];
      int unsigned stride;
      int unsigned total = 0;
      int unsigned crowded;
      int unsigned unplaced;
      int unsigned best_crowded;
      int unsigned best_unplaced;
      int unsigned best;
      logic [63:0] state = seed;
      logic [63:0] used[$];

      foreach (policies[k]) total += int'(ref_model::ref_entry_count(policies[k].selector));
      stride = total == 0 ? 1 : 1 + (total - 1) / TrialSample;
      meet = '{src_len: AddrWidth, dst_len: AddrWidth, proto_exact: 1'b1,
               src_port_len: PortWidth, dst_port_len: PortWidth};
      foreach (policies[k]) begin
        ref_model::ref_expand(policies[k].selector, expanded);
        foreach (expanded[e]) begin
          entries.push_back(expanded[e]);
          meet = lens_meet(meet, expanded[e].lens);
          if (k % stride == 0) sample.push_back(expanded[e]);
        end
      end
      frequent_vectors(entries, frequent);

      chosen.push_back(meet);
      while (chosen.size() < NumTuples) begin
        void'(trial(sample, chosen, 0, meets));
        candidates = meets;
        foreach (chosen[c]) if (!(chosen[c] inside {candidates})) candidates.push_back(chosen[c]);
        foreach (frequent[c]) begin
          if (!(frequent[c] inside {candidates})) candidates.push_back(frequent[c]);
        end
        best_crowded = '1;
        best_unplaced = '1;
        best = 0;
        foreach (candidates[c]) begin
          trial_set = chosen;
          trial_set.push_back(candidates[c]);
          crowded  = trial(sample, trial_set, 0, meets);
          unplaced = trial(sample, trial_set, TrialCapacity / stride, meets);
          if (crowded < best_crowded || (crowded == best_crowded && (unplaced < best_unplaced ||
              (unplaced == best_unplaced &&
               ref_model::ref_specificity(candidates[c]) < ref_model::ref_specificity(candidates[best]))))) begin
            best_crowded = crowded;
            best_unplaced = unplaced;
            best = c;
          end
        end
        chosen.push_back(candidates[best]);
      end

      try_order(chosen, order);
      foreach (order[t]) begin
        set.lens[t] = chosen[order[t]];
        for (int unsigned way = 0; way < 2; way++) begin
          do set.seed[t][way] = next_seed(state); while (set.seed[t][way] inside {used});
          used.push_back(set.seed[t][way]);
        end
      end
    endfunction

  endclass

endpackage
