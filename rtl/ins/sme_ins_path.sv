// Move path stack of the cuckoo search
//
// Entry i holds the slot of the i-th victim of the path. A query slot is compared with every
// live entry in parallel and the answer is registered, so member_o belongs to the query of the
// previous cycle. The read port is combinational for the move execution.
`include "sme_assert.svh"

module sme_ins_path
  import sme_pkg::*;
  import sme_ins_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    input  logic                           push_i,
    input  slot_loc_t                      push_slot_i,
    input  logic                           pop_i,
    output logic      [PathDepthWidth-1:0] depth_o,
    input  slot_loc_t                      query_i,
    output logic                           member_o,
    input  logic      [PathIndexWidth-1:0] read_index_i,
    output slot_loc_t                      read_slot_o
);

  slot_loc_t [      MaxMoves-1:0] slot_q;
  logic      [PathDepthWidth-1:0] depth_q;
  logic      [      MaxMoves-1:0] hit;
  logic                           member_q;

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

  // Membership
  always_comb begin
    for (int unsigned i = 0; i < MaxMoves; i++) begin
      hit[i] = (PathDepthWidth'(i) < depth_q) && (slot_q[i] == query_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_q <= 1'b0;
    end else begin
      member_q <= |hit;
    end
  end

  assign depth_o     = depth_q;
  assign member_o    = member_q;
  assign read_slot_o = slot_q[read_index_i];

  `SME_ASSERT_KNOWN(PushKnown, push_i)
  `SME_ASSERT_KNOWN(PopKnown, pop_i)
  `SME_ASSERT(NoPushWhenFull, push_i |-> 32'(depth_q) < MaxMoves)
  `SME_ASSERT(NoPopWhenEmpty, pop_i |-> depth_q != '0)
  `SME_ASSERT(PushOrPop, !(push_i && pop_i))

endmodule
