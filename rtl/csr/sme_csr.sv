// Control unit: AXI4-Lite registers, command queue, sequencer, completion and event queue
//
// Software stages a command in the argument words and pushes it into the command queue. The
// sequencer runs one command at a time, answers bad commands itself, hands policy commands to
// sme_ins and SA commands to sme_seq_cmd, and posts one completion per command into the
// completion and event queue, which datapath events share. Limit events and error log events meet
// in the event merge in front of the queue. The error log stays outside, and its entries are read
// through an index that the register block drives from the read address.
`include "sme_assert.svh"

module sme_csr
  import sme_pkg::*;
#(
    parameter  int unsigned LogEntries    = 16,
    localparam int unsigned LogIndexWidth = $clog2(LogEntries),
    localparam int unsigned LogLevelWidth = $clog2(LogEntries + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite control
    input  logic        s_axi_awvalid_i,
    output logic        s_axi_awready_o,
    input  logic [11:0] s_axi_awaddr_i,
    input  logic [ 2:0] s_axi_awprot_i,
    input  logic        s_axi_wvalid_i,
    output logic        s_axi_wready_o,
    input  logic [31:0] s_axi_wdata_i,
    input  logic [ 3:0] s_axi_wstrb_i,
    output logic        s_axi_bvalid_o,
    input  logic        s_axi_bready_i,
    output logic [ 1:0] s_axi_bresp_o,
    input  logic        s_axi_arvalid_i,
    output logic        s_axi_arready_o,
    input  logic [11:0] s_axi_araddr_i,
    input  logic [ 2:0] s_axi_arprot_i,
    output logic        s_axi_rvalid_o,
    input  logic        s_axi_rready_i,
    output logic [31:0] s_axi_rdata_o,
    output logic [ 1:0] s_axi_rresp_o,

    // commands to sme_ins
    output logic cmd_valid_o,
    input  logic cmd_ready_i,
    output cmd_t cmd_o,
    input  logic cpl_valid_i,
    input  cpl_t cpl_i,
    output logic stage_refused_o,

    // SA commands to sme_seq_cmd
    output logic sa_cmd_valid_o,
    input  logic sa_cmd_ready_i,
    output cmd_t sa_cmd_o,
    input  logic sa_cpl_valid_i,
    input  cpl_t sa_cpl_i,

    // limit events from sme_seq
    input  logic limit_evt_valid_i,
    input  evt_t limit_evt_i,
    output logic limit_evt_ready_o,

    // error log events
    input  logic log_evt_valid_i,
    input  evt_t log_evt_i,
    output logic log_evt_turn_o,

    // error log
    output logic                                             log_clear_o,
    output logic   [ LogIndexWidth-1:0]                      log_read_index_o,
    input  logic                                             log_read_valid_i,
    input  table_e                                           log_read_table_i,
    input  logic   [              31:0]                      log_read_address_i,
    input  logic   [              15:0]                      log_read_count_i,
    input  logic   [ LogLevelWidth-1:0]                      log_level_i,
    input  logic   [              31:0]                      log_full_i,
    input  logic   [ReportingUnits-1:0][ReportDropWidth-1:0] report_drops_i,

    // status
    input logic init_done_i,
    input logic epoch_i,
    input logic batch_failed_i,
    input logic busy_i,

    output logic irq_o
);

  localparam int unsigned ByteAddrWidth = 12;
  localparam int unsigned WordAddrWidth = ByteAddrWidth - 2;
  localparam int unsigned CmdCountWidth = $clog2(CmdFifoDepth + 1);
  localparam int unsigned EvqCountWidth = $clog2(EvqDepth + 1);

  // register access
  logic                           reg_write;
  logic       [WordAddrWidth-1:0] reg_write_addr;
  logic       [             31:0] reg_write_data;
  logic       [              3:0] reg_write_strb;
  logic                           reg_write_error;
  logic       [WordAddrWidth-1:0] reg_read_addr;
  logic       [             31:0] reg_read_data;

  // command queue
  logic                           cmdq_push_valid;
  logic                           cmdq_push_ready;
  cmd_t                           cmdq_push;
  logic                           cmdq_pop_valid;
  logic                           cmdq_pop_ready;
  cmd_t                           cmdq_pop;
  logic                           cmdq_pop_uncorrectable;
  logic       [CmdCountWidth-1:0] cmdq_count;

  // completion and event queue
  logic                           post_valid;
  evq_entry_t                     post;
  logic                           post_taken;
  logic                           evq_head_valid;
  evq_entry_t                     evq_head;
  logic                           evq_pop;
  logic       [EvqCountWidth-1:0] evq_count;
  logic                           evt_valid;
  evt_t                           evt;
  logic                           evt_ready;
  logic                           evt_dropped;

  logic                           seq_active;
  logic                           busy;

  assign busy = seq_active || busy_i;

  sme_csr_axi #(
      .ByteAddrWidth(ByteAddrWidth)
  ) u_axi (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s_axi_awvalid_i  (s_axi_awvalid_i),
      .s_axi_awready_o  (s_axi_awready_o),
      .s_axi_awaddr_i   (s_axi_awaddr_i),
      .s_axi_awprot_i   (s_axi_awprot_i),
      .s_axi_wvalid_i   (s_axi_wvalid_i),
      .s_axi_wready_o   (s_axi_wready_o),
      .s_axi_wdata_i    (s_axi_wdata_i),
      .s_axi_wstrb_i    (s_axi_wstrb_i),
      .s_axi_bvalid_o   (s_axi_bvalid_o),
      .s_axi_bready_i   (s_axi_bready_i),
      .s_axi_bresp_o    (s_axi_bresp_o),
      .s_axi_arvalid_i  (s_axi_arvalid_i),
      .s_axi_arready_o  (s_axi_arready_o),
      .s_axi_araddr_i   (s_axi_araddr_i),
      .s_axi_arprot_i   (s_axi_arprot_i),
      .s_axi_rvalid_o   (s_axi_rvalid_o),
      .s_axi_rready_i   (s_axi_rready_i),
      .s_axi_rdata_o    (s_axi_rdata_o),
      .s_axi_rresp_o    (s_axi_rresp_o),
      .reg_write_o      (reg_write),
      .reg_write_addr_o (reg_write_addr),
      .reg_write_data_o (reg_write_data),
      .reg_write_strb_o (reg_write_strb),
      .reg_write_error_i(reg_write_error),
      .reg_read_addr_o  (reg_read_addr),
      .reg_read_data_i  (reg_read_data)
  );

  sme_csr_regs #(
      .WordAddrWidth(WordAddrWidth),
      .LogEntries   (LogEntries)
  ) u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .reg_write_i       (reg_write),
      .reg_write_addr_i  (reg_write_addr),
      .reg_write_data_i  (reg_write_data),
      .reg_write_strb_i  (reg_write_strb),
      .reg_write_error_o (reg_write_error),
      .reg_read_addr_i   (reg_read_addr),
      .reg_read_data_o   (reg_read_data),
      .cmdq_push_valid_o (cmdq_push_valid),
      .cmdq_push_ready_i (cmdq_push_ready),
      .cmdq_push_o       (cmdq_push),
      .cmdq_count_i      (cmdq_count),
      .evq_head_valid_i  (evq_head_valid),
      .evq_head_i        (evq_head),
      .evq_pop_o         (evq_pop),
      .evq_count_i       (evq_count),
      .evt_dropped_i     (evt_dropped),
      .log_clear_o       (log_clear_o),
      .log_read_index_o  (log_read_index_o),
      .log_read_valid_i  (log_read_valid_i),
      .log_read_table_i  (log_read_table_i),
      .log_read_address_i(log_read_address_i),
      .log_read_count_i  (log_read_count_i),
      .log_level_i       (log_level_i),
      .log_full_i        (log_full_i),
      .report_drops_i    (report_drops_i),
      .init_done_i       (init_done_i),
      .busy_i            (busy),
      .epoch_i           (epoch_i),
      .batch_failed_i    (batch_failed_i),
      .irq_o             (irq_o)
  );

  sme_csr_cmdq u_cmdq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .push_valid_i       (cmdq_push_valid),
      .push_ready_o       (cmdq_push_ready),
      .push_i             (cmdq_push),
      .pop_valid_o        (cmdq_pop_valid),
      .pop_ready_i        (cmdq_pop_ready),
      .pop_o              (cmdq_pop),
      .pop_uncorrectable_o(cmdq_pop_uncorrectable),
      .count_o            (cmdq_count)
  );

  sme_csr_seq u_seq (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .init_done_i             (init_done_i),
      .busy_i                  (busy_i),
      .cmdq_pop_valid_i        (cmdq_pop_valid),
      .cmdq_pop_ready_o        (cmdq_pop_ready),
      .cmdq_pop_i              (cmdq_pop),
      .cmdq_pop_uncorrectable_i(cmdq_pop_uncorrectable),
      .cmd_valid_o             (cmd_valid_o),
      .cmd_ready_i             (cmd_ready_i),
      .cmd_o                   (cmd_o),
      .cpl_valid_i             (cpl_valid_i),
      .cpl_i                   (cpl_i),
      .stage_refused_o         (stage_refused_o),
      .sa_cmd_valid_o          (sa_cmd_valid_o),
      .sa_cmd_ready_i          (sa_cmd_ready_i),
      .sa_cmd_o                (sa_cmd_o),
      .sa_cpl_valid_i          (sa_cpl_valid_i),
      .sa_cpl_i                (sa_cpl_i),
      .post_valid_o            (post_valid),
      .post_o                  (post),
      .post_taken_i            (post_taken),
      .active_o                (seq_active)
  );

  sme_ecc_evt_merge u_evt_merge (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .limit_valid_i(limit_evt_valid_i),
      .limit_evt_i  (limit_evt_i),
      .limit_ready_o(limit_evt_ready_o),
      .log_valid_i  (log_evt_valid_i),
      .log_evt_i    (log_evt_i),
      .log_turn_o   (log_evt_turn_o),
      .evt_valid_o  (evt_valid),
      .evt_o        (evt),
      .room_i       (evt_ready)
  );

  sme_csr_evq u_evq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cpl_valid_i  (post_valid),
      .cpl_i        (post),
      .cpl_taken_o  (post_taken),
      .evt_valid_i  (evt_valid),
      .evt_i        (evt),
      .evt_ready_o  (evt_ready),
      .evt_dropped_o(evt_dropped),
      .head_valid_o (evq_head_valid),
      .head_o       (evq_head),
      .pop_i        (evq_pop),
      .count_o      (evq_count)
  );

  `SME_ASSERT_KNOWN(CmdValidKnown, {cmd_valid_o, sa_cmd_valid_o})
  `SME_ASSERT_KNOWN(StageRefusedKnown, stage_refused_o)
  `SME_ASSERT_KNOWN(EvtAnswersKnown, {limit_evt_ready_o, log_evt_turn_o})
  `SME_ASSERT_KNOWN(LogClearKnown, log_clear_o)
  `SME_ASSERT_KNOWN(AxiValidsKnown, {s_axi_awready_o, s_axi_wready_o, s_axi_bvalid_o,
                                     s_axi_arready_o, s_axi_rvalid_o})

endmodule
