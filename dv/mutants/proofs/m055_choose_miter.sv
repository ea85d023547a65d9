// sme_ins_choose against its m055 mutant on one set of inputs, the top of the m055 proof
module m055_choose_miter
  import sme_pkg::*;
  import sme_ins_pkg::*;
(
    input logic         [ BankSlots-1:0]                   free_i,
    input logic         [  NumBanks-1:0][BankRowWidth-1:0] rows_i,
    input tuple_order_t                                    order_i,
    input logic         [           1:0][  TupleWidth-1:0] past_end_i,
    input logic         [ BankSlots-1:0]                   candidates_i,
    input logic         [StashSlots-1:0]                   stash_free_i
);

  logic                      gold_choice_found;
  slot_loc_t                 gold_choice_loc;
  logic                      gold_pick_found;
  logic [BankSlotWidth-1:0]  gold_pick_offset;
  logic                      gold_stash_found;
  logic [StashSlotWidth-1:0] gold_stash_index;

  logic                      mutant_choice_found;
  slot_loc_t                 mutant_choice_loc;
  logic                      mutant_pick_found;
  logic [BankSlotWidth-1:0]  mutant_pick_offset;
  logic                      mutant_stash_found;
  logic [StashSlotWidth-1:0] mutant_stash_index;

  sme_ins_choose u_gold (
      .free_i        (free_i),
      .rows_i        (rows_i),
      .order_i       (order_i),
      .choice_found_o(gold_choice_found),
      .choice_loc_o  (gold_choice_loc),
      .candidates_i  (candidates_i),
      .pick_found_o  (gold_pick_found),
      .pick_offset_o (gold_pick_offset),
      .stash_free_i  (stash_free_i),
      .stash_found_o (gold_stash_found),
      .stash_index_o (gold_stash_index)
  );

  // The mutant's order port is two ranks longer, so its reads past the end of the order name
  // the free tuples past_end_i instead of the prover's own reading of an out-of-range select.
  m055_sme_ins_choose u_mutant (
      .free_i        (free_i),
      .rows_i        (rows_i),
      .order_i       ({past_end_i, order_i}),
      .choice_found_o(mutant_choice_found),
      .choice_loc_o  (mutant_choice_loc),
      .candidates_i  (candidates_i),
      .pick_found_o  (mutant_pick_found),
      .pick_offset_o (mutant_pick_offset),
      .stash_free_i  (stash_free_i),
      .stash_found_o (mutant_stash_found),
      .stash_index_o (mutant_stash_index)
  );

  // Order holds every tuple
  logic [NumTuples-1:0] order_seen;
  always_comb begin
    order_seen = '0;
    for (int unsigned r = 0; r < NumTuples; r++) begin
      order_seen[order_i[r]] = 1'b1;
    end
  end

  always_comb begin
    assume (&order_seen);

    assert (mutant_choice_found == gold_choice_found);
    assert (mutant_choice_loc == gold_choice_loc);
    assert (mutant_pick_found == gold_pick_found);
    assert (mutant_pick_offset == gold_pick_offset);
    assert (mutant_stash_found == gold_stash_found);
    assert (mutant_stash_index == gold_stash_index);
  end

endmodule
