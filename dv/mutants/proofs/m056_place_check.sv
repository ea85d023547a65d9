// Tree reads of sme_ins_place against the node count, bound into it by the m056 place proof
module m056_place_check
  import sme_ins_pkg::*;
#(
    parameter int unsigned BodyDepth = SearchInFlight - 1,
    parameter int unsigned PtrWidth  = BodyDepth > 1 ? $clog2(BodyDepth) : 1
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          issue_node_i,
    input logic                                          mnt_issue_i,
    input logic                                          mnt_done_i,
    input logic                                          mnt_busy_i,
    input logic                                          mnt_valid_i,
    input logic [ InFlightWidth-1:0]                     mnt_wait_i,
    input logic [NodeIndexWidth-1:0]                     tree_index_i,
    input logic [NodeCountWidth-1:0]                     tree_count_i,
    input logic [   SearchNodes-1:0][NodeIndexWidth-1:0] tree_parent_i,
    input logic [   SearchNodes-1:0][NodeDepthWidth-1:0] tree_depth_i,

    // states
    input logic take_i,
    input logic probe_i,
    input logic choose_i,
    input logic decide_i,
    input logic grow_i,
    input logic search_i,
    input logic settle_i,
    input logic move_read_i,
    input logic move_write_i,

    // search queue and path
    input logic                      node_victim_i,
    input logic [NodeIndexWidth-1:0] current_i,
    input logic [NodeDepthWidth-1:0] current_depth_i,
    input logic [NodeIndexWidth-1:0] exec_i,

    // search tags and results in flight
    input logic [ InFlightWidth-1:0]                     tag_count_i,
    input logic                                          tag_head_valid_i,
    input logic [NodeIndexWidth-1:0]                     tag_head_node_i,
    input logic [NodeDepthWidth-1:0]                     tag_head_depth_i,
    input logic [ InFlightWidth-1:0]                     tag_body_count_i,
    input logic [      PtrWidth-1:0]                     tag_read_ptr_i,
    input logic [     BodyDepth-1:0][NodeIndexWidth-1:0] tag_body_node_i,
    input logic [     BodyDepth-1:0][NodeDepthWidth-1:0] tag_body_depth_i,
    input logic [ InFlightWidth-1:0]                     result_count_i,
    input logic                                          result_head_valid_i,
    input logic [NodeIndexWidth-1:0]                     result_head_node_i,
    input logic [NodeDepthWidth-1:0]                     result_head_depth_i,
    input logic [ InFlightWidth-1:0]                     result_body_count_i,
    input logic [      PtrWidth-1:0]                     result_read_ptr_i,
    input logic [     BodyDepth-1:0][NodeIndexWidth-1:0] result_body_node_i,
    input logic [     BodyDepth-1:0][NodeDepthWidth-1:0] result_body_depth_i
);

  logic below_count;
  logic slot_below_count_q;
  logic searching;
  logic fresh;

  function automatic logic node_valid(logic [NodeIndexWidth-1:0] node,
                                      logic [NodeDepthWidth-1:0] depth,
                                      logic [NodeCountWidth-1:0] count);
    return NodeCountWidth'(node) < count && depth != '0 && 32'(depth) <= SearchDepth;
  endfunction

  function automatic logic body_held(int unsigned entry, logic [PtrWidth-1:0] read_ptr,
                                     logic [InFlightWidth-1:0] body_count);
    return (entry + BodyDepth - 32'(read_ptr)) % BodyDepth < 32'(body_count);
  endfunction

  assign below_count = NodeCountWidth'(tree_index_i) < tree_count_i;
  assign searching = choose_i || decide_i || grow_i || search_i || settle_i;
  assign fresh = take_i || probe_i || ((choose_i || decide_i) && !node_victim_i);

  // read_slot_q of sme_ins_place takes the read slot on every issue, so we follow whether that
  // read was below the count
  always_ff @(posedge clk_i) begin
    if (mnt_issue_i) begin
      slot_below_count_q <= below_count;
    end
  end

  // Claim
  always_comb begin
    if (rst_ni) begin
      if (issue_node_i || move_read_i || move_write_i) begin
        assert (below_count);
      end
      if (move_read_i && mnt_done_i) begin
        assert (slot_below_count_q);
      end
    end
  end

  // Search queue and path
  always_comb begin
    if (rst_ni) begin
      assert (32'(tree_count_i) <= SearchNodes);
      assert (32'(current_depth_i) <= SearchDepth);
      if (current_depth_i != '0) begin
        assert (NodeCountWidth'(current_i) < tree_count_i);
      end
      if (node_victim_i && searching) begin
        assert (current_depth_i != '0);
      end
      if (grow_i) begin
        assert (32'(current_depth_i) < SearchDepth);
      end
      if (fresh) begin
        assert (tree_count_i == '0);
        assert (current_depth_i == '0);
      end
      if (settle_i || move_read_i || move_write_i) begin
        assert (NodeCountWidth'(exec_i) < tree_count_i);
      end
    end
  end

  // One maintenance operation at a time along the path
  always_comb begin
    if (rst_ni) begin
      if (move_read_i || move_write_i) begin
        assert (32'(mnt_valid_i) + 32'(mnt_wait_i) <= 1);
      end
      if (move_read_i && mnt_busy_i) begin
        assert (slot_below_count_q);
      end
    end
  end

  // Tags and results name nodes below the count, and only while searching
  always_comb begin
    if (rst_ni) begin
      if (fresh || !searching) begin
        assert (tag_count_i == '0);
        assert (result_count_i == '0);
      end
      if (tag_head_valid_i) begin
        assert (node_valid(tag_head_node_i, tag_head_depth_i, tree_count_i));
      end
      if (result_head_valid_i) begin
        assert (node_valid(result_head_node_i, result_head_depth_i, tree_count_i));
      end
      for (int unsigned entry = 0; entry < BodyDepth; entry++) begin
        if (body_held(entry, tag_read_ptr_i, tag_body_count_i)) begin
          assert (node_valid(tag_body_node_i[entry], tag_body_depth_i[entry], tree_count_i));
        end
        if (body_held(entry, result_read_ptr_i, result_body_count_i)) begin
          assert (node_valid(result_body_node_i[entry], result_body_depth_i[entry], tree_count_i));
        end
      end
    end
  end

  // Nodes below the count have a depth in range and, below the first level, a parent below the
  // count
  for (genvar node = 0; node < SearchNodes; node++) begin : g_node
    always_comb begin
      if (rst_ni && NodeCountWidth'(node) < tree_count_i) begin
        assert (tree_depth_i[node] != '0 && 32'(tree_depth_i[node]) <= SearchDepth);
        if (tree_depth_i[node] != NodeDepthWidth'(1)) begin
          assert (NodeCountWidth'(tree_parent_i[node]) < tree_count_i);
        end
      end
    end
  end

endmodule
