// Cuckoo inserter and policy command executor
//
// sme_ins_cmd runs the commands and flips the epoch, and sme_ins_policy runs the per-policy ones
// and starts the expander. The placement engine and the entry walk each take an expansion's
// entries and work the classifier tables, and the retire scan follows every COMMIT and ABORT.
// Only one of these is active at a time, so the maintenance and action ports are plain one-hot
// muxes and the responses go to all of them.
`include "sme_assert.svh"

module sme_ins
  import sme_pkg::*;
  import sme_ins_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // commands
    input  logic cmd_valid_i,
    output logic cmd_ready_o,
    input  cmd_t cmd_i,
    output logic cpl_valid_o,
    output cpl_t cpl_o,
    input  logic stage_refused_i,

    // range expansion
    output logic                                    r2p_start_o,
    input  logic                                    r2p_ready_i,
    output selector_t                               r2p_selector_o,
    input  logic                                    r2p_count_valid_i,
    input  logic          [ExpansionCountWidth-1:0] r2p_count_i,
    input  logic                                    r2p_too_many_i,
    input  logic                                    r2p_entry_valid_i,
    output logic                                    r2p_entry_ready_o,
    input  prefix_entry_t                           r2p_entry_i,
    input  logic                                    r2p_entry_last_i,

    // tuples
    output logic                    tuple_write_o,
    output logic   [TupleWidth-1:0] tuple_index_o,
    output tuple_t                  tuple_o,
    input  tuple_t [ NumTuples-1:0] tuples_i,

    // classifier table maintenance
    output logic     mnt_req_valid_o,
    input  logic     mnt_req_ready_i,
    output mnt_req_t mnt_req_o,
    input  logic     mnt_rsp_valid_i,
    input  mnt_rsp_t mnt_rsp_i,

    // action table maintenance
    output logic     act_req_valid_o,
    input  logic     act_req_ready_i,
    output act_req_t act_req_o,
    input  logic     act_rsp_valid_i,
    input  act_rsp_t act_rsp_i,

    // epoch
    input  logic epoch_i,
    output logic flip_o,
    input  logic drained_i,
    output logic batch_failed_o,
    output logic busy_o,

    // SA handle check
    output logic       hcheck_valid_o,
    input  logic       hcheck_ready_i,
    output sa_handle_t hcheck_sa_o,
    input  logic       hcheck_rsp_valid_i,
    input  code_e      hcheck_code_i
);

  tuple_order_t                           order;

  logic                                   policy_start;
  opcode_e                                policy_opcode;
  logic         [ArgWordsUsed-1:0][31:0]  policy_args;
  logic                                   policy_done;
  code_e                                  policy_code;
  logic         [CplDataWords-1:0][31:0]  policy_data;
  logic                                   policy_count_up;
  logic                                   policy_count_down;

  logic                                   place_start;
  logic         [      PolicyIdWidth-1:0] policy_id;
  logic         [          PrioWidth-1:0] prio;
  logic                                   stage_epoch;
  logic                                   place_done;
  logic                                   place_full;
  logic         [ExpansionCountWidth-1:0] place_placed;
  logic         [ExpansionCountWidth-1:0] place_stashed;
  logic                                   place_entry_ready;

  logic                                   walk_start;
  walk_mode_e                             walk_mode;
  logic         [ExpansionCountWidth-1:0] walk_limit;
  logic                                   walk_write_valid;
  logic         [          PrioWidth-1:0] walk_write_prio;
  logic                                   walk_done;
  logic                                   walk_ecc_error;
  logic         [ExpansionCountWidth-1:0] walk_failed_index;
  logic                                   walk_prio_valid;
  logic         [          PrioWidth-1:0] walk_prio;
  logic                                   walk_entry_ready;

  logic                                   retire_start;
  logic                                   retire_revert;
  logic                                   retire_done;
  logic                                   retire_released;
  logic                                   journal_add;
  logic                                   staged;

  logic                                   policy_act_valid;
  act_req_t                               policy_act_req;
  logic                                   retire_act_valid;
  act_req_t                               retire_act_req;
  logic                                   retire_mnt_valid;
  mnt_req_t                               retire_mnt_req;
  logic                                   cmd_mnt_valid;
  mnt_req_t                               cmd_mnt_req;
  logic                                   place_mnt_valid;
  mnt_req_t                               place_mnt_req;
  logic                                   walk_mnt_valid;
  mnt_req_t                               walk_mnt_req;

  sme_ins_order u_order (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .tuples_i(tuples_i),
      .order_o (order)
  );

  sme_ins_cmd u_cmd (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .init_done_i           (init_done_i),
      .cmd_valid_i           (cmd_valid_i),
      .cmd_ready_o           (cmd_ready_o),
      .cmd_i                 (cmd_i),
      .cpl_valid_o           (cpl_valid_o),
      .cpl_o                 (cpl_o),
      .stage_refused_i       (stage_refused_i),
      .tuple_write_o         (tuple_write_o),
      .tuple_index_o         (tuple_index_o),
      .tuple_o               (tuple_o),
      .mnt_req_valid_o       (cmd_mnt_valid),
      .mnt_req_ready_i       (mnt_req_ready_i),
      .mnt_req_o             (cmd_mnt_req),
      .mnt_rsp_valid_i       (mnt_rsp_valid_i),
      .mnt_rsp_i             (mnt_rsp_i),
      .epoch_i               (epoch_i),
      .flip_o                (flip_o),
      .drained_i             (drained_i),
      .batch_failed_o        (batch_failed_o),
      .busy_o                (busy_o),
      .stage_epoch_o         (stage_epoch),
      .policy_start_o        (policy_start),
      .policy_opcode_o       (policy_opcode),
      .policy_args_o         (policy_args),
      .policy_done_i         (policy_done),
      .policy_code_i         (policy_code),
      .policy_data_i         (policy_data),
      .policy_count_up_i     (policy_count_up),
      .policy_count_down_i   (policy_count_down),
      .retire_start_o        (retire_start),
      .retire_revert_o       (retire_revert),
      .retire_done_i         (retire_done),
      .retire_released_i     (retire_released),
      .journal_add_o         (journal_add),
      .staged_i              (staged)
  );

  sme_ins_policy u_policy (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (policy_start),
      .start_opcode_i     (cmd_i.opcode),
      .opcode_i           (policy_opcode),
      .args_i             (policy_args),
      .stage_epoch_i      (stage_epoch),
      .done_o             (policy_done),
      .code_o             (policy_code),
      .data_o             (policy_data),
      .count_up_o         (policy_count_up),
      .count_down_o       (policy_count_down),
      .policy_id_o        (policy_id),
      .prio_o             (prio),
      .r2p_start_o        (r2p_start_o),
      .r2p_ready_i        (r2p_ready_i),
      .r2p_selector_o     (r2p_selector_o),
      .r2p_count_valid_i  (r2p_count_valid_i),
      .r2p_count_i        (r2p_count_i),
      .r2p_too_many_i     (r2p_too_many_i),
      .hcheck_valid_o     (hcheck_valid_o),
      .hcheck_ready_i     (hcheck_ready_i),
      .hcheck_sa_o        (hcheck_sa_o),
      .hcheck_rsp_valid_i (hcheck_rsp_valid_i),
      .hcheck_code_i      (hcheck_code_i),
      .act_req_valid_o    (policy_act_valid),
      .act_req_ready_i    (act_req_ready_i),
      .act_req_o          (policy_act_req),
      .act_rsp_valid_i    (act_rsp_valid_i),
      .act_rsp_i          (act_rsp_i),
      .place_start_o      (place_start),
      .place_done_i       (place_done),
      .place_full_i       (place_full),
      .place_placed_i     (place_placed),
      .place_stashed_i    (place_stashed),
      .walk_start_o       (walk_start),
      .walk_mode_o        (walk_mode),
      .walk_limit_o       (walk_limit),
      .walk_write_valid_o (walk_write_valid),
      .walk_write_prio_o  (walk_write_prio),
      .walk_done_i        (walk_done),
      .walk_ecc_error_i   (walk_ecc_error),
      .walk_failed_index_i(walk_failed_index),
      .walk_prio_valid_i  (walk_prio_valid),
      .walk_prio_i        (walk_prio)
  );

  sme_ins_retire u_retire (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (retire_start),
      .revert_i       (retire_revert),
      .stage_epoch_i  (stage_epoch),
      .epoch_i        (epoch_i),
      .drained_i      (drained_i),
      .done_o         (retire_done),
      .released_o     (retire_released),
      .journal_add_i  (journal_add),
      .journal_id_i   (policy_id),
      .staged_o       (staged),
      .mnt_req_valid_o(retire_mnt_valid),
      .mnt_req_ready_i(mnt_req_ready_i),
      .mnt_req_o      (retire_mnt_req),
      .mnt_rsp_valid_i(mnt_rsp_valid_i),
      .act_req_valid_o(retire_act_valid),
      .act_req_ready_i(act_req_ready_i),
      .act_req_o      (retire_act_req),
      .act_rsp_valid_i(act_rsp_valid_i),
      .act_rsp_i      (act_rsp_i)
  );

  sme_ins_place u_place (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (place_start),
      .policy_id_i    (policy_id),
      .prio_i         (prio),
      .epoch_i        (stage_epoch),
      .tuples_i       (tuples_i),
      .order_i        (order),
      .done_o         (place_done),
      .full_o         (place_full),
      .placed_o       (place_placed),
      .stashed_o      (place_stashed),
      .entry_valid_i  (r2p_entry_valid_i),
      .entry_ready_o  (place_entry_ready),
      .entry_i        (r2p_entry_i),
      .entry_last_i   (r2p_entry_last_i),
      .mnt_req_valid_o(place_mnt_valid),
      .mnt_req_ready_i(mnt_req_ready_i),
      .mnt_req_o      (place_mnt_req),
      .mnt_rsp_valid_i(mnt_rsp_valid_i),
      .mnt_rsp_i      (mnt_rsp_i)
  );

  sme_ins_walk u_walk (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (walk_start),
      .mode_i         (walk_mode),
      .limit_i        (walk_limit),
      .policy_id_i    (policy_id),
      .epoch_i        (stage_epoch),
      .write_valid_i  (walk_write_valid),
      .write_prio_i   (walk_write_prio),
      .tuples_i       (tuples_i),
      .done_o         (walk_done),
      .ecc_error_o    (walk_ecc_error),
      .failed_index_o (walk_failed_index),
      .prio_valid_o   (walk_prio_valid),
      .prio_o         (walk_prio),
      .entry_valid_i  (r2p_entry_valid_i),
      .entry_ready_o  (walk_entry_ready),
      .entry_i        (r2p_entry_i),
      .entry_last_i   (r2p_entry_last_i),
      .mnt_req_valid_o(walk_mnt_valid),
      .mnt_req_ready_i(mnt_req_ready_i),
      .mnt_req_o      (walk_mnt_req),
      .mnt_rsp_valid_i(mnt_rsp_valid_i),
      .mnt_rsp_i      (mnt_rsp_i)
  );

  // Shared ports
  assign r2p_entry_ready_o = place_entry_ready || walk_entry_ready;
  assign mnt_req_valid_o   = cmd_mnt_valid || place_mnt_valid || walk_mnt_valid || retire_mnt_valid;
  assign act_req_valid_o   = policy_act_valid || retire_act_valid;
  assign act_req_o         = retire_act_valid ? retire_act_req : policy_act_req;

  always_comb begin
    mnt_req_o = cmd_mnt_req;
    if (place_mnt_valid) begin
      mnt_req_o = place_mnt_req;
    end else if (walk_mnt_valid) begin
      mnt_req_o = walk_mnt_req;
    end else if (retire_mnt_valid) begin
      mnt_req_o = retire_mnt_req;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic [      InFlightWidth-1:0] mnt_outstanding_q;
  logic                           act_outstanding_q;
  logic                           entries_open_q;
  logic [ExpansionCountWidth-1:0] entries_expected_q;
  logic [ExpansionCountWidth-1:0] entries_seen_q;
  logic                           entry_take;

  assign entry_take = r2p_entry_valid_i && r2p_entry_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mnt_outstanding_q  <= '0;
      act_outstanding_q  <= 1'b0;
      entries_open_q     <= 1'b0;
      entries_expected_q <= '0;
      entries_seen_q     <= '0;
    end else begin
      mnt_outstanding_q <= mnt_outstanding_q + InFlightWidth'(mnt_req_valid_o && mnt_req_ready_i) -
                           InFlightWidth'(mnt_rsp_valid_i);
      if (act_req_valid_o && act_req_ready_i) begin
        act_outstanding_q <= 1'b1;
      end else if (act_rsp_valid_i) begin
        act_outstanding_q <= 1'b0;
      end
      if (r2p_count_valid_i) begin
        entries_open_q     <= !r2p_too_many_i;
        entries_expected_q <= r2p_count_i;
        entries_seen_q     <= '0;
      end else if (entry_take) begin
        entries_seen_q <= entries_seen_q + 1'b1;
        if (r2p_entry_last_i) begin
          entries_open_q <= 1'b0;
        end
      end
    end
  end

  `SME_ASSERT_KNOWN(MntReadyKnown, mnt_req_ready_i)
  `SME_ASSERT_KNOWN(MntRspValidKnown, mnt_rsp_valid_i)
  `SME_ASSERT_KNOWN(EntryValidKnown, r2p_entry_valid_i)
  `SME_ASSERT(MntClientsExclusive, $onehot0({cmd_mnt_valid, place_mnt_valid, walk_mnt_valid,
                                             retire_mnt_valid}))
  `SME_ASSERT(ActClientsExclusive, !(policy_act_valid && retire_act_valid))
  `SME_ASSERT(EntryTakersExclusive, !(place_entry_ready && walk_entry_ready))
  `SME_ASSERT(MntOnlySearchOverlaps, mnt_outstanding_q != '0 && mnt_req_valid_o |-> place_mnt_valid)
  `SME_ASSERT(MntInFlightBound, 32'(mnt_outstanding_q) <= SearchInFlight)
  `SME_ASSERT(MntResponseExpected, mnt_rsp_valid_i |-> mnt_outstanding_q != '0)
  `SME_ASSERT(ActOneAtATime, act_outstanding_q |-> !act_req_valid_o)
  `SME_ASSERT(ActResponseExpected, act_rsp_valid_i |-> act_outstanding_q)
  `SME_ASSERT(MntRequestKnown, mnt_req_valid_o |-> !$isunknown(mnt_req_o))
  `SME_ASSERT(ActRequestKnown, act_req_valid_o |-> !$isunknown(act_req_o))
  `SME_ASSERT(EntryOnlyAfterCount, entry_take |-> entries_open_q)
  `SME_ASSERT(EntryCountMatches,
              entry_take && r2p_entry_last_i |-> entries_seen_q + 1'b1 == entries_expected_q)
  `SME_ASSERT(EntryLastAtCount,
              entry_take && entries_seen_q + 1'b1 == entries_expected_q |-> r2p_entry_last_i)

endmodule
