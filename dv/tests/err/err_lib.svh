// Error injection into the table RAMs and the stash, and the bus and lookup calls of the err tests

// -----------------------------------------------------------------------------
// Code words
// -----------------------------------------------------------------------------

// Decodes a code word as the block should: returns the data with a single error
// corrected, and the state of the word.
static function automatic logic [1023:0] decode_word(input logic [1023:0] word,
                                                     input int unsigned data_width,
                                                     output word_state_e state);
  int unsigned parity_width = sme_ecc_pkg::secded_parity_width(data_width);
  logic [sme_ecc_pkg::SecdedMaxParityWidth-1:0] syndrome = '0;
  logic [1023:0] data = '0;
  if (!code_columns.exists(data_width)) begin
    code_columns[data_width] = sme_ecc_pkg::secded_columns(data_width);
  end
  for (int unsigned bit_index = 0; bit_index < data_width; bit_index++) begin
    data[bit_index] = word[bit_index];
    if (word[bit_index]) syndrome ^= code_columns[data_width][bit_index];
  end
  for (int unsigned row = 0; row < parity_width; row++) syndrome[row] ^= word[data_width+row];
  state = WordDouble;
  if (syndrome == 0) state = WordClean;
  else if ($countones(syndrome) == 1) state = WordSingle;
  else if ($countones(syndrome) % 2 == 1) begin
    for (int unsigned bit_index = 0; bit_index < data_width; bit_index++) begin
      if (syndrome == code_columns[data_width][bit_index]) begin
        data[bit_index] = !data[bit_index];
        state = WordSingle;
      end
    end
  end
  return data;
endfunction

static function automatic word_state_e word_state(input logic [1023:0] word,
                                                  input int unsigned data_width);
  word_state_e state;
  void'(decode_word(word, data_width, state));
  return state;
endfunction

