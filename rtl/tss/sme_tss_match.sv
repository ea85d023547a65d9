// Entry match of one bank or of the stash: one candidate per entry, registered
//
// An entry hits when it is correctable, valid in the lookup's epoch, and the lookup key masked
// by the entry's own prefix lengths equals its stored key. The key comparison is also handed to
// the owner's probe flags, which take a probe's exact matches from it.
`include "sme_assert.svh"

module sme_tss_match
  import sme_pkg::*;
  import sme_tss_pkg::*;
#(
    parameter int unsigned Entries = BucketSlots
) (
    input logic clk_i,
    input logic rst_ni,

    input slot_t               slot_i,
    input word_t [Entries-1:0] word_i,

    output logic  [Entries-1:0] key_match_o,
    output cand_t [Entries-1:0] cand_o
);

  cand_t [Entries-1:0] cand;
  logic  [Entries-1:0] uncorrectable;
  logic                lookup;

  assign lookup = slot_i.valid && !slot_i.maint;

  // compare
  for (genvar index = 0; index < Entries; index++) begin : g_entry
    entry_t entry;

    assign entry = word_i[index].entry;
    assign uncorrectable[index] = word_i[index].uncorrectable;
    assign key_match_o[index] = mask_key(slot_i.key, entry.lens) == entry.key;

    assign cand[index].hit       = key_match_o[index] && entry.valid[slot_i.ctx.epoch] &&
                                   !uncorrectable[index];
    assign cand[index].prio = entry.prio[slot_i.ctx.epoch];
    assign cand[index].policy_id = entry.policy_id;
  end

  // candidate register
  always_ff @(posedge clk_i) begin
    if (lookup) begin
      cand_o <= cand;
    end
  end

  `SME_ASSERT_KNOWN(SlotKnown, {slot_i.valid, slot_i.maint})
  `SME_ASSERT(LookupWordsKnown, lookup |-> !$isunknown(word_i))

endmodule
