// Reset in mid-traffic, the first cycle after reset and the initialization sweep

static task automatic test_reset_traffic();
  logic [1:0] resp;
  logic [31:0] data;
  longint unsigned done_cycle;
  evq_words_t entry;

  start_dut();
  host.max_delay = 3;

  for (int round = 0; round < 4; round++) begin
    // state the reset has to clear
    reg_write(AddrScratch, random_word());
    reg_write(AddrIrqEnable, 32'h7);
    for (int unsigned word = 0; word < NumArgs; word++) reg_write(arg_addr(word), random_word());
    repeat (20 + random_below(100)) push_expect(OP_NOP, 16'(random_word()));

    // Keep a push and a register read open while the reset hits, and assert it
    // between clock edges because the reset is asynchronous.
    fork
      while (rst_n) bus_push(random_simple_opcode(), 16'(random_word()), resp);
      while (rst_n) bus_read(12'(random_below(64) * 4), data, resp);
      begin
        repeat (random_below(300)) @(posedge clk);
        #1 rst_n = 1'b0;
        repeat (2 + random_below(10)) @(posedge clk);
        rst_n <= 1'b1;
      end
    join

    expect_reg(AddrStatus, 0, $sformatf("STATUS right after reset %0d", round));
    check_reset_values($sformatf("after reset %0d", round));
    wait_init_done(done_cycle);
    repeat (1000) @(posedge clk);
    expect_evq_empty($sformatf("no stale completion after reset %0d", round));
    expect_reg(AddrCmdqLevel, 0, $sformatf("CMDQ_LEVEL after reset %0d", round));
    expect_status(32'h1 << StatusInitDone, $sformatf("STATUS after reset %0d", round));

    push_expect(OP_NOP, 16'(16'hc000 + round));
    expect_completion(OP_NOP, 16'(16'hc000 + round), CODE_OK, $sformatf(
                      "first NOP after reset %0d", round), entry);
    expect_evq_empty($sformatf("after the NOP of round %0d", round));
  end
endtask

static task automatic test_axi_first_cycle();
  logic [1:0] push_resp;
  logic [1:0] status_resp;
  logic [31:0] data;
  longint unsigned release_cycle;
  longint unsigned address_cycle;
  longint unsigned done_cycle;
  evq_words_t entry;

  host.max_delay = 0;

  // a write and a read valid from the cycle in which the reset releases
  reset_dut();
  release_cycle = cycle;
  fork
    bus_write(AddrScratch, 32'h1234_5678, 4'hf, push_resp);
    bus_read(AddrId, data, status_resp);
    begin
      do @(negedge clk); while (!(awvalid && awready));
      address_cycle = cycle;
    end
  join
  $display("first write and read done %0d cycles after the reset, AW taken after %0d",
           cycle - release_cycle, address_cycle - release_cycle);
  check(push_resp === RespOkay, $sformatf("first write answered %b", push_resp));
  check(status_resp === RespOkay, $sformatf("first read answered %b", status_resp));
  check(data === ExpectedId, $sformatf("first read of ID gave 0x%08x", data));
  check(cycle - release_cycle <= 16, $sformatf(
        "first write and read took %0d cycles", cycle - release_cycle));
  expect_reg(AddrScratch, 32'h1234_5678, "SCRATCH written in the first cycle");

  // the same with a push and a STATUS read
  reset_dut();
  fork
    bus_push(OP_NOP, 16'h00f1, push_resp);
    bus_read(AddrStatus, data, status_resp);
  join
  check(push_resp === RespOkay, $sformatf("push in the first cycle answered %b", push_resp));
  check(status_resp === RespOkay && data === 0, $sformatf(
        "STATUS read in the first cycle gave 0x%08x, response %b", data, status_resp));
  wait_init_done(done_cycle);
  expect_completion(OP_NOP, 16'h00f1, CODE_OK, "NOP pushed in the first cycle", entry);
  expect_evq_empty("after the first-cycle NOP");
endtask

static task automatic test_init_commands();
  localparam int unsigned Count = 5;
  logic [7:0] opcodes[Count];
  logic [7:0] codes[Count];
  logic [31:0] status;
  logic [31:0] evq_level;
  logic [31:0] cmdq_level;
  longint unsigned deadline;
  evq_words_t entry;

  opcodes = '{OP_NOP, 8'h0a, OP_SA_READ, OP_COMMIT, OP_NOP};
  codes   = '{CODE_OK, CODE_BAD_OPCODE, CODE_STALE_HANDLE, CODE_OK, CODE_OK};

  reset_dut();
  foreach (opcodes[index]) begin
    push_expect(opcodes[index], 16'(16'h0f00 + index));
    expect_reg(AddrCmdqLevel, index + 1, "CMDQ_LEVEL right after a push during the sweep");
  end
  reg_read(AddrStatus, status);
  if (status[StatusInitDone]) fail_now("the sweep ended before the pushes, nothing was shown");
  check(status === 0, $sformatf("STATUS 0x%08x during the sweep", status));

  // Nothing may run or complete before INIT_DONE. Each STATUS read follows the level
  // reads, so INIT_DONE still clear there means it was clear at the level reads too.
  deadline = cycle + SweepLimit;
  forever begin
    reg_read(AddrCmdqLevel, cmdq_level);
    reg_read(AddrEvqLevel, evq_level);
    reg_read(AddrStatus, status);
    if (status[StatusInitDone]) break;
    check(evq_level == 0, $sformatf("EVQ_LEVEL %0d before INIT_DONE", evq_level));
    check(cmdq_level == Count, $sformatf(
          "CMDQ_LEVEL %0d before INIT_DONE, %0d pushed", cmdq_level, Count));
    check(!status[StatusBusy], "STATUS.BUSY before INIT_DONE");
    if (cycle > deadline) fail_now("INIT_DONE never set");
  end

  foreach (opcodes[index]) begin
    expect_completion(opcodes[index], 16'(16'h0f00 + index), codes[index], $sformatf(
                      "command %0d pushed during the sweep", index), entry);
  end
  expect_evq_empty("after the commands pushed during the sweep");
  expect_status(32'h1 << StatusInitDone, "STATUS after the commands");
endtask

// -----------------------------------------------------------------------------
// Channel readiness during reset and the sweep
// -----------------------------------------------------------------------------

static function automatic sel_req_t lookup(input logic [15:0] tag);
  sel_req_t request = '0;
  request.tag = tag;
  request.vrf = 12'd5;
  request.src_addr = ipv4_address(32'h0a00_0001);
  request.dst_addr = ipv4_address(32'h0b00_0001);
  request.proto = 8'd17;
  request.src_port = 16'd5000;
  request.dst_port = 16'd500;
  request.length = 16'd64;
  return request;
endfunction

// Raises one lookup on each selector channel during the reset and polls STATUS.
// A STATUS read issued after an acceptance must not show INIT_DONE clear, and the
// lookups must be taken within a few cycles of the read that shows it set.
static task automatic ready_round(input int unsigned round, input bit cut_sweep);
  logic [31:0] status;
  longint unsigned issue_cycle;
  longint unsigned done_cycle = 0;
  longint unsigned release_cycle;
  longint unsigned deadline;
  int unsigned ob_before;
  int unsigned ib_before;

  @(posedge clk);
  rst_n <= 1'b0;

  // cleared between edges so the drop of the last round's valids cannot race the new ones
  @(negedge clk);
  ob_accepted = 1'b0;
  ib_accepted = 1'b0;
  @(posedge clk);
  ob_direct_req <= lookup(16'(16'h0b00 + round));
  ib_direct_req <= lookup(16'(16'h1b00 + round));
  ob_direct_valid <= 1'b1;
  ib_direct_valid <= 1'b1;
  repeat (8) @(posedge clk);
  rst_n <= 1'b1;
  release_cycle = cycle;
  ob_before = ob_results;
  ib_before = ib_results;

  // a second reset in the middle of the sweep starts it again
  if (cut_sweep) begin
    repeat (BankRows / 2) @(posedge clk);
    check(!ob_accepted && !ib_accepted, "lookup accepted half-way through the sweep");
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle;
  end

  deadline = cycle + SweepLimit;
  forever begin
    issue_cycle = cycle;
    reg_read(AddrStatus, status);
    if (status[StatusInitDone]) begin
      done_cycle = cycle;
      break;
    end
    check(!(ob_accepted && ob_accept_cycle < issue_cycle), $sformatf(
          "outbound lookup accepted at cycle %0d, INIT_DONE still clear at cycle %0d",
          ob_accept_cycle,
          issue_cycle
          ));
    check(!(ib_accepted && ib_accept_cycle < issue_cycle), $sformatf(
          "inbound lookup accepted at cycle %0d, INIT_DONE still clear at cycle %0d",
          ib_accept_cycle,
          issue_cycle
          ));
    if (cycle > deadline) fail_now("INIT_DONE never set");
  end

  deadline = cycle + 4 * LookupLatency;
  while ((ob_results == ob_before || ib_results == ib_before) && cycle < deadline) @(posedge clk);
  $display("round %0d: INIT_DONE read %0d cycles after the reset, lookups taken after %0d and %0d",
           round, done_cycle - release_cycle, ob_accept_cycle - release_cycle,
           ib_accept_cycle - release_cycle);
  check(ob_accepted && ob_accept_cycle <= done_cycle + 8, $sformatf(
        "outbound lookup not taken by cycle %0d, INIT_DONE read at %0d", cycle, done_cycle));
  check(ib_accepted && ib_accept_cycle <= done_cycle + 8, $sformatf(
        "inbound lookup not taken by cycle %0d, INIT_DONE read at %0d", cycle, done_cycle));

  // the channel monitor checks the tags
  check(ob_results == ob_before + 1 && ib_results == ib_before + 1, $sformatf(
        "%0d outbound and %0d inbound results for one lookup each",
        ob_results - ob_before,
        ib_results - ib_before
        ));
endtask

// A lookup taken a few cycles before a reset must not produce a result. The reset
// at the start of the next round clears the channel monitor, which then flags any
// result as one without a request.
static task automatic lookup_before_reset();
  longint unsigned deadline;

  @(negedge clk);
  ob_accepted = 1'b0;
  ib_accepted = 1'b0;
  @(posedge clk);
  ob_direct_req <= lookup(16'h0bee);
  ib_direct_req <= lookup(16'h1bee);
  ob_direct_valid <= 1'b1;
  ib_direct_valid <= 1'b1;
  deadline = cycle + 64;
  while (!(ob_accepted && ib_accepted) && cycle < deadline) @(posedge clk);
  check(ob_accepted && ib_accepted, "lookups not taken after the sweep");
  repeat (4) @(posedge clk);
endtask

static task automatic test_ready_init();
  direct_requests = 1'b1;
  ready_test_on = 1'b1;
  sa_hold_valid = 1'b1;
  ready_round(0, 1'b0);
  lookup_before_reset();
  ready_round(1, 1'b1);
  ready_test_on = 1'b0;
endtask

// The staging words are copied at the push. Both commands wait for the sweep while
// the words are rewritten, so a queue that kept a pointer would run them wrongly.
static task automatic test_push_capture();
  cmd_args_t good;
  cmd_args_t bad;
  logic [31:0] status;
  evq_words_t entry;

  good = policy_args(12'd20, ACTION_DISCARD);
  bad = good;
  bad[0][17:16] = 2'd3;

  reset_dut();
  push_args(OP_POLICY_ADD, 16'h0f20, good);
  reg_write(arg_addr(0), bad[0]);
  push_expect(OP_POLICY_ADD, 16'h0f21);
  reg_write(arg_addr(0), good[0]);
  reg_write(arg_addr(6), 32'hffff_ffff);
  reg_read(AddrStatus, status);
  if (status[StatusInitDone]) fail_now("the sweep ended before the pushes, nothing was shown");

  expect_completion(OP_POLICY_ADD, 16'h0f20, CODE_OK, "add pushed with good words", entry);
  expect_completion(OP_POLICY_ADD, 16'h0f21, CODE_BAD_FIELD, "add pushed with action 3", entry);
  expect_reg(arg_addr(6), 32'hffff_ffff, "CMD_ARG6 keeps its last write");
  run_command(OP_ABORT, 16'h0f22, '0, CODE_OK, "ABORT", entry);
  expect_status(32'h1 << StatusInitDone, "STATUS at the end");
endtask
