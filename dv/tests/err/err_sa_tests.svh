// SA hash and SA state errors: check verdicts, commit responses and allocations

// The SA hash of the specification, on the packed key zero-extended to a multiple of 4.
static function automatic int unsigned sad_row(input int unsigned way, input sa_key_t key);
  logic [SadHashWidth-1:0] state = SadHashWidth'(key);
  logic [SadHashWidth-1:0] round_key;
  logic [SadRowWidth-1:0] row = '0;
  for (int unsigned round = 0; round < 3; round++) begin
    if (round != 0) begin
      state = state ^ ((state >> 11) | (state << (SadHashWidth - 11))) ^
          ((state >> 22) | (state << (SadHashWidth - 22))) ^
          ((state >> 47) | (state << (SadHashWidth - 47))) ^
          ((state >> 55) | (state << (SadHashWidth - 55)));
    end
    if (round < 2) begin
      for (int unsigned i = 0; i < SadHashWidth; i++) round_key[i] = SadSeeds[way][(i+23*round)%64];
      state ^= round_key;
    end
    for (int unsigned nibble = 0; nibble < SadHashWidth / 4; nibble++) begin
      state[4*nibble+:4] = HashSbox[4*state[4*nibble+:4]+:4];
    end
  end
  for (int unsigned i = 0; i < SadHashWidth; i++) row[i%SadRowWidth] ^= state[i];
  return int'(row);
endfunction

// The buckets of the example key (VRF 5, 10.0.0.1, SPI 0x1000) in each build
static function automatic int unsigned sad_example_row(input int unsigned way);
  if (AddrWidth == 32) return SadRows == 2048 ? (way == 0 ? 'h711 : 'h0d7) : (way == 0 ? 'h1a3 : 'h123);
  return SadRows == 2048 ? (way == 0 ? 'h52b : 'h320) : (way == 0 ? 'h1fd : 'h09d);
endfunction

// Backdoor of the SA hash: both copies of a way hold every row.
static function automatic logic [SadWordWidth-1:0] sad_word(input int unsigned way, input int unsigned row);
  return way == 0 ? dut.u_sad.g_way[0].u_ram.u_copy0.g_array.mem_q[row] :
      dut.u_sad.g_way[1].u_ram.u_copy0.g_array.mem_q[row];
endfunction

static task automatic inject_sad(input int unsigned way, input int unsigned row, input int unsigned slot);
  logic [SadWordWidth-1:0] word;
  int unsigned first;
  int unsigned second;
  pick_bits(SadSlotWidth, 0, SadSlotData, first, second);
  @(negedge clk);
  word = sad_word(way, row);
  word[slot*SadSlotWidth+first]  = !word[slot*SadSlotWidth+first];
  word[slot*SadSlotWidth+second] = !word[slot*SadSlotWidth+second];
  if (way == 0) begin
    dut.u_sad.g_way[0].u_ram.u_copy0.g_array.mem_q[row] = word;
    dut.u_sad.g_way[0].u_ram.u_copy1.g_array.mem_q[row] = word;
  end else begin
    dut.u_sad.g_way[1].u_ram.u_copy0.g_array.mem_q[row] = word;
    dut.u_sad.g_way[1].u_ram.u_copy1.g_array.mem_q[row] = word;
  end
  @(posedge clk);
endtask

