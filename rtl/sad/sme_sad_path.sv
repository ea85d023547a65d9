// Move path stack of the SA hash insert
//
// Entry i holds the slot of the i-th key to be moved. A query bucket is compared with every live
// entry in parallel, and the registered answer marks the slots of that bucket already on the path,
// so visited_o belongs to the query of the previous cycle.
`include "sme_assert.svh"

module sme_sad_path
  import sme_pkg::*;
  import sme_sad_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    input  logic                            push_i,
    input  sad_loc_t                        push_loc_i,
    input  logic                            pop_i,
    output logic       [PathDepthWidth-1:0] depth_o,
    output sad_loc_t                        top_o,
    input  logic                            query_way_i,
    input  logic       [   SadRowWidth-1:0] query_row_i,
    output slot_mask_t                      visited_o
);

  sad_loc_t   [   SadMaxMoves-1:0] loc_q;
  logic       [PathDepthWidth-1:0] depth_q;
  slot_mask_t                      visited;
  slot_mask_t                      visited_q;
  logic       [   SadMaxMoves-1:0] same_slot;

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
      loc_q[depth_q[PathIndexWidth-1:0]] <= push_loc_i;
    end
  end

  // Visited slots of the query bucket
  always_comb begin
    visited = '0;
    for (int unsigned entry = 0; entry < SadMaxMoves; entry++) begin
      if (PathDepthWidth'(entry) < depth_q && loc_q[entry].way == query_way_i &&
          loc_q[entry].row == query_row_i) begin
        visited[loc_q[entry].slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      visited_q <= '0;
    end else begin
      visited_q <= visited;
    end
  end

  assign depth_o   = depth_q;
  assign top_o     = loc_q[PathIndexWidth'(depth_q-1'b1)];
  assign visited_o = visited_q;

  // Revisit check over the whole path
  always_comb begin
    for (int unsigned entry = 0; entry < SadMaxMoves; entry++) begin
      same_slot[entry] = PathDepthWidth'(entry) < depth_q && loc_q[entry] == push_loc_i;
    end
  end

  `SME_ASSERT_KNOWN(ClearKnown, clear_i)
  `SME_ASSERT_KNOWN(PushKnown, push_i)
  `SME_ASSERT_KNOWN(PopKnown, pop_i)
  `SME_ASSERT(NoPushWhenFull, push_i |-> 32'(depth_q) < SadMaxMoves)
  `SME_ASSERT(NoPopWhenEmpty, pop_i |-> depth_q != '0)
  `SME_ASSERT(PushOrPop, !(push_i && pop_i))
  `SME_ASSERT(PushSlotInRange, push_i |-> 32'(push_loc_i.slot) < SadSlots)
  `SME_ASSERT(NoSlotTwice, push_i |-> same_slot == '0)

endmodule
