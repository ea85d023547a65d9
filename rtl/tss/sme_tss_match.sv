// Entry match stage: one candidate per bank entry and stash entry
//
// An entry hits when it is correctable, valid in the lookup's epoch, and the lookup key masked
// by the entry's own prefix lengths equals its stored key. The key comparison is also handed to
// the maintenance logic, which uses it for a probe's exact flags.
`include "sme_assert.svh"

module sme_tss_match
  import sme_pkg::*;
  import sme_tss_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input slot_t                   slot_i,
    input word_t [BankEntries-1:0] bank_word_i,
    input word_t [ StashSlots-1:0] stash_word_i,

    output logic [NumCandidates-1:0] key_match_o,

    output logic                            cand_valid_o,
    output cand_t       [NumCandidates-1:0] cand_o,
    output lookup_ctx_t                     cand_ctx_o
);

  word_t       [NumCandidates-1:0] word;
  cand_t       [NumCandidates-1:0] cand;
  logic        [NumCandidates-1:0] uncorrectable;
  logic                            lookup;
  lookup_ctx_t                     ctx;

  assign word   = {stash_word_i, bank_word_i};
  assign lookup = slot_i.valid && !slot_i.maint;

  // compare
  for (genvar index = 0; index < NumCandidates; index++) begin : g_entry
    entry_t entry;

    assign entry = word[index].entry;
    assign uncorrectable[index] = word[index].uncorrectable;
    assign key_match_o[index] = mask_key(slot_i.key, entry.lens) == entry.key;

    assign cand[index].hit       = key_match_o[index] && entry.valid[slot_i.ctx.epoch] &&
                                   !uncorrectable[index];
    assign cand[index].prio = entry.prio[slot_i.ctx.epoch];
    assign cand[index].policy_id = entry.policy_id;
  end

  // Any uncorrectable word read discards the lookup, whatever else it hit.
  always_comb begin
    ctx           = slot_i.ctx;
    ctx.ecc_error = |uncorrectable;
  end

  // output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_o <= 1'b0;
    end else begin
      cand_valid_o <= lookup;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup) begin
      cand_o     <= cand;
      cand_ctx_o <= ctx;
    end
  end

  `SME_ASSERT_KNOWN(SlotKnown, {slot_i.valid, slot_i.maint})
  `SME_ASSERT(LookupWordsKnown, lookup |-> !$isunknown(word))
  `SME_ASSERT(CandKnown, cand_valid_o |-> !$isunknown({cand_o, cand_ctx_o}))

endmodule