// the entry of a slot word, corrected
static function automatic entry_t slot_entry(input logic [SlotWidth-1:0] word, output word_state_e state);
  logic [1023:0] data = decode_word(1024'(word), EntryWidth, state);
  return entry_t'(data[EntryWidth-1:0]);
endfunction

// two distinct bits from low to low + span - 1
static function automatic void pick_bits(input int unsigned width, input int unsigned low,
                                         input int unsigned span, output int unsigned first,
                                         output int unsigned second);
  first  = low + random_below(span);
  second = low + random_below(span - 1);
  if (second >= first) second++;
  if (first >= width || second >= width) note_error("bit pick outside the word");
endfunction

// -----------------------------------------------------------------------------
// Backdoor: bank RAMs, stash and action rows
// -----------------------------------------------------------------------------

`define ERR_BANK(B) dut.u_tss.g_bank[B].u_bank.u_ram.g_array.mem_q

static function automatic logic [BankWordWidth-1:0] bank_word(input int unsigned bank,
                                                              input int unsigned row);
  case (bank)
    0: return `ERR_BANK(0)[row];
    1: return `ERR_BANK(1)[row];
    2: return `ERR_BANK(2)[row];
    3: return `ERR_BANK(3)[row];
    4: return `ERR_BANK(4)[row];
    5: return `ERR_BANK(5)[row];
    6: return `ERR_BANK(6)[row];
    7: return `ERR_BANK(7)[row];
    8: return `ERR_BANK(8)[row];
    9: return `ERR_BANK(9)[row];
    10: return `ERR_BANK(10)[row];
    11: return `ERR_BANK(11)[row];
    12: return `ERR_BANK(12)[row];
    13: return `ERR_BANK(13)[row];
    14: return `ERR_BANK(14)[row];
    default: return `ERR_BANK(15)[row];
  endcase
endfunction

static function automatic void bank_store(input int unsigned bank, input int unsigned row,
                                          input logic [BankWordWidth-1:0] word);
  case (bank)
    0: `ERR_BANK(0)[row] = word;
    1: `ERR_BANK(1)[row] = word;
    2: `ERR_BANK(2)[row] = word;
    3: `ERR_BANK(3)[row] = word;
    4: `ERR_BANK(4)[row] = word;
    5: `ERR_BANK(5)[row] = word;
    6: `ERR_BANK(6)[row] = word;
    7: `ERR_BANK(7)[row] = word;
    8: `ERR_BANK(8)[row] = word;
    9: `ERR_BANK(9)[row] = word;
    10: `ERR_BANK(10)[row] = word;
    11: `ERR_BANK(11)[row] = word;
    12: `ERR_BANK(12)[row] = word;
    13: `ERR_BANK(13)[row] = word;
    14: `ERR_BANK(14)[row] = word;
    default: `ERR_BANK(15)[row] = word;
  endcase
endfunction

`undef ERR_BANK

static function automatic logic [SlotWidth-1:0] slot_word(input int unsigned bank, input int unsigned row,
                                                          input int unsigned slot);
  logic [BankWordWidth-1:0] word = bank_word(bank, row);
  return word[slot*SlotWidth+:SlotWidth];
endfunction

// The stash is read and written whole, because a part-select of a hierarchical
// reference to so wide a vector came back wrong in the simulator.
static function automatic logic [SlotWidth-1:0] stash_word(input int unsigned slot);
  logic [StashSlots*SlotWidth-1:0] stash = dut.u_tss.u_stash.stash_q;
  return stash[slot*SlotWidth+:SlotWidth];
endfunction

static function automatic logic [ActionWidth-1:0] action_word(input int unsigned id);
  return dut.u_act.u_action_ram.g_array.mem_q[id];
endfunction

// The flips are made at the falling edge, where no RAM write is due, so a write of the
// same row in that cycle cannot undo them. A single flip uses the first bit only. The
// tasks return just after a rising edge, where the host expects its calls.
static task automatic inject_bank(input int unsigned bank, input int unsigned row, input int unsigned slot,
                                  input bit double, input int unsigned low = 0,
                                  input int unsigned span = SlotWidth);
  int unsigned first;
  int unsigned second;
  logic [BankWordWidth-1:0] word;
  pick_bits(SlotWidth, low, span, first, second);
  @(negedge clk);
  word = bank_word(bank, row);
  word[slot*SlotWidth+first] = !word[slot*SlotWidth+first];
  if (double) word[slot*SlotWidth+second] = !word[slot*SlotWidth+second];
  bank_store(bank, row, word);
  @(posedge clk);
endtask

// the whole stash, written by err_stash_writer
static task automatic stash_store(input logic [StashSlots*SlotWidth-1:0] stash);
  stash_write_value = stash;
  stash_writes_requested++;
  wait (stash_writes_done == stash_writes_requested);
endtask

static task automatic inject_stash(input int unsigned slot, input bit double);
  int unsigned first;
  int unsigned second;
  logic [StashSlots*SlotWidth-1:0] stash;
  pick_bits(SlotWidth, 0, SlotWidth, first, second);
  @(negedge clk);
  stash = dut.u_tss.u_stash.stash_q;
  stash[slot*SlotWidth+first] = !stash[slot*SlotWidth+first];
  if (double) stash[slot*SlotWidth+second] = !stash[slot*SlotWidth+second];
  stash_store(stash);
  @(posedge clk);
endtask

static task automatic inject_action(input int unsigned id, input bit double);
  int unsigned first;
  int unsigned second;
  logic [ActionWidth-1:0] word;
  pick_bits(ActionWidth, 0, ActionWidth, first, second);
  @(negedge clk);
  word = dut.u_act.u_action_ram.g_array.mem_q[id];
  word[first] = !word[first];
  if (double) word[second] = !word[second];
  dut.u_act.u_action_ram.g_array.mem_q[id] = word;
  @(posedge clk);
endtask

// -----------------------------------------------------------------------------
// Where the entries are
// -----------------------------------------------------------------------------

static function automatic bit slot_used(input entry_t entry);
  return entry.valid != 0;
endfunction

// every readable entry of a policy, in the banks and the stash
static function automatic void find_entries(input int unsigned id, output err_place_t places[$]);
  word_state_e state;
  err_place_t place;
  places.delete();
  for (int unsigned bank = 0; bank < NumBanks; bank++) begin
    for (int unsigned row = 0; row < BankRows; row++) begin
      for (int unsigned slot = 0; slot < BucketSlots; slot++) begin
        place = '{stash: 1'b0, bank: bank, row: row, slot: slot, entry: '0};
        place.entry = slot_entry(slot_word(bank, row, slot), state);
        if (state != WordDouble && slot_used(place.entry) && place.entry.policy_id == id) begin
          places.push_back(place);
        end
      end
    end
  end
  for (int unsigned slot = 0; slot < StashSlots; slot++) begin
    place = '{stash: 1'b1, bank: 0, row: 0, slot: slot, entry: '0};
    place.entry = slot_entry(stash_word(slot), state);
    if (state != WordDouble && slot_used(place.entry) && place.entry.policy_id == id) begin
      places.push_back(place);
    end
  end
endfunction

// what the model needs to know about a word made uncorrectable
static function automatic ref_poison_t poison_content(input entry_t entry);
  ref_poison_t content = '0;
  ref_policy_t policy;
  if (!slot_used(entry)) return content;
  policy = ref_model::ref_current(entry.policy_id);
  content.holds_entry = 1'b1;
  content.policy = '{id: entry.policy_id, gen: policy.gen};
  content.entry = '{lens: entry.lens, key: entry.key};
  return content;
endfunction

// Counts the words of the banks and the stash by state. Every readable entry must be
// one of its policy's own, so a corrupted word re-encoded by maintenance shows here.
static function automatic void scan_tables(output int unsigned singles, output int unsigned doubles,
                                           output err_place_t bad[$], input string what);
  logic [SlotWidth-1:0] word;
  word_state_e state;
  entry_t entry;
  prefix_entry_t expected[$];
  prefix_entry_t cache[int unsigned][$];
  bit known;
  singles = 0;
  doubles = 0;
  bad.delete();
  for (int unsigned place = 0; place < NumBanks * BankRows * BucketSlots + StashSlots; place++) begin
    int unsigned bank = place / (BankRows * BucketSlots);
    int unsigned row = (place / BucketSlots) % BankRows;
    int unsigned slot = place % BucketSlots;
    bit in_stash = place >= NumBanks * BankRows * BucketSlots;
    if (in_stash) begin
      slot = place - NumBanks * BankRows * BucketSlots;
      word = stash_word(slot);
    end else begin
      word = slot_word(bank, row, slot);
    end
    entry = slot_entry(word, state);
    if (state == WordSingle) singles++;
    if (state == WordDouble) begin
      doubles++;
      bad.push_back('{stash: in_stash, bank: in_stash ? 0 : bank, row: in_stash ? 0 : row,
                      slot: slot, entry: entry_t'(word[EntryWidth-1:0])});
      continue;
    end
    if (!slot_used(entry)) continue;
    if (ref_model::ref_is_free(entry.policy_id)) begin
      note_error($sformatf("%s: %s slot %0d/%0d/%0d holds an entry of free policy %0d", what,
                           in_stash ? "stash" : "bank", bank, row, slot, entry.policy_id));
      continue;
    end
    if (!cache.exists(entry.policy_id)) begin
      ref_model::ref_expand(ref_model::ref_current(entry.policy_id).selector, expected);
      cache[entry.policy_id] = expected;
    end
    known = 1'b0;
    for (int unsigned k = 0; k < cache[entry.policy_id].size(); k++) begin
      if (cache[entry.policy_id][k].lens == entry.lens && cache[entry.policy_id][k].key == entry.key)
        known = 1'b1;
    end
    if (!known) begin
      note_error($sformatf("%s: %s slot %0d/%0d/%0d holds an entry that policy %0d does not have",
                           what, in_stash ? "stash" : "bank", bank, row, slot, entry.policy_id));
    end
  end
endfunction

// -----------------------------------------------------------------------------
// Bus server
// -----------------------------------------------------------------------------

static task automatic err_bus_call(input err_bus_t request, output int unsigned ticket);
  ticket = ++err_bus_tickets;
  request.ticket = ticket;
  err_bus_requests.push_back(request);
  wait (err_bus_served >= ticket);
endtask

static task automatic err_read(input logic [11:0] addr, output logic [31:0] data);
  err_bus_t request;
  int unsigned ticket;
  request.op = ErrBusRead;
  request.addr = addr;
  err_bus_call(request, ticket);
  data = err_read_data[ticket];
  err_read_data.delete(ticket);
endtask

// runs one command; the model checks the completion and the test may state the code
static task automatic err_command(input logic [7:0] opcode, input err_args_t args, input bit check_code,
                                  input code_e code, input string what, output cpl_t cpl);
  err_bus_t request;
  int unsigned ticket;
  request.op = ErrBusRun;
  request.opcode = opcode;
  request.args = args;
  request.check_code = check_code;
  request.code = code;
  request.what = what;
  err_bus_call(request, ticket);
  cpl = err_completions[ticket];
  err_completions.delete(ticket);
endtask

static task automatic expect_command(input logic [7:0] opcode, input err_args_t args, input code_e code,
                                     input string what);
  cpl_t cpl;
  err_command(opcode, args, 1'b1, code, what, cpl);
endtask

static task automatic bus_read(input logic [11:0] addr, output logic [31:0] data);
  logic [1:0] resp;
  host.read(addr, data, resp);
  if (resp !== RespOkay) note_error($sformatf("read of 0x%03x answered %b", addr, resp));
endtask

static task automatic bus_write(input logic [11:0] addr, input logic [31:0] data);
  logic [1:0] resp;
  host.write(addr, data, 4'hf, resp);
  if (resp !== RespOkay) note_error($sformatf("write of 0x%03x answered %b", addr, resp));
endtask

// Lookups accepted after the COMMIT completion was read must have used the new list.
static function automatic void err_tighten_versions(input longint unsigned seen_cycle);
  for (int unsigned channel = 0; channel < 2; channel++) begin
    for (int unsigned k = 0; k < in_flight[channel].size(); k++) begin
      if (in_flight[channel][k].accept_cycle > seen_cycle) in_flight[channel][k].oldest = ref_version;
    end
    for (int unsigned k = 0; k < unverified[channel].size(); k++) begin
      if (unverified[channel][k].accept_cycle > seen_cycle) unverified[channel][k].oldest = ref_version;
    end
  end
endfunction

static task automatic serve_command(input err_bus_t request, output cpl_t cpl);
  logic [5:0][31:0] entry;
  longint unsigned deadline;
  longint unsigned seen_cycle;
  cmd_t cmd;
  ref_counter_bound_t bound;
  string message;

  for (int unsigned word = 0; word < CmdArgWords; word++) begin
    if (request.args[word] !== err_staged[word]) begin
      bus_write(ErrAddrCmdArg0 + 12'(4 * word), request.args[word]);
      err_staged[word] = request.args[word];
    end
  end
  cmd.opcode = opcode_e'(request.opcode);
  cmd.tag = err_next_tag++;
  cmd.args = request.args;
  bound = ref_model::ref_counter_floor(request.args[0][PolicyIdWidth-1:0]);
  if (request.opcode == OP_COMMIT) ref_model::ref_note_commit_push();
  if (trace_commands) $display("cycle %0d: push %s", cycle, ref_model::op_text(cmd));
  bus_write(ErrAddrCmdPush, {cmd.tag, 8'h00, request.opcode});

  deadline = cycle + ErrCommandTimeout;
  forever begin
    bus_read(ErrAddrEvqHead0, entry[0]);
    seen_cycle = cycle;
    if (entry[0][31] && entry[0][30]) begin
      bus_read(ErrAddrEvqHead0 + 12'h8, entry[2]);
      if (entry[0][7:0] == EVENT_ECC_UNCORRECTABLE) begin
        ecc_events[entry[2]] = ecc_events.exists(entry[2]) ? ecc_events[entry[2]] + 1 : 1;
        bus_read(ErrAddrEvqHead0 + 12'hc, entry[3]);
        ecc_event_words.push_back('{table_id: entry[2], address: entry[3]});
      end else begin
        other_events++;
      end
      bus_write(ErrAddrEvqPop, 0);
      continue;
    end
    if (entry[0][31]) break;
    if (cycle > deadline) fail_now($sformatf("%s: no completion in %0d cycles", ref_model::op_text(cmd),
                                             ErrCommandTimeout));
  end
  for (int unsigned word = 1; word < 6; word++) bus_read(ErrAddrEvqHead0 + 12'(4 * word), entry[word]);
  bus_write(ErrAddrEvqPop, 0);

  cpl.code = code_e'(entry[0][23:16]);
  for (int unsigned word = 0; word < CplDataWords; word++) cpl.data[word] = entry[2+word];
  if (entry[0][7:0] !== cmd.opcode || entry[1] !== {16'h0, cmd.tag}) begin
    note_error($sformatf("completion head 0x%08x 0x%08x for %s", entry[0], entry[1], ref_model::op_text(cmd)));
  end
  for (int unsigned channel = 0; channel < 2; channel++) begin
    for (int unsigned k = 0; k < in_flight[channel].size(); k++) begin
      bound.packets_slack += 1;
      bound.bytes_slack += 64'(in_flight[channel][k].req.length);
    end
  end
  if (trace_commands) begin
    $display("cycle %0d: %s completed %s", cycle, ref_model::op_text(cmd), ref_model::code_text(cpl.code));
  end
  if (!err_model_off && !err_skip_model && !ref_model::ref_complete(cmd, cpl, bound, message)) begin
    note_error(message);
  end
  if (cmd.opcode == OP_COMMIT) err_tighten_versions(seen_cycle);
  if (cpl.code == CODE_TABLE_FULL && !err_allow_table_full && !err_model_off) begin
    note_error($sformatf("%s: TABLE_FULL with %0d entries held", ref_model::op_text(cmd), ref_model::ref_entries_held()));
  end
  if (request.check_code && cpl.code !== request.code) begin
    note_error($sformatf("%s: completion %s, expected %s", request.what, ref_model::code_text(cpl.code),
                         ref_model::code_text(request.code)));
  end
endtask

// -----------------------------------------------------------------------------
// Reset
// -----------------------------------------------------------------------------

static task automatic err_start();
  logic [31:0] status;
  longint unsigned deadline;
  longint unsigned started;
  err_resets_requested++;
  wait (err_resets_done == err_resets_requested);
  deadline = cycle + ErrSweepLimit;
  forever begin
    started = cycle;
    err_read(ErrAddrStatus, status);
    if (status[0]) break;
    sweep_running_until = started;
    if (cycle > deadline) fail_now("INIT_DONE not set after the sweep");
  end
endtask

// A COMMIT retires the old list after its completion, so the tables are only
// settled once BUSY has cleared.
static task automatic wait_idle(input longint unsigned limit = ErrCommandTimeout);
  logic [31:0] status;
  longint unsigned deadline = cycle + limit;
  do begin
    err_read(ErrAddrStatus, status);
    if (cycle > deadline) fail_now("BUSY still set");
  end while (status[1]);
endtask

// -----------------------------------------------------------------------------
// Lookups
// -----------------------------------------------------------------------------

static task automatic send_request(input int unsigned channel, input sel_req_t req);
  req.tag = err_next_lookup_tag[channel]++;
  if (channel == ChannelOut) ob_driver.send(req);
  else ib_driver.send(req);
endtask

// one lookup, checked by the scoreboard against the model
static task automatic err_lookup(input int unsigned channel, input sel_req_t req, output sel_res_t res);
  err_lookup_t request;
  request.channel = channel;
  request.req = req;
  request.ticket = ++err_lookup_tickets;
  err_lookup_requests.push_back(request);
  wait (err_lookup_served >= request.ticket);
  res = err_lookup_results[request.ticket];
  err_lookup_results.delete(request.ticket);
endtask

// a lookup whose outcome the test also states: ECC, or not ECC
static task automatic expect_ecc(input int unsigned channel, input sel_req_t req, input bit ecc,
                                 input string what);
  sel_res_t res;
  err_lookup(channel, req, res);
  if (ecc) begin
    check(!res.matched && res.reason == REASON_ECC && res.action == ACTION_DISCARD &&
          res.policy == 0 && res.sa == 0, $sformatf("%s: %s, expected ECC", what, result_text(res)));
  end else begin
    check(res.reason != REASON_ECC, $sformatf("%s: %s, expected no ECC", what, result_text(res)));
  end
endtask

// waits until every lookup sent has a checked result
static task automatic err_drain(input string what);
  longint unsigned deadline = cycle + 40000;
  while (ob_driver.backlog() != 0 || ib_driver.backlog() != 0 || in_flight[0].size() != 0 ||
         in_flight[1].size() != 0 || unverified[0].size() != 0 || unverified[1].size() != 0) begin
    @(posedge clk);
    if (cycle > deadline) fail_now($sformatf("%s: lookups not drained", what));
  end
endtask

// -----------------------------------------------------------------------------
// IPv4 addresses
// -----------------------------------------------------------------------------

// IPv4 addresses sit in the top 32 bits of the field. Policy bounds are zero-filled
// below them when low and one-filled when high, so the cover is the same in every build.

static function automatic logic [AddrWidth-1:0] v4_low(input logic [31:0] address);
  return AddrWidth'(address) << Ipv4Pad;
endfunction

static function automatic logic [AddrWidth-1:0] v4_high(input logic [31:0] address);
  return v4_low(address) | ~(AddrWidth'('1) << Ipv4Pad);
endfunction

static function automatic logic [31:0] v4_of(input logic [AddrWidth-1:0] address);
  return 32'(address >> Ipv4Pad);
endfunction

// Random bits below an IPv4 address of a request, none in gw4. Lookups must ignore them.
static function automatic logic [AddrWidth-1:0] v4_noise();
  logic [AddrWidth-1:0] noise = '0;
  for (int unsigned word = 0; word < Ipv4Pad / 32; word++) noise[32*word+:32] = random_word();
  return noise;
endfunction

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------

static function automatic bit err_chance(input int unsigned percent);
  return random_below(100) < percent;
endfunction

// A one-entry policy: one source and destination host, one protocol, one port each.
static function automatic ref_policy_t host_policy(input int unsigned id, input dir_e dir,
                                                   input logic [31:0] src, input logic [31:0] dst,
                                                   input logic [15:0] src_port, input logic [15:0] dst_port,
                                                   input int unsigned prio, input action_e action);
  ref_policy_t policy = '0;
  policy.present = 1'b1;
  policy.id = PolicyIdWidth'(id);
  policy.action = action;
  policy.prio = PrioWidth'(prio);
  policy.selector.dir = dir;
  policy.selector.vrf = VrfWidth'(3);
  policy.selector.family = FAMILY_IPV4;
  policy.selector.src_lo = v4_low(src);
  policy.selector.src_hi = v4_high(src);
  policy.selector.dst_lo = v4_low(dst);
  policy.selector.dst_hi = v4_high(dst);
  policy.selector.proto = 8'd17;
  policy.selector.src_port_lo = src_port;
  policy.selector.src_port_hi = src_port;
  policy.selector.dst_port_lo = dst_port;
  policy.selector.dst_port_hi = dst_port;
  return policy;
endfunction

// a policy of a few entries with ranges, drawn for the id
static function automatic ref_policy_t small_policy(input int unsigned id);
  ref_policy_t policy = '0;
  logic [31:0] base;
  logic [31:0] low;
  logic [31:0] high;
  policy.present = 1'b1;
  policy.id = PolicyIdWidth'(id);
  policy.action = err_chance(50) ? ACTION_BYPASS : ACTION_DISCARD;
  policy.prio = PrioWidth'(random_below(64));
  policy.selector.dir = dir_e'(random_below(2));
  policy.selector.vrf = VrfWidth'(random_below(2));
  policy.selector.family = FAMILY_IPV4;
  policy.selector.proto_any = err_chance(30);
  policy.selector.proto = err_chance(50) ? 8'd6 : 8'd17;
  base = {8'd10, 8'(random_below(4)), 16'(random_word())};
  low = err_chance(50) ? base : base & 32'hffff_ff00;
  high = err_chance(50) ? low : low | 32'hff;
  policy.selector.src_lo = v4_low(low);
  policy.selector.src_hi = v4_high(high);
  base = {8'd11, 8'(random_below(4)), 16'(random_word())};
  low = base & 32'hffff_fff0;
  high = low + 32'(random_below(16));
  policy.selector.dst_lo = v4_low(low);
  policy.selector.dst_hi = v4_high(high);
  policy.selector.src_port_lo = 0;
  policy.selector.src_port_hi = err_chance(50) ? 16'hffff : 16'd1023;
  policy.selector.dst_port_lo = 16'(random_below(2048));
  policy.selector.dst_port_hi = policy.selector.dst_port_lo + 16'(random_below(4));
  return policy;
endfunction

static function automatic err_args_t policy_args(input ref_policy_t policy);
  return ref_model::ref_encode_add(policy);
endfunction

static function automatic err_args_t err_id_args(input int unsigned id);
  err_args_t args = '0;
  args[0] = 32'(id);
  return args;
endfunction

static function automatic err_args_t err_modify_args(input int unsigned id, input int unsigned prio);
  err_args_t args = '0;
  args[0] = {1'b0, 1'b1, 2'b00, 16'h0, 12'(id)};
  args[1] = 32'(prio);
  return args;
endfunction

static function automatic err_args_t clear_args(input bit stash, input int unsigned bank,
                                                input int unsigned row, input int unsigned slot);
  err_args_t args = '0;
  args[0] = 32'(stash);
  args[1] = 32'(bank);
  args[2] = 32'(row);
  args[3] = 32'(slot);
  return args;
endfunction

// a request inside a policy, often on a bound
static function automatic sel_req_t request_in(input ref_policy_t policy);
  sel_req_t req = '0;
  selector_t sel = policy.selector;
  req.vrf = sel.vrf;
  req.family = sel.family;
  req.src_addr = v4_low(err_chance(30) ? v4_of(sel.src_lo) : v4_of(sel.src_lo) + random_below(
      v4_of(sel.src_hi) - v4_of(sel.src_lo) + 1));
  req.dst_addr = v4_low(err_chance(30) ? v4_of(sel.dst_hi) : v4_of(sel.dst_lo) + random_below(
      v4_of(sel.dst_hi) - v4_of(sel.dst_lo) + 1));
  req.src_addr |= v4_noise();
  req.dst_addr |= v4_noise();
  req.proto = sel.proto_any ? 8'(random_word()) : sel.proto;
  req.src_port = sel.src_port_lo + 16'(random_below(32'(sel.src_port_hi - sel.src_port_lo) + 1));
  req.dst_port = sel.dst_port_lo + 16'(random_below(32'(sel.dst_port_hi - sel.dst_port_lo) + 1));
  req.length = 16'(64 + random_below(1400));
  return req;
endfunction

// a request that matches an entry of a policy exactly
static function automatic sel_req_t request_for_entry(input ref_policy_t policy, input entry_t entry);
  sel_req_t req = request_in(policy);
  key_t key = entry.key;
  req.src_addr = key.src_addr | (AddrWidth'(random_word()) & ~addr_mask(entry.lens.src_len));
  req.dst_addr = key.dst_addr | (AddrWidth'(random_word()) & ~addr_mask(entry.lens.dst_len));
  req.src_port = key.src_port | (16'(random_word()) & ~port_mask(entry.lens.src_port_len));
  req.dst_port = key.dst_port | (16'(random_word()) & ~port_mask(entry.lens.dst_port_len));
  return req;
endfunction

// A request of no policy whose key lands in a given row of a bank, found by trying
// random keys, so that it reads that bucket and nothing else ties it to the error.
static function automatic sel_req_t request_in_row(input int unsigned bank, input int unsigned row,
                                                   input dir_e dir, output bit found);
  sel_req_t req = '0;
  found = 1'b0;
  for (int unsigned attempt = 0; attempt < 8 * BankRows; attempt++) begin
    req.vrf = VrfWidth'(3);
    req.family = FAMILY_IPV4;
    req.src_addr = v4_low({8'd172, 8'(random_word()), 16'(random_word())});
    req.dst_addr = v4_low({8'd192, 8'(random_word()), 16'(random_word())});
    req.proto = 8'd17;
    req.src_port = 16'(random_word());
    req.dst_port = 16'(random_word());
    req.length = 16'd100;
    if (ref_model::ref_bucket_row(bank, ref_model::ref_request_key(dir, req)) == row) begin
      found = 1'b1;
      return req;
    end
  end
  return req;
endfunction

static function automatic sel_req_t random_lookup(input int unsigned channel);
  sel_req_t req;
  if (ref_live_ids.size() == 0 || err_chance(15)) begin
    req = '0;
    req.vrf = VrfWidth'(random_below(4));
    req.src_addr = v4_low({8'd10, 8'(random_below(4)), 16'(random_word())}) | v4_noise();
    req.dst_addr = v4_low({8'd11, 8'(random_below(4)), 16'(random_word())}) | v4_noise();
    req.proto = err_chance(50) ? 8'd6 : 8'd17;
    req.src_port = 16'(random_word());
    req.dst_port = 16'(random_below(2048));
    req.length = 16'(random_word());
    return req;
  end
  req = request_in(ref_model::ref_current(ref_live_ids[random_below(ref_live_ids.size())]));
  if (channel == ChannelIn && err_chance(50)) req.owner_valid = 1'b1;
  return req;
endfunction

static task automatic random_lookups(input int unsigned count);
  for (int unsigned index = 0; index < count; index++) begin
    int unsigned channel = random_below(2);
    while ((channel == ChannelOut ? ob_driver.backlog() : ib_driver.backlog()) >= 4) @(posedge clk);
    send_request(channel, random_lookup(channel));
  end
endtask

// adds policies with ids from first, all checked by the model, and commits them
static task automatic add_policies(input int unsigned first, input int unsigned count);
  for (int unsigned id = first; id < first + count; id++) begin
    expect_command(OP_POLICY_ADD, policy_args(small_policy(id)), CODE_OK, "setup add");
  end
  expect_command(OP_COMMIT, '0, CODE_OK, "setup commit");
endtask

// The model's bucket hash against the examples of the specification, with the tuples
// and seeds after reset. Only gw4 and gw46 have examples, so the quarter-size builds
// check nothing here.
static function automatic void check_hash_rows(input sel_req_t req, input logic [NumBanks-1:0][7:0] rows,
                                               input string what);
  int unsigned row;
  for (int unsigned bank = 0; bank < NumBanks; bank++) begin
    row = ref_model::ref_bucket_row(bank, ref_model::ref_request_key(DIR_OUT, req));
    check(row == rows[bank], $sformatf(
          "model bucket hash gives row %02x in bank %0d for the %s, expected %02x", row, bank,
          what, rows[bank]));
  end
endfunction

static function automatic void check_model_hash();
  localparam logic [NumBanks-1:0][7:0] RowsGw4 = {
    8'hcb, 8'hea, 8'h45, 8'h52, 8'hf8, 8'h33, 8'h64, 8'h1f,
    8'h96, 8'h4b, 8'h8b, 8'hd1, 8'h5a, 8'h82, 8'h51, 8'h33
  };
  localparam logic [NumBanks-1:0][7:0] RowsGw46 = {
    8'h24, 8'h54, 8'h04, 8'h28, 8'h30, 8'h7d, 8'h12, 8'h5b,
    8'h6e, 8'h19, 8'h1a, 8'h7d, 8'h0e, 8'h5e, 8'h2c, 8'h75
  };
  localparam logic [NumBanks-1:0][7:0] RowsGw46Ipv6 = {
    8'h6c, 8'h58, 8'h51, 8'h72, 8'h54, 8'h54, 8'h5c, 8'h40,
    8'h09, 8'h57, 8'h73, 8'h22, 8'h77, 8'h7c, 8'h0b, 8'h08
  };
  sel_req_t req = '0;
  req.vrf = 5;
  req.family = FAMILY_IPV4;
  req.src_addr = v4_low(32'hc0a8_0101);
  req.dst_addr = v4_low(32'h0a00_0001);
  req.proto = 8'd17;
  req.src_port = 16'd500;
  req.dst_port = 16'd4500;
  if (AddrWidth == 32 && BankRowWidth == 8) begin
    check_hash_rows(req, RowsGw4, "IPv4 example");
  end else if (AddrWidth == 128 && BankRowWidth == 7) begin
    check_hash_rows(req, RowsGw46, "IPv4 example");
    req.family = FAMILY_IPV6;
    req.src_addr = AddrWidth'(128'h2001_0db8_0000_0000_0000_0000_0000_0001);
    req.dst_addr = AddrWidth'(128'h2001_0db8_0000_0001_0000_0000_0000_0002);
    check_hash_rows(req, RowsGw46Ipv6, "IPv6 example");
  end
endfunction

static function automatic string place_text(input err_place_t place);
  return place.stash ? $sformatf("stash slot %0d", place.slot) :
      $sformatf("bank %0d row %0d slot %0d", place.bank, place.row, place.slot);
endfunction

static function automatic void report_events();
  foreach (ecc_events[table_id]) begin
    $display("ECC_UNCORRECTABLE events for table %0d: %0d", table_id, ecc_events[table_id]);
  end
  if (other_events != 0) $display("other events: %0d", other_events);
endfunction
