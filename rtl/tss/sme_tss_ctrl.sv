// Control of the lookup pipeline: init sweep, wheel, slot stages and lookup errors
//
// We accept lookups on the wheel and carry each slot's key and context down to the match
// stage. The banks and the stash take the slot bits and the sweep a cycle before they need
// them, and address and match on their own copies. The candidates' valid and context and the
// lookup error report sit here as well.
`include "sme_assert.svh"

module sme_tss_ctrl
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_tss_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // selector channels
    input  logic           ob_req_valid_i,
    output logic           ob_req_ready_o,
    input  sel_req_t       ob_req_i,
    input  logic           ib_req_valid_i,
    output logic           ib_req_ready_o,
    input  sel_req_t       ib_req_i,
    input  logic           ob_credit_i,
    input  logic           ib_credit_i,
    input  logic           init_done_i,
    input  logic           epoch_i,
    output logic           accept_o,
    output logic     [1:0] phase_o,

    // hash
    output logic key_valid_o,
    output key_t key_o,
    input  logic hash_valid_i,

    // maintenance slot
    input  logic     inject_i,
    // only the operation's key and kind are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  mnt_req_t req_i,
    input  mnt_req_t front_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     address_stage_o,
    output logic     match_stage_o,

    // banks and stash, a cycle ahead of their stages
    output logic  [BankRowWidth-1:0] sweep_row_o,
    output logic                     address_valid_o,
    output logic                     address_maint_o,
    output slot_t                    slot_o,

    // match stage
    input  logic        [BankEntries-1:0]                   bank_bad_i,
    input  logic        [   NumBanks-1:0][BankRowWidth-1:0] bank_row_i,
    input  logic        [ StashSlots-1:0]                   stash_bad_i,
    output logic                                            cand_valid_o,
    output lookup_ctx_t                                     cand_ctx_o,

    // uncorrectable words read by lookups
    output logic           lookup_error_valid_o,
    output table_e         lookup_error_table_o,
    output error_address_t lookup_error_address_o
);

  // init sweep
  logic                           init_done_q;
  logic        [BankRowWidth-1:0] sweep_row_q;

  // wheel
  logic        [             1:0] phase;
  logic                           accept;
  key_t                           accept_key;
  lookup_ctx_t                    accept_ctx;

  // slots by stage
  logic        [    MatchStage:1] valid_q;
  logic        [    MatchStage:1] maint_q;
  lookup_ctx_t [    MatchStage:1] ctx_q;
  key_t        [    MatchStage:1] key_q;
  logic                           key_valid_q;

  // match stage
  logic                           lookup;
  lookup_ctx_t                    lookup_ctx;

  // init sweep
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      sweep_row_q <= '0;
    end else if (!init_done_q) begin
      sweep_row_q <= sweep_row_q + 1'b1;
      if (32'(sweep_row_q) == BankRows - 1) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;
  assign sweep_row_o = sweep_row_q;

  // wheel and accept
  sme_tss_wheel u_wheel (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_done_i   (init_done_i && init_done_q),
      .ob_req_valid_i(ob_req_valid_i),
      .ob_req_ready_o(ob_req_ready_o),
      .ob_req_i      (ob_req_i),
      .ib_req_valid_i(ib_req_valid_i),
      .ib_req_ready_o(ib_req_ready_o),
      .ib_req_i      (ib_req_i),
      .ob_credit_i   (ob_credit_i),
      .ib_credit_i   (ib_credit_i),
      .epoch_i       (epoch_i),
      .phase_o       (phase),
      .accept_o      (accept),
      .accept_key_o  (accept_key),
      .accept_ctx_o  (accept_ctx)
  );

  assign phase_o  = phase;
  assign accept_o = accept;

  // slot pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      maint_q     <= '0;
      key_valid_q <= 1'b0;
    end else begin
      valid_q     <= {valid_q[MatchStage-1:1], accept || inject_i};
      maint_q     <= {maint_q[MatchStage-1:1], inject_i};
      key_valid_q <= accept || (inject_i && req_i.op == MNT_PROBE);
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      ctx_q[1] <= accept_ctx;
      key_q[1] <= accept_key;
    end else if (inject_i) begin
      ctx_q[1] <= '0;
      key_q[1] <= req_i.entry.key;
    end
    for (int unsigned stage = 2; stage <= MatchStage; stage++) begin
      if (valid_q[stage-1]) begin
        ctx_q[stage] <= ctx_q[stage-1];
        key_q[stage] <= key_q[stage-1];
      end
    end
  end

  // hash
  assign key_valid_o = key_valid_q;
  assign key_o = key_q[1];

  // address and match stages, for the banks and the stash a cycle ahead
  assign address_valid_o = valid_q[AddressStage-1];
  assign address_maint_o = maint_q[AddressStage-1];
  assign address_stage_o = valid_q[AddressStage] && maint_q[AddressStage];

  assign slot_o = '{
          valid: valid_q[MatchStage-1],
          maint: maint_q[MatchStage-1],
          ctx: ctx_q[MatchStage-1],
          key: key_q[MatchStage-1]
      };
  assign match_stage_o = valid_q[MatchStage] && maint_q[MatchStage];
  assign lookup = valid_q[MatchStage] && !maint_q[MatchStage];

  // Any uncorrectable word read discards the lookup, whatever else it hit.
  always_comb begin
    lookup_ctx           = ctx_q[MatchStage];
    lookup_ctx.ecc_error = |{bank_bad_i, stash_bad_i};
  end

  // candidate valid and context
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_o <= 1'b0;
    end else begin
      cand_valid_o <= lookup;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup) begin
      cand_ctx_o <= lookup_ctx;
    end
  end

  // lookup error reports
  sme_tss_report u_report (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lookup_i        (lookup),
      .bank_bad_i      (bank_bad_i),
      .bank_row_i      (bank_row_i),
      .stash_bad_i     (stash_bad_i),
      .report_valid_o  (lookup_error_valid_o),
      .report_table_o  (lookup_error_table_o),
      .report_address_o(lookup_error_address_o)
  );

  `SME_ASSERT(NoSlotBeforeInit, !init_done_q |-> !accept && !inject_i && valid_q == '0)
  `SME_ASSERT(InjectOnlyInPhase3, inject_i |-> phase == 2'd3 && !accept)
  `SME_ASSERT(
      HashAligned,
      hash_valid_i == (valid_q[AddressStage] && (!maint_q[AddressStage] || front_i.op == MNT_PROBE)))
  `SME_ASSERT(LookupWordsKnown, lookup |-> !$isunknown({bank_bad_i, stash_bad_i}))
  `SME_ASSERT(KeyValidKept, key_valid_q == (valid_q[1] && (!maint_q[1] || front_i.op == MNT_PROBE)))

endmodule
