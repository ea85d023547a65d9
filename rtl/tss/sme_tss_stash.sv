// Stash: 64 SECDED-coded entries in flops, decoded every cycle
//
// Every entry is decoded in every cycle into word_o, which plays the part of a bank's ECC stage
// register, so lookups and maintenance reads see the stash one cycle after the flops. Reset
// leaves every entry empty and correctly encoded.
`include "sme_assert.svh"

module sme_tss_stash
  import sme_pkg::*;
  import sme_tss_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // write at the end of the cycle
    input logic  [StashSlots-1:0] write_i,
    input code_t [StashSlots-1:0] word_i,

    // decoded entries
    output word_t [StashSlots-1:0] word_o
);

  code_t [StashSlots-1:0] stash_q;

  for (genvar slot = 0; slot < StashSlots; slot++) begin : g_slot
    entry_t data;
    logic   single;
    logic   double;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stash_q[slot] <= EmptyWord;
      end else if (write_i[slot]) begin
        stash_q[slot] <= word_i[slot];
      end
    end

    sme_secded_dec #(
        .DataWidth(EntryWidth)
    ) u_dec (
        .code_i  (stash_q[slot]),
        .data_o  (data),
        .single_o(single),
        .double_o(double)
    );

    always_ff @(posedge clk_i) begin
      word_o[slot].corrected     <= single;
      word_o[slot].uncorrectable <= double;
      word_o[slot].check         <= stash_q[slot][CodeWidth-1:EntryWidth];
      word_o[slot].entry         <= data;
    end

    `SME_ASSERT_KNOWN(WriteKnown, write_i[slot])
    `SME_ASSERT_KNOWN(WordKnown, write_i[slot] ? word_i[slot] : '0)
  end

endmodule
