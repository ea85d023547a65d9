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

  // Field by field, so that both copies share every other net and the proof is left with the
  // epoch fields alone
  function automatic word_t with_other(word_t word, logic epoch, logic valid, logic [PrioWidth-1:0] prio);
    word_t result;
    result = word;
    result.entry.valid = epoch ? {valid, word.entry.valid[0]} : {word.entry.valid[1], valid};
    result.entry.prio  = epoch ? {prio, word.entry.prio[0]} : {word.entry.prio[1], prio};
    return result;
  endfunction

  for (genvar index = 0; index < BankEntries; index++) begin : g_bank
    assign bank_other[index] = with_other(bank_word_i[index], other_epoch, other_valid_i[index],
                                          other_prio_i[index]);
  end

  for (genvar index = 0; index < StashSlots; index++) begin : g_stash
    assign stash_other[index] = with_other(stash_word_i[index], other_epoch,
                                           other_valid_i[BankEntries+index],
                                           other_prio_i[BankEntries+index]);
  end

  logic        [NumCandidates-1:0] key_match    [2];
  cand_t       [NumCandidates-1:0] cand         [2];

  // One stage over all 128 words, as the banks and the stash each hold a part of it
  sme_tss_match #(
      .Entries(NumCandidates)
  ) u_match (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .slot_i     (slot_i),
      .word_i     ({stash_word_i, bank_word_i}),
      .key_match_o(key_match[0]),
      .cand_o     (cand[0])
  );

  sme_tss_match #(
      .Entries(NumCandidates)
  ) u_other (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .slot_i     (slot_i),
      .word_i     ({stash_other, bank_other}),
      .key_match_o(key_match[1]),
      .cand_o     (cand[1])
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // The compare is made on the candidates as they enter the output register, which loads them
  // on every lookup, so a single time frame holds the whole proof.
  always_comb begin
    if (u_match.lookup) begin
      assert (u_other.lookup);
      assert (u_match.cand == u_other.cand);
    end
  end

endmodule
