// Outbound sequence numbers at the end of their space

localparam int unsigned SeqStateBits = $bits(sme_seq_pkg::sa_state_t);
localparam int unsigned SeqStateCode = SeqStateBits + sme_ecc_pkg::secded_parity_width(SeqStateBits);
localparam int unsigned SeqHeadBits = $bits(sme_seq_pkg::sa_replica_head_t);
localparam int unsigned SeqHeadCode = SeqHeadBits + sme_ecc_pkg::secded_parity_width(SeqHeadBits);

localparam logic [63:0] SeqPlainLast = 64'h0000_0000_ffff_ffff;
localparam logic [63:0] SeqExtendedLast = 64'hffff_ffff_ffff_ffff;

localparam int unsigned SeqPlainSa = 40;
localparam int unsigned SeqExtendedSa = 41;
localparam int unsigned SeqFullSa = 42;

// -----------------------------------------------------------------------------
// Backdoor
// -----------------------------------------------------------------------------

// An op in any stage of the update pipeline may write its row back, and a waiting
// command or event op will read it soon.
// The ops behind the write stage still have their writes in the master's write tree.
static function automatic bit seq_row_busy(input int unsigned index);
  logic [SaRowWidth-1:0] row = SaRowWidth'(index);
  bit landing = 1'b0;
  for (int unsigned entry = 0; entry < $bits(dut.u_seq.u_update.history_valid_q); entry++) begin
    if (dut.u_seq.u_update.history_valid_q[entry] &&
        dut.u_seq.u_update.history_row_q[entry] == row) begin
      landing = 1'b1;
    end
  end
  return dut.u_seq.u_update.read_q.valid && dut.u_seq.u_update.read_q.index == row ||
      dut.u_seq.u_update.fetch_q.valid && dut.u_seq.u_update.fetch_q.index == row ||
      dut.u_seq.u_update.ram_q.valid && dut.u_seq.u_update.ram_q.index == row ||
      dut.u_seq.u_update.decode_q.valid && dut.u_seq.u_update.decode_q.index == row ||
      dut.u_seq.u_update.compute_q.valid && dut.u_seq.u_update.compute_q.index == row ||
      dut.u_seq.u_update.write_q.valid && dut.u_seq.u_update.write_q.index == row || landing ||
      dut.u_seq.u_update.command_full_q || dut.u_seq.u_update.event_waiting;
endfunction

// data in the low bits, check bits above, as decode_word reads them
static function automatic logic [1023:0] seq_encode(input logic [1023:0] data, input int unsigned data_width);
  logic [sme_ecc_pkg::SecdedMaxParityWidth-1:0] parity = '0;
  logic [1023:0] word = '0;
  if (!code_columns.exists(data_width)) begin
    code_columns[data_width] = sme_ecc_pkg::secded_columns(data_width);
  end
  for (int unsigned bit_index = 0; bit_index < data_width; bit_index++) begin
    word[bit_index] = data[bit_index];
    if (data[bit_index]) parity ^= code_columns[data_width][bit_index];
  end
  for (int unsigned row = 0; row < sme_ecc_pkg::secded_parity_width(data_width); row++) begin
    word[data_width+row] = parity[row];
  end
  return word;
endfunction

