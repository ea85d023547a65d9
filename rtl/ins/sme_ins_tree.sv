// Search tree of the breadth-first move search
//
// Nodes are the table slots of the victims in the order the search finds them, so the node
// array is also the search queue. Each node keeps its parent and its depth, and a path is read
// back from its last node towards the root. Every cycle we register which slots of the current
// probe's rows are already nodes, so a probe's candidates can leave them all out in one step.
`include "sme_assert.svh"

module sme_ins_tree
  import sme_pkg::*;
  import sme_ins_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             clear_i,
    input  logic                                             push_i,
    input  slot_loc_t                                        push_slot_i,
    input  logic      [NodeIndexWidth-1:0]                   push_parent_i,
    input  logic      [NodeDepthWidth-1:0]                   push_depth_i,
    output logic      [NodeCountWidth-1:0]                   count_o,
    input  logic      [      NumBanks-1:0][BankRowWidth-1:0] rows_i,
    output logic      [     BankSlots-1:0]                   on_tree_o,
    input  logic      [NodeIndexWidth-1:0]                   read_index_i,
    output slot_loc_t                                        read_slot_o,
    output logic      [NodeIndexWidth-1:0]                   read_parent_o,
    output logic      [NodeDepthWidth-1:0]                   read_depth_o
);

  slot_loc_t [   SearchNodes-1:0] slot_q;
  logic      [   SearchNodes-1:0][NodeIndexWidth-1:0] parent_q;
  logic      [   SearchNodes-1:0][NodeDepthWidth-1:0] depth_q;
  logic      [NodeCountWidth-1:0]                      count_q;
  logic      [     BankSlots-1:0]                      on_tree_d;
  logic      [     BankSlots-1:0]                      on_tree_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else if (push_i) begin
      count_q <= count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i && !clear_i) begin
      slot_q[count_q[NodeIndexWidth-1:0]]   <= push_slot_i;
      parent_q[count_q[NodeIndexWidth-1:0]] <= push_parent_i;
      depth_q[count_q[NodeIndexWidth-1:0]]  <= push_depth_i;
    end
  end

  // Probe slots already in the tree
  always_comb begin
    on_tree_d = '0;
    for (int unsigned i = 0; i < SearchNodes; i++) begin
      if (NodeCountWidth'(i) < count_q && rows_i[slot_q[i].bank] == slot_q[i].row) begin
        on_tree_d[{slot_q[i].bank, slot_q[i].slot}] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      on_tree_q <= '0;
    end else begin
      on_tree_q <= on_tree_d;
    end
  end

  logic read_in_range;
  assign read_in_range = 32'(read_index_i) < SearchNodes;

  assign count_o       = count_q;
  assign on_tree_o     = on_tree_q;
  // Reads past the last node give zero instead of x, so that the routed netlist can be proved
  // equal to the RTL without showing that such an index is never read.
  assign read_slot_o   = read_in_range ? slot_q[read_index_i] : '0;
  assign read_parent_o = read_in_range ? parent_q[read_index_i] : '0;
  assign read_depth_o  = read_in_range ? depth_q[read_index_i] : '0;

  `SME_ASSERT_KNOWN(ClearKnown, clear_i)
  `SME_ASSERT_KNOWN(PushKnown, push_i)
  `SME_ASSERT(NoPushWhenFull, push_i |-> 32'(count_q) < SearchNodes)
  `SME_ASSERT(DepthInRange, push_i |-> push_depth_i != '0 && 32'(push_depth_i) <= SearchDepth)
  `SME_ASSERT(ParentExists, push_i && push_depth_i > 1 |-> NodeCountWidth'(push_parent_i) < count_q)
  `SME_ASSERT(ParentOneLevelUp,
              push_i && push_depth_i > 1 |-> depth_q[push_parent_i] == push_depth_i - 1'b1)

endmodule
