// Unit testbench of sme_csr, with an AXI4-Lite host, stand-ins for sme_ins, sme_seq_cmd and the
// error log, and an event source
`timescale 1ns / 1ps

module tb_csr;
  import sme_pkg::*;
  import sme_cfg_pkg::*;

  localparam longint unsigned WatchdogCycles = 600000;
  localparam int unsigned PollLimit = 5000;

  // ---------------------------------------------------------------------------
  // Register map, as software sees it
  // ---------------------------------------------------------------------------

  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrConfig = 12'h004;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrIrqStatus = 12'h010;
  localparam logic [11:0] AddrIrqEnable = 12'h014;
  localparam logic [11:0] AddrCmdqLevel = 12'h018;
  localparam logic [11:0] AddrEvqLevel = 12'h01C;
  localparam logic [11:0] AddrEventDrops = 12'h020;
  localparam logic [11:0] AddrScratch = 12'h024;
  localparam logic [11:0] AddrCmdArg0 = 12'h040;
  localparam logic [11:0] AddrCmdPush = 12'h0A0;
  localparam logic [11:0] AddrEvqHead0 = 12'h0C0;
  localparam logic [11:0] AddrEvqPop = 12'h0E0;
  localparam logic [11:0] AddrLogLevel = 12'h100;
  localparam logic [11:0] AddrLogFull = 12'h104;
  localparam logic [11:0] AddrLogClear = 12'h108;
  localparam logic [11:0] AddrReportDrops = 12'h10C;
  localparam logic [11:0] AddrLogInfo0 = 12'h180;
  localparam logic [11:0] AddrLogAddr0 = 12'h184;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  localparam logic [31:0] StatusInitDone = 32'h1;
  localparam logic [31:0] StatusBusy = 32'h2;
  localparam logic [31:0] StatusCmdOverflow = 32'h4;
  localparam logic [31:0] StatusEpoch = 32'h8;
  localparam logic [31:0] StatusBatchFailed = 32'h10;
  localparam logic [31:0] IrqEvqNonempty = 32'h1;
  localparam logic [31:0] IrqCmdOverflow = 32'h2;
  localparam logic [31:0] IrqEventDropped = 32'h4;

  localparam int unsigned QueueDepth = 64;
  localparam int unsigned EventLimit = 63;
  localparam int unsigned LogEntries = 16;

  // ---------------------------------------------------------------------------
  // Clock, reset and the design
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  logic          awvalid;
  logic          awready;
  logic   [11:0] awaddr;
  logic   [ 2:0] awprot;
  logic          wvalid;
  logic          wready;
  logic   [31:0] wdata;
  logic   [ 3:0] wstrb;
  logic          bvalid;
  logic          bready;
  logic   [ 1:0] bresp;
  logic          arvalid;
  logic          arready;
  logic   [11:0] araddr;
  logic   [ 2:0] arprot;
  logic          rvalid;
  logic          rready;
  logic   [31:0] rdata;
  logic   [ 1:0] rresp;

  logic          cmd_valid;
  logic          cmd_ready;
  cmd_t          cmd;
  logic          cpl_valid;
  cpl_t          cpl;
  logic          stage_refused;
  logic          sa_cmd_valid;
  logic          sa_cmd_ready;
  cmd_t          sa_cmd;
  logic          sa_cpl_valid;
  cpl_t          sa_cpl;
  logic          evt_valid;
  evt_t          evt;
  logic          evt_ready;
  logic          evt_taken;
  logic          log_turn;
  logic          init_done;
  logic          epoch;
  logic          batch_failed;
  logic          busy;
  logic          irq;

  logic          log_clear;
  logic   [ 3:0] log_read_index;
  logic          log_read_valid;
  table_e        log_read_table;
  logic   [31:0] log_read_address;
  logic   [15:0] log_read_count;
  logic   [ 4:0] log_level;
  logic   [31:0] log_full;
  logic   [ReportingUnits-1:0][ReportDropWidth-1:0] report_drops;

  sme_csr u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .s_axi_awvalid_i   (awvalid),
      .s_axi_awready_o   (awready),
      .s_axi_awaddr_i    (awaddr),
      .s_axi_awprot_i    (awprot),
      .s_axi_wvalid_i    (wvalid),
      .s_axi_wready_o    (wready),
      .s_axi_wdata_i     (wdata),
      .s_axi_wstrb_i     (wstrb),
      .s_axi_bvalid_o    (bvalid),
      .s_axi_bready_i    (bready),
      .s_axi_bresp_o     (bresp),
      .s_axi_arvalid_i   (arvalid),
      .s_axi_arready_o   (arready),
      .s_axi_araddr_i    (araddr),
      .s_axi_arprot_i    (arprot),
      .s_axi_rvalid_o    (rvalid),
      .s_axi_rready_i    (rready),
      .s_axi_rdata_o     (rdata),
      .s_axi_rresp_o     (rresp),
      .cmd_valid_o       (cmd_valid),
      .cmd_ready_i       (cmd_ready),
      .cmd_o             (cmd),
      .cpl_valid_i       (cpl_valid),
      .cpl_i             (cpl),
      .stage_refused_o   (stage_refused),
      .sa_cmd_valid_o    (sa_cmd_valid),
      .sa_cmd_ready_i    (sa_cmd_ready),
      .sa_cmd_o          (sa_cmd),
      .sa_cpl_valid_i    (sa_cpl_valid),
      .sa_cpl_i          (sa_cpl),
      .limit_evt_valid_i (evt_valid),
      .limit_evt_i       (evt),
      .limit_evt_ready_o (evt_ready),
      .log_evt_valid_i   (1'b0),
      .log_evt_i         ('0),
      .log_evt_turn_o    (log_turn),
      .log_clear_o       (log_clear),
      .log_read_index_o  (log_read_index),
      .log_read_valid_i  (log_read_valid),
      .log_read_table_i  (log_read_table),
      .log_read_address_i(log_read_address),
      .log_read_count_i  (log_read_count),
      .log_level_i       (log_level),
      .log_full_i        (log_full),
      .report_drops_i    (report_drops),
      .init_done_i       (init_done),
      .epoch_i           (epoch),
      .batch_failed_i    (batch_failed),
      .busy_i            (busy),
      .irq_o             (irq)
  );

  // ---------------------------------------------------------------------------
  // Random numbers, the same in every simulator for one seed
  // ---------------------------------------------------------------------------

  logic [31:0] rng_state;

  function automatic logic [31:0] random_word();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return random_word() % limit;
  endfunction

  // ---------------------------------------------------------------------------
  // Verdicts
  // ---------------------------------------------------------------------------

  string test_name;
  bit test_failed;
  string first_reason;
  int unsigned tests_failed;
  longint unsigned test_start;

  function automatic void check(input bit condition, input string reason);
    if (!condition) begin
      if (!test_failed) begin
        first_reason = reason;
      end
      test_failed = 1'b1;
      $display("  [%0d] check failed in %s: %s", cycle, test_name, reason);
    end
  endfunction

  task automatic begin_test(input string name);
    test_name = name;
    test_failed = 1'b0;
    first_reason = "";
    test_start = cycle;
  endtask

  task automatic end_test();
    if (test_failed) begin
      $display("FAIL %s: %s", test_name, first_reason);
      tests_failed++;
    end else begin
      $display("PASS %s", test_name);
    end
  endtask

  initial begin
    wait (cycle == WatchdogCycles);
    $display("FAIL %s: watchdog expired after %0d cycles", test_name, WatchdogCycles);
    $fatal(1, "watchdog");
  end

  // ---------------------------------------------------------------------------
  // Reference model of the command checks, from the command tables
  // ---------------------------------------------------------------------------

  function automatic logic [7:0] model_code(input cmd_t command, output bit forward,
                                            output bit staging, output bit to_sa);
    /* verilator no_inline_task */
    logic [CmdArgWords-1:0][31:0] a;
    logic [7:0] opcode;
    bit id_bad;
    bit action_bad;
    bit ranges_bad;
    bit sa_index_bad;
    bit sa_handle_bad;
    logic [7:0] code;

    a = command.args;
    opcode = command.opcode;
    id_bad = 32'(a[0][11:0]) >= NumPolicies;
    action_bad = a[0][17:16] == 2'd3;
    ranges_bad = a[6] > a[10] || a[14] > a[18] || a[4][15:0] > a[4][31:16] ||
        a[5][15:0] > a[5][31:16];
    sa_index_bad = 32'(a[0][13:0]) >= NumSas;
    sa_handle_bad = 32'(a[0][21:8]) >= NumSas;
    staging = opcode inside {8'h01, 8'h02, 8'h03};
    to_sa = opcode inside {[8'h10 : 8'h14]};
    forward = 1'b0;
    code = 8'h00;

    case (opcode)
      8'h00: code = 8'h00;
      8'h01: begin
        if (id_bad) code = 8'h03;
        else if (action_bad || a[0][21] || ranges_bad) code = 8'h02;
        else forward = 1'b1;
      end
      8'h02: begin
        if (id_bad) code = 8'h03;
        else forward = 1'b1;
      end
      8'h03: begin
        if (id_bad) code = 8'h03;
        else if (action_bad || a[0][30:28] == 3'b000) code = 8'h02;
        else forward = 1'b1;
      end
      8'h04, 8'h05: forward = 1'b1;
      8'h06: begin
        if (a[1][7:0] > 8'd32 || a[1][15:8] > 8'd32 || a[1][20:16] > 5'd16 || a[1][28:24] > 5'd16)
          code = 8'h02;
        else forward = 1'b1;
      end
      8'h07, 8'h08: begin
        if (id_bad) code = 8'h03;
        else forward = 1'b1;
      end
      8'h09: begin
        if (a[0][2:1] == 2'd3) code = 8'h02;
        else if (a[0][2:1] != 2'd0) begin
          if (32'(a[1][11:0]) >= NumPolicies) code = 8'h02;
          else forward = 1'b1;
        end
        else if (a[0][0] ? a[3] > 32'd63 : (a[2] >= BankRows || a[3] > 32'd3)) code = 8'h02;
        else forward = 1'b1;
      end
      8'h10: begin
        if (sa_index_bad) code = 8'h03;
        else if (a[0][16] && a[2][16] && !DualStack) code = 8'h02;
        else forward = 1'b1;
      end
      8'h11, 8'h12, 8'h14: begin
        if (sa_handle_bad) code = 8'h03;
        else forward = 1'b1;
      end
      8'h13: forward = 1'b1;
      default: code = 8'h01;
    endcase
    return code;
  endfunction

  // The stand-in answers with a code and data taken from ARG19 to ARG23, so every forwarded
  // command has a known completion.
  function automatic cpl_t ins_answer(input cmd_t command);
    cpl_t answer;
    logic [3:0] pick;
    pick = command.args[23][3:0];
    case (pick)
      4'd8: answer.code = CODE_ID_IN_USE;
      4'd9: answer.code = CODE_NO_POLICY;
      4'd10: answer.code = CODE_TOO_MANY_ENTRIES;
      4'd11: answer.code = CODE_TABLE_FULL;
      4'd12: answer.code = CODE_BATCH_FAILED;
      4'd13: answer.code = CODE_TABLES_NOT_EMPTY;
      4'd14: answer.code = CODE_ECC_ERROR;
      4'd15: answer.code = CODE_NOT_POISONED;
      default: answer.code = CODE_OK;
    endcase
    answer.data[0] = command.args[19] ^ {16'h0, command.tag};
    answer.data[1] = command.args[20];
    answer.data[2] = command.args[21];
    answer.data[3] = command.args[22] ^ {24'h0, command.opcode};
    return answer;
  endfunction

  // ---------------------------------------------------------------------------
  // Expectations
  // ---------------------------------------------------------------------------

  int unsigned evt_percent;
  bit evt_manual;

  cmd_t ins_expected[$];
  cmd_t sa_expected[$];
  evq_entry_t cpl_expected[$];
  evq_entry_t evt_expected[$];
  logic [23:0] refused_expected[$];
  logic [CmdArgWords-1:0][31:0] staged_args;
  int unsigned events_dropped;
  int unsigned events_offered;
  bit pop_in_flight;

  task automatic clear_expectations();
    ins_expected.delete();
    sa_expected.delete();
    cpl_expected.delete();
    evt_expected.delete();
    refused_expected.delete();
    staged_args = '0;
    events_dropped = 0;
    events_offered = 0;
    pop_in_flight = 1'b0;
  endtask

  function automatic void expect_command(input cmd_t command);
    bit forward;
    bit staging;
    bit to_sa;
    logic [7:0] code;
    evq_entry_t entry;
    cpl_t answer;

    code = model_code(command, forward, staging, to_sa);
    entry = '0;
    entry.kind = command.opcode;
    entry.tag = command.tag;
    if (forward) begin
      answer = ins_answer(command);
      entry.code = answer.code;
      entry.data = answer.data;
      if (to_sa) sa_expected.push_back(command);
      else ins_expected.push_back(command);
    end else begin
      entry.code = code;
      if (staging) refused_expected.push_back({command.opcode, command.tag});
    end
    cpl_expected.push_back(entry);
  endfunction

  // ---------------------------------------------------------------------------
  // AXI4-Lite host
  // ---------------------------------------------------------------------------

  int unsigned axi_max_delay;
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned ar_count;
  int unsigned r_count;

  initial begin
    awvalid = 1'b0;
    awaddr  = '0;
    awprot  = '0;
    wvalid  = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    bready  = 1'b0;
    arvalid = 1'b0;
    araddr  = '0;
    arprot  = '0;
    rready  = 1'b0;
  end

  task automatic axi_idle();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b0;
  endtask

  localparam logic [1:0] RespLost = 2'b11;

  // One write and one read server. A caller posts its request and waits until the server is
  // done. A reset ends the transaction in flight, which then answers RespLost.
  bit write_request;
  logic [11:0] write_addr;
  logic [31:0] write_data;
  logic [3:0] write_strb;
  int unsigned write_order;
  logic [1:0] write_resp;
  bit read_request;
  logic [11:0] read_addr;
  logic [31:0] read_data;
  logic [1:0] read_resp;

  // order: 0 address first, 1 data first, 2 together, anything else random
  task automatic write_transaction();
    int unsigned mode;
    int unsigned aw_wait;
    int unsigned w_wait;
    int unsigned b_wait;

    mode = write_order < 3 ? write_order : below(3);
    aw_wait = below(axi_max_delay + 1);
    w_wait = aw_wait;
    if (mode == 0) w_wait = aw_wait + 1 + below(axi_max_delay + 1);
    if (mode == 1) begin
      w_wait  = below(axi_max_delay + 1);
      aw_wait = w_wait + 1 + below(axi_max_delay + 1);
    end
    b_wait = below(axi_max_delay + 1);

    fork
      begin
        repeat (aw_wait) @(negedge clk);
        awvalid = 1'b1;
        awaddr  = write_addr;
        awprot  = 3'(random_word());
        do @(posedge clk); while (!awready);
        @(negedge clk);
        awvalid = 1'b0;
        awaddr  = 12'(random_word());
      end
      begin
        repeat (w_wait) @(negedge clk);
        wvalid = 1'b1;
        wdata  = write_data;
        wstrb  = write_strb;
        do @(posedge clk); while (!wready);
        @(negedge clk);
        wvalid = 1'b0;
        wdata  = random_word();
      end
      begin
        repeat (b_wait) @(negedge clk);
        bready = 1'b1;
        do @(posedge clk); while (!bvalid);
        write_resp = bresp;
        @(negedge clk);
        bready = 1'b0;
      end
    join
  endtask

  task automatic read_transaction();
    int unsigned ar_wait;
    int unsigned r_wait;

    ar_wait = below(axi_max_delay + 1);
    r_wait  = below(axi_max_delay + 1);
    fork
      begin
        repeat (ar_wait) @(negedge clk);
        arvalid = 1'b1;
        araddr  = read_addr;
        arprot  = 3'(random_word());
        do @(posedge clk); while (!arready);
        @(negedge clk);
        arvalid = 1'b0;
        araddr  = 12'(random_word());
      end
      begin
        repeat (r_wait) @(negedge clk);
        rready = 1'b1;
        do @(posedge clk); while (!rvalid);
        read_data = rdata;
        read_resp = rresp;
        @(negedge clk);
        rready = 1'b0;
      end
    join
  endtask

  initial begin
    write_request = 1'b0;
    forever begin
      wait (write_request);
      fork
        write_transaction();
        wait (!rst_n);
      join_any
      disable fork;
      awvalid = 1'b0;
      wvalid = 1'b0;
      bready = 1'b0;
      write_request = 1'b0;
    end
  end

  initial begin
    read_request = 1'b0;
    forever begin
      wait (read_request);
      fork
        read_transaction();
        wait (!rst_n);
      join_any
      disable fork;
      arvalid = 1'b0;
      rready = 1'b0;
      read_request = 1'b0;
    end
  end

  task automatic axi_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp, input int unsigned order = 3);
    wait (!write_request);
    write_addr = addr;
    write_data = data;
    write_strb = strb;
    write_order = order;
    write_resp = RespLost;
    write_request = 1'b1;
    wait (!write_request);
    resp = write_resp;
  endtask

  task automatic axi_read(input logic [11:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    wait (!read_request);
    read_addr = addr;
    read_data = 'x;
    read_resp = RespLost;
    read_request = 1'b1;
    wait (!read_request);
    data = read_data;
    resp = read_resp;
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hf);
    logic [1:0] resp;
    axi_write(addr, data, strb, resp);
    check(resp == RespOkay, $sformatf("write of 0x%03x answered %0d", addr, resp));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axi_read(addr, data, resp);
    check(resp == RespOkay, $sformatf("read of 0x%03x answered %0d", addr, resp));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value, input string what,
                            input logic [31:0] mask = '1);
    logic [31:0] data;
    reg_read(addr, data);
    check((data & mask) == (value & mask), $sformatf(
          "%s: 0x%03x read 0x%08x, expected 0x%08x under mask 0x%08x", what, addr, data, value, mask
          ));
  endtask

  // Handshake counts: no response before its request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      if (awvalid && awready) aw_count <= aw_count + 1;
      if (wvalid && wready) w_count <= w_count + 1;
      if (arvalid && arready) ar_count <= ar_count + 1;
      if (bvalid) begin
        check(b_count < aw_count && b_count < w_count, "write response before both halves");
      end
      if (rvalid) begin
        check(r_count < ar_count, "read response before its address");
      end
      if (bvalid && bready) b_count <= b_count + 1;
      if (rvalid && rready) r_count <= r_count + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Commands and queue entries
  // ---------------------------------------------------------------------------

  task automatic push_command(input cmd_t command, output logic [1:0] resp);
    for (int unsigned a = 0; a < CmdArgWords; a++) begin
      if (command.args[a] != staged_args[a]) begin
        reg_write(AddrCmdArg0 + 12'(4 * a), command.args[a]);
        staged_args[a] = command.args[a];
      end
    end
    axi_write(AddrCmdPush, {command.tag, 8'h00, command.opcode}, 4'hf, resp);
    if (resp == RespOkay) begin
      expect_command(command);
    end
  endtask

  task automatic push_ok(input cmd_t command);
    logic [1:0] resp;
    push_command(command, resp);
    check(resp == RespOkay, $sformatf(
          "push of opcode 0x%02x tag 0x%04x answered %0d", command.opcode, command.tag, resp));
  endtask

  function automatic cmd_t make_command(input logic [7:0] opcode, input logic [15:0] tag);
    cmd_t command;
    command = '0;
    command.opcode = opcode_e'(opcode);
    command.tag = tag;
    command.args = staged_args;
    return command;
  endfunction

  task automatic read_head(output evq_entry_t entry, output bit valid);
    logic [5:0][31:0] words;
    words = '0;
    reg_read(AddrEvqHead0, words[0]);
    valid = words[0][31];
    if (valid) begin
      for (int unsigned w = 1; w < 6; w++) begin
        reg_read(AddrEvqHead0 + 12'(4 * w), words[w]);
      end
    end else begin
      check(words[0] == '0, $sformatf("empty EVQ_HEAD0 reads 0x%08x", words[0]));
    end
    entry = '0;
    entry.is_event = words[0][30];
    entry.code = words[0][23:16];
    entry.kind = words[0][7:0];
    entry.tag = words[1][15:0];
    for (int unsigned w = 0; w < CplDataWords; w++) entry.data[w] = words[2+w];
    if (valid) begin
      check(words[0][29:24] == '0 && words[0][15:8] == '0 && words[1][31:16] == '0, $sformatf(
            "reserved bits of the head set: 0x%08x 0x%08x", words[0], words[1]));
      check(!entry.is_event || (entry.code == '0 && entry.tag == '0),
            "event entry with a code or tag");
    end
  endtask

  task automatic pop_entry();
    pop_in_flight = 1'b1;
    reg_write(AddrEvqPop, random_word());
    pop_in_flight = 1'b0;
  endtask

  function automatic string entry_text(input evq_entry_t entry);
    /* verilator no_inline_task */
    return $sformatf(
        "%s kind 0x%02x code 0x%02x tag 0x%04x data %08x %08x %08x %08x",
        entry.is_event ? "event" : "completion",
        entry.kind,
        entry.code,
        entry.tag,
        entry.data[0],
        entry.data[1],
        entry.data[2],
        entry.data[3]
    );
  endfunction

  // Reads the head, checks it against the oldest expected entry of its kind, and pops it
  task automatic take_entry(output bit got);
    evq_entry_t entry;
    evq_entry_t expected;
    bit valid;
    read_head(entry, valid);
    got = valid;
    if (!valid) return;
    if (entry.is_event) begin
      check(evt_expected.size() > 0, {"unexpected ", entry_text(entry)});
      if (evt_expected.size() > 0) begin
        expected = evt_expected[0];
        check(entry == expected, {"got ", entry_text(entry), ", expected ", entry_text(expected)});
      end
    end else begin
      check(cpl_expected.size() > 0, {"unexpected ", entry_text(entry)});
      if (cpl_expected.size() > 0) begin
        expected = cpl_expected[0];
        check(entry == expected, {"got ", entry_text(entry), ", expected ", entry_text(expected)});
      end
    end
    pop_entry();
    if (entry.is_event && evt_expected.size() > 0) void'(evt_expected.pop_front());
    if (!entry.is_event && cpl_expected.size() > 0) void'(cpl_expected.pop_front());
  endtask

  // Takes entries until every expected completion and event is seen
  task automatic drain(input string what);
    bit got;
    int unsigned idle_polls;
    idle_polls = 0;
    while ((cpl_expected.size() > 0 || evt_expected.size() > 0) && idle_polls < PollLimit) begin
      take_entry(got);
      idle_polls = got ? 0 : idle_polls + 1;
    end
    check(cpl_expected.size() == 0 && evt_expected.size() == 0, $sformatf(
          "%s: %0d completions and %0d events never came",
          what,
          cpl_expected.size(),
          evt_expected.size()
          ));
    check(ins_expected.size() == 0, $sformatf(
          "%s: %0d commands never reached sme_ins", what, ins_expected.size()));
    check(sa_expected.size() == 0, $sformatf(
          "%s: %0d commands never reached sme_seq_cmd", what, sa_expected.size()));
    check(refused_expected.size() == 0, $sformatf(
          "%s: %0d refused staging commands not signalled", what, refused_expected.size()));
    if (evt_percent == 0 && !evt_valid) begin
      for (int unsigned w = 0; w < 6; w++) begin
        expect_reg(AddrEvqHead0 + 12'(4 * w), 0, $sformatf("%s, empty EVQ_HEAD%0d", what, w));
      end
    end
  endtask

  task automatic wait_level(input logic [6:0] level, input string what);
    logic [31:0] data;
    int unsigned polls;
    polls = 0;
    do begin
      reg_read(AddrEvqLevel, data);
      polls++;
    end while (data != 32'(level) && polls < PollLimit);
    check(data == 32'(level), $sformatf("%s: EVQ_LEVEL %0d, expected %0d", what, data, level));
  endtask

  // ---------------------------------------------------------------------------
  // Stand-in for sme_ins
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    InsIdle,
    InsExec,
    InsRetire
  } ins_state_e;

  ins_state_e ins_state;
  int unsigned ins_delay;
  cmd_t ins_cmd;
  int unsigned ins_ready_percent;
  int unsigned ins_max_delay;
  int unsigned ins_min_retire;
  int unsigned ins_max_retire;
  bit ins_hold_busy;
  int unsigned ins_received;

  assign busy = ins_state != InsIdle || ins_hold_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ins_state <= InsIdle;
      cmd_ready <= 1'b0;
      cpl_valid <= 1'b0;
      cpl       <= '0;
      ins_delay <= 0;
    end else begin
      cpl_valid <= 1'b0;
      unique case (ins_state)
        InsIdle: begin
          cmd_ready <= below(100) < ins_ready_percent;
          if (cmd_valid && cmd_ready) begin
            ins_received <= ins_received + 1;
            check(ins_expected.size() > 0, $sformatf(
                  "sme_ins got opcode 0x%02x tag 0x%04x, none expected", cmd.opcode, cmd.tag));
            if (ins_expected.size() > 0) begin
              check(cmd == ins_expected[0], $sformatf(
                    "sme_ins got opcode 0x%02x tag 0x%04x, expected 0x%02x 0x%04x",
                    cmd.opcode,
                    cmd.tag,
                    ins_expected[0].opcode,
                    ins_expected[0].tag
                    ));
              void'(ins_expected.pop_front());
            end
            ins_cmd   <= cmd;
            ins_delay <= below(ins_max_delay + 1);
            ins_state <= InsExec;
            cmd_ready <= 1'b0;
          end
        end
        InsExec: begin
          check(!cmd_valid, "command offered while sme_ins is busy");
          if (ins_delay == 0) begin
            cpl_valid <= 1'b1;
            cpl       <= ins_answer(ins_cmd);
            if (ins_cmd.opcode == OP_COMMIT && ins_min_retire + ins_max_retire > 0) begin
              ins_delay <= ins_min_retire + 1 + below(ins_max_retire + 1);
              ins_state <= InsRetire;
            end else begin
              ins_state <= InsIdle;
            end
          end else begin
            ins_delay <= ins_delay - 1;
          end
        end
        InsRetire: begin
          check(!cmd_valid, "command offered during retire");
          if (ins_delay <= 1) ins_state <= InsIdle;
          else ins_delay <= ins_delay - 1;
        end
        default: ins_state <= InsIdle;
      endcase
    end
  end

  // Refused staging commands, in command order
  always @(posedge clk) begin
    if (rst_n && stage_refused) begin
      check(refused_expected.size() > 0, $sformatf(
            "stage_refused_o for opcode 0x%02x tag 0x%04x, none expected", cmd.opcode, cmd.tag));
      if (refused_expected.size() > 0) begin
        check({cmd.opcode, cmd.tag} == refused_expected[0], $sformatf(
              "stage_refused_o for 0x%06x, expected 0x%06x",
              {
                cmd.opcode, cmd.tag
              },
              refused_expected[0]
              ));
        void'(refused_expected.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stand-in for sme_seq_cmd
  // ---------------------------------------------------------------------------

  bit sa_busy;
  int unsigned sa_delay;
  cmd_t sa_held;
  int unsigned sa_received;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_busy      <= 1'b0;
      sa_cmd_ready <= 1'b0;
      sa_cpl_valid <= 1'b0;
      sa_cpl       <= '0;
      sa_delay     <= 0;
    end else begin
      sa_cpl_valid <= 1'b0;
      if (!sa_busy) begin
        sa_cmd_ready <= below(100) < ins_ready_percent;
        if (sa_cmd_valid && sa_cmd_ready) begin
          sa_received <= sa_received + 1;
          check(sa_expected.size() > 0, $sformatf(
                "sme_seq_cmd got opcode 0x%02x tag 0x%04x, none expected", sa_cmd.opcode, sa_cmd.tag
                ));
          if (sa_expected.size() > 0) begin
            check(sa_cmd == sa_expected[0], $sformatf(
                  "sme_seq_cmd got opcode 0x%02x tag 0x%04x, expected 0x%02x 0x%04x",
                  sa_cmd.opcode,
                  sa_cmd.tag,
                  sa_expected[0].opcode,
                  sa_expected[0].tag
                  ));
            void'(sa_expected.pop_front());
          end
          sa_held      <= sa_cmd;
          sa_delay     <= below(ins_max_delay + 1);
          sa_busy      <= 1'b1;
          sa_cmd_ready <= 1'b0;
        end
      end else begin
        check(!sa_cmd_valid && !cmd_valid, "command offered while sme_seq_cmd is busy");
        if (sa_delay == 0) begin
          sa_cpl_valid <= 1'b1;
          sa_cpl       <= ins_answer(sa_held);
          sa_busy      <= 1'b0;
        end else begin
          sa_delay <= sa_delay - 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stand-in for the error log read port
  // ---------------------------------------------------------------------------

  // Unused entries drive junk, which the registers must not show.
  logic [LogEntries-1:0][3:0] log_table;
  logic [LogEntries-1:0][31:0] log_address;
  logic [LogEntries-1:0][15:0] log_count;
  int unsigned log_entries_used;
  logic [31:0] log_full_count;
  int unsigned log_clears;

  assign log_read_valid = 32'(log_read_index) < log_entries_used;
  assign log_read_table = table_e'(log_table[log_read_index]);
  assign log_read_address = log_address[log_read_index];
  assign log_read_count = log_count[log_read_index];
  assign log_level = 5'(log_entries_used);
  assign log_full = log_full_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_entries_used <= 0;
      log_full_count   <= 0;
      log_clears       <= 0;
    end else if (log_clear) begin
      log_entries_used <= 0;
      log_full_count   <= 0;
      log_clears       <= log_clears + 1;
    end
  end

  task automatic log_fill(input int unsigned level);
    @(negedge clk);
    for (int unsigned entry = 0; entry < LogEntries; entry++) begin
      log_table[entry]   = 4'(random_word());
      log_address[entry] = random_word();
      log_count[entry]   = 16'(random_word());
    end
    log_entries_used = level;
    log_full_count   = below(4) == 0 ? 32'hFFFF_FFFF : random_word() >> below(32);
  endtask

  function automatic logic [31:0] log_info_expected(input int unsigned entry);
    if (entry >= log_entries_used) return 0;
    return {1'b1, 11'd0, log_table[entry], log_count[entry]};
  endfunction

  function automatic logic [31:0] log_addr_expected(input int unsigned entry);
    if (entry >= log_entries_used) return 0;
    return log_address[entry];
  endfunction

  // ---------------------------------------------------------------------------
  // Event source
  // ---------------------------------------------------------------------------

  function automatic evt_t random_event();
    evt_t event_value;
    logic [7:0] kinds[4] = '{8'h01, 8'h10, 8'h11, 8'h12};
    event_value.kind = event_e'(kinds[below(4)]);
    for (int unsigned w = 0; w < CplDataWords; w++) event_value.data[w] = random_word();
    return event_value;
  endfunction

  function automatic evq_entry_t event_entry(input evt_t event_value);
    /* verilator no_inline_task */
    evq_entry_t entry;
    entry = '0;
    entry.is_event = 1'b1;
    entry.kind = event_value.kind;
    entry.data = event_value.data;
    return entry;
  endfunction

  // The sources come out of the same reset and cannot offer in the first cycle after it
  bit sources_started = 1'b0;
  always @(posedge clk) sources_started <= rst_n;

  always @(negedge clk) begin
    if (!evt_manual) begin
      evt_valid = sources_started && below(100) < evt_percent;
      evt = random_event();
    end
  end

  // With no error log event offered the merge never gives the log a turn, so the limit port's
  // ready is the queue's room
  assign evt_taken = evt_valid && evt_ready;

  always @(posedge clk) begin
    if (rst_n) check(!log_turn, "error log turn without an error log event");
  end

  // An event is either queued or dropped. A drop needs the queue at its event limit, or a
  // completion taken in the same cycle while two entries wait in the stage, which passes one
  // entry on in every cycle and lets a completion through at once when it is empty.
  int unsigned staged = 0;

  // entries in the order taken, bit 16 set for an event, for taken_order
  bit order_watch = 1'b0;
  logic [16:0] taken_order[$];
  bit taken_order_same[$];

  always @(posedge clk) begin
    automatic bit cpl_taken = u_dut.u_evq.cpl_taken_o;
    if (!rst_n) begin
      check(!evt_taken && !u_dut.u_evq.evt_dropped_o, "event taken or dropped in reset");
      staged = 0;
    end else begin
      if (order_watch && cpl_taken) begin
        taken_order.push_back({1'b0, u_dut.u_evq.cpl_i.tag});
        taken_order_same.push_back(evt_valid && evt_taken);
      end
      if (order_watch && evt_valid && evt_taken) begin
        taken_order.push_back({1'b1, evt.data[0][15:0]});
        taken_order_same.push_back(1'b0);
      end
      if (evt_valid) begin
        events_offered++;
        if (evt_taken) begin
          check(evt_expected.size() < EventLimit + 32'(pop_in_flight), $sformatf(
                "event taken with %0d events queued", evt_expected.size()));
          evt_expected.push_back(event_entry(evt));
        end else begin
          check(evt_expected.size() + cpl_expected.size() >= EventLimit ||
                (cpl_taken && staged == 2), $sformatf(
                "event dropped with %0d events and %0d completions outstanding, %0d staged",
                evt_expected.size(),
                cpl_expected.size(),
                staged
                ));
          events_dropped++;
        end
      end
      staged = (staged == 0 ? 0 : staged - 1) + 32'(cpl_taken && staged != 0) + 32'(evt_taken);
    end
  end

  task automatic offer_event(input evt_t event_value, output bit taken);
    @(negedge clk);
    evt_valid = 1'b1;
    evt = event_value;
    @(posedge clk);
    taken = evt_taken;
    @(negedge clk);
    evt_valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Test set-up
  // ---------------------------------------------------------------------------

  task automatic reset_dut(input int unsigned cycles = 3);
    @(negedge clk);
    rst_n = 1'b0;
    axi_idle();
    repeat (cycles) begin
      @(posedge clk);
      check(!awready && !wready && !arready && !bvalid && !rvalid,
            "AXI handshake signals active in reset");
      check(!cmd_valid && !sa_cmd_valid && !stage_refused && !irq && !log_clear,
            "control outputs active in reset");
      @(negedge clk);
    end
    clear_expectations();
    rst_n = 1'b1;
  endtask

  task automatic set_defaults();
    axi_max_delay = 2;
    ins_ready_percent = 70;
    ins_max_delay = 3;
    ins_min_retire = 0;
    ins_max_retire = 4;
    ins_hold_busy = 1'b0;
    evt_percent = 0;
    evt_manual = 1'b0;
    init_done = 1'b1;
    epoch = 1'b0;
    batch_failed = 1'b0;
  endtask

  task automatic start_test(input string name);
    begin_test(name);
    set_defaults();
    reset_dut();
    ins_received = 0;
    sa_received  = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  function automatic logic [31:0] config_value();
    /* verilator no_inline_task */
    return {
      15'd0, DualStack, 4'd0, 4'($clog2(NumSas)), 4'($clog2(NumPolicies)), 4'($clog2(BankRows))
    };
  endfunction

  task automatic check_reset_values(input string what, input logic init);
    expect_reg(AddrId, 32'h5350_0100 | 32'(DualStack), {what, ", ID"});
    expect_reg(AddrConfig, config_value(), {what, ", CONFIG"});
    expect_reg(AddrStatus, init ? StatusInitDone : 32'h0, {what, ", STATUS"});
    expect_reg(AddrIrqStatus, 0, {what, ", IRQ_STATUS"});
    expect_reg(AddrIrqEnable, 0, {what, ", IRQ_ENABLE"});
    expect_reg(AddrCmdqLevel, 0, {what, ", CMDQ_LEVEL"});
    expect_reg(AddrEvqLevel, 0, {what, ", EVQ_LEVEL"});
    expect_reg(AddrEventDrops, 0, {what, ", EVENT_DROPS"});
    expect_reg(AddrScratch, 0, {what, ", SCRATCH"});
    for (int unsigned a = 0; a < CmdArgWords; a++) begin
      expect_reg(AddrCmdArg0 + 12'(4 * a), 0, $sformatf("%s, CMD_ARG%0d", what, a));
    end
    expect_reg(AddrCmdPush, 0, {what, ", CMD_PUSH"});
    for (int unsigned w = 0; w < 6; w++) begin
      expect_reg(AddrEvqHead0 + 12'(4 * w), 0, $sformatf("%s, EVQ_HEAD%0d", what, w));
    end
    expect_reg(AddrEvqPop, 0, {what, ", EVQ_POP"});
    expect_reg(AddrLogLevel, 0, {what, ", ECC_LOG_LEVEL"});
    expect_reg(AddrLogFull, 0, {what, ", ECC_LOG_FULL"});
    expect_reg(AddrReportDrops, 0, {what, ", ECC_REPORT_DROPS"});
    expect_reg(AddrLogClear, 0, {what, ", ECC_LOG_CLEAR"});
    for (int unsigned entry = 0; entry < LogEntries; entry++) begin
      expect_reg(AddrLogInfo0 + 12'(8 * entry), 0, $sformatf("%s, ECC_LOG_INFO%0d", what, entry));
      expect_reg(AddrLogAddr0 + 12'(8 * entry), 0, $sformatf("%s, ECC_LOG_ADDR%0d", what, entry));
    end
  endtask

  task automatic test_reset_values();
    logic [11:0] unmapped[10] = '{
        12'h00C,
        12'h028,
        12'h03C,
        12'h0A4,
        12'h0BC,
        12'h0D8,
        12'h0DC,
        12'h0E4,
        12'h10C,
        12'hFFC
    };
    start_test("reset_values");
    init_done = 1'b0;
    check_reset_values("after reset", 1'b0);
    for (int unsigned u = 0; u < 10; u++) begin
      expect_reg(unmapped[u], 0, $sformatf("unmapped 0x%03x", unmapped[u]));
    end
    end_test();
  endtask

  // Read-write registers honour the strobes, read-only and unmapped ones ignore writes
  task automatic test_access_types();
    logic [31:0] model_scratch;
    logic [31:0] model_enable;
    logic [CmdArgWords-1:0][31:0] model_args;
    logic [31:0] value;
    logic [31:0] mask;
    logic [3:0] strb;
    logic [11:0] read_only[5] = '{AddrId, AddrConfig, AddrCmdqLevel, AddrEvqLevel, AddrEvqHead0};
    logic [11:0] unmapped[6] = '{12'h00C, 12'h030, 12'h0B0, 12'h0F0, 12'h400, 12'hFF8};

    start_test("access_types");
    model_scratch = 0;
    model_enable  = 0;
    model_args    = '0;
    epoch         = 1'b1;
    batch_failed  = 1'b1;
    expect_reg(AddrStatus, StatusInitDone | StatusEpoch | StatusBatchFailed, "STATUS inputs");
    epoch        = 1'b0;
    batch_failed = 1'b0;

    for (int unsigned i = 0; i < 120; i++) begin
      value = random_word();
      strb  = 4'(below(16));
      mask  = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      unique case (below(
          3
      ))
        0: begin
          reg_write(AddrScratch, value, strb);
          model_scratch = (model_scratch & ~mask) | (value & mask);
          expect_reg(AddrScratch, model_scratch, "SCRATCH");
        end
        1: begin
          reg_write(AddrIrqEnable, value & 32'h7, strb);
          model_enable = (model_enable & ~mask) | (value & 32'h7 & mask);
          expect_reg(AddrIrqEnable, model_enable, "IRQ_ENABLE");
        end
        default: begin
          int unsigned a = below(CmdArgWords);
          reg_write(AddrCmdArg0 + 12'(4 * a), value, strb);
          model_args[a] = (model_args[a] & ~mask) | (value & mask);
          expect_reg(AddrCmdArg0 + 12'(4 * a), model_args[a], $sformatf("CMD_ARG%0d", a));
        end
      endcase
    end

    // upper bits of IRQ_ENABLE are reserved
    reg_write(AddrIrqEnable, 32'hFFFF_FFF8);
    expect_reg(AddrIrqEnable, 0, "IRQ_ENABLE reserved bits");
    model_enable = 0;

    // read-only, status and unmapped writes change nothing
    for (int unsigned r = 0; r < 5; r++) reg_write(read_only[r], random_word());
    for (int unsigned u = 0; u < 6; u++) reg_write(unmapped[u], random_word());
    reg_write(AddrStatus, 32'hFFFF_FFFB);
    reg_write(AddrIrqStatus, 32'hFFFF_FFF9);
    expect_reg(AddrId, 32'h5350_0100 | 32'(DualStack), "ID after writes");
    expect_reg(AddrConfig, config_value(), "CONFIG after writes");
    expect_reg(AddrStatus, StatusInitDone, "STATUS after writes");
    expect_reg(AddrIrqStatus, 0, "IRQ_STATUS after writes");
    expect_reg(AddrCmdqLevel, 0, "CMDQ_LEVEL after writes");
    expect_reg(AddrEvqLevel, 0, "EVQ_LEVEL after writes");
    expect_reg(AddrEvqHead0, 0, "EVQ_HEAD0 after writes");
    expect_reg(AddrScratch, model_scratch, "SCRATCH after other writes");
    expect_reg(AddrIrqEnable, model_enable, "IRQ_ENABLE after other writes");
    for (int unsigned a = 0; a < CmdArgWords; a++) begin
      expect_reg(AddrCmdArg0 + 12'(4 * a), model_args[a], $sformatf("CMD_ARG%0d at the end", a));
    end
    for (int unsigned u = 0; u < 6; u++) expect_reg(unmapped[u], 0, "unmapped after writes");
    end_test();
  endtask

  // Writes with the address first, the data first and both together, under random delays
  task automatic test_write_orders();
    logic [31:0] value;
    logic [ 1:0] resp;
    cmd_t        command;

    start_test("write_orders");
    for (int unsigned delay = 0; delay <= 6; delay += 3) begin
      axi_max_delay = delay;
      for (int unsigned order = 0; order < 3; order++) begin
        for (int unsigned i = 0; i < 6; i++) begin
          value = random_word();
          axi_write(AddrScratch, value, 4'hf, resp, order);
          check(resp == RespOkay, "SCRATCH write response");
          expect_reg(AddrScratch, value, $sformatf("SCRATCH, order %0d delay %0d", order, delay));

          // a push in the same order
          staged_args[0] = random_word();
          reg_write(AddrCmdArg0, staged_args[0]);
          command = make_command(8'h00, 16'(random_word()));
          axi_write(AddrCmdPush, {command.tag, 8'h00, command.opcode}, 4'hf, resp, order);
          check(resp == RespOkay, "push response");
          expect_command(command);
        end
      end
    end

    // a read and a write in flight together
    for (int unsigned i = 0; i < 20; i++) begin
      logic [31:0] data;
      value = random_word();
      fork
        reg_write(AddrScratch, value);
        reg_read(AddrId, data);
      join
      check(data == (32'h5350_0100 | 32'(DualStack)), "ID read beside a write");
      expect_reg(AddrScratch, value, "SCRATCH after a concurrent read");
    end
    drain("write orders");
    end_test();
  endtask

  // One command per check, with the expected code from the model. The commands are listed
  // first and pushed from one place.
  cmd_t directed[$];

  function automatic void directed_command(
      input logic [7:0] opcode, input int unsigned word_a, input logic [31:0] value_a,
      input int unsigned word_b = 99, input logic [31:0] value_b = 0);
    cmd_t command;
    command = '0;
    command.opcode = opcode_e'(opcode);
    command.tag = 16'(random_word());
    command.args[word_a] = value_a;
    if (word_b < CmdArgWords) command.args[word_b] = value_b;
    command.args[23] = random_word();
    directed.push_back(command);
  endfunction

  task automatic test_command_checks();
    start_test("command_checks");
    directed.delete();

    // opcodes
    directed_command(8'h00, 0, 0);
    for (int unsigned op = 8'h0A; op < 8'h10; op++) directed_command(8'(op), 0, 0);
    for (int unsigned op = 8'h10; op <= 8'h14; op++) directed_command(8'(op), 0, 0);
    directed_command(8'h15, 0, 0);
    directed_command(8'h80, 0, 0);
    directed_command(8'hFF, 0, 0);

    // policy ids at the limit
    for (int unsigned op = 1; op <= 8; op++) begin
      directed_command(8'(op), 0, 32'(NumPolicies - 1) | 32'h1000_0000);
      directed_command(8'(op), 0, 32'(NumPolicies) | 32'h1000_0000);
      directed_command(8'(op), 0, 32'hFFF | 32'h1000_0000);
    end

    // POLICY_ADD fields
    for (int unsigned act = 0; act < 4; act++) directed_command(8'h01, 0, act << 16);
    directed_command(8'h01, 0, 32'h0020_0000);
    directed_command(8'h01, 0, 32'h0110_0005);
    directed_command(8'h01, 4, 32'h0005_0006);
    directed_command(8'h01, 4, 32'h0006_0006);
    directed_command(8'h01, 4, 32'h0006_0005);
    directed_command(8'h01, 5, 32'hFFFF_0000);
    directed_command(8'h01, 5, 32'h0000_0001);
    directed_command(8'h01, 6, 32'h0A00_0001, 10, 32'h0A00_0000);
    directed_command(8'h01, 6, 32'h0A00_0001, 10, 32'h0A00_0001);
    directed_command(8'h01, 14, 32'hFFFF_FFFF, 18, 32'hFFFF_FFFE);
    directed_command(8'h01, 14, 32'h0000_0000, 18, 32'hFFFF_FFFF);
    directed_command(8'h01, 7, 32'hFFFF_FFFF);
    directed_command(8'h01, 15, 32'hFFFF_FFFF);
    // low above high and a bad action: BAD_FIELD either way
    directed_command(8'h01, 0, 32'h0003_0000, 4, 32'h0000_0001);

    // POLICY_MODIFY
    for (int unsigned change = 0; change < 8; change++) begin
      directed_command(8'h03, 0, change << 28);
      directed_command(8'h03, 0, (change << 28) | 32'h0003_0000);
    end

    // TUPLE_SET lengths
    directed_command(8'h06, 1, 32'h9F10_2020);
    directed_command(8'h06, 1, 32'h1010_2021);
    directed_command(8'h06, 1, 32'h1010_2120);
    directed_command(8'h06, 1, 32'h1011_2020);
    directed_command(8'h06, 1, 32'h1110_2020);
    directed_command(8'h06, 1, 32'h0000_FF00);
    directed_command(8'h06, 1, 32'h1F00_0000);
    directed_command(8'h06, 0, 32'hFFFF_FFFF, 1, 32'h8000_0000);

    // SA index, handle and outer family
    directed_command(8'h10, 0, 32'(NumSas - 1));
    directed_command(8'h10, 0, 32'h3FFF);
    directed_command(8'h10, 0, 32'h0001_0005, 2, 32'h0001_0000);
    directed_command(8'h10, 0, 32'h0000_0005, 2, 32'h0001_0000);
    directed_command(8'h10, 0, 32'h0001_0005, 2, 32'h0000_0FFF);
    for (int unsigned op = 8'h11; op <= 8'h14; op++) begin
      directed_command(8'(op), 0, 32'(NumSas - 1) << 8);
      directed_command(8'(op), 0, 32'h3FFF << 8);
      directed_command(8'(op), 0, 32'hFFC0_00FF);
    end

    // SLOT_CLEAR ranges
    directed_command(8'h09, 2, 32'(BankRows - 1), 3, 3);
    directed_command(8'h09, 2, 32'(BankRows), 3, 3);
    directed_command(8'h09, 2, 0, 3, 4);
    directed_command(8'h09, 2, 32'hFFFF_FFFF, 3, 0);
    directed_command(8'h09, 1, 32'hFFFF_FFFF, 3, 0);
    directed_command(8'h09, 0, 1, 3, 63);
    directed_command(8'h09, 0, 1, 3, 64);
    directed_command(8'h09, 0, 1, 2, 32'hFFFF_FFFF);
    directed_command(8'h09, 0, 1, 3, 32'h8000_0000);
    directed_command(8'h09, 0, 32'h2, 1, 5);
    directed_command(8'h09, 0, 32'h4, 1, 32'(NumPolicies - 1));
    directed_command(8'h09, 0, 32'h2, 1, 32'(NumPolicies));
    directed_command(8'h09, 0, 32'h6, 1, 0);
    directed_command(8'h09, 0, 32'h7, 1, 5);

    // every forwarded command, with answers picked by ARG23
    for (int unsigned pick = 0; pick < 16; pick++) begin
      directed_command(8'h04, 23, pick);
      directed_command(8'h05, 23, pick);
      directed_command(8'h02, 23, pick);
    end

    foreach (directed[i]) begin
      push_ok(directed[i]);
      if (cpl_expected.size() >= 48) drain("command checks");
    end
    drain("command checks");
    end_test();
  endtask

  // A full command queue refuses the push with SLVERR and a sticky bit, and never stalls
  task automatic test_cmdq_overflow();
    logic [1:0] resp;
    cmd_t command;
    cmd_t lost;
    longint unsigned start;

    start_test("cmdq_overflow");
    init_done = 1'b0;
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      command = make_command(i % 3 == 0 ? 8'h02 : 8'h00, 16'(i));
      command.args[23] = i;
      push_ok(command);
      if (i % 16 == 15) expect_reg(AddrCmdqLevel, i + 1, "CMDQ_LEVEL while filling");
    end
    expect_reg(AddrCmdqLevel, QueueDepth, "CMDQ_LEVEL when full");
    expect_reg(AddrStatus, 0, "STATUS before the lost push");

    lost  = make_command(8'h00, 16'hDEAD);
    start = cycle;
    push_command(lost, resp);
    check(resp == RespSlvErr, $sformatf("push into a full queue answered %0d", resp));
    check(cycle - start < 40, "push into a full queue stalled the bus");
    expect_reg(AddrCmdqLevel, QueueDepth, "CMDQ_LEVEL after the lost push");
    expect_reg(AddrStatus, StatusCmdOverflow, "STATUS.CMD_OVERFLOW");
    expect_reg(AddrIrqStatus, IrqCmdOverflow, "IRQ_STATUS.CMD_OVERFLOW");

    // the two sticky bits clear separately, byte 0 strobed only
    reg_write(AddrStatus, StatusCmdOverflow, 4'b1110);
    expect_reg(AddrStatus, StatusCmdOverflow, "CMD_OVERFLOW after an unstrobed clear");
    reg_write(AddrStatus, StatusCmdOverflow, 4'b0001);
    expect_reg(AddrStatus, 0, "STATUS after clearing");
    expect_reg(AddrIrqStatus, IrqCmdOverflow, "IRQ_STATUS keeps its own bit");
    reg_write(AddrIrqStatus, IrqCmdOverflow);
    expect_reg(AddrIrqStatus, 0, "IRQ_STATUS after clearing");

    // a second refused push sets both again
    push_command(lost, resp);
    check(resp == RespSlvErr, "second push into a full queue");
    expect_reg(AddrStatus, StatusCmdOverflow, "STATUS after the second lost push");

    // the 64 queued commands fill the completion queue exactly
    init_done = 1'b1;
    wait_level(QueueDepth, "completions of a full command queue");
    expect_reg(AddrCmdqLevel, 0, "CMDQ_LEVEL after the run");
    drain("full command queue");
    end_test();
  endtask

  // No command starts before the sweep ends or while sme_ins is busy
  task automatic test_start_gating();
    cmd_t command;
    start_test("start_gating");
    init_done = 1'b0;
    command   = make_command(8'h00, 16'h1234);
    push_ok(command);
    repeat (50) @(negedge clk);
    expect_reg(AddrEvqLevel, 0, "EVQ_LEVEL during the sweep");
    expect_reg(AddrCmdqLevel, 1, "CMDQ_LEVEL during the sweep");
    expect_reg(AddrStatus, 0, "STATUS during the sweep");

    ins_hold_busy = 1'b1;
    init_done = 1'b1;
    repeat (50) @(negedge clk);
    expect_reg(AddrEvqLevel, 0, "EVQ_LEVEL while sme_ins is busy");
    expect_reg(AddrStatus, StatusInitDone | StatusBusy, "STATUS while sme_ins is busy");
    ins_hold_busy = 1'b0;
    wait_level(1, "completion after busy");
    expect_reg(AddrStatus, StatusInitDone, "STATUS when idle");

    // a retire after COMMIT holds the next command back
    ins_min_retire = 300;
    command = make_command(8'h04, 16'h0C0C);
    command.args[23] = 0;
    push_ok(command);
    command = make_command(8'h00, 16'h0D0D);
    push_ok(command);
    wait_level(2, "COMMIT completion");
    expect_reg(AddrStatus, StatusInitDone | StatusBusy, "STATUS during retire");
    repeat (4) expect_reg(AddrEvqLevel, 2, "no completion during retire");
    wait_level(3, "NOP after retire");
    drain("start gating");
    end_test();
  endtask

  // Events fill at most 63 entries and drops are counted; the last entry stays for a completion
  task automatic test_event_limit();
    bit taken;
    int unsigned taken_count;
    logic [1:0] resp;
    cmd_t command;

    start_test("event_limit");
    evt_manual = 1'b1;
    evt_valid  = 1'b0;
    reg_write(AddrIrqEnable, IrqEventDropped);
    taken_count = 0;
    for (int unsigned i = 0; i < 70; i++) begin
      offer_event(random_event(), taken);
      if (taken) taken_count++;
      check(taken == (i < EventLimit), $sformatf("event %0d taken %0d", i, taken));
    end
    expect_reg(AddrEvqLevel, EventLimit, "EVQ_LEVEL with events only");
    expect_reg(AddrEventDrops, 70 - EventLimit, "EVENT_DROPS");
    expect_reg(AddrIrqStatus, IrqEvqNonempty | IrqEventDropped, "IRQ_STATUS after drops");
    check(irq, "interrupt for dropped events");

    // a completion takes the last entry, the next one waits for room
    command = make_command(8'h00, 16'hAAAA);
    push_ok(command);
    wait_level(QueueDepth, "completion in the last entry");
    offer_event(random_event(), taken);
    check(!taken, "event taken from a full queue");
    command = make_command(8'h02, 16'hBBBB);
    command.args = '0;
    command.args[23] = 32'h9;
    push_ok(command);
    command = make_command(8'h02, 16'hCCCC);
    command.args = '0;
    push_ok(command);
    repeat (60) @(negedge clk);
    check(ins_received == 1, $sformatf(
          "%0d commands reached sme_ins while a completion waits", ins_received));
    expect_reg(AddrCmdqLevel, 1, "CMDQ_LEVEL while a completion waits");
    expect_reg(AddrEvqLevel, QueueDepth, "EVQ_LEVEL while a completion waits");

    // drop counter: strobed bytes clear, saturation
    reg_write(AddrEventDrops, 0, 4'b0000);
    expect_reg(AddrEventDrops, 71 - EventLimit, "EVENT_DROPS after an unstrobed write");
    reg_write(AddrEventDrops, 32'h1234_5678, 4'b0001);
    expect_reg(AddrEventDrops, 0, "EVENT_DROPS after a write");
    reg_write(AddrIrqStatus, IrqEventDropped);
    expect_reg(AddrIrqStatus, IrqEvqNonempty, "EVENT_DROPPED cleared");
    @(negedge clk);
    force u_dut.u_regs.event_drops_q = 32'hFFFF_FFFD;
    @(negedge clk);
    release u_dut.u_regs.event_drops_q;
    for (int unsigned i = 0; i < 5; i++) offer_event(random_event(), taken);
    expect_reg(AddrEventDrops, 32'hFFFF_FFFF, "EVENT_DROPS saturates");

    drain("event limit");
    expect_reg(AddrEvqLevel, 0, "EVQ_LEVEL after draining");
    axi_write(AddrEvqPop, 0, 4'hf, resp);
    check(resp == RespOkay, "pop of an empty queue");
    expect_reg(AddrEvqLevel, 0, "EVQ_LEVEL after popping an empty queue");
    end_test();
  endtask

  // Completions and events leave in the order the queue took them, a completion ahead of an
  // event of the same cycle. Four events in a row start zero to three cycles after sme_ins
  // completes, so some are taken before the completion and some with it.
  task automatic test_taken_order();
    cmd_t command;
    evq_entry_t entry;
    logic [16:0] expected;
    bit valid;
    int unsigned behind = 0;
    int unsigned alongside = 0;

    start_test("taken_order");
    evt_manual = 1'b1;
    evt_valid  = 1'b0;
    for (int unsigned i = 0; i < 24; i++) begin
      int unsigned lead = i % 4;
      command = make_command(8'h02, 16'(i));
      command.args[23] = 32'(i);
      push_ok(command);
      taken_order.delete();
      taken_order_same.delete();
      order_watch = 1'b1;
      @(negedge clk);
      while (!cpl_valid) @(negedge clk);
      repeat (lead) @(negedge clk);
      for (int unsigned j = 0; j < 4; j++) begin
        evt_valid = 1'b1;
        evt = random_event();
        evt.data[0] = 32'(j);
        @(negedge clk);
      end
      evt_valid = 1'b0;
      wait_level(5, "completion and four events");
      order_watch = 1'b0;

      foreach (taken_order[k]) begin
        if (!taken_order[k][16]) begin
          behind += 32'(k != 0 && taken_order[k-1][16]);
          alongside += 32'(taken_order_same[k]);
        end
      end
      while (taken_order.size() != 0) begin
        expected = taken_order.pop_front();
        read_head(entry, valid);
        check(valid && entry.is_event == expected[16] &&
              (expected[16] ? entry.data[0] == 32'(expected[15:0]) : entry.tag == expected[15:0]),
              $sformatf("round %0d: head is %s, expected the %s %0d", i, entry_text(entry),
                        expected[16] ? "event" : "completion of tag", expected[15:0]));
        pop_entry();
      end
      taken_order_same.delete();
      cpl_expected.delete();
      evt_expected.delete();
    end
    check(behind != 0 && alongside != 0, $sformatf(
          "%0d completions behind an event and %0d with an event of their cycle", behind, alongside));
    end_test();
  endtask

  task automatic test_interrupt();
    cmd_t command;
    logic [1:0] resp;
    start_test("interrupt");
    command = make_command(8'h00, 16'h0001);
    push_ok(command);
    wait_level(1, "first completion");
    repeat (3) @(negedge clk);
    check(!irq, "interrupt with nothing enabled");
    reg_write(AddrIrqEnable, IrqEvqNonempty);
    @(negedge clk);
    check(irq, "interrupt for a non-empty queue");
    reg_write(AddrIrqEnable, IrqCmdOverflow | IrqEventDropped);
    @(negedge clk);
    check(!irq, "interrupt after masking");
    reg_write(AddrIrqEnable, IrqEvqNonempty);
    drain("interrupt");
    @(negedge clk);
    check(!irq, "interrupt after the queue emptied");

    // the interrupt is a register: high exactly one cycle after the status bit
    init_done = 1'b0;
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      command = make_command(8'h00, 16'(i));
      push_ok(command);
    end
    reg_write(AddrIrqEnable, IrqCmdOverflow);
    check(!irq, "interrupt before the overflow");
    push_command(command, resp);
    check(resp == RespSlvErr, "overflow push");
    check(irq, "interrupt after the overflow");
    reg_write(AddrIrqStatus, IrqCmdOverflow);
    check(!irq, "interrupt after clearing the overflow");
    init_done = 1'b1;
    drain("interrupt overflow");
    end_test();
  endtask

  // Single errors in the queue RAMs are corrected, double errors end the command or the entry.
  // Bits are flipped on the way into the RAM, where the low code bits are the data bits.
  logic inject_a;
  logic inject_b;

  task automatic test_ecc();
    cmd_t command;
    evt_t event_value;
    evq_entry_t entry;
    bit valid;
    bit taken;

    start_test("ecc");
    evt_manual = 1'b1;
    evt_valid = 1'b0;

    // one flipped bit in a forwarded command
    command = make_command(8'h02, 16'h5151);
    command.args[0] = 32'h0000_0123;
    command.args[23] = 0;
    inject_a = !command.args[0][3];
    force u_dut.u_cmdq.push_code[3] = inject_a;
    push_ok(command);
    release u_dut.u_cmdq.push_code[3];
    drain("single command error");

    // two flipped bits in one segment: ECC_ERROR, the batch fails, sme_ins sees nothing
    command  = make_command(8'h01, 16'h5252);
    inject_a = !command.args[0][10];
    inject_b = !command.args[0][20];
    force u_dut.u_cmdq.push_code[10] = inject_a;
    force u_dut.u_cmdq.push_code[20] = inject_b;
    push_ok(command);
    release u_dut.u_cmdq.push_code[10];
    release u_dut.u_cmdq.push_code[20];
    check(ins_expected.size() == 1, "the bad command was not expected at sme_ins");
    void'(ins_expected.pop_back());
    cpl_expected[$].code = CODE_ECC_ERROR;
    cpl_expected[$].data = '0;
    refused_expected.push_back({command.opcode, command.tag});
    drain("double command error");

    // two flipped bits in the upper segment, which also holds the opcode and tag
    command  = make_command(8'h00, 16'h5353);
    inject_a = !command.args[(396+200)/32][(396+200)%32];
    inject_b = !command.args[(396+300)/32][(396+300)%32];
    force u_dut.u_cmdq.push_code[406+200] = inject_a;
    force u_dut.u_cmdq.push_code[406+300] = inject_b;
    push_ok(command);
    release u_dut.u_cmdq.push_code[406+200];
    release u_dut.u_cmdq.push_code[406+300];
    cpl_expected[$].code = CODE_ECC_ERROR;
    refused_expected.push_back({command.opcode, command.tag});
    drain("double command error in the upper segment");

    // one flipped bit in a queue entry
    event_value = random_event();
    inject_a = !event_value.data[1][8];
    force u_dut.u_evq.push_code[40] = inject_a;
    offer_event(event_value, taken);
    repeat (3) @(negedge clk);
    release u_dut.u_evq.push_code[40];
    check(taken, "event for the single error");
    drain("single entry error");

    // two flipped bits: the head reads as an ECC event naming the completion queue
    event_value = random_event();
    inject_a = !event_value.data[1][8];
    inject_b = !event_value.data[1][9];
    force u_dut.u_evq.push_code[40] = inject_a;
    force u_dut.u_evq.push_code[41] = inject_b;
    offer_event(event_value, taken);
    repeat (3) @(negedge clk);
    release u_dut.u_evq.push_code[40];
    release u_dut.u_evq.push_code[41];
    check(taken, "event for the double error");
    wait_level(1, "the bad entry");
    read_head(entry, valid);
    check(
        valid && entry.is_event && entry.kind == EVENT_ECC_UNCORRECTABLE &&
              entry.data[0] == 32'(TABLE_EVQ) && entry.data[1] == 0,
        $sformatf("uncorrectable head read as %s", entry_text(entry)));
    pop_entry();
    void'(evt_expected.pop_front());
    expect_reg(AddrEvqLevel, 0, "EVQ_LEVEL after the bad entry");
    end_test();
  endtask

  // The log registers show the stand-in's entries through the read index, and every write to
  // ECC_LOG_CLEAR, whatever its strobes, gives exactly one clear before its response
  task automatic test_error_log();
    logic [11:0] unmapped[5] = '{12'h114, 12'h110, 12'h17C, 12'h200, 12'h204};
    logic [3:0] strb;
    int unsigned level;
    int unsigned clears;

    start_test("error_log");
    for (int unsigned round = 0; round < 12; round++) begin
      level = round < 2 ? round * LogEntries : below(LogEntries + 1);
      log_fill(level);
      expect_reg(AddrLogLevel, level, "ECC_LOG_LEVEL");
      expect_reg(AddrLogFull, log_full_count, "ECC_LOG_FULL");
      for (int unsigned entry = 0; entry < LogEntries; entry++) begin
        expect_reg(AddrLogInfo0 + 12'(8 * entry), log_info_expected(entry), $sformatf(
                   "ECC_LOG_INFO%0d of %0d", entry, level));
        expect_reg(AddrLogAddr0 + 12'(8 * entry), log_addr_expected(entry), $sformatf(
                   "ECC_LOG_ADDR%0d of %0d", entry, level));
      end

      // read-only and unmapped words take no clear
      clears = log_clears;
      reg_write(AddrLogLevel, random_word());
      reg_write(AddrLogFull, random_word());
      reg_write(AddrLogInfo0 + 12'(8 * below(LogEntries)), random_word());
      reg_write(AddrLogAddr0 + 12'(8 * below(LogEntries)), random_word());
      reg_write(unmapped[below(5)], random_word());
      repeat (3) @(negedge clk);
      check(log_clears == clears, "a write to another word cleared the log");
      expect_reg(AddrLogLevel, level, "ECC_LOG_LEVEL after writes to other words");

      strb = 4'(below(16));
      reg_write(AddrLogClear, random_word(), strb);
      expect_reg(AddrLogLevel, 0, "ECC_LOG_LEVEL after the clear");
      expect_reg(AddrLogFull, 0, "ECC_LOG_FULL after the clear");
      expect_reg(AddrLogInfo0, 0, "ECC_LOG_INFO0 after the clear");
      repeat (3) @(negedge clk);
      check(log_clears == clears + 1, $sformatf(
            "%0d clears for one write with strobes %b", log_clears - clears, strb));
      expect_reg(AddrLogClear, 0, "ECC_LOG_CLEAR reads 0");
    end

    log_fill(LogEntries);
    for (int unsigned u = 0; u < 5; u++) begin
      expect_reg(unmapped[u], 0, $sformatf("unmapped 0x%03x next to the log", unmapped[u]));
    end
    end_test();
  endtask

  // ECC_REPORT_DROPS adds the drops of all three units in every cycle, saturates, ignores writes
  // and is zeroed by ECC_LOG_CLEAR
  task automatic drive_report_drops(input int unsigned cycles, inout longint unsigned expected);
    for (int unsigned i = 0; i < cycles; i++) begin
      @(negedge clk);
      for (int unsigned unit = 0; unit < ReportingUnits; unit++) begin
        report_drops[unit] = ReportDropWidth'(below(UnitReportSources + 1));
        expected += report_drops[unit];
      end
    end
    @(negedge clk);
    report_drops = '0;
  endtask

  task automatic test_report_drops();
    longint unsigned expected;
    start_test("report_drops");
    report_drops = '0;
    expected = 0;
    expect_reg(AddrReportDrops, 0, "ECC_REPORT_DROPS at the start");

    drive_report_drops(200, expected);
    expect_reg(AddrReportDrops, 32'(expected), "ECC_REPORT_DROPS after random drops");
    reg_write(AddrReportDrops, random_word());
    expect_reg(AddrReportDrops, 32'(expected), "ECC_REPORT_DROPS after a write to it");
    reg_write(AddrLogClear, random_word(), 4'(below(16)));
    expect_reg(AddrReportDrops, 0, "ECC_REPORT_DROPS after ECC_LOG_CLEAR");

    // saturation
    @(negedge clk);
    force u_dut.u_regs.report_drops_q = 32'hFFFF_FFF9;
    @(negedge clk);
    release u_dut.u_regs.report_drops_q;
    expected = 32'hFFFF_FFF9;
    drive_report_drops(4, expected);
    expect_reg(AddrReportDrops, expected > 32'hFFFF_FFFF ? 32'hFFFF_FFFF : 32'(expected),
               "ECC_REPORT_DROPS near saturation");
    expected = 32'hFFFF_FFFF;
    drive_report_drops(3, expected);
    expect_reg(AddrReportDrops, 32'hFFFF_FFFF, "ECC_REPORT_DROPS saturated");
    reg_write(AddrLogClear, 0);
    expect_reg(AddrReportDrops, 0, "ECC_REPORT_DROPS cleared from saturation");
    end_test();
  endtask

  // Random commands, fields near their limits, events, pops and backpressure
  function automatic logic [31:0] near(input logic [31:0] limit);
    unique case (below(
        4
    ))
      0: return limit - 1;
      1: return limit;
      2: return limit + 1;
      default: return random_word() % (limit + 2);
    endcase
  endfunction

  function automatic cmd_t random_command(input logic [15:0] tag);
    cmd_t command;
    logic [7:0] opcode;
    logic [31:0] low;
    logic [31:0] flags;
    int unsigned kind;

    kind = below(20);
    if (kind < 14) opcode = 8'(kind % 10);
    else if (kind < 16) opcode = 8'h10 + 8'(below(5));
    else opcode = 8'(random_word());
    command = make_command(opcode, tag);

    // change a few staging words
    for (int unsigned n = below(4); n > 0; n--) begin
      int unsigned word = below(CmdArgWords);
      command.args[word] = random_word();
    end
    if (below(2) == 0) begin
      flags = random_word() & 32'h7130_0000;
      flags[11:0] = 12'(near(NumPolicies));
      flags[17:16] = 2'(below(4));
      flags[21] = below(8) == 0;
      command.args[0] = flags;
    end
    if (below(2) == 0) begin
      low = random_word() & 32'hFFFF;
      command.args[4] = {16'(low + near(2) - 1), 16'(low)};
      low = random_word() & 32'hFFFF;
      command.args[5] = {16'(low + near(2) - 1), 16'(low)};
      low = random_word();
      command.args[6] = low;
      command.args[10] = low + near(2) - 1;
      low = random_word();
      command.args[14] = low;
      command.args[18] = low + near(2) - 1;
    end
    if (opcode == 8'h06 && below(2) == 0) begin
      command.args[1] = {
        1'(below(2)), 2'b00, 5'(near(17)), 3'b000, 5'(near(17)), 8'(near(33)), 8'(near(33))
      };
    end
    if (opcode == 8'h09 && below(2) == 0) begin
      command.args[2] = near(BankRows);
      command.args[3] = command.args[0][0] ? near(64) : near(4);
    end
    if (opcode == 8'h09 && below(4) != 0) begin
      command.args[0][2:1] = 2'd0;
    end
    if (opcode == 8'h09 && command.args[0][2:1] != 2'd0 && below(2) == 0) begin
      command.args[1] = near(NumPolicies);
    end
    return command;
  endfunction

  task automatic software_random(input int unsigned commands);
    int unsigned pushed;
    logic [31:0] data;
    bit got;
    pushed = 0;
    while (pushed < commands) begin
      unique case (below(
          10
      ))
        0, 1, 2, 3, 4: begin
          if (cpl_expected.size() < 40) begin
            push_ok(random_command(16'(random_word())));
            pushed++;
          end
        end
        5, 6, 7: take_entry(got);
        8: begin
          reg_read(AddrEvqLevel, data);
          check(data <= QueueDepth, $sformatf("EVQ_LEVEL %0d", data));
          check(data <= evt_expected.size() + cpl_expected.size(), $sformatf(
                "EVQ_LEVEL %0d above %0d outstanding entries",
                data,
                evt_expected.size() + cpl_expected.size()
                ));
        end
        default: begin
          logic [31:0] status;
          logic epoch_before;
          data = random_word();
          epoch_before = epoch;
          fork
            reg_write(AddrScratch, data);
            reg_read(AddrStatus, status);
          join
          if (epoch == epoch_before) begin
            check((status & ~StatusBusy) == (StatusInitDone | (epoch ? StatusEpoch : 0)), $sformatf(
                  "STATUS 0x%08x during traffic", status));
          end
          expect_reg(AddrScratch, data, "SCRATCH during traffic");
        end
      endcase
    end
  endtask

  task automatic test_random(input int unsigned commands);
    start_test("random");
    ins_max_delay = 6;
    ins_max_retire = 8;
    ins_ready_percent = 50;
    axi_max_delay = 3;
    evt_percent = 2;
    fork
      software_random(commands);
      // the event rate changes now and then, with short bursts of one event every cycle
      forever begin
        repeat (50 + below(200)) @(negedge clk);
        epoch = !epoch;
        unique case (below(
            5
        ))
          0: evt_percent = 0;
          1, 2: evt_percent = 1;
          3: evt_percent = 5;
          default: begin
            evt_percent = 100;
            repeat (5 + below(30)) @(negedge clk);
            evt_percent = 1;
          end
        endcase
      end
    join_any
    disable fork;
    evt_percent = 0;
    repeat (4) @(negedge clk);
    drain("random");
    expect_reg(AddrEventDrops, events_dropped, "EVENT_DROPS against the dropped events");
    expect_reg(AddrIrqStatus, events_dropped > 0 ? IrqEventDropped : 0, "IRQ_STATUS after the run");
    $display("  random: %0d events offered, %0d dropped, %0d commands reached sme_ins",
             events_offered, events_dropped, ins_received);
    end_test();
  endtask

  // A reset in mid-traffic empties everything, and an access in the first cycle after it works
  task automatic test_reset_traffic();
    logic [31:0] data;
    logic [1:0] resp;
    cmd_t command;

    start_test("reset_traffic");
    for (int unsigned round = 0; round < 6; round++) begin
      ins_max_delay = 8;
      evt_percent   = 10;
      reg_write(AddrIrqEnable, IrqEvqNonempty | IrqEventDropped);
      fork
        software_random(1000);
        repeat (100 + below(600)) @(negedge clk);
      join_any
      disable fork;

      // reset with every valid still high
      evt_manual = 1'b1;
      evt_valid = 1'b1;
      rst_n = 1'b0;
      @(negedge clk);
      awvalid = 1'b1;
      awaddr  = AddrScratch;
      wvalid  = 1'b1;
      wdata   = 32'hC0FF_EE00 + round;
      wstrb   = 4'hf;
      bready  = 1'b1;
      arvalid = 1'b1;
      araddr  = AddrId;
      rready  = 1'b1;
      repeat (2 + below(
          3
      )) begin
        @(posedge clk);
        check(!awready && !wready && !arready && !bvalid && !rvalid && !cmd_valid && !evt_taken,
              "a port took a transfer in reset");
        @(negedge clk);
      end
      clear_expectations();
      ins_received = 0;
      sa_received = 0;
      evt_valid = 1'b0;
      rst_n = 1'b1;

      // the held write and read go through in the first cycle after reset
      @(posedge clk);
      check(awready && wready && arready, "AXI not ready in the first cycle after reset");
      @(negedge clk);
      awvalid = 1'b0;
      wvalid  = 1'b0;
      arvalid = 1'b0;
      fork
        begin
          do @(posedge clk); while (!rvalid);
          check(rdata == (32'h5350_0100 | 32'(DualStack)) && rresp == RespOkay,
                "read in the first cycle after reset");
          @(negedge clk);
          rready = 1'b0;
        end
        begin
          do @(posedge clk); while (!bvalid);
          check(bresp == RespOkay, "write in the first cycle after reset");
          @(negedge clk);
          bready = 1'b0;
        end
      join
      evt_manual  = 1'b0;
      evt_percent = 0;

      expect_reg(AddrScratch, 32'hC0FF_EE00 + round, "SCRATCH written in the first cycle");
      expect_reg(AddrCmdqLevel, 0, "CMDQ_LEVEL after reset");
      expect_reg(AddrEvqLevel, 0, "EVQ_LEVEL after reset");
      expect_reg(AddrEventDrops, 0, "EVENT_DROPS after reset");
      expect_reg(AddrIrqEnable, 0, "IRQ_ENABLE after reset");
      expect_reg(AddrIrqStatus, 0, "IRQ_STATUS after reset");
      for (int unsigned a = 0; a < CmdArgWords; a++) begin
        expect_reg(AddrCmdArg0 + 12'(4 * a), 0, $sformatf("CMD_ARG%0d after reset", a));
      end
      repeat (30) @(negedge clk);
      check(ins_received == 0 && sa_received == 0,
            "a command from before the reset reached sme_ins or sme_seq_cmd");
      expect_reg(AddrEvqLevel, 0, "no completion from before the reset");

      command = make_command(8'h02, 16'(round));
      command.args[23] = 0;
      push_ok(command);
      drain("after reset");
    end

    // an access presented in the first cycle after a plain reset
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    axi_max_delay = 0;
    rst_n = 1'b1;
    clear_expectations();
    fork
      axi_write(AddrCmdPush, 32'h7777_0000, 4'hf, resp, 2);
      begin
        @(posedge clk);
        check(awready && wready, "push not taken in the first cycle after reset");
      end
    join
    check(resp == RespOkay, "push in the first cycle after reset");
    expect_command(make_command(8'h00, 16'h7777));
    drain("first-cycle push");
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h9E37_79B9 ^ (seed * 32'h0100_0193);
    if (rng_state == 0) rng_state = 1;
    tests_failed = 0;
    ins_received = 0;
    test_name = "setup";
    set_defaults();
    clear_expectations();
    evt_valid = 1'b0;
    evt = '0;
    report_drops = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    if (AddrWidth != 32) begin
      $display("FAIL setup: the command model covers IPv4 builds only");
      $fatal(1, "unsupported build");
    end

    test_reset_values();
    test_access_types();
    test_write_orders();
    test_command_checks();
    test_cmdq_overflow();
    test_start_gating();
    test_event_limit();
    test_taken_order();
    test_interrupt();
    test_ecc();
    test_error_log();
    test_report_drops();
    test_random(600);
    test_reset_traffic();

    if (tests_failed > 0) begin
      $fatal(1, "%0d tests failed", tests_failed);
    end
    $finish;
  end

endmodule