// New SA state and replica rows holding the number, or a message why not. The state
// row's first code word holds the number, the replica head's top its copy, which the
// scrubber and the SA commands write from the state row. The window words stay.
static function automatic string seq_row_rewrite(input logic [63:0] number,
                                                 inout logic [MasterWidth-1:0] master,
                                                 inout logic [ReplicaWidth-1:0] replica);
  word_state_e status;
  logic [1023:0] data;
  logic [1023:0] code;
  sme_seq_pkg::sa_state_t state;
  sme_seq_pkg::sa_replica_head_t head;

  data = decode_word(1024'(master[SeqStateCode-1:0]), SeqStateBits, status);
  if (status != WordClean) return "the SA state row is not clean";
  if (seq_encode(data, SeqStateBits) != 1024'(master[SeqStateCode-1:0])) begin
    return "the testbench encoder does not give the SA state row's check bits";
  end
  state = sme_seq_pkg::sa_state_t'(data[SeqStateBits-1:0]);
  if (!state.valid || state.dir != DIR_OUT) return "the row holds no outbound SA in use";
  state.seq = number;
  code = seq_encode(1024'(state), SeqStateBits);
  master[SeqStateCode-1:0] = code[SeqStateCode-1:0];

  data = decode_word(1024'(replica[SeqHeadCode-1:0]), SeqHeadBits, status);
  if (status != WordClean) return "the SA check replica row is not clean";
  if (seq_encode(data, SeqHeadBits) != 1024'(replica[SeqHeadCode-1:0])) begin
    return "the testbench encoder does not give the replica row's check bits";
  end
  head = sme_seq_pkg::sa_replica_head_t'(data[SeqHeadBits-1:0]);
  if (head.valid || head.gen != state.gen || head.esn != state.esn) begin
    return "the replica row does not mirror the outbound SA";
  end
  head.top = number;
  code = seq_encode(1024'(head), SeqHeadBits);
  replica[SeqHeadCode-1:0] = code[SeqHeadCode-1:0];
  return "";
endfunction

// SA_READ of page 0
static function automatic err_args_t read_args(input sa_handle_t handle);
  err_args_t args = '0;
  args[0] = 32'(handle);
  return args;
endfunction

// Testbench backdoor: no command or register sets an SA's last issued number, and
// reaching 2^32-1 through the ports takes 2^32 allocations. The row is written while
// no lookup is in flight. The model and the crypto engine model, which checks that
// each SA's numbers run on by one, are told the same number.
static task automatic set_last_number(input sa_handle_t handle, input logic [63:0] number);
  cpl_t cpl;
  err_drain("before the backdoor write");
  seq_write_index = handle.index;
  seq_write_number = number;
  seq_writes_requested++;
  wait (seq_writes_done == seq_writes_requested);
  if (seq_write_message != "") fail_now($sformatf("SA %0d: %s", handle.index, seq_write_message));
  if (!ref_model::ref_sa_set_last_number(handle, number)) begin
    fail_now($sformatf("the model refused the last number of SA %0d/%0d", handle.index, handle.gen));
  end
  crypto.last_issued[handle] = number;
  @(posedge clk);

  err_command(OP_SA_READ, read_args(handle), 1'b1, CODE_OK, "SA_READ after the backdoor", cpl);
  check({cpl.data[3], cpl.data[2]} == number, $sformatf(
        "SA %0d: SA_READ shows last number 0x%08x_%08x after the backdoor, expected 0x%016x",
        handle.index, cpl.data[3], cpl.data[2], number));
endtask

// -----------------------------------------------------------------------------
// Stimulus and checks
// -----------------------------------------------------------------------------

// an outbound protect policy matching every IPv4 packet of its VRF
static function automatic ref_policy_t seq_policy(input int unsigned id, input int unsigned vrf,
                                                  input sa_handle_t handle);
  ref_policy_t policy = '0;
  policy.present = 1'b1;
  policy.id = PolicyIdWidth'(id);
  policy.action = ACTION_PROTECT;
  policy.prio = PrioWidth'(id);
  policy.sa = handle;
  policy.selector.dir = DIR_OUT;
  policy.selector.vrf = VrfWidth'(vrf);
  policy.selector.family = FAMILY_IPV4;
  policy.selector.src_lo = v4_low(32'h0);
  policy.selector.src_hi = v4_high(32'hffff_ffff);
  policy.selector.dst_lo = v4_low(32'h0);
  policy.selector.dst_hi = v4_high(32'hffff_ffff);
  policy.selector.proto_any = 1'b1;
  policy.selector.src_port_hi = '1;
  policy.selector.dst_port_hi = '1;
  return policy;
endfunction

static function automatic sel_req_t seq_request(input int unsigned vrf);
  sel_req_t req = '0;
  req.vrf = VrfWidth'(vrf);
  req.family = FAMILY_IPV4;
  req.src_addr = v4_low(32'hc0a8_0000 | 32'(random_below(65536))) | v4_noise();
  req.dst_addr = v4_low(32'h0a00_0000 | 32'(random_below(65536))) | v4_noise();
  req.proto = 8'(random_word());
  req.src_port = 16'(random_word());
  req.dst_port = 16'(random_word());
  req.length = 16'(64 + random_below(1400));
  return req;
endfunction

static task automatic expect_number(input int unsigned vrf, input int unsigned policy_id,
                                    input sa_handle_t handle, input logic [63:0] number);
  sel_res_t res;
  err_lookup(ChannelOut, seq_request(vrf), res);
  check(res.matched && res.reason == REASON_MATCH && res.action == ACTION_PROTECT &&
        res.policy.id == PolicyIdWidth'(policy_id) && res.sa == handle && res.seq == number,
        $sformatf("SA %0d: %s, expected protect with number 0x%016x", handle.index,
                  result_text(res), number));
endtask

static task automatic expect_stopped(input int unsigned vrf, input int unsigned policy_id,
                                     input sa_handle_t handle, input string what);
  sel_res_t res;
  err_lookup(ChannelOut, seq_request(vrf), res);
  if (res.reason == REASON_MATCH && res.seq <= 1) begin
    note_error($sformatf("SA %0d, %s: the number wrapped to %0d", handle.index, what, res.seq));
  end
  check(res.matched && res.reason == REASON_SA_STOPPED && res.action == ACTION_DISCARD &&
        res.policy.id == PolicyIdWidth'(policy_id) && res.sa == handle && res.seq == 0,
        $sformatf("SA %0d, %s: %s, expected SA_STOPPED", handle.index, what, result_text(res)));
endtask

// Reads the queue after the answers have had time to post, and tells the model of
// every limit event. Only a completion whose command was served here could be left
// in the queue, and none is.
static task automatic expect_exhausted_events(input sa_handle_t handle, input int unsigned count,
                                              input string what);
  err_entry_t entries[$];
  evt_t entry;
  repeat (100) @(posedge clk);
  take_queue(entries);
  foreach (entries[k]) begin
    $display("%s: queue entry %s", what, entry_text(entries[k]));
    if (entries[k][0][31:30] == 2'b11) begin
      entry = '0;
      entry.kind = event_e'(entries[k][0][7:0]);
      for (int unsigned word = 0; word < CplDataWords; word++) entry.data[word] = entries[k][2+word];
      ref_model::ref_sa_event_seen(entry);
    end
  end
  check(count_events(entries, EVENT_SA_SEQ_EXHAUSTED, 32'(handle), 0, 1'b0) == count,
        $sformatf("%s: %0d SA_SEQ_EXHAUSTED events for SA %0d/%0d, expected %0d", what,
                  count_events(entries, EVENT_SA_SEQ_EXHAUSTED, 32'(handle), 0, 1'b0),
                  handle.index, handle.gen, count));
  check(entries.size() == count, $sformatf("%s: %0d queue entries, expected %0d", what,
                                           entries.size(), count));
endtask

static task automatic expect_last_number(input sa_handle_t handle, input logic [63:0] number,
                                         input bit stopped, input string what);
  cpl_t cpl;
  err_command(OP_SA_READ, read_args(handle), 1'b1, CODE_OK, what, cpl);
  check({cpl.data[3], cpl.data[2]} == number && cpl.data[0][28] == stopped, $sformatf(
        "%s: SA_READ shows last number 0x%08x_%08x and stopped %0d, expected 0x%016x and %0d",
        what, cpl.data[3], cpl.data[2], cpl.data[0][28], number, stopped));
endtask

// -----------------------------------------------------------------------------
// Test
// -----------------------------------------------------------------------------

static task automatic test_seq_end();
  err_args_t args;
  sa_handle_t plain;
  sa_handle_t extended;
  sa_handle_t full;
  string text;

  err_start();
  expect_command(OP_ENGINE_SYNC, '0, CODE_OK, "ENGINE_SYNC");
  args = outbound_args(SeqPlainSa);
  args[0][17] = 1'b0;
  add_sa_handle(args, plain, "outbound SA without ESN");
  add_sa_handle(outbound_args(SeqExtendedSa), extended, "outbound SA with ESN");
  add_sa_handle(outbound_args(SeqFullSa), full, "second outbound SA with ESN");
  expect_command(OP_POLICY_ADD, policy_args(seq_policy(1, 1, plain)), CODE_OK, "policy of SA 40");
  expect_command(OP_POLICY_ADD, policy_args(seq_policy(2, 2, extended)), CODE_OK, "policy of SA 41");
  expect_command(OP_POLICY_ADD, policy_args(seq_policy(3, 3, full)), CODE_OK, "policy of SA 42");
  expect_command(OP_COMMIT, '0, CODE_OK, "commit the protect policies");
  wait_idle();
  ob_sink.ready_percent = 100;

  // plain numbers
  expect_number(1, 1, plain, 1);
  set_last_number(plain, SeqPlainLast - 3);
  expect_number(1, 1, plain, SeqPlainLast - 2);
  expect_number(1, 1, plain, SeqPlainLast - 1);
  expect_number(1, 1, plain, SeqPlainLast);
  expect_stopped(1, 1, plain, "the request past 2^32-1");
  expect_exhausted_events(plain, 1, "after the request past 2^32-1");
  for (int unsigned k = 0; k < 3; k++) expect_stopped(1, 1, plain, "a later request");
  expect_exhausted_events(plain, 0, "after the later requests");
  expect_last_number(plain, SeqPlainLast, 1'b1, "SA_READ of the exhausted SA");

  // extended numbers across 2^32
  expect_number(2, 2, extended, 1);
  set_last_number(extended, SeqPlainLast - 2);
  expect_number(2, 2, extended, SeqPlainLast - 1);
  expect_number(2, 2, extended, SeqPlainLast);
  expect_number(2, 2, extended, SeqPlainLast + 1);
  expect_number(2, 2, extended, SeqPlainLast + 2);
  expect_exhausted_events(extended, 0, "after the high word became 1");
  expect_last_number(extended, SeqPlainLast + 2, 1'b0, "SA_READ of the ESN SA past 2^32");

  // extended numbers to the end
  expect_number(3, 3, full, 1);
  set_last_number(full, SeqExtendedLast - 2);
  expect_number(3, 3, full, SeqExtendedLast - 1);
  expect_number(3, 3, full, SeqExtendedLast);
  expect_stopped(3, 3, full, "the request past 2^64-1");
  expect_exhausted_events(full, 1, "after the request past 2^64-1");
  for (int unsigned k = 0; k < 3; k++) expect_stopped(3, 3, full, "a later request");
  expect_exhausted_events(full, 0, "after the later ESN requests");
  expect_last_number(full, SeqExtendedLast, 1'b1, "SA_READ of the exhausted ESN SA");

  // the end
  err_drain("end of test");
  check(other_events == 0, $sformatf("%0d events read while a command waited", other_events));
  expect_register(ErrAddrEventDrops, 0, "EVENT_DROPS");
  text = ref_model::ref_sa_events_owed_text();
  if (text != "") note_error({"limit events the model raised and the block did not post: ", text});
  text = ref_model::ref_sa_events_unexpected();
  if (text != "") note_error({"events the model did not raise, or read twice: ", text});
  $display("%0d cycles, %0d outbound results checked by the model", cycle, checked[ChannelOut]);
endtask
