// A double-bit error in an entry that a cuckoo path is moving

static function automatic int unsigned used_slots(input int unsigned bank, input int unsigned row);
  word_state_e state;
  int unsigned used = 0;
  for (int unsigned slot = 0; slot < BucketSlots; slot++) begin
    if (slot_used(slot_entry(slot_word(bank, row, slot), state)) || state == WordDouble) used++;
  end
  return used;
endfunction

static function automatic key_t host_key(input ref_policy_t policy);
  prefix_entry_t entries[$];
  ref_model::ref_expand(policy.selector, entries);
  return entries[0].key;
endfunction

// A policy of one /16 source prefix on a VRF, with everything else any. Under the
// tuples of this test its one entry fits tuple 0 only, so a full pair of buckets
// there leaves the add no way out but a move.
static function automatic ref_policy_t prefix_policy(input int unsigned id, input int unsigned vrf,
                                                     input logic [15:0] prefix);
  ref_policy_t policy = '0;
  policy.present = 1'b1;
  policy.id = PolicyIdWidth'(id);
  policy.action = ACTION_BYPASS;
  policy.prio = PrioWidth'(20 + id);
  policy.selector.dir = DIR_OUT;
  policy.selector.vrf = VrfWidth'(vrf);
  policy.selector.family = FAMILY_IPV4;
  policy.selector.src_lo = v4_low({prefix, 16'h0000});
  policy.selector.src_hi = v4_high({prefix, 16'hffff});
  policy.selector.dst_hi = '1;
  policy.selector.proto_any = 1'b1;
  policy.selector.src_port_hi = '1;
  policy.selector.dst_port_hi = '1;
  return policy;
endfunction

static function automatic ref_policy_t prefix_in_row(input int unsigned id, input int unsigned bank,
                                                     input int unsigned row);
  ref_policy_t policy;
  for (int unsigned attempt = 0; attempt < 64 * BankRows; attempt++) begin
    policy = prefix_policy(id, 4 + random_below(64), 16'(random_word()));
    if (ref_model::ref_bucket_row(bank, host_key(policy)) == row) return policy;
  end
  note_error("no key found for the row");
  return policy;
endfunction

static function automatic err_args_t move_tuple_args(input int unsigned tuple, input lens_t lens);
  err_args_t args = '0;
  logic [SeedWidth-1:0] seed0 = ref_model::ref_reset_seed(2 * tuple);
  logic [SeedWidth-1:0] seed1 = ref_model::ref_reset_seed(2 * tuple + 1);
  args[0] = 32'(tuple);
  args[1] = {lens.proto_exact, 2'b0, 5'(lens.dst_port_len), 3'b0, 5'(lens.src_port_len),
             8'(lens.dst_len), 8'(lens.src_len)};
  args[2] = seed0[31:0];
  args[3] = seed0[63:32];
  args[4] = seed1[31:0];
  args[5] = seed1[63:32];
  return args;
endfunction

// Fills the two tuple 0 buckets of a new entry's key, so that its add has to move one
// of the entries there. The same seed gives the same tables every time.
static task automatic setup_move(output ref_policy_t newcomer, output ref_policy_t fillers[$]);
  key_t key;
  int unsigned rows[2];
  int unsigned id = 0;
  ref_policy_t filler;
  lens_t short_lens = '{src_len: 16, dst_len: 0, proto_exact: 0, src_port_len: 0, dst_port_len: 0};
  lens_t host_lens = '{src_len: 32, dst_len: 32, proto_exact: 1, src_port_len: 16, dst_port_len: 16};

  random_state = seed * 7 + 3;
  host.set_seed(seed);
  err_start();
  expect_command(OP_TUPLE_SET, move_tuple_args(0, short_lens), CODE_OK, "short tuple 0");
  for (int unsigned tuple = 1; tuple < NumTuples; tuple++) begin
    expect_command(OP_TUPLE_SET, move_tuple_args(tuple, host_lens), CODE_OK, "host tuple");
  end
  newcomer = prefix_policy(200, 3, 16'(random_word()));
  newcomer.prio = 10;
  key = host_key(newcomer);
  rows[0] = ref_model::ref_bucket_row(0, key);
  rows[1] = ref_model::ref_bucket_row(1, key);
  fillers.delete();

  // Policies with one key share both its buckets and each takes the less full one, so
  // a group of up to 8 on a key drawn for the row fills that row.
  while ((used_slots(0, rows[0]) < BucketSlots || used_slots(1, rows[1]) < BucketSlots) && id < 64)
  begin
    int unsigned bank = used_slots(0, rows[0]) < BucketSlots ? 0 : 1;
    filler = prefix_in_row(id, bank, rows[bank]);
    for (int unsigned copy = 0; copy < 2 * BucketSlots && used_slots(bank, rows[bank]) < BucketSlots;
         copy++) begin
      filler.id = PolicyIdWidth'(id);
      filler.prio = PrioWidth'(20 + id);
      expect_command(OP_POLICY_ADD, policy_args(filler), CODE_OK, "filler");
      fillers.push_back(filler);
      id++;
    end
    if (trace_commands) begin
      $display("filler %0d rows %0d %0d, buckets hold %0d %0d", id,
               ref_model::ref_bucket_row(0, host_key(filler)), ref_model::ref_bucket_row(1, host_key(filler)),
               used_slots(0, rows[0]), used_slots(1, rows[1]));
    end
  end
  expect_command(OP_COMMIT, '0, CODE_OK, "commit of the fillers");
  wait_idle();
  if (used_slots(0, rows[0]) < BucketSlots || used_slots(1, rows[1]) < BucketSlots) begin
    fail_now($sformatf("buckets not full after %0d fillers", id));
  end
endtask

// where each filler entry is now
static function automatic void filler_places(input ref_policy_t fillers[$], output err_place_t places[$]);
  err_place_t found[$];
  places.delete();
  foreach (fillers[k]) begin
    find_entries(fillers[k].id, found);
    places.push_back(found.size() == 1 ? found[0] : '0);
  end
endfunction

static function automatic bit same_place(input err_place_t a, input err_place_t b);
  return a.stash == b.stash && a.bank == b.bank && a.row == b.row && a.slot == b.slot;
endfunction

// lookups of every filler, the newcomer and other keys of the rows involved
static task automatic move_lookups(input ref_policy_t newcomer, input ref_policy_t fillers[$],
                                   input err_place_t rows[$]);
  sel_res_t res;
  sel_req_t req;
  bit found;
  err_lookup(ChannelOut, request_in(newcomer), res);
  foreach (fillers[k]) err_lookup(ChannelOut, request_in(fillers[k]), res);
  foreach (rows[k]) begin
    for (int unsigned round = 0; round < 3; round++) begin
      req = request_in_row(rows[k].bank, rows[k].row, DIR_OUT, found);
      if (found) err_lookup(ChannelOut, req, res);
    end
  end
  err_drain("move lookups");
endtask

static task automatic test_move();
  ref_policy_t newcomer;
  ref_policy_t fillers[$];
  err_place_t start_places[$];
  err_place_t end_places[$];
  err_place_t source;
  err_place_t target;
  err_place_t bad[$];
  err_place_t rows[$];
  int moved = -1;
  longint unsigned base;
  longint unsigned first_write = 0;
  longint unsigned offsets[$];
  int unsigned singles;
  int unsigned doubles;
  cpl_t cpl;

  // a run without an error finds the entry that moves and when the writes come
  setup_move(newcomer, fillers);
  filler_places(fillers, start_places);
  bank_writes.delete();
  watch_writes = 1'b1;
  base = cycle;
  expect_command(OP_POLICY_ADD, policy_args(newcomer), CODE_OK, "add that needs a move");
  wait_idle();
  watch_writes = 1'b0;
  filler_places(fillers, end_places);
  foreach (fillers[k]) begin
    if (!same_place(start_places[k], end_places[k]) && moved < 0) moved = k;
  end
  if (moved < 0) begin
    find_entries(newcomer.id, end_places);
    fail_now($sformatf("the add moved no entry, the new one went to %s",
                       end_places.size() != 0 ? place_text(end_places[0]) : "no place"));
  end
  source = start_places[moved];
  target = end_places[moved];
  foreach (bank_writes[k]) begin
    if (first_write == 0 && bank_writes[k].bank == target.bank && bank_writes[k].row == target.row)
      first_write = bank_writes[k].cycle - base;
  end
  $display("policy %0d moved from %s to %s, written there %0d cycles after the add began",
           fillers[moved].id, place_text(source), place_text(target), first_write);
  if (first_write < 4) fail_now("no bank write seen for the move");

  // the same again, with the moving entry made uncorrectable at different points
  offsets = '{2, first_write / 2, first_write - 2, first_write, first_write + 1, first_write + 3};
  foreach (offsets[run]) begin
    setup_move(newcomer, fillers);
    filler_places(fillers, start_places);
    if (!same_place(start_places[moved], source)) fail_now("the tables differ from the first run");
    base = cycle;
    fork
      err_command(OP_POLICY_ADD, policy_args(newcomer), 1'b1, CODE_OK, "add with a bad moving entry", cpl);
      begin
        while (cycle < base + offsets[run]) @(posedge clk);
        inject_bank(source.bank, source.row, source.slot, 1'b1, 0, $bits(key_t));
        $display("cycle %0d (%0d after the add began): double error in %s", cycle,
                 cycle - base, place_text(source));
      end
    join
    wait_idle();

    // the bad word may stay where it was or be poisoned where the entry went
    scan_tables(singles, doubles, bad, $sformatf("error %0d cycles into the add", offsets[run]));
    foreach (bad[k]) begin
      if (!same_place(bad[k], source) && !same_place(bad[k], target)) begin
        note_error($sformatf("uncorrectable word in %s after a move from %s to %s",
                             place_text(bad[k]), place_text(source), place_text(target)));
      end
      ref_model::ref_poison_slot(bad[k].bank, bad[k].row, bad[k].slot, poison_content(source.entry));
    end
    find_entries(fillers[moved].id, end_places);
    $display("after the add: %0d uncorrectable words%s, the moving entry readable in %0d places%s",
             bad.size(), bad.size() != 0 ? {" in ", place_text(bad[0])} : "", end_places.size(),
             end_places.size() != 0 ? {", ", place_text(end_places[0])} : "");
    rows = '{source, target};
    move_lookups(newcomer, fillers, rows);
  end
  report_events();
endtask
