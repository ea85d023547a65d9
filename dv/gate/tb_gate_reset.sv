// Netlist check from X through reset, the initialization sweep and random traffic
`timescale 1ns / 1ps

module tb_gate_reset;
  import sme_pkg::*;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned InitTimeout = 40_000;
  localparam int unsigned PhaseCycles = 400;
  localparam int unsigned Phases = 10;
  localparam int unsigned DrainTimeout = 2_000;
  localparam int unsigned MinRequests = 100;
  localparam int unsigned MinRefusedRun = 32;
  localparam int unsigned Seed = 1;

  localparam logic [11:0] StatusAddr = 12'h008;
  localparam logic [11:0] IrqEnableAddr = 12'h014;
  localparam logic [11:0] EvqLevelAddr = 12'h01c;
  localparam logic [11:0] EvqPopAddr = 12'h0e0;
  localparam logic [7:0] OpNop = 8'h00;
  localparam logic [7:0] OpEngineSync = 8'h13;
  localparam logic [1:0] RespOkay = 2'b00;

  localparam int unsigned Channels = 4;
  localparam string ChannelNames[Channels] = '{"ob", "ib", "sa", "commit"};

  typedef enum int {
    StepSweep,
    StepTraffic,
    StepDrain,
    StepDone
  } step_e;

  logic clk;
  logic rst_n;

  // request and result handshakes, ob ib sa commit
  logic [Channels-1:0] req_valid;
  logic [Channels-1:0] req_ready;
  logic [Channels-1:0] res_valid;
  logic [Channels-1:0] res_ready;

  sel_req_t ob_req;
  sel_req_t ib_req;
  sa_req_t sa_req;
  commit_req_t commit_req;

  // AXI4-Lite
  logic awvalid;
  logic awready;
  logic [11:0] awaddr;
  logic [2:0] awprot;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [11:0] araddr;
  logic [2:0] arprot;
  logic rvalid;
  logic rready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic irq;

  // data outputs, not checked
  sel_res_t ob_res;
  sel_res_t ib_res;
  sa_res_t sa_res;
  commit_rsp_t commit_rsp;

  sme_top dut (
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
      .ob_req_valid_i    (req_valid[0]),
      .ob_req_ready_o    (req_ready[0]),
      .ob_req_i          (ob_req),
      .ob_res_valid_o    (res_valid[0]),
      .ob_res_ready_i    (res_ready[0]),
      .ob_res_o          (ob_res),
      .ib_req_valid_i    (req_valid[1]),
      .ib_req_ready_o    (req_ready[1]),
      .ib_req_i          (ib_req),
      .ib_res_valid_o    (res_valid[1]),
      .ib_res_ready_i    (res_ready[1]),
      .ib_res_o          (ib_res),
      .sa_req_valid_i    (req_valid[2]),
      .sa_req_ready_o    (req_ready[2]),
      .sa_req_i          (sa_req),
      .sa_res_valid_o    (res_valid[2]),
      .sa_res_ready_i    (res_ready[2]),
      .sa_res_o          (sa_res),
      .commit_req_valid_i(req_valid[3]),
      .commit_req_ready_o(req_ready[3]),
      .commit_req_i      (commit_req),
      .commit_rsp_valid_o(res_valid[3]),
      .commit_rsp_ready_i(res_ready[3]),
      .commit_rsp_o      (commit_rsp),
      .irq_o             (irq)
  );

  sme_axil_host host (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awvalid_o(awvalid),
      .awready_i(awready),
      .awaddr_o (awaddr),
      .awprot_o (awprot),
      .wvalid_o (wvalid),
      .wready_i (wready),
      .wdata_o  (wdata),
      .wstrb_o  (wstrb),
      .bvalid_i (bvalid),
      .bready_o (bready),
      .bresp_i  (bresp),
      .arvalid_o(arvalid),
      .arready_i(arready),
      .araddr_o (araddr),
      .arprot_o (arprot),
      .rvalid_i (rvalid),
      .rready_o (rready),
      .rdata_i  (rdata),
      .rresp_i  (rresp)
  );

  initial clk = 1'b0;
  always #1.25 clk = !clk;

  // run state
  step_e step = StepSweep;
  int unsigned cycle = 0;
  int unsigned traffic_start = 0;
  int unsigned drain_start = 0;
  int unsigned errors = 0;
  int unsigned unknown_cycles = 0;
  string first_error = "";
  logic [31:0] random_state = 32'h1;

  // per channel
  int unsigned offer_percent[Channels];
  int unsigned ready_percent[Channels];
  bit req_taken[Channels];
  int unsigned requests[Channels];
  int unsigned results[Channels];
  int unsigned refused[Channels];
  int unsigned refused_run[Channels];
  int unsigned longest_refused_run[Channels];

  // sweep and bus
  bit init_done_seen = 1'b0;
  bit bus_stop = 1'b0;
  bit bus_done = 1'b0;
  int unsigned address_cycle = 0;
  int sweep_read_cycle = -1;
  int first_ready_cycle = -1;
  bit early_ready = 1'b0;
  int unsigned commands = 0;
  int unsigned pops = 0;
  int unsigned irq_cycles = 0;
  int unsigned irq_rises = 0;
  logic irq_before = 1'b0;

  function automatic void note_error(input string message);
    if (errors == 0) first_error = message;
    errors++;
    if (errors <= 20) $display("[%0t] ERROR gate_reset: %s", $time, message);
  endfunction

  // xorshift32, so that both simulators draw the same traffic
  function automatic logic [31:0] next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return next_random() % 100 < percent;
  endfunction

  function automatic logic [1023:0] random_fill();
    logic [1023:0] bits;
    for (int unsigned word = 0; word < 32; word++) bits[32*word+:32] = next_random();
    return bits;
  endfunction

  function automatic logic [13:0] control();
    return {
      awready,
      wready,
      bvalid,
      arready,
      rvalid,
      req_ready[0],
      res_valid[0],
      req_ready[1],
      res_valid[1],
      req_ready[2],
      res_valid[2],
      req_ready[3],
      res_valid[3],
      irq
    };
  endfunction

  // New payloads are known random bits. A payload only changes after its transfer.
  task automatic new_request(input int unsigned channel);
    logic [1023:0] bits;
    bits = random_fill();
    case (channel)
      0: ob_req <= bits[$bits(sel_req_t)-1:0];
      1: ib_req <= bits[$bits(sel_req_t)-1:0];
      2: sa_req <= bits[$bits(sa_req_t)-1:0];
      default: commit_req <= bits[$bits(commit_req_t)-1:0];
    endcase
  endtask

  // Every result channel is stalled for one phase in five, so that its queue fills and its
  // request channel is refused. The other phases draw ready from 30 to 70 percent.
  task automatic new_phase(input int unsigned phase);
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      offer_percent[channel] = phase % 2 == 0 ? 100 : 50 + next_random() % 41;
      if (phase % 5 == channel + 1) ready_percent[channel] = 0;
      else ready_percent[channel] = 30 + next_random() % 41;
    end
  endtask

  function automatic bit all_answered();
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      if (results[channel] != requests[channel]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // step machine, one call a cycle
  task automatic advance();
    case (step)
      StepSweep: begin
        if (init_done_seen) begin
          step = StepTraffic;
          traffic_start = cycle;
          new_phase(0);
        end else if (cycle >= InitTimeout) begin
          note_error($sformatf("no INIT_DONE in %0d cycles", InitTimeout));
          step = StepDone;
        end
      end
      StepTraffic: begin
        if ((cycle - traffic_start) % PhaseCycles == 0 && cycle != traffic_start) begin
          if ((cycle - traffic_start) / PhaseCycles == Phases) begin
            step = StepDrain;
            drain_start = cycle;
            bus_stop = 1'b1;
            for (int unsigned channel = 0; channel < Channels; channel++) begin
              offer_percent[channel] = 0;
              ready_percent[channel] = 100;
            end
          end else begin
            new_phase((cycle - traffic_start) / PhaseCycles);
          end
        end
      end
      StepDrain: begin
        if (req_valid == '0 && all_answered() && bus_done) begin
          step = StepDone;
        end else if (cycle - drain_start >= DrainTimeout) begin
          note_error($sformatf("drain not finished in %0d cycles", DrainTimeout));
          step = StepDone;
        end
      end
      default: ;
    endcase
  endtask

  // Inputs change just after the rising edge. Valid stays high until its transfer.
  task automatic drive_inputs();
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      if (req_taken[channel] || !req_valid[channel]) begin
        if (chance(offer_percent[channel])) begin
          new_request(channel);
          req_valid[channel] <= 1'b1;
        end else begin
          req_valid[channel] <= 1'b0;
        end
      end
      res_ready[channel] <= chance(ready_percent[channel]);
    end
  endtask

  // Outputs are checked a nanosecond after the rising edge, when they have settled for the
  // next edge, so the handshakes seen here happen on that edge.
  task automatic check_outputs();
    if ($isunknown(control())) begin
      if (unknown_cycles < 10) begin
        $error("cycle %0d: control outputs %b (awready wready bvalid arready rvalid ob_req_ready ob_res_valid ib_req_ready ib_res_valid sa_req_ready sa_res_valid commit_req_ready commit_rsp_valid irq)",
               cycle, control());
      end
      unknown_cycles++;
    end

    if (arvalid === 1'b1 && arready === 1'b1) address_cycle = cycle;
    if (irq === 1'b1) irq_cycles++;
    if (irq === 1'b1 && irq_before !== 1'b1) irq_rises++;
    irq_before = irq;

    for (int unsigned channel = 0; channel < Channels; channel++) begin
      req_taken[channel] = req_valid[channel] && req_ready[channel] === 1'b1;
      if (req_ready[channel] !== 1'b0 && !rst_n) begin
        note_error($sformatf("cycle %0d: %s request ready %b in reset", cycle,
                             ChannelNames[channel], req_ready[channel]));
      end
      if (req_ready[channel] === 1'b1 && first_ready_cycle < 0) first_ready_cycle = cycle;
      if (req_taken[channel]) requests[channel]++;
      if (req_valid[channel] && req_ready[channel] === 1'b0 && step != StepSweep) begin
        refused[channel]++;
        refused_run[channel]++;
        if (refused_run[channel] > longest_refused_run[channel]) begin
          longest_refused_run[channel] = refused_run[channel];
        end
      end else begin
        refused_run[channel] = 0;
      end
      if (res_valid[channel] === 1'b1 && res_ready[channel]) begin
        results[channel]++;
        if (results[channel] > requests[channel]) begin
          note_error($sformatf("cycle %0d: %s result %0d without a request", cycle,
                               ChannelNames[channel], results[channel]));
        end
      end
    end
  endtask

  function automatic void check_resp(input string access, input logic [1:0] resp);
    if (resp !== RespOkay) note_error($sformatf("%s answered %b", access, resp));
  endfunction

  // STATUS is read until INIT_DONE. A read that shows the sweep still running was answered
  // after its address was taken, so no request ready may have been high up to that cycle.
  task automatic wait_init_done();
    logic [31:0] data;
    logic [ 1:0] resp;
    while (step == StepSweep) begin
      host.read(StatusAddr, data, resp);
      check_resp("STATUS read", resp);
      if (resp !== RespOkay) continue;
      if (data[0] === 1'b1) begin
        init_done_seen = 1'b1;
        $display("[%0t] gate_reset: INIT_DONE read in cycle %0d", $time, cycle);
        break;
      end
      sweep_read_cycle = address_cycle;
      if (first_ready_cycle >= 0 && first_ready_cycle <= sweep_read_cycle && !early_ready) begin
        early_ready = 1'b1;
        note_error($sformatf("request ready high in cycle %0d, before the sweep ended (STATUS read taken in cycle %0d)",
                             first_ready_cycle, sweep_read_cycle));
      end
    end
  endtask

  // Bus traffic after the sweep, so that the completion queue fills and empties and irq_o
  // follows it. ENGINE_SYNC goes first, so the later commits reach the SA checks. The pushes
  // draw from the host's stream, because two processes drawing from one stream in the same
  // time step could take their numbers in another order in another simulator.
  task automatic bus_traffic();
    logic [31:0] data;
    logic [ 1:0] resp;
    host.write(IrqEnableAddr, 32'h1, 4'hf, resp);
    check_resp("IRQ_ENABLE write", resp);
    while (!bus_stop) begin
      if (commands == 0 || host.next_random() % 100 < 40) begin
        host.push(commands == 0 ? OpEngineSync : OpNop, 16'(commands), resp);
        check_resp("CMD_PUSH write", resp);
        commands++;
      end
      host.read(EvqLevelAddr, data, resp);
      check_resp("EVQ_LEVEL read", resp);
      if (data[6:0] != 0) begin
        host.write(EvqPopAddr, 32'h0, 4'hf, resp);
        check_resp("EVQ_POP write", resp);
        pops++;
      end
      host.read(StatusAddr, data, resp);
      check_resp("STATUS read", resp);
    end
  endtask

  initial begin : bus
    host.set_seed(Seed);
    host.max_delay = 3;
    @(posedge rst_n);
    wait_init_done();
    if (init_done_seen) bus_traffic();
    bus_done = 1'b1;
  end

  function automatic void report();
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      $display("FIGURE gate_reset_%s_requests %0d", ChannelNames[channel], requests[channel]);
      $display("FIGURE gate_reset_%s_results %0d", ChannelNames[channel], results[channel]);
      $display("FIGURE gate_reset_%s_refused_cycles %0d", ChannelNames[channel],
               refused[channel]);
      $display("FIGURE gate_reset_%s_longest_refusal %0d", ChannelNames[channel],
               longest_refused_run[channel]);
    end
    $display("FIGURE gate_reset_init_done_cycle %0d", traffic_start);
    $display("FIGURE gate_reset_last_sweep_read %0d", sweep_read_cycle);
    $display("FIGURE gate_reset_first_ready %0d", first_ready_cycle);
    $display("FIGURE gate_reset_commands %0d", commands);
    $display("FIGURE gate_reset_events_popped %0d", pops);
    $display("FIGURE gate_reset_irq_cycles %0d", irq_cycles);
    $display("FIGURE gate_reset_irq_rises %0d", irq_rises);
    $display("FIGURE gate_reset_cycles %0d", cycle);
  endfunction

  // Checked only on a run that finished cleanly, so that an earlier failure reports itself alone
  function automatic void final_checks();
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      if (requests[channel] < MinRequests) begin
        note_error($sformatf("%s took %0d requests, fewer than %0d", ChannelNames[channel],
                             requests[channel], MinRequests));
      end
      if (results[channel] != requests[channel]) begin
        note_error($sformatf("%s gave %0d results for %0d requests", ChannelNames[channel],
                             results[channel], requests[channel]));
      end
      // The wheel and the commit schedule alone refuse a few cycles in a row, a full queue
      // refuses far longer.
      if (longest_refused_run[channel] < MinRefusedRun) begin
        note_error($sformatf("%s refused at most %0d cycles in a row, its queue never filled",
                             ChannelNames[channel], longest_refused_run[channel]));
      end
    end
  endfunction

  // Valid is high on every request channel from the start, with known payloads. Checks run
  // from the second rising edge of reset to the end.
  initial begin
    rst_n = 1'b0;
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      offer_percent[channel] = 100;
      ready_percent[channel] = 50;
      req_taken[channel] = 1'b0;
      requests[channel] = 0;
      results[channel] = 0;
      refused[channel] = 0;
      refused_run[channel] = 0;
      longest_refused_run[channel] = 0;
    end
    random_state = Seed ^ 32'h2545_f491;
    req_valid = '0;
    res_ready = '0;
    ob_req = '0;
    ib_req = '0;
    sa_req = '0;
    commit_req = '0;

    repeat (2) @(posedge clk);
    while (step != StepDone) begin
      if (cycle == ResetCycles) rst_n <= 1'b1;
      advance();
      drive_inputs();
      #1;
      check_outputs();
      cycle++;
      @(posedge clk);
    end

    if (host.errors != 0) note_error($sformatf("%0d bus errors in the host model", host.errors));
    if (errors == 0 && unknown_cycles == 0) final_checks();
    report();
    if (unknown_cycles != 0) begin
      $display("FAIL gate_reset: control outputs unknown in %0d cycles", unknown_cycles);
    end else if (errors != 0) begin
      $display("FAIL gate_reset: %s", first_error);
    end else begin
      $display("PASS gate_reset: control outputs known in %0d cycles from the second edge of reset, %0d of them after INIT_DONE",
               cycle, cycle - traffic_start);
    end
    $finish;
  end

endmodule
