// The match stage reads only the fields of the lookup's epoch, for the proof flow
module sme_formal_match
  import sme_pkg::*;
  import sme_tss_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input slot_t                          slot_i,
    input word_t      [  BankEntries-1:0] bank_word_i,
    input word_t      [   StashSlots-1:0] stash_word_i,
    input logic       [NumCandidates-1:0] other_valid_i,
    input logic       [NumCandidates-1:0][PrioWidth-1:0] other_prio_i
);

  // A second copy of the stage reads the same words, except that the fields of the other epoch
  // hold anything at all. Equal candidates prove that the answer is a function of one epoch's
  // list, whatever the inserter writes into the other one.
  word_t [BankEntries-1:0] bank_other;
  word_t [ StashSlots-1:0] stash_other;
  logic                    other_epoch;

  assign other_epoch = !slot_i.ctx.epoch;

  always_comb begin
    bank_other  = bank_word_i;
    stash_other = stash_word_i;
    for (int unsigned index = 0; index < BankEntries; index++) begin
      bank_other[index].entry.valid[other_epoch] = other_valid_i[index];
      bank_other[index].entry.prio[other_epoch]  = other_prio_i[index];
    end
    for (int unsigned index = 0; index < StashSlots; index++) begin
      stash_other[index].entry.valid[other_epoch] = other_valid_i[BankEntries+index];
      stash_other[index].entry.prio[other_epoch]  = other_prio_i[BankEntries+index];
    end
  end

  logic        [NumCandidates-1:0] key_match    [2];
  logic                            cand_valid   [2];
  cand_t       [NumCandidates-1:0] cand         [2];
  lookup_ctx_t                     cand_ctx     [2];

  sme_tss_match u_match (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slot_i      (slot_i),
      .bank_word_i (bank_word_i),
      .stash_word_i(stash_word_i),
      .key_match_o (key_match[0]),
      .cand_valid_o(cand_valid[0]),
      .cand_o      (cand[0]),
      .cand_ctx_o  (cand_ctx[0])
  );

  sme_tss_match u_other (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slot_i      (slot_i),
      .bank_word_i (bank_other),
      .stash_word_i(stash_other),
      .key_match_o (key_match[1]),
      .cand_valid_o(cand_valid[1]),
      .cand_o      (cand[1]),
      .cand_ctx_o  (cand_ctx[1])
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  always_ff @(posedge clk_i) begin
    if (rst_ni && cand_valid[0]) begin
      assert (cand_valid[1]);
      assert (cand[0] == cand[1]);
      assert (cand_ctx[0] == cand_ctx[1]);
    end
  end

endmodule
