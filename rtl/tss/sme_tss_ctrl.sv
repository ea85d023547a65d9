// Control of the lookup pipeline: init sweep, wheel, slot stages, bank addressing and errors
//
// We accept lookups on the wheel and carry each slot's key and context down to the match
// stage. In the address stage every bank's request, write and row come from the init sweep, a
// maintenance slot or a lookup, in that order, and the banks add their own write-back. The
// candidates' valid and context, the maintenance arbiter, the scrubber and the lookup error
// report sit here as well.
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
    output logic                                  key_valid_o,
    output key_t                                  key_o,
    input  logic                                  hash_valid_i,
    input  logic [NumBanks-1:0][BankRowWidth-1:0] hash_row_i,

    // inserter's maintenance port and the engine
    input  logic     mnt_req_valid_i,
    output logic     mnt_req_ready_o,
    input  mnt_req_t mnt_req_i,
    output logic     engine_valid_o,
    input  logic     engine_ready_i,
    output mnt_req_t engine_req_o,
    output logic     engine_scrub_o,

    // maintenance slot
    input  logic     inject_i,
    // only the fields that steer the slot and the bank addresses are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  mnt_req_t op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     scrub_op_i,
    output logic     address_stage_o,
    output logic     match_stage_o,
    input  logic     scrub_done_i,

    // bank address stage
    output logic [NumBanks-1:0]                   bank_req_o,
    output logic [NumBanks-1:0]                   bank_we_o,
    output logic [NumBanks-1:0][BankRowWidth-1:0] bank_addr_o,
    output logic                                  bank_clear_o,

    // match stage
    output slot_t                                           match_slot_o,
    input  logic        [BankEntries-1:0]                   bank_bad_i,
    input  logic        [   NumBanks-1:0][BankRowWidth-1:0] bank_row_i,
    input  logic        [ StashSlots-1:0]                   stash_bad_i,
    output logic                                            cand_valid_o,
    output lookup_ctx_t                                     cand_ctx_o,

    // uncorrectable words read by lookups and found by the scrubber
    output logic           lookup_error_valid_o,
    output table_e         lookup_error_table_o,
    output error_address_t lookup_error_address_o,
    output logic           scrub_error_valid_o,
    output table_e         scrub_error_table_o,
    output error_address_t scrub_error_address_o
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
  logic                           mnt_address;

  // scrubber
  logic                           scrub_valid;
  mnt_req_t                       scrub_req;
  logic                           scrub_grant;
  logic                           scrub_active;
  logic                           scrub_pass_done;
  logic        [ BankEntries-1:0] scrub_find;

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

  assign init_done_o  = init_done_q;
  assign bank_clear_o = !init_done_q;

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
      valid_q <= '0;
      maint_q <= '0;
    end else begin
      valid_q <= {valid_q[MatchStage-1:1], accept || inject_i};
      maint_q <= {maint_q[MatchStage-1:1], inject_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      ctx_q[1] <= accept_ctx;
      key_q[1] <= accept_key;
    end else if (inject_i) begin
      ctx_q[1] <= '0;
      key_q[1] <= op_i.entry.key;
    end
    for (int unsigned stage = 2; stage <= MatchStage; stage++) begin
      if (valid_q[stage-1]) begin
        ctx_q[stage] <= ctx_q[stage-1];
        key_q[stage] <= key_q[stage-1];
      end
    end
  end

  // hash
  assign key_valid_o     = valid_q[1] && (!maint_q[1] || op_i.op == MNT_PROBE);
  assign key_o           = key_q[1];

  // address stage
  assign mnt_address     = valid_q[AddressStage] && maint_q[AddressStage];
  assign address_stage_o = mnt_address;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    always_comb begin
      bank_req_o[bank]  = 1'b0;
      bank_we_o[bank]   = 1'b0;
      bank_addr_o[bank] = hash_row_i[bank];
      if (!init_done_q) begin
        bank_req_o[bank]  = 1'b1;
        bank_we_o[bank]   = 1'b1;
        bank_addr_o[bank] = sweep_row_q;
      end else if (mnt_address) begin
        if (op_i.op == MNT_PROBE) begin
          bank_req_o[bank] = 1'b1;
        end else begin
          bank_req_o[bank]  = !op_i.stash &&
                              (op_i.op == MNT_RETIRE || op_i.bank == BankWidth'(bank));
          bank_addr_o[bank] = op_i.row;
        end
      end else if (valid_q[AddressStage]) begin
        bank_req_o[bank] = 1'b1;
      end
    end
  end

  // match stage
  assign match_slot_o = '{
          valid: valid_q[MatchStage],
          maint: maint_q[MatchStage],
          ctx: ctx_q[MatchStage],
          key: key_q[MatchStage]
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

  // scrubber and maintenance arbiter
  // In the match stage of a scrub no operation has entered since, so op_i is still the scrub's.
  assign scrub_find = op_i.stash ? stash_bad_i : bank_bad_i;

  sme_tss_scrub u_scrub (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_q),
      .req_valid_o     (scrub_valid),
      .req_o           (scrub_req),
      .grant_i         (scrub_grant),
      .active_o        (scrub_active),
      .done_i          (scrub_done_i),
      .find_i          (scrub_find),
      .report_valid_o  (scrub_error_valid_o),
      .report_table_o  (scrub_error_table_o),
      .report_address_o(scrub_error_address_o),
      .pass_done_o     (scrub_pass_done)
  );

  sme_tss_arb u_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .phase_i       (phase),
      .ins_valid_i   (mnt_req_valid_i),
      .ins_ready_o   (mnt_req_ready_o),
      .ins_req_i     (mnt_req_i),
      .scrub_valid_i (scrub_valid),
      .scrub_grant_o (scrub_grant),
      .scrub_req_i   (scrub_req),
      .scrub_active_i(scrub_active),
      .engine_valid_o(engine_valid_o),
      .engine_ready_i(engine_ready_i),
      .engine_req_o  (engine_req_o),
      .engine_scrub_o(engine_scrub_o),
      .scrub_inject_i(inject_i && scrub_op_i)
  );

  // The pass end is watched by the testbench only.
  logic unused_scrub_pass_done;
  assign unused_scrub_pass_done = scrub_pass_done;

  `SME_ASSERT(NoSlotBeforeInit, !init_done_q |-> !accept && !inject_i && valid_q == '0)
  `SME_ASSERT(InjectOnlyInPhase3, inject_i |-> phase == 2'd3 && !accept)
  `SME_ASSERT(
      HashAligned,
      hash_valid_i == (valid_q[AddressStage] && (!maint_q[AddressStage] || op_i.op == MNT_PROBE)))
  `SME_ASSERT(LookupWordsKnown, lookup |-> !$isunknown({bank_bad_i, stash_bad_i}))
  `SME_ASSERT(ScrubOpKept, scrub_done_i |-> !inject_i)

endmodule
