// A soft-limit event at the queue's event share beside an error log event, and an
// uncorrectable SA state row between two commits on its SA

localparam int unsigned EdgeFullTrials = 40;
localparam int unsigned EdgeFullSas = 4;
localparam int unsigned EdgeFullFirstSa = 700;

// -----------------------------------------------------------------------------
// A soft-limit event into the full queue, giving way to an error log event
// -----------------------------------------------------------------------------

// 32 SAs fill the queue to its 63 events. Each trial then commits twice back to back on
// each of four SAs with a soft packet limit of 1, whose SA_SOFT_LIMIT is owed from the first
// trial on, so every commit raises it again, and moves a lookup that finds a new poisoned
// bank slot across the commits in steps of one cycle. In some trials the error log event
// waits one cycle behind a limit event and the next limit event gives way to it. While the
// queue is full every event must be dropped and counted, none queued, and the second commit
// of a pair must not take the first one's failed offer as reported. Once software has
// emptied the queue, each SA_SOFT_LIMIT must be read exactly once, and so must that of four
// more SAs whose limit is crossed by pairs of commits with room in the queue.
static task automatic test_limit_full_merge();
  sa_handle_t fill[FullFillSas];
  sa_handle_t trial_sas[EdgeFullSas];
  sa_handle_t roomy_sas[EdgeFullSas];
  logic [63:0] number = 1;
  commit_req_t commit;
  logic [TagWidth-1:0] commit_tags[$];
  logic [TagWidth-1:0] lookup_tag;
  sel_req_t req;
  bit found;
  int unsigned rows[EdgeFullTrials];
  int unsigned slots[EdgeFullTrials];
  int unsigned banks[EdgeFullTrials];
  logic [31:0] data;
  logic [31:0] drops;
  int offset;
  int unsigned gave_way = 0;
  int unsigned soft_events;
  err_entry_t entries[$];

  sa_test_start();
  ob_driver.valid_percent = 100;
  ob_sink.ready_percent = 100;
  for (int unsigned k = 0; k < FullFillSas; k++) begin
    add_sa_handle(limit_args(600 + k, key_of(18, 32'hc633_f000 + k, 32'h0000_a000 + k), 1'b1), fill[k],
                  "SA with packet limits of 1");
  end
  for (int unsigned k = 0; k < EdgeFullSas; k++) begin
    add_sa_handle(limit_args(EdgeFullFirstSa + k, key_of(19, 32'hc634_0000 + k, 32'h0000_b000 + k), 1'b0),
                  trial_sas[k], "SA with a soft packet limit of 1");
    add_sa_handle(limit_args(EdgeFullFirstSa + EdgeFullSas + k, key_of(19, 32'hc634_1000 + k, 32'h0000_b100 + k),
                             1'b0), roomy_sas[k], "SA with a soft packet limit of 1");
  end

  // fill to the event share
  commit_tags.delete();
  foreach (fill[k]) begin
    commit = merge_commit(fill[k], 1);
    commit_tags.push_back(commit.tag);
    crypto.inject(commit);
    repeat (48) @(posedge clk);
  end
  wait_commits(commit_tags, "commits that fill the queue");
  repeat (MergeSettle) @(posedge clk);
  err_read(ErrAddrEvqLevel, data);
  if (data[6:0] != FullEventShare) fail_now($sformatf("EVQ_LEVEL %0d after 64 events, expected %0d", data[6:0],
                                                       FullEventShare));
  err_post(ErrAddrEventDrops, 0);

  merge_reset();
  edge_reset();
  merge_watch = 1'b1;
  for (int unsigned trial = 0; trial < EdgeFullTrials; trial++) begin
    offset = int'(trial) - int'(EdgeFullTrials / 2);
    // a slot of its own in row 0 of a bank, so that no slot is poisoned twice
    banks[trial] = trial % NumBanks;
    slots[trial] = (trial / NumBanks) % BucketSlots;
    req = request_in_row(banks[trial], 0, DIR_OUT, found);
    rows[trial] = ref_model::ref_bucket_row(banks[trial], ref_model::ref_request_key(DIR_OUT, req));
    inject_bank(banks[trial], rows[trial], slots[trial], 1'b1);
    commit_tags.delete();
    lookup_tag = err_next_lookup_tag[ChannelOut];
    fork
      begin
        repeat (offset < 0 ? -offset : 0) @(posedge clk);
        foreach (trial_sas[k]) begin
          for (int unsigned pair = 0; pair < 2; pair++) begin
            commit = merge_commit(trial_sas[k], number + pair);
            commit_tags.push_back(commit.tag);
            crypto.inject(commit);
          end
        end
        number += 2;
      end
      begin
        repeat (offset > 0 ? offset : 0) @(posedge clk);
        send_request(ChannelOut, req);
      end
    join
    wait_lookup_ecc(lookup_tag, $sformatf("trial %0d", trial));
    wait_commits(commit_tags, $sformatf("trial %0d", trial));
    repeat (MergeWait) @(posedge clk);
    clear_log();
  end
  repeat (MergeSettle) @(posedge clk);
  foreach (trial_sas[k]) begin
    if (edge_gave_way.exists(32'(trial_sas[k]))) gave_way += edge_gave_way[32'(trial_sas[k])];
    check(edge_offered.exists(32'(trial_sas[k])) && edge_offered[32'(trial_sas[k])] >= EdgeFullTrials, $sformatf(
          "limit_full_merge: the SA_SOFT_LIMIT of SA %0d was offered %0d times in %0d trials", trial_sas[k].index,
          edge_offered.exists(32'(trial_sas[k])) ? edge_offered[32'(trial_sas[k])] : 0, EdgeFullTrials));
  end

  // while full, every event offered is dropped and counted
  err_read(ErrAddrEventDrops, drops);
  merge_watch = 1'b0;
  merge_figures("limit_full_merge");
  check_merge_rules("limit_full_merge");
  $display("limit_full_merge: soft-limit events gave way %0d times in %0d trials, %0d limit and %0d error log events offered, %0d queued, EVENT_DROPS %0d",
           gave_way, EdgeFullTrials, merge_sa_grants, merge_log_grants, merge_taken, drops);
  check(gave_way != 0, "limit_full_merge: no soft-limit event gave way to an error log event");
  check(merge_taken == 0, $sformatf("limit_full_merge: %0d events queued into the full queue", merge_taken));
  check(64'(drops) == merge_sa_drops + merge_log_drops, $sformatf(
        "limit_full_merge: EVENT_DROPS %0d, but %0d limit and %0d error log events were offered and not queued",
        drops, merge_sa_drops, merge_log_drops));
  foreach (trial_sas[trial]) begin
    check(!edge_taken.exists(32'(trial_sas[trial])), $sformatf(
          "limit_full_merge: the SA_SOFT_LIMIT of SA %0d was queued into the full queue", trial_sas[trial].index));
  end

  // The queue still holds the fill's events, and a trial SA's event can follow them as soon
  // as the first is popped, when a scrub visit raises it.
  entries.delete();
  take_queue(entries);
  for (int unsigned k = 0; k < FullEventShare && k < entries.size(); k++) begin
    check(entries[k][0][31:30] == 2'b11 && entries[k][0][7:0] inside {EVENT_SA_SOFT_LIMIT, EVENT_SA_HARD_LIMIT} &&
          entries[k][2][21:8] >= 600 && entries[k][2][21:8] < 600 + FullFillSas, $sformatf(
          "limit_full_merge: entry %0d of the full queue is not an event of the fill: %s", k, entry_text(entries[k])));
  end

  // with room, each owed event is raised once, by a scrub visit or the next commit
  commit_tags.delete();
  foreach (trial_sas[trial]) begin
    commit = merge_commit(trial_sas[trial], number);
    commit_tags.push_back(commit.tag);
    crypto.inject(commit);
    repeat (4) @(posedge clk);
  end
  foreach (roomy_sas[k]) begin
    for (int unsigned pair = 0; pair < 2; pair++) begin
      commit = merge_commit(roomy_sas[k], 1 + pair);
      commit_tags.push_back(commit.tag);
      crypto.inject(commit);
    end
  end
  wait_commits(commit_tags, "commits with room in the queue");
  repeat (MergeWait) @(posedge clk);
  take_queue(entries);
  foreach (roomy_sas[k]) begin
    soft_events = count_events(entries, EVENT_SA_SOFT_LIMIT, 32'(roomy_sas[k]), 0, 1'b0);
    check(soft_events == 1, $sformatf("limit_full_merge: SA_SOFT_LIMIT of SA %0d, crossed by a pair of commits, read %0d times",
                                      roomy_sas[k].index, soft_events));
  end
  foreach (trial_sas[trial]) begin
    soft_events = count_events(entries, EVENT_SA_SOFT_LIMIT, 32'(trial_sas[trial]), 0, 1'b0);
    check(soft_events == 1, $sformatf("limit_full_merge: SA_SOFT_LIMIT of SA %0d read %0d times, expected once",
                               trial_sas[trial].index, soft_events));
    check(count_events(entries, EVENT_SA_HARD_LIMIT, 32'(trial_sas[trial]), 0, 1'b0) == 0, $sformatf(
          "limit_full_merge: SA_HARD_LIMIT of SA %0d, which has no hard limit", trial_sas[trial].index));
  end
  for (int unsigned trial = 0; trial < EdgeFullTrials; trial++) begin
    expect_command(OP_SLOT_CLEAR, clear_args(1'b0, banks[trial], rows[trial], slots[trial]), CODE_OK,
                   "SLOT_CLEAR of a trial's slot");
  end
endtask

// -----------------------------------------------------------------------------
// An uncorrectable SA state row between two commits
// -----------------------------------------------------------------------------

localparam int unsigned WindowDistances = 12;
localparam int unsigned WindowFirstSa = 800;

// Commit A on an inbound SA, then commit B 1 to 12 cycles later, and the SA state row made
// uncorrectable at every cycle from A's acceptance up to the cycle before B's. Which of the
// two reads the bad row depends on the pipeline, but the SA must fail closed: once a commit
// is answered ERROR every later one is, and a row left uncorrectable gives ERROR to the next
// commit, ERROR or STOPPED to a check and ECC_ERROR to SA_READ, with one ECC_UNCORRECTABLE
// event of table 6. If a commit's write replaced the bad row, the SA goes on as before.
// flips two data bits of the SA state row's lowest code word now, at a falling edge
static function automatic void flip_master(input int unsigned index);
  logic [MasterWidth-1:0] word = dut.u_seq.u_update.u_master.g_array.mem_q[index];
  int unsigned first;
  int unsigned second;
  pick_bits(MasterWidth, 0, MasterLowData, first, second);
  word[first] = !word[first];
  word[second] = !word[second];
  dut.u_seq.u_update.u_master.g_array.mem_q[index] = word;
endfunction

static task automatic test_master_window();
  sa_key_t key;
  sa_handle_t handle;
  commit_req_t first;
  commit_req_t second;
  commit_status_e statuses[3];
  commit_status_e final_status;
  sa_res_t res;
  cpl_t cpl;
  longint unsigned injected;
  longint unsigned distance;
  int unsigned distances[longint unsigned];
  int unsigned outcomes[string];
  int unsigned trial = 0;
  bit failed;
  bit reopened;
  string outcome;
  int unsigned events;

  sa_test_start();
  for (int unsigned gap = 1; gap <= WindowDistances; gap++) begin
    for (int unsigned at = 0; at < gap; at++) begin
      key = key_of(21, 32'hc635_0000 + trial, 32'h0000_c000 + trial);
      add_sa_handle(inbound_args(WindowFirstSa + trial, key), handle, "inbound SA of the trial");
      expect_commit_status(handle, 1, COMMIT_OK, "first commit");
      clear_log();
      ecc_event_words.delete();

      // The second commit goes to the crypto engine model at a falling edge, so it is
      // offered from the next cycle. A gap of one needs both queued at once.
      first = merge_commit(handle, 2);
      second = merge_commit(handle, 3);
      crypto.inject(first);
      if (gap == 1) crypto.inject(second);
      while (!edge_commit_accepts.exists(first.tag)) @(posedge clk);
      fork
        begin
          repeat (at + 1) @(negedge clk);
          injected = cycle;
          flip_master(WindowFirstSa + trial);
        end
        if (gap > 1) begin
          repeat (gap - 1) @(negedge clk);
          crypto.inject(second);
        end
      join
      while (!commit_verified.exists(first.tag) || !commit_verified.exists(second.tag)) @(posedge clk);
      statuses[0] = commit_verified[first.tag];
      statuses[1] = commit_verified[second.tag];
      commit_verified.delete(first.tag);
      commit_verified.delete(second.tag);
      distance = edge_commit_accepts[second.tag] - edge_commit_accepts[first.tag];
      distances[distance] = distances.exists(distance) ? distances[distance] + 1 : 1;
      check(edge_commit_accepts[first.tag] < injected && injected <= edge_commit_accepts[second.tag], $sformatf(
            "trial %0d: the row went bad in cycle %0d, outside the commits accepted in %0d and %0d", trial, injected,
            edge_commit_accepts[first.tag], edge_commit_accepts[second.tag]));

      // two more commits and a check, then the row as SA_READ finds it
      sa_commit(handle, 4, statuses[2]);
      sa_commit(handle, 5, final_status);
      sa_check(key, 6, res);
      err_command(OP_SA_READ, read_args(handle), 1'b0, CODE_OK, "SA_READ after the trial", cpl);
      repeat (MergeWait) @(posedge clk);
      collect_events();
      events = 0;
      foreach (ecc_event_words[k]) begin
        if (ecc_event_words[k].table_id == TABLE_SA_MASTER && ecc_event_words[k].address == WindowFirstSa + trial) begin
          events++;
        end
      end

      failed = statuses[0] == COMMIT_ERROR || statuses[1] == COMMIT_ERROR;
      reopened = statuses[2] == COMMIT_OK || final_status == COMMIT_OK;
      outcome = $sformatf("%s %s %s", statuses[0].name(), statuses[1].name(), statuses[2].name());
      outcomes[outcome] = outcomes.exists(outcome) ? outcomes[outcome] + 1 : 1;
      check(statuses[0] inside {COMMIT_OK, COMMIT_ERROR} && statuses[1] inside {COMMIT_OK, COMMIT_ERROR},
            $sformatf("trial %0d: commits answered %s", trial, outcome));
      check(!(statuses[0] == COMMIT_ERROR && statuses[1] != COMMIT_ERROR), $sformatf(
            "trial %0d (gap %0d, bad %0d cycles after the first): the first commit was answered ERROR, the second %s",
            trial, gap, at, statuses[1].name()));
      check(!(failed && reopened), $sformatf(
            "trial %0d (gap %0d, bad %0d cycles after the first): commits answered %s, and a later one OK", trial, gap,
            at, outcome));
      check(!(statuses[2] == COMMIT_ERROR && final_status != COMMIT_ERROR), $sformatf(
            "trial %0d: the third commit was answered ERROR, the fourth %s", trial, final_status.name()));
      if (final_status == COMMIT_ERROR) begin
        check(res.verdict inside {VERDICT_ERROR, VERDICT_STOPPED}, $sformatf(
              "trial %0d: check of the SA with a bad state row: %s", trial, sa_result_text(res)));
        check(cpl.code == CODE_ECC_ERROR, $sformatf("trial %0d: SA_READ of the bad row completed %s", trial,
                                                   ref_model::code_text(cpl.code)));
        check(events == 1, $sformatf("trial %0d: %0d ECC_UNCORRECTABLE events of the SA state row", trial, events));
      end else begin
        check(final_status == COMMIT_OK, $sformatf("trial %0d: the last commit answered %s", trial,
                                                   final_status.name()));
        check(res.verdict == VERDICT_PASS, $sformatf("trial %0d: check after the row was rewritten: %s", trial,
                                                    sa_result_text(res)));
        check(cpl.code == CODE_OK && {cpl.data[3], cpl.data[2]} == 64'd5, $sformatf(
              "trial %0d: SA_READ after the row was rewritten: %s top %0d", trial, ref_model::code_text(cpl.code),
              {cpl.data[3], cpl.data[2]}));
        check(events == 0, $sformatf("trial %0d: %0d ECC_UNCORRECTABLE events, but no commit met the bad row",
                                     trial, events));
      end
      trial++;
    end
  end
  foreach (distances[d]) $display("commit pairs accepted %0d cycles apart: %0d", d, distances[d]);
  foreach (outcomes[o]) $display("first, second and third commit %s: %0d trials", o, outcomes[o]);
  for (int unsigned d = 1; d <= WindowDistances; d++) begin
    check(distances.exists(d), $sformatf("no commit pair was accepted %0d cycles apart", d));
  end
endtask
