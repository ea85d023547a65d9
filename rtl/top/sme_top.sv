// Smelter-SPD top level
//
// The classifier runs from the selector channels through sme_tss, sme_pri and sme_act. SA lookups
// go through sme_sad and sme_seq, which also applies commits and hands out outbound sequence
// numbers to sme_act. Commands arrive over AXI4-Lite in sme_csr and run in sme_ins (policy
// commands, with sme_r2p) or sme_seq_cmd (SA commands), and uncorrectable words go to the error
// log, whose events share the event input of sme_csr with those of sme_seq.
`include "sme_assert.svh"

module sme_top
  import sme_pkg::*;
(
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

    // outbound selectors
    input  logic     ob_req_valid_i,
    output logic     ob_req_ready_o,
    input  sel_req_t ob_req_i,
    output logic     ob_res_valid_o,
    input  logic     ob_res_ready_i,
    output sel_res_t ob_res_o,

    // inbound inner selectors
    input  logic     ib_req_valid_i,
    output logic     ib_req_ready_o,
    input  sel_req_t ib_req_i,
    output logic     ib_res_valid_o,
    input  logic     ib_res_ready_i,
    output sel_res_t ib_res_o,

    // inbound SA lookups
    input  logic    sa_req_valid_i,
    output logic    sa_req_ready_o,
    input  sa_req_t sa_req_i,
    output logic    sa_res_valid_o,
    input  logic    sa_res_ready_i,
    output sa_res_t sa_res_o,

    // anti-replay commits
    input  logic        commit_req_valid_i,
    output logic        commit_req_ready_o,
    input  commit_req_t commit_req_i,
    output logic        commit_rsp_valid_o,
    input  logic        commit_rsp_ready_i,
    output commit_rsp_t commit_rsp_o,

    output logic irq_o
);

  localparam int unsigned LogEntries = 16;
  localparam int unsigned LogSources = 5;
  localparam int unsigned LogIndexWidth = $clog2(LogEntries);
  localparam int unsigned LogLevelWidth = $clog2(LogEntries + 1);

  logic rst_sync_n;

  // commands
  logic cmd_valid;
  logic cmd_ready;
  cmd_t cmd;
  logic cpl_valid;
  cpl_t cpl;
  logic stage_refused;
  logic sa_cmd_valid;
  logic sa_cmd_ready;
  cmd_t sa_cmd;
  logic sa_cpl_valid;
  cpl_t sa_cpl;

  // datapath events
  logic seq_evt_valid;
  evt_t seq_evt;
  logic seq_evt_ready;

  // error reports and log
  logic                       lookup_error_valid;
  table_e                     lookup_error_table;
  logic   [             31:0] lookup_error_address;
  logic                       scrub_error_valid;
  table_e                     scrub_error_table;
  logic   [             31:0] scrub_error_address;
  logic                       act_error_valid;
  table_e                     act_error_table;
  logic   [             31:0] act_error_address;
  logic                       sad_error_valid;
  table_e                     sad_error_table;
  logic   [             31:0] sad_error_address;
  logic                       seq_error_valid;
  table_e                     seq_error_table;
  logic   [             31:0] seq_error_address;
  logic   [   LogSources-1:0] report_valid;
  table_e [   LogSources-1:0] report_table;
  logic   [   LogSources-1:0][31:0] report_address;
  logic                       log_evt_valid;
  evt_t                       log_evt;
  logic                       log_evt_turn;
  logic                       log_clear;
  logic   [LogIndexWidth-1:0] log_read_index;
  logic                       log_read_valid;
  table_e                     log_read_table;
  logic   [             31:0] log_read_address;
  logic   [             15:0] log_read_count;
  logic   [LogLevelWidth-1:0] log_level;
  logic   [             31:0] log_full;

  // reports dropped by the report queues of sme_act, sme_sad and sme_seq
  logic   [ReportDropWidth-1:0] act_report_drops;
  logic   [ReportDropWidth-1:0] sad_report_drops;
  logic   [ReportDropWidth-1:0] seq_report_drops;

  // outbound handle check
  logic       hcheck_valid;
  logic       hcheck_ready;
  sa_handle_t hcheck_sa;
  logic       hcheck_rsp_valid;
  code_e      hcheck_code;

  // range expansion
  logic                                 r2p_start;
  logic                                 r2p_ready;
  selector_t                            r2p_selector;
  logic                                 r2p_count_valid;
  logic          [ExpansionCountWidth-1:0] r2p_count;
  logic                                 r2p_too_many;
  logic                                 r2p_entry_valid;
  logic                                 r2p_entry_ready;
  prefix_entry_t                        r2p_entry;
  logic                                 r2p_entry_last;

  // tuples
  logic                          tuple_write;
  logic   [TupleWidth-1:0]       tuple_index;
  tuple_t                        tuple_value;
  tuple_t [NumTuples-1:0]        tuples;

  // table maintenance
  logic     mnt_req_valid;
  logic     mnt_req_ready;
  mnt_req_t mnt_req;
  logic     mnt_rsp_valid;
  mnt_rsp_t mnt_rsp;
  logic     act_req_valid;
  logic     act_req_ready;
  act_req_t act_req;
  logic     act_rsp_valid;
  act_rsp_t act_rsp;

  // epoch
  logic epoch;
  logic flip;
  logic drained;
  logic batch_failed;
  logic ins_busy;

  // classifier pipeline
  logic                              accept;
  logic                              cand_valid;
  cand_t       [NumCandidates-1:0]   cand;
  lookup_ctx_t                       cand_ctx;
  logic                              best_valid;
  best_t                             best;
  lookup_ctx_t                       best_ctx;
  logic                              ob_credit;
  logic                              ib_credit;
  logic        [1:0]                 phase;

  // SA side
  logic       hit_valid;
  sad_hit_t   hit;
  logic       sad_req_valid;
  logic       sad_req_ready;
  sad_req_t   sad_req;
  logic       sad_rsp_valid;
  sad_rsp_t   sad_rsp;
  logic       sa_op_valid;
  logic       sa_op_ready;
  sa_op_t     sa_op;
  logic       sa_op_rsp_valid;
  sa_op_rsp_t sa_op_rsp;
  logic       alloc_ask_valid;
  alloc_req_t alloc_ask;
  logic       alloc_valid;
  alloc_req_t alloc;
  logic       alloc_rsp_valid;
  alloc_rsp_t alloc_rsp;

  // initialization
  logic tss_init_done;
  logic act_init_done;
  logic sad_init_done;
  logic seq_init_done;
  logic peer_init_done;
  logic init_done;

  assign peer_init_done = tss_init_done & act_init_done & sad_init_done;
  assign init_done      = peer_init_done & seq_init_done;

  sme_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  sme_csr #(
      .LogEntries(LogEntries)
  ) u_csr (
      .clk_i             (clk_i),
      .rst_ni            (rst_sync_n),
      .s_axi_awvalid_i   (s_axi_awvalid_i),
      .s_axi_awready_o   (s_axi_awready_o),
      .s_axi_awaddr_i    (s_axi_awaddr_i),
      .s_axi_awprot_i    (s_axi_awprot_i),
      .s_axi_wvalid_i    (s_axi_wvalid_i),
      .s_axi_wready_o    (s_axi_wready_o),
      .s_axi_wdata_i     (s_axi_wdata_i),
      .s_axi_wstrb_i     (s_axi_wstrb_i),
      .s_axi_bvalid_o    (s_axi_bvalid_o),
      .s_axi_bready_i    (s_axi_bready_i),
      .s_axi_bresp_o     (s_axi_bresp_o),
      .s_axi_arvalid_i   (s_axi_arvalid_i),
      .s_axi_arready_o   (s_axi_arready_o),
      .s_axi_araddr_i    (s_axi_araddr_i),
      .s_axi_arprot_i    (s_axi_arprot_i),
      .s_axi_rvalid_o    (s_axi_rvalid_o),
      .s_axi_rready_i    (s_axi_rready_i),
      .s_axi_rdata_o     (s_axi_rdata_o),
      .s_axi_rresp_o     (s_axi_rresp_o),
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
      .limit_evt_valid_i (seq_evt_valid),
      .limit_evt_i       (seq_evt),
      .limit_evt_ready_o (seq_evt_ready),
      .log_evt_valid_i   (log_evt_valid),
      .log_evt_i         (log_evt),
      .log_evt_turn_o    (log_evt_turn),
      .log_clear_o       (log_clear),
      .log_read_index_o  (log_read_index),
      .log_read_valid_i  (log_read_valid),
      .log_read_table_i  (log_read_table),
      .log_read_address_i(log_read_address),
      .log_read_count_i  (log_read_count),
      .log_level_i       (log_level),
      .log_full_i        (log_full),
      .report_drops_i    ({seq_report_drops, sad_report_drops, act_report_drops}),
      .init_done_i       (init_done),
      .epoch_i           (epoch),
      .batch_failed_i    (batch_failed),
      .busy_i            (ins_busy),
      .irq_o             (irq_o)
  );

  sme_ins u_ins (
      .clk_i             (clk_i),
      .rst_ni            (rst_sync_n),
      .init_done_i       (init_done),
      .cmd_valid_i       (cmd_valid),
      .cmd_ready_o       (cmd_ready),
      .cmd_i             (cmd),
      .cpl_valid_o       (cpl_valid),
      .cpl_o             (cpl),
      .stage_refused_i   (stage_refused),
      .r2p_start_o       (r2p_start),
      .r2p_ready_i       (r2p_ready),
      .r2p_selector_o    (r2p_selector),
      .r2p_count_valid_i (r2p_count_valid),
      .r2p_count_i       (r2p_count),
      .r2p_too_many_i    (r2p_too_many),
      .r2p_entry_valid_i (r2p_entry_valid),
      .r2p_entry_ready_o (r2p_entry_ready),
      .r2p_entry_i       (r2p_entry),
      .r2p_entry_last_i  (r2p_entry_last),
      .tuple_write_o     (tuple_write),
      .tuple_index_o     (tuple_index),
      .tuple_o           (tuple_value),
      .tuples_i          (tuples),
      .mnt_req_valid_o   (mnt_req_valid),
      .mnt_req_ready_i   (mnt_req_ready),
      .mnt_req_o         (mnt_req),
      .mnt_rsp_valid_i   (mnt_rsp_valid),
      .mnt_rsp_i         (mnt_rsp),
      .act_req_valid_o   (act_req_valid),
      .act_req_ready_i   (act_req_ready),
      .act_req_o         (act_req),
      .act_rsp_valid_i   (act_rsp_valid),
      .act_rsp_i         (act_rsp),
      .epoch_i           (epoch),
      .flip_o            (flip),
      .drained_i         (drained),
      .batch_failed_o    (batch_failed),
      .busy_o            (ins_busy),
      .hcheck_valid_o    (hcheck_valid),
      .hcheck_ready_i    (hcheck_ready),
      .hcheck_sa_o       (hcheck_sa),
      .hcheck_rsp_valid_i(hcheck_rsp_valid),
      .hcheck_code_i     (hcheck_code)
  );

  sme_r2p u_r2p (
      .clk_i        (clk_i),
      .rst_ni       (rst_sync_n),
      .start_i      (r2p_start),
      .ready_o      (r2p_ready),
      .selector_i   (r2p_selector),
      .count_valid_o(r2p_count_valid),
      .count_o      (r2p_count),
      .too_many_o   (r2p_too_many),
      .entry_valid_o(r2p_entry_valid),
      .entry_ready_i(r2p_entry_ready),
      .entry_o      (r2p_entry),
      .entry_last_o (r2p_entry_last)
  );

  // ---------------------------------------------------------------------------
  // Classifier
  // ---------------------------------------------------------------------------

  sme_tss u_tss (
      .clk_i                 (clk_i),
      .rst_ni                (rst_sync_n),
      .init_done_o           (tss_init_done),
      .ob_req_valid_i        (ob_req_valid_i),
      .ob_req_ready_o        (ob_req_ready_o),
      .ob_req_i              (ob_req_i),
      .ib_req_valid_i        (ib_req_valid_i),
      .ib_req_ready_o        (ib_req_ready_o),
      .ib_req_i              (ib_req_i),
      .ob_credit_i           (ob_credit),
      .ib_credit_i           (ib_credit),
      .init_done_i           (init_done),
      .epoch_i               (epoch),
      .accept_o              (accept),
      .phase_o               (phase),
      .cand_valid_o          (cand_valid),
      .cand_o                (cand),
      .cand_ctx_o            (cand_ctx),
      .tuple_write_i         (tuple_write),
      .tuple_index_i         (tuple_index),
      .tuple_i               (tuple_value),
      .tuples_o              (tuples),
      .mnt_req_valid_i       (mnt_req_valid),
      .mnt_req_ready_o       (mnt_req_ready),
      .mnt_req_i             (mnt_req),
      .mnt_rsp_valid_o       (mnt_rsp_valid),
      .mnt_rsp_o             (mnt_rsp),
      .lookup_error_valid_o  (lookup_error_valid),
      .lookup_error_table_o  (lookup_error_table),
      .lookup_error_address_o(lookup_error_address),
      .scrub_error_valid_o   (scrub_error_valid),
      .scrub_error_table_o   (scrub_error_table),
      .scrub_error_address_o (scrub_error_address)
  );

  sme_pri u_pri (
      .clk_i       (clk_i),
      .rst_ni      (rst_sync_n),
      .cand_valid_i(cand_valid),
      .cand_i      (cand),
      .cand_ctx_i  (cand_ctx),
      .best_valid_o(best_valid),
      .best_o      (best),
      .best_ctx_o  (best_ctx),
      .accept_i    (accept),
      .epoch_o     (epoch),
      .flip_i      (flip),
      .drained_o   (drained)
  );

  sme_act u_act (
      .clk_i            (clk_i),
      .rst_ni           (rst_sync_n),
      .init_done_o      (act_init_done),
      .best_valid_i     (best_valid),
      .best_i           (best),
      .best_ctx_i       (best_ctx),
      .ob_res_valid_o   (ob_res_valid_o),
      .ob_res_ready_i   (ob_res_ready_i),
      .ob_res_o         (ob_res_o),
      .ib_res_valid_o   (ib_res_valid_o),
      .ib_res_ready_i   (ib_res_ready_i),
      .ib_res_o         (ib_res_o),
      .ob_credit_o      (ob_credit),
      .ib_credit_o      (ib_credit),
      .alloc_ask_valid_o(alloc_ask_valid),
      .alloc_ask_o      (alloc_ask),
      .alloc_valid_o    (alloc_valid),
      .alloc_o          (alloc),
      .alloc_rsp_valid_i(alloc_rsp_valid),
      .alloc_rsp_i      (alloc_rsp),
      .act_req_valid_i  (act_req_valid),
      .act_req_ready_o  (act_req_ready),
      .act_req_i        (act_req),
      .act_rsp_valid_o  (act_rsp_valid),
      .act_rsp_o        (act_rsp),
      .err_valid_o      (act_error_valid),
      .err_table_o      (act_error_table),
      .err_address_o    (act_error_address),
      .err_drop_count_o (act_report_drops)
  );

  // ---------------------------------------------------------------------------
  // SA side
  // ---------------------------------------------------------------------------

  sme_sad u_sad (
      .clk_i          (clk_i),
      .rst_ni         (rst_sync_n),
      .init_done_o    (sad_init_done),
      .init_done_i    (init_done),
      .sa_req_valid_i (sa_req_valid_i),
      .sa_req_ready_o (sa_req_ready_o),
      .sa_req_i       (sa_req_i),
      .sa_res_valid_i (sa_res_valid_o),
      .sa_res_ready_i (sa_res_ready_i),
      .hit_valid_o    (hit_valid),
      .hit_o          (hit),
      .sad_req_valid_i(sad_req_valid),
      .sad_req_ready_o(sad_req_ready),
      .sad_req_i      (sad_req),
      .sad_rsp_valid_o(sad_rsp_valid),
      .sad_rsp_o      (sad_rsp),
      .err_valid_o    (sad_error_valid),
      .err_table_o    (sad_error_table),
      .err_address_o  (sad_error_address),
      .err_drop_count_o(sad_report_drops)
  );

  sme_seq u_seq (
      .clk_i             (clk_i),
      .rst_ni            (rst_sync_n),
      .init_done_o       (seq_init_done),
      .peer_done_i       (peer_init_done),
      .phase_i           (phase),
      .hit_valid_i       (hit_valid),
      .hit_i             (hit),
      .sa_res_valid_o    (sa_res_valid_o),
      .sa_res_ready_i    (sa_res_ready_i),
      .sa_res_o          (sa_res_o),
      .commit_req_valid_i(commit_req_valid_i),
      .commit_req_ready_o(commit_req_ready_o),
      .commit_req_i      (commit_req_i),
      .commit_rsp_valid_o(commit_rsp_valid_o),
      .commit_rsp_ready_i(commit_rsp_ready_i),
      .commit_rsp_o      (commit_rsp_o),
      .alloc_ask_valid_i (alloc_ask_valid),
      .alloc_ask_i       (alloc_ask),
      .alloc_valid_i     (alloc_valid),
      .alloc_i           (alloc),
      .alloc_rsp_valid_o (alloc_rsp_valid),
      .alloc_rsp_o       (alloc_rsp),
      .sa_op_valid_i     (sa_op_valid),
      .sa_op_ready_o     (sa_op_ready),
      .sa_op_i           (sa_op),
      .sa_op_rsp_valid_o (sa_op_rsp_valid),
      .sa_op_rsp_o       (sa_op_rsp),
      .evt_valid_o       (seq_evt_valid),
      .evt_o             (seq_evt),
      .evt_ready_i       (seq_evt_ready),
      .evt_yield_i       (log_evt_turn),
      .err_valid_o       (seq_error_valid),
      .err_table_o       (seq_error_table),
      .err_address_o     (seq_error_address),
      .err_drop_count_o  (seq_report_drops)
  );

  sme_seq_cmd u_seq_cmd (
      .clk_i             (clk_i),
      .rst_ni            (rst_sync_n),
      .cmd_valid_i       (sa_cmd_valid),
      .cmd_ready_o       (sa_cmd_ready),
      .cmd_i             (sa_cmd),
      .cpl_valid_o       (sa_cpl_valid),
      .cpl_o             (sa_cpl),
      .hcheck_valid_i    (hcheck_valid),
      .hcheck_ready_o    (hcheck_ready),
      .hcheck_sa_i       (hcheck_sa),
      .hcheck_rsp_valid_o(hcheck_rsp_valid),
      .hcheck_code_o     (hcheck_code),
      .sad_req_valid_o   (sad_req_valid),
      .sad_req_ready_i   (sad_req_ready),
      .sad_req_o         (sad_req),
      .sad_rsp_valid_i   (sad_rsp_valid),
      .sad_rsp_i         (sad_rsp),
      .sa_op_valid_o     (sa_op_valid),
      .sa_op_ready_i     (sa_op_ready),
      .sa_op_o           (sa_op),
      .sa_op_rsp_valid_i (sa_op_rsp_valid),
      .sa_op_rsp_i       (sa_op_rsp)
  );

  // ---------------------------------------------------------------------------
  // Error log and events
  // ---------------------------------------------------------------------------

  // sources in priority order for a full log: lookups, bank scrub, actions, SA hash, SA state
  assign report_valid = {
    seq_error_valid, sad_error_valid, act_error_valid, scrub_error_valid, lookup_error_valid
  };
  assign report_table = {
    seq_error_table, sad_error_table, act_error_table, scrub_error_table, lookup_error_table
  };
  assign report_address = {
    seq_error_address, sad_error_address, act_error_address, scrub_error_address, lookup_error_address
  };

  sme_ecc_log #(
      .NumSources(LogSources),
      .Entries   (LogEntries)
  ) u_ecc_log (
      .clk_i           (clk_i),
      .rst_ni          (rst_sync_n),
      .report_valid_i  (report_valid),
      .report_table_i  (report_table),
      .report_address_i(report_address),
      .evt_valid_o     (log_evt_valid),
      .evt_o           (log_evt),
      .evt_turn_i      (log_evt_turn),
      .evt_contend_i   (seq_evt_valid),
      .clear_i         (log_clear),
      .read_index_i    (log_read_index),
      .read_valid_o    (log_read_valid),
      .read_table_o    (log_read_table),
      .read_address_o  (log_read_address),
      .read_count_o    (log_read_count),
      .level_o         (log_level),
      .full_count_o    (log_full)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `SME_ASSERT_CLK(ObReqHeld, ob_req_valid_i && !ob_req_ready_o |=> ob_req_valid_i, clk_i, rst_sync_n)
  `SME_ASSERT_CLK(ObResStable, ob_res_valid_o && !ob_res_ready_i |=> ob_res_valid_o && $stable(ob_res_o), clk_i, rst_sync_n)
  `SME_ASSERT_CLK(IbResStable, ib_res_valid_o && !ib_res_ready_i |=> ib_res_valid_o && $stable(ib_res_o), clk_i, rst_sync_n)
  `SME_ASSERT_CLK(SaResStable, sa_res_valid_o && !sa_res_ready_i |=> sa_res_valid_o && $stable(sa_res_o), clk_i, rst_sync_n)
  `SME_ASSERT_CLK(CommitRspStable, commit_rsp_valid_o && !commit_rsp_ready_i |=> commit_rsp_valid_o && $stable(commit_rsp_o), clk_i, rst_sync_n)

endmodule
