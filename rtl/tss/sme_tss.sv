// Tuple-space search: lookup pipeline over 16 bucket banks and the stash
//
// A lookup accepted in cycle c is hashed under all 8 tuples in c+1 and c+2, addresses all 16
// banks in c+3, reads them in c+4, registers the rows in c+5, corrects them in c+6 and matches
// every bank and stash entry in c+7, so its 128 candidates leave in c+8. Every bank and the stash
// match and write back their own entries and take the shared slot, operation and tuple lengths
// a cycle early into their own registers. Phase-3 slots carry the maintenance operations of the
// inserter and the scrubber, which therefore never collide with a lookup at any stage.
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

  // control
  logic                                          init_done;
  logic     [             1:0]                   phase;
  logic                                          accept;
  logic                                          key_valid;
  key_t                                          key;
  logic     [BankRowWidth-1:0]                   sweep_row;
  logic                                          address_valid;
  logic                                          address_maint;
  slot_t                                         slot;
  logic                                          mnt_address;
  logic                                          mnt_match;

  // hash
  logic                                          hash_valid;
  logic     [    NumBanks-1:0][BankRowWidth-1:0] hash_row;
  key_t     [   NumTuples-1:0]                   masked_key;
  tuple_t   [   NumTuples-1:0]                   tuples;

  // banks and stash
  logic     [    NumBanks-1:0][BankRowWidth-1:0] bank_row;
  logic     [ BankEntries-1:0]                   bank_bad;
  logic     [  StashSlots-1:0]                   stash_bad;
  cand_t    [ BankEntries-1:0]                   bank_cand;
  cand_t    [  StashSlots-1:0]                   stash_cand;
  entry_t   [    NumBanks-1:0][ BucketSlots-1:0] bank_read_entry;
  logic     [    NumBanks-1:0][ BucketSlots-1:0] bank_read_uncorrectable;
  logic     [    NumBanks-1:0]                   bank_refused;
  entry_t                                        stash_read_entry;
  logic                                          stash_read_uncorrectable;
  logic                                          stash_refused;
  logic     [    NumBanks-1:0][ BucketSlots-1:0] probe_occupied;
  logic     [    NumBanks-1:0][ BucketSlots-1:0] probe_uncorrectable;
  logic     [    NumBanks-1:0][ BucketSlots-1:0] probe_exact;
  logic     [    NumBanks-1:0][ BucketSlots-1:0] probe_group;
  logic     [  StashSlots-1:0]                   stash_occupied;
  logic     [  StashSlots-1:0]                   stash_uncorrectable;
  logic     [  StashSlots-1:0]                   stash_exact;

  // maintenance engine
  logic                                          inject;
  mnt_req_t                                      mnt_req;
  mnt_req_t                                      front_op;
  mnt_req_t                                      match_op;
  logic                                          match_scrub;
  logic     [    NumBanks-1:0][BankRowWidth-1:0] rsp_probe_row;
  entry_t   [ BucketSlots-1:0]                   rsp_read_entry;
  logic     [ BucketSlots-1:0]                   rsp_read_uncorrectable;
  logic                                          rsp_write_refused;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  sme_tss_ctrl u_ctrl (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .init_done_o           (init_done),
      .ob_req_valid_i        (ob_req_valid_i),
      .ob_req_ready_o        (ob_req_ready_o),
      .ob_req_i              (ob_req_i),
      .ib_req_valid_i        (ib_req_valid_i),
      .ib_req_ready_o        (ib_req_ready_o),
      .ib_req_i              (ib_req_i),
      .ob_credit_i           (ob_credit_i),
      .ib_credit_i           (ib_credit_i),
      .init_done_i           (init_done_i),
      .epoch_i               (epoch_i),
      .accept_o              (accept),
      .phase_o               (phase),
      .key_valid_o           (key_valid),
      .key_o                 (key),
      .hash_valid_i          (hash_valid),
      .inject_i              (inject),
      .req_i                 (mnt_req),
      .front_i               (front_op),
      .address_stage_o       (mnt_address),
      .match_stage_o         (mnt_match),
      .sweep_row_o           (sweep_row),
      .address_valid_o       (address_valid),
      .address_maint_o       (address_maint),
      .slot_o                (slot),
      .bank_bad_i            (bank_bad),
      .bank_row_i            (bank_row),
      .stash_bad_i           (stash_bad),
      .cand_valid_o          (cand_valid_o),
      .cand_ctx_o            (cand_ctx_o),
      .lookup_error_valid_o  (lookup_error_valid_o),
      .lookup_error_table_o  (lookup_error_table_o),
      .lookup_error_address_o(lookup_error_address_o)
  );

  assign init_done_o = init_done;
  assign phase_o     = phase;
  assign accept_o    = accept;

  // ---------------------------------------------------------------------------
  // Hash
  // ---------------------------------------------------------------------------

  sme_hash u_hash (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .key_valid_i  (key_valid),
      .key_i        (key),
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
  // Banks
  // ---------------------------------------------------------------------------

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    sme_tss_bank u_bank (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .bank_i               (BankWidth'(bank)),
        .init_done_i          (init_done),
        .sweep_row_i          (sweep_row),
        .address_valid_i      (address_valid),
        .address_maint_i      (address_maint),
        .address_op_i         (front_op),
        .hash_row_i           (hash_row[bank]),
        .slot_i               (slot),
        .op_i                 (match_op),
        .scrub_i              (match_scrub),
        .tuple_lens_i         (tuples[bank/2].lens),
        .bad_o                (bank_bad[bank*BucketSlots+:BucketSlots]),
        .row_o                (bank_row[bank]),
        .cand_o               (bank_cand[bank*BucketSlots+:BucketSlots]),
        .probe_occupied_o     (probe_occupied[bank]),
        .probe_uncorrectable_o(probe_uncorrectable[bank]),
        .probe_exact_o        (probe_exact[bank]),
        .probe_group_o        (probe_group[bank]),
        .read_entry_o         (bank_read_entry[bank]),
        .read_uncorrectable_o (bank_read_uncorrectable[bank]),
        .refused_o            (bank_refused[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Stash
  // ---------------------------------------------------------------------------

  sme_tss_stash u_stash (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .slot_i               (slot),
      .op_i                 (match_op),
      .scrub_i              (match_scrub),
      .bad_o                (stash_bad),
      .cand_o               (stash_cand),
      .probe_occupied_o     (stash_occupied),
      .probe_uncorrectable_o(stash_uncorrectable),
      .probe_exact_o        (stash_exact),
      .read_entry_o         (stash_read_entry),
      .read_uncorrectable_o (stash_read_uncorrectable),
      .refused_o            (stash_refused)
  );

  assign cand_o = {stash_cand, bank_cand};

  // ---------------------------------------------------------------------------
  // Maintenance
  // ---------------------------------------------------------------------------

  sme_tss_mnt u_mnt (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .init_done_i               (init_done),
      .mnt_req_valid_i           (mnt_req_valid_i),
      .mnt_req_ready_o           (mnt_req_ready_o),
      .mnt_req_i                 (mnt_req_i),
      .mnt_rsp_valid_o           (mnt_rsp_valid_o),
      .phase_i                   (phase),
      .inject_o                  (inject),
      .req_o                     (mnt_req),
      .front_o                   (front_op),
      .address_stage_i           (mnt_address),
      .row_i                     (hash_row),
      .match_stage_i             (mnt_match),
      .match_op_o                (match_op),
      .match_scrub_o             (match_scrub),
      .bank_read_entry_i         (bank_read_entry),
      .bank_read_uncorrectable_i (bank_read_uncorrectable),
      .bank_refused_i            (bank_refused),
      .stash_read_entry_i        (stash_read_entry),
      .stash_read_uncorrectable_i(stash_read_uncorrectable),
      .stash_refused_i           (stash_refused),
      .bank_bad_i                (bank_bad),
      .stash_bad_i               (stash_bad),
      .rsp_probe_row_o           (rsp_probe_row),
      .rsp_read_entry_o          (rsp_read_entry),
      .rsp_read_uncorrectable_o  (rsp_read_uncorrectable),
      .rsp_write_refused_o       (rsp_write_refused),
      .scrub_error_valid_o       (scrub_error_valid_o),
      .scrub_error_table_o       (scrub_error_table_o),
      .scrub_error_address_o     (scrub_error_address_o)
  );

  // The probe flags load in the banks and the stash, with the rest of the response.
  assign mnt_rsp_o = '{
          probe_row: rsp_probe_row,
          probe_occupied: probe_occupied,
          probe_uncorrectable: probe_uncorrectable,
          probe_exact: probe_exact,
          probe_group: probe_group,
          stash_occupied: stash_occupied,
          stash_uncorrectable: stash_uncorrectable,
          stash_exact: stash_exact,
          read_entry: rsp_read_entry,
          read_uncorrectable: rsp_read_uncorrectable,
          write_refused: rsp_write_refused
      };

  // Masked keys are not needed: the match compares the full key under each entry's own lengths.
  logic unused_masked_key;
  assign unused_masked_key = ^masked_key;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `SME_ASSERT(CandLatency, accept |-> ##TssLatency cand_valid_o)
  `SME_ASSERT(CandFromAccept, cand_valid_o |-> $past(accept, TssLatency))
  `SME_ASSERT(CandKnown, cand_valid_o |-> !$isunknown({cand_o, cand_ctx_o}))
  `SME_ASSERT(ObReqHeld, ob_req_valid_i && !ob_req_ready_o |=> ob_req_valid_i)
  `SME_ASSERT(IbReqHeld, ib_req_valid_i && !ib_req_ready_o |=> ib_req_valid_i)
  `SME_ASSERT(ReadyAfterInit, ob_req_ready_o || ib_req_ready_o |-> init_done_i && init_done)
  `SME_ASSERT(MntReqHeld, mnt_req_valid_i && !mnt_req_ready_o |=> mnt_req_valid_i && $stable
                          (mnt_req_i))

endmodule
