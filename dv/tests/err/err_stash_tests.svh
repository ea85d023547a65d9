// Several uncorrectable words under one lookup, and the bank and stash scrubber

static function automatic int unsigned place_table(input err_place_t place);
  return place.stash ? TABLE_STASH : TABLE_BANK;
endfunction

static function automatic word_state_e place_state(input err_place_t place);
  if (place.stash) return word_state(1024'(stash_word(place.slot)), EntryWidth);
  return word_state(1024'(slot_word(place.bank, place.row, place.slot)), EntryWidth);
endfunction

static function automatic entry_t place_entry(input err_place_t place);
  word_state_e state;
  if (place.stash) return slot_entry(stash_word(place.slot), state);
  return slot_entry(slot_word(place.bank, place.row, place.slot), state);
endfunction

// Makes the word uncorrectable and tells the model what it held.
static task automatic poison_place(input err_place_t place);
  entry_t held = place_entry(place);
  if (place.stash) begin
    inject_stash(place.slot, 1'b1);
    ref_model::ref_poison_stash(place.slot, poison_content(held));
  end else begin
    inject_bank(place.bank, place.row, place.slot, 1'b1);
    ref_model::ref_poison_slot(place.bank, place.row, place.slot, poison_content(held));
  end
  $display("cycle %0d: double error in %s", cycle, place_text(place));
endtask

static function automatic err_place_t bank_place(input int unsigned bank, input int unsigned row,
                                                 input int unsigned slot);
  return '{stash: 1'b0, bank: bank, row: row, slot: slot, entry: '0};
endfunction

static function automatic err_place_t stash_place(input int unsigned slot);
  return '{stash: 1'b1, bank: 0, row: 0, slot: slot, entry: '0};
endfunction

// an outbound request of no policy
static function automatic sel_req_t stray_request();
  sel_req_t req = '0;
  req.vrf = VrfWidth'(3);
  req.family = FAMILY_IPV4;
  req.src_addr = v4_low({8'd172, 8'(random_word()), 16'(random_word())});
  req.dst_addr = v4_low({8'd192, 8'(random_word()), 16'(random_word())});
  req.proto = 8'd17;
  req.src_port = 16'(random_word());
  req.dst_port = 16'(random_word());
  req.length = 16'd100;
  return req;
endfunction

// Waits until the table has posted the count of ECC_UNCORRECTABLE events, collecting
// them every 1,024 cycles, and returns the cycles it took.
static task automatic wait_scrub_events(input table_e table_id, input int unsigned count, input string what,
                                        output longint unsigned waited);
  longint unsigned started = cycle;
  int unsigned seen;
  forever begin
    seen = 0;
    foreach (ecc_event_words[k]) if (ecc_event_words[k].table_id == 32'(table_id)) seen++;
    if (seen >= count) break;
    if (cycle > started + ScrubPassLimit) begin
      note_error($sformatf("%s: %0d ECC_UNCORRECTABLE events of table %0d within %0d cycles, expected %0d",
                           what, seen, table_id, ScrubPassLimit, count));
      break;
    end
    repeat (1024) @(posedge clk);
    collect_events();
  end
  waited = cycle - started;
endtask

// -----------------------------------------------------------------------------
// err_first_report
// -----------------------------------------------------------------------------

// The words are put where one outbound key reads them: bank words in the key's row of
// their bank, stash words anywhere. Every lookup of the key answers ECC and reports
// the first word only, bank words before stash words, lower banks and slots first, so
// that word's repeat count counts every lookup, while only the scrubber can have
// reached the others. The scrubber then logs every word, each with one event.
static task automatic first_report_round(input err_place_t spec[$], input string what);
  sel_req_t key = stray_request();
  key_t masked = ref_model::ref_request_key(DIR_OUT, key);
  err_place_t words[$];
  err_place_t first;
  int unsigned level;
  logic [31:0] info[16];
  logic [31:0] address[16];
  longint unsigned waited;
  longint unsigned started;
  int unsigned visits;
  int unsigned bank_words = 0;
  int unsigned stash_words = 0;
  bit first_seen = 1'b0;

  foreach (spec[k]) begin
    err_place_t place = spec[k];
    if (!place.stash) place.row = BankRowWidth'(ref_model::ref_bucket_row(place.bank, masked));
    words.push_back(place);
  end
  first = words[0];
  foreach (words[k]) begin
    if (words[k].stash != first.stash) begin
      if (first.stash) first = words[k];
    end else if (!first.stash && (words[k].bank < first.bank ||
                                  (words[k].bank == first.bank && words[k].slot < first.slot))) begin
      first = words[k];
    end else if (first.stash && words[k].slot < first.slot) begin
      first = words[k];
    end
    if (words[k].stash) stash_words++;
    else bank_words++;
  end
  $display("%s: first word %s", what, place_text(first));

  started = cycle;
  foreach (words[k]) poison_place(words[k]);
  for (int unsigned round = 0; round < FirstReportLookups; round++) begin
    key.length = 16'(64 + round);
    expect_ecc(ChannelOut, key, 1'b1, {what, ": lookup of the key"});
  end

  // At once: the first word counted by every lookup, the others at most by the scrubber.
  // The scrubber has the maintenance cycle of the wheel, one in four, and takes at least
  // one for each bank row, so it visits a word at most once per 4 x BankRows cycles.
  read_log(level, info, address);
  visits = int'((cycle - started) / (4 * BankRows)) + 1;
  for (int unsigned entry = 0; entry < level && entry < 16; entry++) begin
    begin
      bit is_first = info[entry][19:16] == place_table(first) && address[entry] == place_address(first);
      $display("%s: log entry %0d table %0d address 0x%08x count %0d", what, entry, info[entry][19:16],
               address[entry], info[entry][15:0]);
      if (is_first) begin
        first_seen = 1'b1;
        check(info[entry][15:0] >= FirstReportLookups - 1, $sformatf(
              "%s: the first word %s has a repeat count of %0d after %0d lookups", what,
              place_text(first), info[entry][15:0], FirstReportLookups));
      end else begin
        check(info[entry][15:0] < visits, $sformatf(
              "%s: table %0d address 0x%08x, not the first word, has a repeat count of %0d after %0d lookups in %0d cycles",
              what, info[entry][19:16], address[entry], info[entry][15:0], FirstReportLookups,
              cycle - started));
      end
    end
  end
  check(first_seen, $sformatf("%s: the first word %s is not in the log", what, place_text(first)));

  // The scrubber finds the rest, and leaves every word uncorrectable. The log and its
  // events are compared only once every word is in, because an entry that the scrubber
  // makes can be read before its event is collected.
  foreach (words[k]) ref_model::ref_log_report(place_table(words[k]), place_address(words[k]));
  wait_scrub_events(TABLE_BANK, bank_words, what, waited);
  wait_scrub_events(TABLE_STASH, stash_words, what, waited);
  expect_log({what, ", after a scrub pass"});
  foreach (words[k]) begin
    check(place_state(words[k]) == WordDouble, $sformatf("%s: %s is no longer uncorrectable", what,
                                                         place_text(words[k])));
  end

  // freed again
  foreach (words[k]) begin
    expect_command(OP_SLOT_CLEAR, clear_args(words[k].stash, words[k].bank, words[k].row, words[k].slot),
                   CODE_OK, {what, ": SLOT_CLEAR"});
  end
  clear_log();
  expect_ecc(ChannelOut, key, 1'b0, {what, ": lookup after the clears"});
  random_lookups(200);
  err_drain(what);
  expect_log({what, ", after the clears"});
endtask

static task automatic test_first_report();
  err_place_t spec[$];
  err_start();
  add_policies(0, 8);
  wait_idle();

  spec = '{bank_place(3, 0, 2), bank_place(12, 0, 0), stash_place(7)};
  first_report_round(spec, "banks 3 and 12 and the stash");
  spec = '{bank_place(9, 0, 3), bank_place(9, 0, 1), bank_place(14, 0, 0)};
  first_report_round(spec, "two slots of bank 9 and bank 14");
  spec = '{stash_place(40), stash_place(9)};
  first_report_round(spec, "two stash slots");
  spec = '{stash_place(0), bank_place(15, 0, 3)};
  first_report_round(spec, "bank 15 and stash slot 0");
  spec = '{bank_place(1, 0, 0), bank_place(0, 0, 3)};
  first_report_round(spec, "slot 3 of bank 0 and slot 0 of bank 1");
  report_events();
endtask

// -----------------------------------------------------------------------------
// err_scrub_repair
// -----------------------------------------------------------------------------

// Single errors in bank and stash words, occupied and empty, must be written back
// corrected within one scrub pass while lookups run, with nothing logged. Double errors
// that no lookup reads must be logged by the scrubber alone, stay uncorrectable, and
// be counted again by later passes.
static task automatic test_scrub_repair();
  err_place_t places[$];
  err_place_t found[$];
  entry_t original[$];
  err_place_t bank_bad;
  err_place_t stash_bad;
  ref_policy_t policy;
  cpl_t cpl;
  longint unsigned started;
  longint unsigned waited;
  int unsigned left;
  int unsigned target;
  int unsigned level;
  logic [31:0] info[16];
  logic [31:0] address[16];

  err_start();

  // a policy whose entries crowd tuple 7, so most of them go to the stash
  policy = '0;
  policy.present = 1'b1;
  policy.id = 40;
  policy.action = ACTION_BYPASS;
  policy.prio = 100;
  policy.selector.dir = DIR_OUT;
  policy.selector.vrf = 2;
  policy.selector.src_hi = '1;
  policy.selector.dst_hi = '1;
  policy.selector.proto_any = 1'b1;
  policy.selector.src_port_lo = 1;
  policy.selector.src_port_hi = 16'hfffe;
  policy.selector.dst_port_hi = 16'hffff;
  err_command(OP_POLICY_ADD, policy_args(policy), 1'b1, CODE_OK, "stash policy", cpl);
  check(cpl.data[2] != 0, "the stash policy put no entry in the stash");
  add_policies(0, 16);
  wait_idle();

  // every entry of eight policies and of the stash policy, 40 empty bank slots and
  // every seventh stash slot
  for (int unsigned id = 0; id < 8; id++) begin
    find_entries(id, found);
    places = {places, found};
  end
  find_entries(40, found);
  places = {places, found};
  target = places.size() + 40;
  while (places.size() < target) begin
    err_place_t place = bank_place(random_below(NumBanks), random_below(BankRows), random_below(BucketSlots));
    bit taken = 1'b0;
    foreach (places[k]) if (!places[k].stash && places[k].bank == place.bank &&
                            places[k].row == place.row && places[k].slot == place.slot) taken = 1'b1;
    if (!taken && !slot_used(place_entry(place)) && place_state(place) == WordClean) places.push_back(place);
  end
  for (int unsigned slot = 0; slot < StashSlots; slot += 7) begin
    bit taken = 1'b0;
    foreach (places[k]) if (places[k].stash && places[k].slot == slot) taken = 1'b1;
    if (!taken) places.push_back(stash_place(slot));
  end
  foreach (places[k]) begin
    check(place_state(places[k]) == WordClean, $sformatf("%s not clean before the flip",
                                                         place_text(places[k])));
    original.push_back(place_entry(places[k]));
  end

  started = cycle;
  foreach (places[k]) begin
    if (places[k].stash) inject_stash(places[k].slot, 1'b0);
    else inject_bank(places[k].bank, places[k].row, places[k].slot, 1'b0);
  end
  // The scrubber may have written back some words already while the flips went in.
  left = 0;
  foreach (places[k]) if (place_state(places[k]) == WordSingle) left++;
  $display("cycle %0d: single errors in %0d words, %0d of them not yet written back", cycle,
           places.size(), left);

  // lookups run while the scrubber writes the words back
  fork
    random_lookups(3000);
    begin
      do begin
        repeat (256) @(posedge clk);
        left = 0;
        foreach (places[k]) if (place_state(places[k]) != WordClean) left++;
      end while (left != 0 && cycle < started + ScrubPassLimit);
      waited = cycle - started;
    end
  join
  figure("scrub_single_repair_cycles", $sformatf("%0d", waited));
  check(left == 0, $sformatf("%0d of %0d words still hold their single error %0d cycles after the flips",
                             left, places.size(), ScrubPassLimit));
  foreach (places[k]) begin
    check(place_entry(places[k]) == original[k], $sformatf("%s written back with other data",
                                                         place_text(places[k])));
  end
  err_drain("single errors");
  expect_log("after the single errors");

  // double errors in an empty bank slot and an empty stash slot, with no lookup running
  do begin
    bank_bad = bank_place(random_below(NumBanks), random_below(BankRows), random_below(BucketSlots));
  end while (slot_used(place_entry(bank_bad)) || place_state(bank_bad) != WordClean);
  stash_bad = stash_place(StashSlots);
  for (int unsigned slot = 0; slot < StashSlots && stash_bad.slot == StashSlots; slot++) begin
    err_place_t place = stash_place(slot);
    if (!slot_used(place_entry(place)) && place_state(place) == WordClean) stash_bad = place;
  end
  if (stash_bad.slot == StashSlots) fail_now("no empty stash slot");
  poison_place(bank_bad);
  poison_place(stash_bad);
  wait_scrub_events(TABLE_BANK, 1, "bank word", waited);
  figure("scrub_bank_report_cycles", $sformatf("%0d", waited));
  wait_scrub_events(TABLE_STASH, 1, "stash word", waited);
  figure("scrub_stash_report_cycles", $sformatf("%0d", waited));
  ref_model::ref_log_report(TABLE_BANK, place_address(bank_bad));
  ref_model::ref_log_report(TABLE_STASH, place_address(stash_bad));
  expect_log("after the scrubber found the double errors");
  check(place_state(bank_bad) == WordDouble && place_state(stash_bad) == WordDouble,
        "a double error was re-encoded");

  // later passes count both again
  started = cycle;
  forever begin
    bit counted = 1'b1;
    read_log(level, info, address);
    for (int unsigned entry = 0; entry < level && entry < 16; entry++) begin
      if (info[entry][15:0] == 0) counted = 1'b0;
    end
    if (counted && level == 2) break;
    if (cycle > started + ScrubPassLimit) begin
      note_error($sformatf("log entries not counted again within %0d cycles", ScrubPassLimit));
      break;
    end
    repeat (2048) @(posedge clk);
  end

  // lookups follow the model, which answers ECC for every one, then the slots are freed
  random_lookups(300);
  err_drain("double errors");
  expect_command(OP_SLOT_CLEAR, clear_args(1'b0, bank_bad.bank, bank_bad.row, bank_bad.slot), CODE_OK,
                 "SLOT_CLEAR of the bank word");
  expect_command(OP_SLOT_CLEAR, clear_args(1'b1, 0, 0, stash_bad.slot), CODE_OK,
                 "SLOT_CLEAR of the stash word");
  check(place_state(bank_bad) == WordClean && !slot_used(place_entry(bank_bad)) &&
        place_state(stash_bad) == WordClean && !slot_used(place_entry(stash_bad)),
        "a cleared slot does not hold a correct empty word");
  clear_log();
  random_lookups(300);
  err_drain("after the clears");
  expect_log("after the clears");
  report_events();
endtask

// -----------------------------------------------------------------------------
// err_move_lookups
// -----------------------------------------------------------------------------

static task automatic move_feed();
  while (!move_feed_stop) begin
    if (ob_driver.backlog() < 4) send_request(ChannelOut, request_in(move_fillers[random_below(move_fillers.size())]));
    else @(posedge clk);
  end
endtask

// No error is injected. The buckets of err_move are filled, and a first run finds the
// entry that the add moves. In a second run on the same tables the outbound channel
// looks up that entry in every cycle it can, while the add moves it, while its COMMIT
// flips the epoch and while a delete's retire runs. The staged add is invisible until
// the COMMIT, so every result follows the model exactly outside the COMMIT, and a lookup
// that missed the moving entry would answer NO_MATCH.
static task automatic test_move_lookups();
  ref_policy_t newcomer;
  ref_policy_t fillers[$];
  err_place_t start_places[$];
  err_place_t end_places[$];
  err_place_t found[$];
  err_place_t bad[$];
  int moved = -1;
  int unsigned singles;
  int unsigned doubles;
  longint unsigned started;
  longint unsigned accepted_before;
  cpl_t cpl;

  setup_move(newcomer, fillers);
  filler_places(fillers, start_places);
  expect_command(OP_POLICY_ADD, policy_args(newcomer), CODE_OK, "add that needs a move");
  wait_idle();
  filler_places(fillers, end_places);
  foreach (fillers[k]) if (!same_place(start_places[k], end_places[k]) && moved < 0) moved = k;
  if (moved < 0) fail_now("the add moved no entry");
  $display("policy %0d moves from %s to %s", fillers[moved].id, place_text(start_places[moved]),
           place_text(end_places[moved]));

  // the same tables again, with the lookups on the entry that moves
  setup_move(newcomer, fillers);
  filler_places(fillers, start_places);
  move_fillers = '{fillers[moved]};
  ob_driver.valid_percent = 100;
  ob_sink.ready_percent = 100;
  move_feed_stop = 1'b0;
  fork
    move_feed();
  join_none
  repeat (50) @(posedge clk);

  accepted_before = accepted[ChannelOut];
  started = cycle;
  err_command(OP_POLICY_ADD, policy_args(newcomer), 1'b1, CODE_OK, "add that needs a move", cpl);
  check(cpl.data[2] == 0, "the add put its entry in the stash, not in a bank after a move");
  $display("add took %0d cycles, %0d lookups of the moving entry accepted meanwhile", cycle - started,
           accepted[ChannelOut] - accepted_before);
  check(accepted[ChannelOut] != accepted_before, "no lookup ran during the add");
  expect_command(OP_COMMIT, '0, CODE_OK, "commit of the add");
  wait_idle();
  filler_places(fillers, end_places);
  check(!same_place(start_places[moved], end_places[moved]), $sformatf(
        "policy %0d did not move in the second run", fillers[moved].id));
  repeat (100) @(posedge clk);

  // a delete's retire under the same lookups
  expect_command(OP_POLICY_DELETE, err_id_args(fillers[(moved + 1) % fillers.size()].id), CODE_OK,
                 "delete of another filler");
  expect_command(OP_COMMIT, '0, CODE_OK, "commit of the delete");
  wait_idle();
  repeat (100) @(posedge clk);
  move_feed_stop = 1'b1;
  @(posedge clk);
  err_drain("lookups during the move");

  find_entries(newcomer.id, found);
  check(found.size() == 1 && !found[0].stash, "the new entry is not in one bank slot");
  scan_tables(singles, doubles, bad, "after the move");
  check(doubles == 0, $sformatf("%0d uncorrectable words after the move", doubles));
  move_lookups(newcomer, fillers, found);
  report_events();
endtask
