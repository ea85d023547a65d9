// sme_ins_tree against its m056 mutant, the top of the m056 proof
module m056_tree_miter
  import sme_pkg::*;
  import sme_ins_pkg::*;
(
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        clear_i,
    input logic                                        push_i,
    input slot_loc_t                                   push_slot_i,
    input logic [NodeIndexWidth-1:0]                   push_parent_i,
    input logic [NodeDepthWidth-1:0]                   push_depth_i,
    input logic [      NumBanks-1:0][BankRowWidth-1:0] rows_i,
    input logic [NodeIndexWidth-1:0]                   read_index_i
);

  logic      [NodeCountWidth-1:0] gold_count;
  logic      [     BankSlots-1:0] gold_on_tree;
  slot_loc_t                      gold_slot;
  logic      [NodeIndexWidth-1:0] gold_parent;
  logic      [NodeDepthWidth-1:0] gold_depth;
  logic      [NodeCountWidth-1:0] mutant_count;
  logic      [     BankSlots-1:0] mutant_on_tree;
  slot_loc_t                      mutant_slot;
  logic      [NodeIndexWidth-1:0] mutant_parent;
  logic      [NodeDepthWidth-1:0] mutant_depth;

  sme_ins_tree u_gold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .push_i       (push_i),
      .push_slot_i  (push_slot_i),
      .push_parent_i(push_parent_i),
      .push_depth_i (push_depth_i),
      .count_o      (gold_count),
      .rows_i       (rows_i),
      .on_tree_o    (gold_on_tree),
      .read_index_i (read_index_i),
      .read_slot_o  (gold_slot),
      .read_parent_o(gold_parent),
      .read_depth_o (gold_depth)
  );

  m056_mutant_tree u_mutant (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .push_i       (push_i),
      .push_slot_i  (push_slot_i),
      .push_parent_i(push_parent_i),
      .push_depth_i (push_depth_i),
      .count_o      (mutant_count),
      .rows_i       (rows_i),
      .on_tree_o    (mutant_on_tree),
      .read_index_i (read_index_i),
      .read_slot_o  (mutant_slot),
      .read_parent_o(mutant_parent),
      .read_depth_o (mutant_depth)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // The tree asserts this of its input as NoPushWhenFull
  always_comb assume (!push_i || 32'(gold_count) < SearchNodes);

  // Port equality, the claim of the proof
  always_comb begin
    if (rst_ni) begin
      assert (32'(gold_count) <= SearchNodes);
      assert (mutant_count == gold_count);
      assert (mutant_on_tree == gold_on_tree);
      if (read_index_i < gold_count) begin
        assert (mutant_slot == gold_slot);
        assert (mutant_parent == gold_parent);
        assert (mutant_depth == gold_depth);
      end
    end
  end

  // Nodes below the count are equal, which makes the claim inductive. These are asserted too,
  // so they are proved along with it and not assumed.
  for (genvar node = 0; node < SearchNodes; node++) begin : g_node
    always_comb begin
      if (rst_ni && NodeCountWidth'(node) < gold_count) begin
        assert (u_mutant.slot_q[node] == u_gold.slot_q[node]);
        assert (u_mutant.parent_q[node] == u_gold.parent_q[node]);
        assert (u_mutant.depth_q[node] == u_gold.depth_q[node]);
      end
    end
  end

endmodule
