// Control-path testbench of sme_top, test picked with +test=NAME
module tb_ctrl;

  import sme_cfg_pkg::*;
  import sme_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 2_000_000;

  // The RTL sets no time unit, so the clock uses whole default units and every
  // check counts cycles.
  always #5 clk = ~clk;

  // A falling edge before the first clock edge, so asynchronous resets see it.
  initial #1 rst_n = 1'b0;
  always @(posedge clk) cycle <= cycle + 1;

  // AXI4-Lite
  logic               awvalid;
  logic               awready;
  logic        [11:0] awaddr;
  logic        [ 2:0] awprot;
  logic               wvalid;
  logic               wready;
  logic        [31:0] wdata;
  logic        [ 3:0] wstrb;
  logic               bvalid;
  logic               bready;
  logic        [ 1:0] bresp;
  logic               arvalid;
  logic               arready;
  logic        [11:0] araddr;
  logic        [ 2:0] arprot;
  logic               rvalid;
  logic               rready;
  logic        [31:0] rdata;
  logic        [ 1:0] rresp;

  // datapath channels, idle unless a test drives them
  logic               ob_req_valid = 1'b0;
  logic               ob_req_ready;
  sel_req_t           ob_req = '0;
  logic               ob_res_valid;
  sel_res_t           ob_res;
  logic               ib_req_valid = 1'b0;
  logic               ib_req_ready;
  sel_req_t           ib_req = '0;
  logic               ib_res_valid;
  sel_res_t           ib_res;
  logic               sa_req_valid = 1'b0;
  logic               sa_req_ready;
  sa_req_t            sa_req = '0;
  logic               sa_res_valid;
  sa_res_t            sa_res;
  logic               commit_req_valid = 1'b0;
  logic               commit_req_ready;
  commit_req_t        commit_req = '0;
  logic               commit_rsp_valid;
  commit_rsp_t        commit_rsp;
  logic               irq;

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
      .ob_req_valid_i    (ob_req_valid),
      .ob_req_ready_o    (ob_req_ready),
      .ob_req_i          (ob_req),
      .ob_res_valid_o    (ob_res_valid),
      .ob_res_ready_i    (1'b1),
      .ob_res_o          (ob_res),
      .ib_req_valid_i    (ib_req_valid),
      .ib_req_ready_o    (ib_req_ready),
      .ib_req_i          (ib_req),
      .ib_res_valid_o    (ib_res_valid),
      .ib_res_ready_i    (1'b1),
      .ib_res_o          (ib_res),
      .sa_req_valid_i    (sa_req_valid),
      .sa_req_ready_o    (sa_req_ready),
      .sa_req_i          (sa_req),
      .sa_res_valid_o    (sa_res_valid),
      .sa_res_ready_i    (1'b1),
      .sa_res_o          (sa_res),
      .commit_req_valid_i(commit_req_valid),
      .commit_req_ready_o(commit_req_ready),
      .commit_req_i      (commit_req),
      .commit_rsp_valid_o(commit_rsp_valid),
      .commit_rsp_ready_i(1'b1),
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

  `include "ctrl_lib.svh"

  // ---------------------------------------------------------------------------
  // Bus and channel checks
  // ---------------------------------------------------------------------------

  // AXI responses hold until taken, and the only error is SLVERR
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else note_error("B response changed before its handshake");
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else note_error("R response changed before its handshake");
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> bresp == RespOkay || bresp == RespSlvErr)
  else note_error($sformatf("bresp %b", bresp));
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rresp == RespOkay)
  else note_error($sformatf("rresp %b on a read", rresp));
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awready, wready, bvalid, arready, rvalid, irq}
  ))
  else note_error("AXI handshake or irq_o unknown");

  // Every selector result answers an accepted request, in order and with its tag.
  logic [TagWidth-1:0] ob_tags[$];
  logic [TagWidth-1:0] ib_tags[$];
  int unsigned ob_results = 0;
  int unsigned ib_results = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      ob_tags.delete();
      ib_tags.delete();
    end else begin
      if (ob_req_valid && ob_req_ready) ob_tags.push_back(ob_req.tag);
      if (ib_req_valid && ib_req_ready) ib_tags.push_back(ib_req.tag);
      if (ob_res_valid === 1'b1) begin
        ob_results++;
        if (ob_tags.size() == 0) note_error("outbound result without a request");
        else if (ob_res.tag !== ob_tags.pop_front()) note_error("outbound result tag out of order");
      end
      if (ib_res_valid === 1'b1) begin
        ib_results++;
        if (ib_tags.size() == 0) note_error("inbound result without a request");
        else if (ib_res.tag !== ib_tags.pop_front()) note_error("inbound result tag out of order");
      end
      if (sa_res_valid !== 1'b0) note_error("SA result valid, the SA channel is not built");
      if (commit_rsp_valid !== 1'b0) note_error("commit response valid, the channel is not built");
    end
  end

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  `include "ctrl_register_tests.svh"
  `include "ctrl_queue_tests.svh"
  `include "ctrl_command_tests.svh"
  `include "ctrl_reset_tests.svh"
  `include "ctrl_random_test.svh"

  always @(posedge clk) begin
    if (cycle > max_cycles && !test_done) begin
      fail_now($sformatf("watchdog, no verdict after %0d cycles", max_cycles));
    end
  end

  initial begin
    int unsigned seed;

    void'($value$plusargs("max_cycles=%d", max_cycles));
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom();
    host.set_seed(seed);
    random_state = seed;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "unnamed";
      fail_now("no +test=NAME given");
    end
    $display("test %s seed %0d", test_name, seed);

    case (test_name)
      "reg_reset": test_reg_reset();
      "reg_access": test_reg_access();
      "reg_strobe": test_reg_strobe();
      "reg_unmapped": test_reg_unmapped();
      "id_config": test_id_config();
      "nop_order": test_nop_order();
      "cmdq_overflow": test_cmdq_overflow();
      "evq_order": test_evq_order();
      "evq_full": test_evq_full();
      "evq_empty": test_evq_empty();
      "evq_pop_empty": test_evq_pop_empty();
      "irq": test_irq();
      "bad_opcode": test_bad_opcode();
      "not_built": test_not_built();
      "check_policy_add": test_check_policy_add();
      "check_policy_modify": test_check_policy_modify();
      "check_tuple_set": test_check_tuple_set();
      "check_slot_clear": test_check_slot_clear();
      "batch_failed": test_batch_failed();
      "reset_traffic": test_reset_traffic();
      "axi_first_cycle": test_axi_first_cycle();
      "init_commands": test_init_commands();
      "push_capture": test_push_capture();
      "ready_init": test_ready_init();
      "random": test_random();
      default: fail_now("unknown test");
    endcase
    finish_test();
  end

endmodule
