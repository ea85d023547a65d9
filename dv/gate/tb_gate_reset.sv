// Reset check of a netlist: every control output is known once reset has been applied from X
`timescale 1ns / 1ps

module tb_gate_reset;
  import sme_pkg::*;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned CheckCycles = 2000;

  logic clk;
  logic rst_n;

  // control outputs
  logic awready;
  logic wready;
  logic bvalid;
  logic arready;
  logic rvalid;
  logic ob_req_ready;
  logic ob_res_valid;
  logic ib_req_ready;
  logic ib_res_valid;
  logic sa_req_ready;
  logic sa_res_valid;
  logic commit_req_ready;
  logic commit_rsp_valid;
  logic irq;

  // data outputs, not checked
  logic [1:0] bresp;
  logic [31:0] rdata;
  logic [1:0] rresp;
  sel_res_t ob_res;
  sel_res_t ib_res;
  sa_res_t sa_res;
  commit_rsp_t commit_rsp;

  // Inputs are idle and known, with every ready input asserted.
  sme_top dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .s_axi_awvalid_i   (1'b0),
      .s_axi_awready_o   (awready),
      .s_axi_awaddr_i    ('0),
      .s_axi_awprot_i    ('0),
      .s_axi_wvalid_i    (1'b0),
      .s_axi_wready_o    (wready),
      .s_axi_wdata_i     ('0),
      .s_axi_wstrb_i     ('0),
      .s_axi_bvalid_o    (bvalid),
      .s_axi_bready_i    (1'b1),
      .s_axi_bresp_o     (bresp),
      .s_axi_arvalid_i   (1'b0),
      .s_axi_arready_o   (arready),
      .s_axi_araddr_i    ('0),
      .s_axi_arprot_i    ('0),
      .s_axi_rvalid_o    (rvalid),
      .s_axi_rready_i    (1'b1),
      .s_axi_rdata_o     (rdata),
      .s_axi_rresp_o     (rresp),
      .ob_req_valid_i    (1'b0),
      .ob_req_ready_o    (ob_req_ready),
      .ob_req_i          ('0),
      .ob_res_valid_o    (ob_res_valid),
      .ob_res_ready_i    (1'b1),
      .ob_res_o          (ob_res),
      .ib_req_valid_i    (1'b0),
      .ib_req_ready_o    (ib_req_ready),
      .ib_req_i          ('0),
      .ib_res_valid_o    (ib_res_valid),
      .ib_res_ready_i    (1'b1),
      .ib_res_o          (ib_res),
      .sa_req_valid_i    (1'b0),
      .sa_req_ready_o    (sa_req_ready),
      .sa_req_i          ('0),
      .sa_res_valid_o    (sa_res_valid),
      .sa_res_ready_i    (1'b1),
      .sa_res_o          (sa_res),
      .commit_req_valid_i(1'b0),
      .commit_req_ready_o(commit_req_ready),
      .commit_req_i      ('0),
      .commit_rsp_valid_o(commit_rsp_valid),
      .commit_rsp_ready_i(1'b1),
      .commit_rsp_o      (commit_rsp),
      .irq_o             (irq)
  );

  initial clk = 1'b0;
  always #1.25 clk = !clk;

  function automatic logic [13:0] control();
    return {
      awready,
      wready,
      bvalid,
      arready,
      rvalid,
      ob_req_ready,
      ob_res_valid,
      ib_req_ready,
      ib_res_valid,
      sa_req_ready,
      sa_res_valid,
      commit_req_ready,
      commit_rsp_valid,
      irq
    };
  endfunction

  // Checks run a nanosecond after each rising edge, from the second edge of reset on.
  initial begin
    int unsigned unknown_cycles;
    unknown_cycles = 0;
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    for (int unsigned cycle = 0; cycle < ResetCycles + CheckCycles; cycle++) begin
      if (cycle == ResetCycles) rst_n = 1'b1;
      #1;
      if ($isunknown(control())) begin
        if (unknown_cycles < 10) begin
          $error("cycle %0d: control outputs %b (awready wready bvalid arready rvalid ob_req_ready ob_res_valid ib_req_ready ib_res_valid sa_req_ready sa_res_valid commit_req_ready commit_rsp_valid irq)",
                 cycle, control());
        end
        unknown_cycles++;
      end
      @(posedge clk);
    end
    if (unknown_cycles == 0) begin
      $display("PASS gate_reset: control outputs known in %0d cycles of reset and %0d after",
               ResetCycles, CheckCycles);
    end else begin
      $display("FAIL gate_reset: control outputs unknown in %0d cycles", unknown_cycles);
    end
    $finish;
  end

endmodule
