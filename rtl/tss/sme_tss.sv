// Tuple-space search: lookup pipeline over 16 bucket banks and the stash
//
// A lookup accepted in cycle c is hashed under all 8 tuples in c+1 and c+2, addresses all 16
// banks in c+3, reads them in c+4, registers the rows in c+5, corrects them in c+6 and matches
// every bank and stash entry in c+7, so its 128 candidates leave in c+8. Phase-3 slots carry the
// maintenance operations of the inserter and the scrubber, which therefore never collide with a
// lookup at any stage. After reset an init sweep writes every row of every bank empty before
// init_done_o rises.
`include "sme_assert.svh"

module sme_tss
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

    // candidates
    output logic                            cand_valid_o,
    output cand_t       [NumCandidates-1:0] cand_o,
    output lookup_ctx_t                     cand_ctx_o,

    // tuples
    input  logic                    tuple_write_i,
    input  logic   [TupleWidth-1:0] tuple_index_i,
    input  tuple_t                  tuple_i,
    output tuple_t [ NumTuples-1:0] tuples_o,

    // table maintenance
    input  logic     mnt_req_valid_i,
    output logic     mnt_req_ready_o,
    input  mnt_req_t mnt_req_i,
    output logic     mnt_rsp_valid_o,
    output mnt_rsp_t mnt_rsp_o,

    // uncorrectable words read by lookups and found by the scrubber
    output logic           lookup_error_valid_o,
    output table_e         lookup_error_table_o,
    output error_address_t lookup_error_address_o,
    output logic           scrub_error_valid_o,
    output table_e         scrub_error_table_o,
    output error_address_t scrub_error_address_o
);

  if (BankRowWidth > AddressBankLsb - AddressRowLsb) begin : g_row_check
    $error("sme_tss: the bank row does not fit its field of the error address");
  end

  // init sweep
  logic                     init_done_q;
  logic  [BankRowWidth-1:0] sweep_row_q;
  code_t                    empty_code;

  // wheel
  logic  [             1:0] phase;

  assign phase_o = phase;
  logic                                              accept;
  key_t                                              accept_key;
  lookup_ctx_t                                       accept_ctx;

  // slots by stage
  logic        [     MatchStage:1]                   valid_q;
  logic        [     MatchStage:1]                   maint_q;
  lookup_ctx_t [     MatchStage:1]                   ctx_q;
  key_t        [     MatchStage:1]                   key_q;
  slot_t                                             match_slot;

  // hash
  logic                                              key_valid;
  logic                                              hash_valid;
  logic        [     NumBanks-1:0][BankRowWidth-1:0] hash_row;
  key_t        [    NumTuples-1:0]                   masked_key;
  tuple_t      [    NumTuples-1:0]                   tuples;

  // banks and stash
  logic        [     NumBanks-1:0]                   bank_req;
  logic        [     NumBanks-1:0]                   bank_we;
  logic        [     NumBanks-1:0][BankRowWidth-1:0] bank_addr;
  logic        [     NumBanks-1:0][    RowWidth-1:0] bank_wdata;
  word_t       [     NumBanks-1:0][ BucketSlots-1:0] bank_word;
  logic        [     NumBanks-1:0][BankRowWidth-1:0] bank_row;
  word_t       [   StashSlots-1:0]                   stash_word;

  // maintenance arbiter
  logic                                              engine_valid;
  logic                                              engine_ready;
  mnt_req_t                                          engine_req;
  logic                                              engine_scrub;

  // scrubber
  logic                                              scrub_valid;
  mnt_req_t                                          scrub_req;
  logic                                              scrub_grant;
  logic                                              scrub_active;
  logic                                              scrub_op;
  logic                                              scrub_done;
  logic        [  BankEntries-1:0]                   scrub_find;
  logic                                              scrub_pass_done;

  // maintenance
  logic                                              inject;
  // only the fields that steer the slot and the bank addresses are used here
  /* verilator lint_off UNUSEDSIGNAL */
  mnt_req_t                                          op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                              mnt_address;
  logic                                              mnt_match;
  logic        [NumCandidates-1:0]                   key_match;
  logic                                              mnt_write;
  logic        [     NumBanks-1:0]                   mnt_bank;
  code_t       [  BankEntries-1:0]                   mnt_word;
  logic        [   StashSlots-1:0]                   stash_write;

  // ---------------------------------------------------------------------------
  // Init sweep
  // ---------------------------------------------------------------------------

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

  sme_secded_enc #(
      .DataWidth(EntryWidth)
  ) u_empty_enc (
      .data_i('0),
      .code_o(empty_code)
  );

  // ---------------------------------------------------------------------------
  // Wheel and accept
  // ---------------------------------------------------------------------------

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

  assign accept_o = accept;

  // ---------------------------------------------------------------------------
  // Slot pipeline
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      maint_q <= '0;
    end else begin
      valid_q <= {valid_q[MatchStage-1:1], accept || inject};
      maint_q <= {maint_q[MatchStage-1:1], inject};
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      ctx_q[1] <= accept_ctx;
      key_q[1] <= accept_key;
    end else if (inject) begin
      ctx_q[1] <= '0;
      key_q[1] <= op.entry.key;
    end
    for (int unsigned stage = 2; stage <= MatchStage; stage++) begin
      if (valid_q[stage-1]) begin
        ctx_q[stage] <= ctx_q[stage-1];
        key_q[stage] <= key_q[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Hash
  // ---------------------------------------------------------------------------

  assign key_valid = valid_q[1] && (!maint_q[1] || op.op == MNT_PROBE);

  sme_hash u_hash (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .key_valid_i  (key_valid),
      .key_i        (key_q[1]),
      .hash_valid_o (hash_valid),
      .row_o        (hash_row),
      .masked_key_o (masked_key),
      .tuple_write_i(tuple_write_i),
      .tuple_index_i(tuple_index_i),
      .tuple_i      (tuple_i),
      .tuples_o     (tuples)
  );

  assign tuples_o = tuples;

  // ---------------------------------------------------------------------------
  // Address stage
  // ---------------------------------------------------------------------------

  assign mnt_address = valid_q[AddressStage] && maint_q[AddressStage];

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    always_comb begin
      bank_req[bank]   = 1'b0;
      bank_we[bank]    = 1'b0;
      bank_addr[bank]  = hash_row[bank];
      bank_wdata[bank] = mnt_word[bank*BucketSlots+:BucketSlots];
      if (!init_done_q) begin
        bank_req[bank]   = 1'b1;
        bank_we[bank]    = 1'b1;
        bank_addr[bank]  = sweep_row_q;
        bank_wdata[bank] = {BucketSlots{empty_code}};
      end else if (mnt_write) begin
        bank_req[bank]  = mnt_bank[bank];
        bank_we[bank]   = 1'b1;
        bank_addr[bank] = op.row;
      end else if (mnt_address) begin
        if (op.op == MNT_PROBE) begin
          bank_req[bank] = 1'b1;
        end else begin
          bank_req[bank]  = !op.stash && (op.op == MNT_RETIRE || op.bank == BankWidth'(bank));
          bank_addr[bank] = op.row;
        end
      end else if (valid_q[AddressStage]) begin
        bank_req[bank] = 1'b1;
      end
    end

    sme_tss_bank u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_req[bank]),
        .we_i   (bank_we[bank]),
        .addr_i (bank_addr[bank]),
        .wdata_i(bank_wdata[bank]),
        .word_o (bank_word[bank]),
        .row_o  (bank_row[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Stash
  // ---------------------------------------------------------------------------

  // Stash writes land at the end of the match stage, so lookups see them two slots before they
  // would see a bank write of the same operation. Operations enter in order and none enters in
  // the slot after a write, so writes land in order, and a lookup that sees one operation's
  // write still sees every earlier one.
  sme_tss_stash u_stash (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .write_i(stash_write),
      .word_i (mnt_word),
      .word_o (stash_word)
  );

  // ---------------------------------------------------------------------------
  // Match stage
  // ---------------------------------------------------------------------------

  assign match_slot = '{
          valid: valid_q[MatchStage],
          maint: maint_q[MatchStage],
          ctx: ctx_q[MatchStage],
          key: key_q[MatchStage]
      };
  assign mnt_match = valid_q[MatchStage] && maint_q[MatchStage];

  sme_tss_match u_match (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slot_i      (match_slot),
      .bank_word_i (bank_word),
      .stash_word_i(stash_word),
      .key_match_o (key_match),
      .cand_valid_o(cand_valid_o),
      .cand_o      (cand_o),
      .cand_ctx_o  (cand_ctx_o)
  );

  // ---------------------------------------------------------------------------
  // Lookup error reports
  // ---------------------------------------------------------------------------

  sme_tss_report u_report (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lookup_i        (match_slot.valid && !match_slot.maint),
      .bank_word_i     (bank_word),
      .bank_row_i      (bank_row),
      .stash_word_i    (stash_word),
      .report_valid_o  (lookup_error_valid_o),
      .report_table_o  (lookup_error_table_o),
      .report_address_o(lookup_error_address_o)
  );

  // ---------------------------------------------------------------------------
  // Scrubber and maintenance arbiter
  // ---------------------------------------------------------------------------

  sme_tss_scrub u_scrub (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_q),
      .req_valid_o     (scrub_valid),
      .req_o           (scrub_req),
      .grant_i         (scrub_grant),
      .active_o        (scrub_active),
      .done_i          (scrub_done),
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
      .engine_valid_o(engine_valid),
      .engine_ready_i(engine_ready),
      .engine_req_o  (engine_req),
      .engine_scrub_o(engine_scrub),
      .scrub_inject_i(inject && scrub_op)
  );

  // ---------------------------------------------------------------------------
  // Maintenance
  // ---------------------------------------------------------------------------

  sme_tss_mnt u_mnt (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_i    (init_done_q),
      .mnt_req_valid_i(engine_valid),
      .mnt_req_ready_o(engine_ready),
      .mnt_req_i      (engine_req),
      .mnt_scrub_i    (engine_scrub),
      .mnt_rsp_valid_o(mnt_rsp_valid_o),
      .mnt_rsp_o      (mnt_rsp_o),
      .phase_i        (phase),
      .inject_o       (inject),
      .op_o           (op),
      .scrub_o        (scrub_op),
      .address_stage_i(mnt_address),
      .row_i          (hash_row),
      .match_stage_i  (mnt_match),
      .bank_word_i    (bank_word),
      .stash_word_i   (stash_word),
      .key_match_i    (key_match),
      .tuples_i       (tuples),
      .bank_write_o   (mnt_write),
      .bank_enable_o  (mnt_bank),
      .word_o         (mnt_word),
      .stash_write_o  (stash_write),
      .scrub_done_o   (scrub_done),
      .scrub_find_o   (scrub_find)
  );

  // Masked keys are not needed: the match compares the full key under each entry's own lengths.
  logic unused_masked_key;
  assign unused_masked_key = ^masked_key;

  // The pass end is watched by the testbench only.
  logic unused_scrub_pass_done;
  assign unused_scrub_pass_done = scrub_pass_done;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `SME_ASSERT(EmptyWordEncoded, empty_code == EmptyWord)
  `SME_ASSERT(NoSlotBeforeInit, !init_done_q |-> !accept && !inject && valid_q == '0)
  `SME_ASSERT(InjectOnlyInPhase3, inject |-> phase == 2'd3 && !accept)
  `SME_ASSERT(
      HashAligned,
      hash_valid == (valid_q[AddressStage] && (!maint_q[AddressStage] || op.op == MNT_PROBE)))
  `SME_ASSERT(WriteInFreeSlot, mnt_write |-> !valid_q[AddressStage] && phase == 2'd2)
  `SME_ASSERT(CandLatency, accept |-> ##TssLatency cand_valid_o)
  `SME_ASSERT(CandFromAccept, cand_valid_o |-> $past(accept, TssLatency))
  `SME_ASSERT(ObReqHeld, ob_req_valid_i && !ob_req_ready_o |=> ob_req_valid_i)
  `SME_ASSERT(IbReqHeld, ib_req_valid_i && !ib_req_ready_o |=> ib_req_valid_i)
  `SME_ASSERT(ReadyAfterInit, ob_req_ready_o || ib_req_ready_o |-> init_done_i && init_done_q)
  `SME_ASSERT(MntReqHeld, mnt_req_valid_i && !mnt_req_ready_o |=> mnt_req_valid_i && $stable
                          (mnt_req_i))

endmodule
