// Slot choices of the placement engine: free slot, next search node and stash slot
//
// The free slot comes from the most specific tuple that has one in either of its buckets, and
// within that tuple from the bucket with more free slots (bank 2t on a tie), lowest slot first.
// The next search node is the lowest candidate slot, and the stash slot the lowest free one.
// All three are combinational on the placement engine's probe snapshot.
module sme_ins_choose
  import sme_pkg::*;
  import sme_ins_pkg::*;
(
    // free slot
    input  logic         [ BankSlots-1:0]                   free_i,
    input  logic         [  NumBanks-1:0][BankRowWidth-1:0] rows_i,
    input  tuple_order_t                                    order_i,
    output logic                                            choice_found_o,
    output slot_loc_t                                       choice_loc_o,

    // next search node
    input  logic         [ BankSlots-1:0]                   candidates_i,
    output logic                                            pick_found_o,
    output logic         [BankSlotWidth-1:0]                pick_offset_o,

    // stash slot
    input  logic         [StashSlots-1:0]                   stash_free_i,
    output logic                                            stash_found_o,
    output logic         [StashSlotWidth-1:0]               stash_index_o
);

  // Free slot: most specific tuple first, then the emptier of its two buckets
  always_comb begin
    logic [NumBanks-1:0][BucketSlots-1:0] bank_free;
    logic [NumBanks-1:0][BucketSlotWidth:0] free_count;
    logic [NumTuples-1:0] tuple_free;
    logic [TupleWidth-1:0] tuple;
    logic [BankWidth-1:0] bank;
    logic [BucketSlotWidth-1:0] slot;

    bank_free = free_i;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      free_count[b] = '0;
      for (int unsigned s = 0; s < BucketSlots; s++) begin
        free_count[b] = free_count[b] + (BucketSlotWidth + 1)'(bank_free[b][s]);
      end
    end
    for (int unsigned t = 0; t < NumTuples; t++) begin
      tuple_free[t] = |{bank_free[2*t], bank_free[2*t+1]};
    end

    choice_found_o = 1'b0;
    tuple = '0;
    for (int r = NumTuples - 1; r >= 0; r--) begin
      if (tuple_free[order_i[r]]) begin
        choice_found_o = 1'b1;
        tuple = order_i[r];
      end
    end

    bank = {tuple, 1'b0};
    if (free_count[{tuple, 1'b1}] > free_count[{tuple, 1'b0}]) begin
      bank = {tuple, 1'b1};
    end
    slot = '0;
    for (int s = BucketSlots - 1; s >= 0; s--) begin
      if (bank_free[bank][s]) begin
        slot = BucketSlotWidth'(s);
      end
    end

    choice_loc_o.bank = bank;
    choice_loc_o.row  = rows_i[bank];
    choice_loc_o.slot = slot;
  end

  // Next node: lowest candidate
  always_comb begin
    pick_found_o  = |candidates_i;
    pick_offset_o = '0;
    for (int i = BankSlots - 1; i >= 0; i--) begin
      if (candidates_i[i]) begin
        pick_offset_o = BankSlotWidth'(i);
      end
    end
  end

  // Stash: lowest free slot
  always_comb begin
    stash_found_o = |stash_free_i;
    stash_index_o = '0;
    for (int i = StashSlots - 1; i >= 0; i--) begin
      if (stash_free_i[i]) begin
        stash_index_o = StashSlotWidth'(i);
      end
    end
  end

endmodule
