// Move path stack of the cuckoo search
//
// Entry i holds the slot of the i-th victim of the path. Every cycle we register which bank
// slots of the current search node are already on the path, so the victim pick leaves them out
// at once. The read port is combinational for the move execution.
`include "sme_assert.svh"

module sme_ins_path
  import sme_pkg::*;
  import sme_ins_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             clear_i,
    input  logic                                             push_i,
    input  slot_loc_t                                        push_slot_i,
    input  logic                                             pop_i,
    output logic      [PathDepthWidth-1:0]                   depth_o,
    input  logic      [      NumBanks-1:0][BankRowWidth-1:0] rows_i,
    output logic      [     BankSlots-1:0]                   on_path_o,
    input  logic      [PathIndexWidth-1:0]                   read_index_i,
    output slot_loc_t                                        read_slot_o
);

  slot_loc_t [      MaxMoves-1:0] slot_q;
  logic      [PathDepthWidth-1:0] depth_q;
  logic      [     BankSlots-1:0] on_path_d;
  logic      [     BankSlots-1:0] on_path_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      depth_q <= '0;
    end else if (clear_i) begin
      depth_q <= '0;
    end else if (push_i) begin
      depth_q <= depth_q + 1'b1;
    end else if (pop_i) begin
      depth_q <= depth_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i && !clear_i) begin
      slot_q[depth_q[PathIndexWidth-1:0]] <= push_slot_i;
    end
  end

  // Node slots on the path
  always_comb begin
    on_path_d = '0;
    for (int unsigned i = 0; i < MaxMoves; i++) begin
      if (PathDepthWidth'(i) < depth_q && rows_i[slot_q[i].bank] == slot_q[i].row) begin
        on_path_d[{slot_q[i].bank, slot_q[i].slot}] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      on_path_q <= '0;
    end else begin
      on_path_q <= on_path_d;
    end
  end

  assign depth_o     = depth_q;
  assign on_path_o   = on_path_q;
  assign read_slot_o = slot_q[read_index_i];

  `SME_ASSERT_KNOWN(PushKnown, push_i)
  `SME_ASSERT_KNOWN(PopKnown, pop_i)
  `SME_ASSERT(NoPushWhenFull, push_i |-> 32'(depth_q) < MaxMoves)
  `SME_ASSERT(NoPopWhenEmpty, pop_i |-> depth_q != '0)
  `SME_ASSERT(PushOrPop, !(push_i && pop_i))

endmodule
