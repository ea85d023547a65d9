// SA sequence numbers, anti-replay windows and lifetimes
//
// The check pipeline answers SA lookups from the check replica, and the update pipeline owns the
// SA state master and writes the replica behind it. An initialization sweep empties every row of
// the three tables before any op runs.
`include "sme_assert.svh"

module sme_seq
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_seq_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    output logic       init_done_o,
    input  logic       peer_done_i,
    input  logic [1:0] phase_i,

    // SA checks
    input  logic     hit_valid_i,
    input  sad_hit_t hit_i,
    output logic     sa_res_valid_o,
    input  logic     sa_res_ready_i,
    output sa_res_t  sa_res_o,

    // commits
    input  logic        commit_req_valid_i,
    output logic        commit_req_ready_o,
    input  commit_req_t commit_req_i,
    output logic        commit_rsp_valid_o,
    input  logic        commit_rsp_ready_i,
    output commit_rsp_t commit_rsp_o,

    // outbound allocations, asked a cycle ahead of AllocStage
    input  logic       alloc_ask_valid_i,
    input  alloc_req_t alloc_ask_i,
    input  logic       alloc_valid_i,
    input  alloc_req_t alloc_i,
    output logic       alloc_rsp_valid_o,
    output alloc_rsp_t alloc_rsp_o,

    // SA commands
    input  logic       sa_op_valid_i,
    output logic       sa_op_ready_o,
    input  sa_op_t     sa_op_i,
    output logic       sa_op_rsp_valid_o,
    output sa_op_rsp_t sa_op_rsp_o,

    // lifetime events, answered from the flops of the queue and the event merge
    output logic evt_valid_o,
    output evt_t evt_o,
    input  logic evt_ready_i,
    input  logic evt_yield_i,

    // uncorrectable words found, for the error log
    output logic        err_valid_o,
    output table_e      err_table_o,
    output logic [31:0] err_address_o,
    output logic [ReportDropWidth-1:0] err_drop_count_o
);

  // ---------------------------------------------------------------------------
  // Initialization sweep and wheel phase
  // ---------------------------------------------------------------------------

  // flops of u_ctrl, so that no logic of sme_seq lies outside its parts
  logic                  init_busy_q;
  logic [SaRowWidth-1:0] init_row_q;
  logic                  init_done_q;
  logic [           1:0] phase_q;

  sme_seq_ctrl u_ctrl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_write_o(init_busy_q),
      .init_row_o  (init_row_q),
      .peer_done_i (peer_done_i),
      .init_done_o (init_done_q),
      .phase_i     (phase_i),
      .phase_o     (phase_q)
  );

  assign init_done_o = init_done_q;

  // ---------------------------------------------------------------------------
  // Check pipeline
  // ---------------------------------------------------------------------------

  logic                         replica_we;
  logic        [SaRowWidth-1:0] replica_row;
  sa_replica_t                  replica_data;
  logic                         replica_poison;
  logic                         replica_report;
  logic        [SaRowWidth-1:0] replica_report_row;

  sme_seq_check u_check (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hit_valid_i     (hit_valid_i),
      .hit_i           (hit_i),
      .sa_res_valid_o  (sa_res_valid_o),
      .sa_res_ready_i  (sa_res_ready_i),
      .sa_res_o        (sa_res_o),
      .replica_we_i    (replica_we),
      .replica_row_i   (replica_row),
      .replica_data_i  (replica_data),
      .replica_poison_i(replica_poison),
      .report_valid_o  (replica_report),
      .report_row_o    (replica_report_row)
  );

  // ---------------------------------------------------------------------------
  // Commit queue
  // ---------------------------------------------------------------------------

  logic          sync;
  logic          commit_head_valid;
  commit_entry_t commit_head;
  logic          commit_pop;
  logic          commit_done;
  commit_rsp_t   commit_done_rsp;

  sme_seq_commit u_commit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_i       (init_done_q),
      .sync_i            (sync),
      .commit_req_valid_i(commit_req_valid_i),
      .commit_req_ready_o(commit_req_ready_o),
      .commit_req_i      (commit_req_i),
      .commit_rsp_valid_o(commit_rsp_valid_o),
      .commit_rsp_ready_i(commit_rsp_ready_i),
      .commit_rsp_o      (commit_rsp_o),
      .head_valid_o      (commit_head_valid),
      .head_o            (commit_head),
      .pop_i             (commit_pop),
      .done_i            (commit_done),
      .done_rsp_i        (commit_done_rsp)
  );

  // ---------------------------------------------------------------------------
  // Update pipeline and lifetimes
  // ---------------------------------------------------------------------------

  upd_op_t                      read_op;
  sa_op_t                       command;
  upd_op_t                      decode_op;
  logic                         limits_bad;
  sa_bounds_t                   bounds;
  logic                         master_report;
  logic       [ SaRowWidth-1:0] master_report_row;
  logic                         limits_report;
  logic       [ SaRowWidth-1:0] limits_report_row;

  sme_seq_update u_update (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .init_write_i        (init_busy_q),
      .init_row_i          (init_row_q),
      .init_done_i         (init_done_q),
      .phase_i             (phase_q),
      .alloc_ask_valid_i   (alloc_ask_valid_i),
      .alloc_ask_i         (alloc_ask_i),
      .alloc_valid_i       (alloc_valid_i),
      .alloc_i             (alloc_i),
      .alloc_rsp_valid_o   (alloc_rsp_valid_o),
      .alloc_rsp_o         (alloc_rsp_o),
      .commit_valid_i      (commit_head_valid),
      .commit_i            (commit_head),
      .commit_pop_o        (commit_pop),
      .commit_done_o       (commit_done),
      .commit_rsp_o        (commit_done_rsp),
      .sa_op_valid_i       (sa_op_valid_i),
      .sa_op_ready_o       (sa_op_ready_o),
      .sa_op_i             (sa_op_i),
      .sa_op_rsp_valid_o   (sa_op_rsp_valid_o),
      .sa_op_rsp_o         (sa_op_rsp_o),
      .sync_o              (sync),
      .replica_we_o        (replica_we),
      .replica_row_o       (replica_row),
      .replica_data_o      (replica_data),
      .replica_poison_o    (replica_poison),
      .read_op_o           (read_op),
      .command_o           (command),
      .decode_op_o         (decode_op),
      .limits_bad_i        (limits_bad),
      .bounds_i            (bounds),
      .evt_valid_o         (evt_valid_o),
      .evt_o               (evt_o),
      .evt_ready_i         (evt_ready_i),
      .evt_yield_i         (evt_yield_i),
      .report_valid_o      (master_report),
      .report_row_o        (master_report_row)
  );

  sme_life u_life (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_write_i       (init_busy_q),
      .init_row_i         (init_row_q),
      .read_op_i          (read_op),
      .command_i          (command),
      .decode_op_i        (decode_op),
      .limits_bad_o       (limits_bad),
      .bounds_o           (bounds),
      .report_valid_o     (limits_report),
      .report_row_o       (limits_report_row)
  );

  // ---------------------------------------------------------------------------
  // Error reports
  // ---------------------------------------------------------------------------

  sme_ecc_report_merge #(
      .NumSources(UnitReportSources),
      .Depth     (ReportQueueDepth)
  ) u_report_merge (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .src_valid_i  ({limits_report, replica_report, master_report}),
      .src_table_i  ({TABLE_SA_LIMIT, TABLE_SA_REPLICA, TABLE_SA_MASTER}),
      .src_address_i({32'(limits_report_row), 32'(replica_report_row), 32'(master_report_row)}),
      .err_valid_o  (err_valid_o),
      .err_table_o  (err_table_o),
      .err_address_o(err_address_o),
      .drop_count_o (err_drop_count_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `SME_ASSERT_KNOWN(ValidsKnown, {sa_res_valid_o, commit_req_ready_o, commit_rsp_valid_o,
                                  alloc_rsp_valid_o, sa_op_ready_o, sa_op_rsp_valid_o, evt_valid_o})
  `SME_ASSERT(NoHitBeforeInit, hit_valid_i |-> init_done_o)
  `SME_ASSERT(ChannelsWaitForInit, !init_done_o |-> !commit_req_ready_o && !sa_op_ready_o)
  `SME_ASSERT(AllocRspKnown, alloc_rsp_valid_o |-> !$isunknown(alloc_rsp_o))
  `SME_ASSERT(OpRspKnown, sa_op_rsp_valid_o |-> !$isunknown(sa_op_rsp_o))
  `SME_ASSERT(CommitRspKnown, commit_rsp_valid_o |-> !$isunknown(commit_rsp_o))

endmodule