static task automatic inject_master(input int unsigned index);
  logic [MasterWidth-1:0] word = dut.u_seq.u_update.u_master.g_array.mem_q[index];
  int unsigned first;
  int unsigned second;
  check(word_state(1024'(word[MasterLowData+sme_ecc_pkg::secded_parity_width(MasterLowData)-1:0]), MasterLowData) == WordClean,
        "the lowest code word of the SA state row is not clean");
  pick_bits(MasterWidth, 0, MasterLowData, first, second);
  @(negedge clk);
  word = dut.u_seq.u_update.u_master.g_array.mem_q[index];
  word[first] = !word[first];
  word[second] = !word[second];
  dut.u_seq.u_update.u_master.g_array.mem_q[index] = word;
  @(posedge clk);
endtask

static task automatic inject_replica(input int unsigned index);
  logic [ReplicaWidth-1:0] word = dut.u_seq.u_check.u_replica.g_array.mem_q[index];
  int unsigned first;
  int unsigned second;
  check(word_state(1024'(word[ReplicaLowData+sme_ecc_pkg::secded_parity_width(ReplicaLowData)-1:0]), ReplicaLowData) == WordClean,
        "the lowest code word of the SA check replica row is not clean");
  pick_bits(ReplicaWidth, 0, ReplicaLowData, first, second);
  @(negedge clk);
  word = dut.u_seq.u_check.u_replica.g_array.mem_q[index];
  word[first] = !word[first];
  word[second] = !word[second];
  dut.u_seq.u_check.u_replica.g_array.mem_q[index] = word;
  @(posedge clk);
endtask

// -----------------------------------------------------------------------------
// Stimulus and checks without the model
// -----------------------------------------------------------------------------

static function automatic sa_key_t key_of(input int unsigned vrf, input logic [31:0] dst,
                                          input logic [31:0] spi);
  sa_key_t key = '0;
  key.vrf = VrfWidth'(vrf);
  key.family = FAMILY_IPV4;
  key.dst_addr = v4_low(dst);
  key.spi = spi;
  return key;
endfunction

static function automatic err_args_t inbound_args(input int unsigned index, input sa_key_t key);
  err_args_t args = '0;
  args[0] = {14'h0, 1'b1, 1'b1, 2'b0, 14'(index)};
  args[1] = key.spi;
  args[2] = 32'(key.vrf);
  args[3] = {8'h0, 8'h01, 4'h0, 12'(index)};
  for (int unsigned word = 0; word < AddrWidth / 32; word++) begin
    args[4+word] = key.dst_addr[AddrWidth-1-32*word-:32];
  end
  return args;
endfunction

static function automatic err_args_t outbound_args(input int unsigned index);
  err_args_t args = '0;
  args[0] = {14'h0, 1'b1, 1'b0, 2'b0, 14'(index)};
  return args;
endfunction

static task automatic add_sa_handle(input err_args_t args, output sa_handle_t handle, input string what);
  cpl_t cpl;
  err_command(OP_SA_ADD, args, 1'b1, CODE_OK, what, cpl);
  handle = cpl.data[0][SaIndexWidth+SaGenWidth-1:0];
endtask

static task automatic sa_check(input sa_key_t key, input logic [31:0] seq_low, output sa_res_t res);
  sa_req_t req = '0;
  logic [TagWidth-1:0] tag = err_next_check_tag++;
  longint unsigned deadline = cycle + ErrLookupTimeout;
  req.tag = tag;
  req.vrf = key.vrf;
  req.family = key.family;
  req.dst_addr = key.dst_addr;
  req.spi = key.spi;
  req.seq_low = seq_low;
  sa_watched[tag] = 1'b1;
  sa_driver.send(req);
  while (!sa_verified.exists(tag)) begin
    @(posedge clk);
    if (cycle > deadline) fail_now($sformatf("SA check tag 0x%04x: no verdict", tag));
  end
  res = sa_verified[tag];
  sa_verified.delete(tag);
endtask

static task automatic expect_verdict(input sa_key_t key, input logic [31:0] seq_low, input verdict_e verdict,
                                     input string what);
  sa_res_t res;
  sa_check(key, seq_low, res);
  check(res.verdict == verdict, $sformatf("%s: %s, expected %s", what, sa_result_text(res),
                                          verdict.name()));
endtask

static task automatic sa_commit(input sa_handle_t handle, input logic [63:0] seq,
                                output commit_status_e status);
  commit_req_t req = '0;
  longint unsigned deadline = cycle + ErrLookupTimeout;
  req.tag = err_next_commit_tag++;
  req.sa = handle;
  req.seq = seq;
  req.icv_ok = 1'b1;
  req.length = 16'd100;
  commit_watched[req.tag] = 1'b1;
  crypto.inject(req);
  while (!commit_verified.exists(req.tag)) begin
    @(posedge clk);
    if (cycle > deadline) fail_now($sformatf("commit tag 0x%04x: no response", req.tag));
  end
  status = commit_verified[req.tag];
  commit_verified.delete(req.tag);
endtask

static task automatic expect_commit_status(input sa_handle_t handle, input logic [63:0] seq,
                                           input commit_status_e status, input string what);
  commit_status_e seen;
  sa_commit(handle, seq, seen);
  check(seen == status, $sformatf("%s: commit answered %s, expected %s", what, seen.name(),
                                  status.name()));
endtask

static task automatic outbound_lookup(input int unsigned vrf, output sel_res_t res);
  sel_req_t req = '0;
  logic [TagWidth-1:0] tag = err_next_lookup_tag[ChannelOut];
  longint unsigned deadline = cycle + ErrLookupTimeout;
  req.vrf = VrfWidth'(vrf);
  req.src_addr = v4_low(32'h0a00_0001);
  req.dst_addr = v4_low(32'h0b00_0001);
  req.proto = 8'd17;
  req.length = 16'd100;
  send_request(ChannelOut, req);
  while (!sa_test_results.exists(tag)) begin
    @(posedge clk);
    if (cycle > deadline) fail_now($sformatf("lookup tag 0x%04x: no result", tag));
  end
  res = sa_test_results[tag];
  sa_test_results.delete(tag);
endtask

static task automatic sa_test_start();
  err_model_off = 1'b1;
  crypto.auto_hold = 1'b0;
  err_start();
  expect_command(OP_ENGINE_SYNC, '0, CODE_OK, "ENGINE_SYNC");
endtask

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------

static task automatic test_sa_hash();
  sa_key_t key = key_of(5, 32'h0a00_0001, 32'h0000_1000);
  sa_key_t other;
  sa_handle_t handle;
  int unsigned rows[SadWays];
  int unsigned bad_way = SadWays;
  int unsigned bad_slot = 0;
  logic [SadWordWidth-1:0] words[SadWays];
  word_state_e state;
  cpl_t cpl;

  // the example of the specification checks the hash here
  rows[0] = sad_row(0, key);
  rows[1] = sad_row(1, key);
  if (rows[0] != sad_example_row(0) || rows[1] != sad_example_row(1)) begin
    fail_now($sformatf("testbench SA hash gives rows %03x %03x for the example, expected %03x %03x",
                       rows[0], rows[1], sad_example_row(0), sad_example_row(1)));
  end

  sa_test_start();
  words[0] = sad_word(0, rows[0]);
  words[1] = sad_word(1, rows[1]);
  add_sa_handle(inbound_args(10, key), handle, "inbound SA");
  for (int unsigned way = 0; way < SadWays; way++) begin
    logic [SadWordWidth-1:0] now = sad_word(way, rows[way]);
    for (int unsigned slot = 0; slot < SadSlots; slot++) begin
      if (now[slot*SadSlotWidth+:SadSlotWidth] != words[way][slot*SadSlotWidth+:SadSlotWidth]) begin
        bad_way = way;
        bad_slot = slot;
        void'(decode_word(1024'(now[slot*SadSlotWidth+:SadSlotWidth]), SadSlotData, state));
        check(state == WordClean, "the new SA hash slot is not one clean code word");
      end
    end
  end
  if (bad_way == SadWays) fail_now("SA_ADD wrote neither bucket of its key");

  expect_verdict(key, 1, VERDICT_PASS, "check before the error");
  inject_sad(bad_way, rows[bad_way], bad_slot);
  $display("cycle %0d: double error in SA hash way %0d row %03x slot %0d", cycle, bad_way,
           rows[bad_way], bad_slot);
  expect_verdict(key, 2, VERDICT_ERROR, "check of the key in the bad slot");

  // another key that shares the bad bucket, held nowhere
  do begin
    other = key_of(5, 32'h0a00_0001, random_word());
  end while (sad_row(bad_way, other) != rows[bad_way]);
  expect_verdict(other, 1, VERDICT_ERROR, "check of an absent key sharing the bad bucket");
  err_command(OP_SA_ADD, inbound_args(11, other), 1'b0, CODE_OK, "add into the bad bucket", cpl);
  check(cpl.code != CODE_OK, "SA_ADD of a key whose bucket holds an uncorrectable slot was taken");
  $display("SA_ADD into the bad bucket completed %s", ref_model::code_text(cpl.code));

  // a key with neither bucket bad is not affected
  do begin
    other = key_of(6, 32'h0a00_0002, random_word());
  end while (sad_row(0, other) == rows[0] || sad_row(1, other) == rows[1]);
  expect_verdict(other, 1, VERDICT_NO_SA, "check of an unrelated key");

  // commits do not read the SA hash
  expect_commit_status(handle, 1, COMMIT_OK, "commit on the SA of the bad slot");
  report_events();
endtask

static task automatic test_sa_state();
  sa_key_t key_a = key_of(7, 32'hc633_6401, 32'h0000_2001);
  sa_key_t key_c = key_of(7, 32'hc633_6401, 32'h0000_2003);
  sa_handle_t sa_a;
  sa_handle_t sa_b;
  sa_handle_t sa_c;
  ref_policy_t policy;
  sel_res_t res;
  err_args_t args;
  cpl_t cpl;

  sa_test_start();
  add_sa_handle(inbound_args(20, key_a), sa_a, "inbound SA A");
  add_sa_handle(outbound_args(21), sa_b, "outbound SA B");
  add_sa_handle(inbound_args(22, key_c), sa_c, "inbound SA C");
  policy = '0;
  policy.present = 1'b1;
  policy.id = 30;
  policy.action = ACTION_PROTECT;
  policy.sa = sa_b;
  policy.selector.dir = DIR_OUT;
  policy.selector.vrf = 9;
  policy.selector.src_hi = '1;
  policy.selector.dst_hi = '1;
  policy.selector.proto_any = 1'b1;
  policy.selector.src_port_hi = '1;
  policy.selector.dst_port_hi = '1;
  expect_command(OP_POLICY_ADD, policy_args(policy), CODE_OK, "protect policy");
  expect_command(OP_COMMIT, '0, CODE_OK, "commit");

  // all three work before the errors
  outbound_lookup(9, res);
  check(res.matched && res.reason == REASON_MATCH && res.sa == sa_b && res.seq == 1,
        $sformatf("allocation before the error: %s", result_text(res)));
  expect_verdict(key_a, 1, VERDICT_PASS, "check of A");
  expect_commit_status(sa_a, 1, COMMIT_OK, "commit of A");
  expect_verdict(key_c, 1, VERDICT_PASS, "check of C");

  // state row of the inbound SA A: commits answer ERROR and commands ECC_ERROR
  inject_master(20);
  $display("cycle %0d: double error in the SA state row of A", cycle);
  expect_commit_status(sa_a, 2, COMMIT_ERROR, "commit of A with a bad state row");
  args = '0;
  args[0] = 32'(sa_a);
  expect_command(OP_SA_READ, args, CODE_ECC_ERROR, "SA_READ of A");
  expect_command(OP_SA_MODIFY, args, CODE_ECC_ERROR, "SA_MODIFY of A");

  // state row of the outbound SA B: the allocation answers SA_ERROR
  inject_master(21);
  $display("cycle %0d: double error in the SA state row of B", cycle);
  outbound_lookup(9, res);
  check(res.matched && res.reason == REASON_SA_ERROR && res.action == ACTION_DISCARD &&
        res.policy.id == 30 && res.sa == sa_b && res.seq == 0,
        $sformatf("allocation with a bad state row: %s", result_text(res)));
  outbound_lookup(9, res);
  check(res.reason == REASON_SA_ERROR || res.reason == REASON_SA_STOPPED,
        $sformatf("allocation after SA_ERROR: %s", result_text(res)));
  $display("allocation after SA_ERROR: %s", res.reason.name());

  // check replica row of C: checks answer ERROR
  inject_replica(22);
  $display("cycle %0d: double error in the check replica row of C", cycle);
  expect_verdict(key_c, 2, VERDICT_ERROR, "check of C with a bad replica row");
  report_events();
endtask
