// Classifier error tests: single and double bit errors in banks, stash and action rows

// channel of a policy's lookups
static function automatic int unsigned channel_of(input ref_policy_t policy);
  return policy.selector.dir == DIR_OUT ? ChannelOut : ChannelIn;
endfunction

// Makes one bank entry of a live policy uncorrectable and tells the model.
static task automatic poison_bank_entry(input int unsigned id, output err_place_t place);
  err_place_t places[$];
  find_entries(id, places);
  for (int k = places.size() - 1; k >= 0; k--) if (places[k].stash) places.delete(k);
  if (places.size() == 0) fail_now($sformatf("policy %0d has no bank entry", id));
  place = places[random_below(places.size())];
  inject_bank(place.bank, place.row, place.slot, 1'b1);
  ref_model::ref_poison_slot(place.bank, place.row, place.slot, poison_content(place.entry));
  $display("cycle %0d: double error in %s, entry of policy %0d", cycle, place_text(place), id);
endtask

// lookups of the entry in the bad slot and of other keys of its rows
static task automatic check_bucket_lookups(input err_place_t place, input string what);
  ref_policy_t policy = ref_model::ref_current(place.entry.policy_id);
  sel_req_t req;
  bit found;
  for (int unsigned round = 0; round < 4; round++) begin
    expect_ecc(channel_of(policy), request_for_entry(policy, place.entry), 1'b1,
               {what, ": lookup of the entry in the bad slot"});
    req = request_in_row(place.bank, place.row, dir_e'(round % 2), found);
    if (!found) fail_now("no key found for the row");
    expect_ecc(round % 2, req, 1'b1, $sformatf("%s: other key of bank %0d row %0d", what,
                                               place.bank, place.row));
  end
endtask

// -----------------------------------------------------------------------------
// Single-bit errors
// -----------------------------------------------------------------------------

static task automatic test_single_bank();
  err_place_t places[$];
  err_place_t bad[$];
  int unsigned flipped = 0;
  int unsigned singles;
  int unsigned doubles;
  int unsigned bank;
  int unsigned row;
  int unsigned slot;

  err_start();
  add_policies(0, 24);
  wait_idle();
  scan_tables(singles, doubles, bad, "before the flips");

  // one flip in every entry and in some empty slots
  foreach (ref_live_ids[k]) begin
    err_place_t found[$];
    find_entries(ref_live_ids[k], found);
    check(found.size() == ref_model::ref_entry_count(ref_model::ref_current(ref_live_ids[k]).selector), $sformatf(
          "policy %0d: %0d entries found in the tables, it has %0d", ref_live_ids[k],
          found.size(), ref_model::ref_entry_count(ref_model::ref_current(ref_live_ids[k]).selector)));
    places = {places, found};
  end
  foreach (places[p]) begin
    if (places[p].stash) inject_stash(places[p].slot, 1'b0);
    else inject_bank(places[p].bank, places[p].row, places[p].slot, 1'b0);
    flipped++;
  end
  for (int unsigned index = 0; index < 200; index++) begin
    bank = random_below(NumBanks);
    row  = random_below(BankRows);
    slot = random_below(BucketSlots);
    if (word_state(1024'(slot_word(bank, row, slot)), EntryWidth) != WordClean) continue;
    inject_bank(bank, row, slot, 1'b0);
    flipped++;
  end
  scan_tables(singles, doubles, bad, "after the flips");
  check(singles <= flipped && doubles == 0, $sformatf(
        "%0d single and %0d double errors in the tables after %0d flips", singles, doubles,
        flipped));

  random_lookups(1500);
  err_drain("single errors");

  // commands over corrected words
  for (int unsigned id = 0; id < 24; id++) expect_command(OP_POLICY_READ, err_id_args(id), CODE_OK,
                                                          "read");
  expect_command(OP_POLICY_MODIFY, err_modify_args(3, 5), CODE_OK, "modify over single errors");
  expect_command(OP_POLICY_DELETE, err_id_args(4), CODE_OK, "delete over single errors");
  expect_command(OP_COMMIT, '0, CODE_OK, "commit");
  find_entries(5, places);
  foreach (places[p]) begin
    if (places[p].stash) continue;
    if (word_state(1024'(slot_word(places[p].bank, places[p].row, places[p].slot)), EntryWidth) ==
        WordClean) begin
      inject_bank(places[p].bank, places[p].row, places[p].slot, 1'b0);
    end
    check(word_state(1024'(slot_word(places[p].bank, places[p].row, places[p].slot)), EntryWidth) ==
          WordSingle, "no single error in the slot to clear");
    expect_command(OP_SLOT_CLEAR, clear_args(places[p].stash, places[p].bank, places[p].row,
                                             places[p].slot), CODE_NOT_POISONED,
                   "SLOT_CLEAR of a single error");
  end
  random_lookups(800);
  err_drain("after commands");
  report_events();
endtask

static task automatic test_single_other();
  err_place_t places[$];
  int unsigned flipped = 0;
  cpl_t cpl;
  ref_policy_t policy;

  err_start();

  // a policy whose entries crowd tuple 7, so most of them go to the stash
  policy = '0;
  policy.present = 1'b1;
  policy.id = 40;
  policy.action = ACTION_BYPASS;
  policy.prio = 100;
  policy.selector.dir = DIR_OUT;
  policy.selector.vrf = 2;
  policy.selector.src_lo = '0;
  policy.selector.src_hi = '1;
  policy.selector.dst_lo = '0;
  policy.selector.dst_hi = '1;
  policy.selector.proto_any = 1'b1;
  policy.selector.src_port_lo = 1;
  policy.selector.src_port_hi = 16'hfffe;
  policy.selector.dst_port_lo = 0;
  policy.selector.dst_port_hi = 16'hffff;
  err_command(OP_POLICY_ADD, policy_args(policy), 1'b1, CODE_OK, "stash policy", cpl);
  check(cpl.data[2] != 0, "the stash policy put no entry in the stash");
  add_policies(0, 16);

  // stash entries, every action row in use, and their neighbours
  find_entries(40, places);
  foreach (places[p]) begin
    if (places[p].stash) begin
      inject_stash(places[p].slot, 1'b0);
      flipped++;
    end
  end
  for (int unsigned slot = 0; slot < StashSlots; slot += 7) begin
    if (word_state(1024'(stash_word(slot)), EntryWidth) == WordClean) inject_stash(slot, 1'b0);
  end
  for (int unsigned id = 0; id < 48; id++) inject_action(id, 1'b0);
  check(flipped != 0, "no stash entry to flip");

  random_lookups(1200);
  err_drain("single errors in stash and action rows");
  for (int unsigned id = 0; id < 48; id++) expect_command(OP_POLICY_READ, err_id_args(id), CODE_OK,
                                                          "read over a single error");
  expect_command(OP_POLICY_MODIFY, err_modify_args(40, 7), CODE_OK, "modify of the stash policy");
  expect_command(OP_POLICY_DELETE, err_id_args(2), CODE_OK, "delete");
  expect_command(OP_COMMIT, '0, CODE_OK, "commit");
  random_lookups(600);
  err_drain("after commands");
  report_events();
endtask

// -----------------------------------------------------------------------------
// Double-bit errors
// -----------------------------------------------------------------------------

static task automatic test_double_bank();
  err_place_t place;
  err_place_t second;
  err_start();
  add_policies(0, 20);
  poison_bank_entry(random_below(20), place);
  check_bucket_lookups(place, "bank entry");
  random_lookups(1000);
  err_drain("one bad bank entry");

  // a second one, in another bank
  poison_bank_entry(random_below(20), second);
  check_bucket_lookups(second, "second bank entry");
  check_bucket_lookups(place, "first bank entry");
  random_lookups(1000);
  err_drain("two bad bank entries");
  report_events();
endtask

static task automatic test_delete_modify();
  err_place_t place;
  int unsigned victim;
  err_start();
  add_policies(0, 20);
  victim = random_below(20);
  poison_bank_entry(victim, place);

  expect_command(OP_POLICY_DELETE, err_id_args(victim), CODE_ECC_ERROR, "delete of the bad policy");
  expect_command(OP_COMMIT, '0, CODE_BATCH_FAILED, "commit after the failed delete");
  expect_command(OP_ABORT, '0, CODE_OK, "abort");
  expect_command(OP_POLICY_MODIFY, err_modify_args(victim, 9), CODE_ECC_ERROR,
                 "modify of the bad policy");
  expect_command(OP_COMMIT, '0, CODE_BATCH_FAILED, "commit after the failed modify");
  expect_command(OP_ABORT, '0, CODE_OK, "abort");

  // the others, as the model decides from the rows they could use
  for (int unsigned id = 0; id < 20; id++) begin
    cpl_t cpl;
    if (id == victim) continue;
    err_command(OP_POLICY_MODIFY, err_modify_args(id, 30 + id), 1'b0, CODE_OK, "modify", cpl);
  end
  if (ref_model::ref_batch_failed()) expect_command(OP_ABORT, '0, CODE_OK, "abort");
  else expect_command(OP_COMMIT, '0, CODE_OK, "commit of the modifies");
  random_lookups(800);
  err_drain("after the modifies");
  report_events();
endtask

static task automatic test_double_stash();
  err_place_t places[$];
  ref_policy_t policy;
  cpl_t cpl;
  int unsigned empty_slot = StashSlots;
  int unsigned used_slot = StashSlots;
  entry_t lost;
  sel_req_t req;

  err_start();
  policy = '0;
  policy.present = 1'b1;
  policy.id = 40;
  policy.action = ACTION_BYPASS;
  policy.prio = 1;
  policy.selector.dir = DIR_OUT;
  policy.selector.vrf = 2;
  policy.selector.src_hi = '1;
  policy.selector.dst_hi = '1;
  policy.selector.proto_any = 1'b1;
  policy.selector.src_port_lo = 1;
  policy.selector.src_port_hi = 16'hfffe;
  policy.selector.dst_port_hi = 16'hffff;
  err_command(OP_POLICY_ADD, policy_args(policy), 1'b1, CODE_OK, "stash policy", cpl);
  add_policies(0, 12);

  for (int unsigned slot = 0; slot < StashSlots; slot++) begin
    begin
      word_state_e state;
      if (!slot_used(slot_entry(stash_word(slot), state)) && empty_slot == StashSlots) empty_slot = slot;
    end
  end
  find_entries(40, places);
  foreach (places[p]) if (places[p].stash && used_slot == StashSlots) begin
    used_slot = places[p].slot;
    lost = places[p].entry;
  end
  if (empty_slot == StashSlots || used_slot == StashSlots) fail_now("stash has no empty or no used slot");

  // an empty stash slot: every lookup reads it
  inject_stash(empty_slot, 1'b1);
  ref_model::ref_poison_stash(empty_slot, '0);
  for (int unsigned round = 0; round < 6; round++) begin
    expect_ecc(round % 2, random_lookup(round % 2), 1'b1, "lookup with a bad empty stash slot");
  end
  random_lookups(400);
  err_drain("bad empty stash slot");
  expect_command(OP_POLICY_DELETE, err_id_args(3), CODE_ECC_ERROR, "delete with a bad stash slot");
  expect_command(OP_POLICY_MODIFY, err_modify_args(5, 2), CODE_ECC_ERROR,
                 "modify with a bad stash slot");
  expect_command(OP_COMMIT, '0, CODE_BATCH_FAILED, "commit");
  expect_command(OP_ABORT, '0, CODE_OK, "abort");
  expect_command(OP_SLOT_CLEAR, clear_args(1'b1, 0, 0, used_slot), CODE_NOT_POISONED,
                 "clear of a good stash entry");
  expect_command(OP_SLOT_CLEAR, clear_args(1'b1, 0, 0, empty_slot), CODE_OK, "clear of the bad slot");
  random_lookups(400);
  err_drain("after the clear");

  // a used stash slot, then its clear loses the entry
  inject_stash(used_slot, 1'b1);
  ref_model::ref_poison_stash(used_slot, poison_content(lost));
  req = request_for_entry(policy, lost);
  expect_ecc(ChannelOut, req, 1'b1, "lookup of the bad stash entry");
  random_lookups(400);
  err_drain("bad stash entry");
  expect_command(OP_SLOT_CLEAR, clear_args(1'b1, 0, 0, used_slot), CODE_OK, "clear of the bad entry");
  expect_ecc(ChannelOut, req, 1'b0, "lookup of the cleared stash entry");
  expect_command(OP_POLICY_DELETE, err_id_args(40), CODE_OK, "delete of the stash policy");
  expect_command(OP_COMMIT, '0, CODE_OK, "commit");
  random_lookups(400);
  err_drain("after the delete");
  report_events();
endtask

static task automatic test_double_action();
  int unsigned victim;
  sel_req_t req;
  sel_res_t res;
  err_start();
  add_policies(0, 16);
  victim = random_below(16);
  inject_action(victim, 1'b1);
  ref_model::ref_poison_action(victim);
  $display("cycle %0d: double error in the action row of policy %0d", cycle, victim);

  for (int unsigned round = 0; round < 8; round++) begin
    req = request_in(ref_model::ref_current(victim));
    err_lookup(channel_of(ref_model::ref_current(victim)), req, res);
  end
  random_lookups(1000);
  err_drain("bad action row");
  expect_command(OP_POLICY_READ, err_id_args(victim), CODE_ECC_ERROR, "read of the bad row");
  expect_command(OP_POLICY_MODIFY, err_modify_args(victim, 3), CODE_ECC_ERROR, "modify of the bad row");
  expect_command(OP_COMMIT, '0, CODE_BATCH_FAILED, "commit");
  expect_command(OP_ABORT, '0, CODE_OK, "abort");

  // a delete writes the bad row whole, with generation 0 from ARG2
  expect_command(OP_POLICY_DELETE, err_id_args(victim), CODE_OK, "delete of the bad row");
  expect_command(OP_COMMIT, '0, CODE_OK, "commit of the delete");
  expect_command(OP_POLICY_READ, err_id_args((victim + 1) % 16), CODE_OK, "read of another row");
  report_events();
endtask

// SLOT_CLEAR of good slots, then of the bad one after the policy was re-added
static task automatic test_slot_clear();
  err_place_t place;
  err_place_t bad[$];
  ref_policy_t copy;
  int unsigned victim;
  int unsigned singles;
  int unsigned doubles;
  sel_req_t req;
  sel_res_t res;

  err_start();
  add_policies(0, 16);
  expect_command(OP_SLOT_CLEAR, clear_args(1'b0, 3, BankRows, 0), CODE_BAD_FIELD, "row out of range");
  expect_command(OP_SLOT_CLEAR, clear_args(1'b0, 3, 0, BucketSlots), CODE_BAD_FIELD,
                 "slot out of range");
  expect_command(OP_SLOT_CLEAR, clear_args(1'b1, 0, 0, StashSlots), CODE_BAD_FIELD,
                 "stash slot out of range");
  expect_command(OP_SLOT_CLEAR, clear_args(1'b0, 5, 17, 2), CODE_NOT_POISONED, "clear of an empty slot");

  victim = random_below(16);
  poison_bank_entry(victim, place);
  for (int unsigned slot = 0; slot < BucketSlots; slot++) begin
    if (slot == place.slot) continue;
    expect_command(OP_SLOT_CLEAR, clear_args(1'b0, place.bank, place.row, slot), CODE_NOT_POISONED,
                   "clear of a good slot in the bad bucket");
  end

  // software re-adds the policy under a new id, then clears the slot
  copy = ref_model::ref_current(victim);
  copy.id = 100;
  expect_command(OP_POLICY_ADD, policy_args(copy), CODE_OK, "re-add");
  expect_command(OP_COMMIT, '0, CODE_OK, "commit of the re-add");
  expect_command(OP_SLOT_CLEAR, clear_args(1'b0, place.bank, place.row, place.slot), CODE_OK,
                 "clear of the bad slot");
  begin
    word_state_e state;
    entry_t cleared = slot_entry(slot_word(place.bank, place.row, place.slot), state);
    check(state == WordClean && !slot_used(cleared), "the cleared slot does not hold a correct empty word");
  end
  expect_command(OP_SLOT_CLEAR, clear_args(1'b0, place.bank, place.row, place.slot), CODE_NOT_POISONED,
                 "second clear of the slot");
  req = request_for_entry(ref_model::ref_current(victim), place.entry);
  err_lookup(channel_of(copy), req, res);
  check(res.reason != REASON_ECC, "lookup of the cleared slot still ECC");
  expect_command(OP_POLICY_DELETE, err_id_args(victim), CODE_OK, "delete of the lost policy");
  expect_command(OP_COMMIT, '0, CODE_OK, "commit of the delete");
  expect_ecc(channel_of(copy), req, 1'b0, "lookup after the delete");
  wait_idle();
  scan_tables(singles, doubles, bad, "after the clear");
  check(doubles == 0, $sformatf("%0d uncorrectable words left", doubles));
  random_lookups(800);
  err_drain("after the clear");
  report_events();
endtask
