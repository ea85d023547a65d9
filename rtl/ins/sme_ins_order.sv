// Placement order of the tuples, most specific first
//
// A tuple's weight is the number of key bits it keeps (both address lengths, both port lengths
// and 8 for an exact protocol). Heavier tuples come first and equal weights go by tuple index.
// Two register stages follow the tuple registers, which only change on TUPLE_SET while the
// tables are empty, so the lag never matters to a placement.
`include "sme_assert.svh"

module sme_ins_order
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_ins_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  tuple_t       [NumTuples-1:0] tuples_i,
    output tuple_order_t                 order_o
);

  localparam int unsigned WeightWidth = $clog2(2 * AddrWidth + ProtoWidth + 2 * PortWidth + 1);

  typedef logic [WeightWidth-1:0] weight_t;

  weight_t      [NumTuples-1:0]                 weight_d;
  weight_t      [NumTuples-1:0]                 weight_q;
  logic         [NumTuples-1:0][TupleWidth-1:0] rank;
  tuple_order_t                                 order_d;
  tuple_order_t                                 order_q;

  // Weights
  always_comb begin
    for (int unsigned t = 0; t < NumTuples; t++) begin
      weight_d[t] = WeightWidth'(tuples_i[t].lens.src_len) +
                    WeightWidth'(tuples_i[t].lens.dst_len) +
                    (tuples_i[t].lens.proto_exact ? WeightWidth'(ProtoWidth) : '0) +
                    WeightWidth'(tuples_i[t].lens.src_port_len) +
                    WeightWidth'(tuples_i[t].lens.dst_port_len);
    end
  end

  // Ranks and their inverse
  always_comb begin
    for (int unsigned t = 0; t < NumTuples; t++) begin
      rank[t] = '0;
      for (int unsigned u = 0; u < NumTuples; u++) begin
        if (u != t && (weight_q[u] > weight_q[t] || (weight_q[u] == weight_q[t] && u < t))) begin
          rank[t] = rank[t] + 1'b1;
        end
      end
    end

    order_d = '0;
    for (int unsigned r = 0; r < NumTuples; r++) begin
      for (int unsigned t = 0; t < NumTuples; t++) begin
        if (rank[t] == TupleWidth'(r)) begin
          order_d[r] = order_d[r] | TupleWidth'(t);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_q <= '0;
      for (int unsigned r = 0; r < NumTuples; r++) begin
        order_q[r] <= TupleWidth'(r);
      end
    end else begin
      weight_q <= weight_d;
      order_q  <= order_d;
    end
  end

  assign order_o = order_q;

  // Every tuple appears exactly once
  logic [NumTuples-1:0] order_seen;
  always_comb begin
    order_seen = '0;
    for (int unsigned r = 0; r < NumTuples; r++) begin
      order_seen[order_q[r]] = 1'b1;
    end
  end

  `SME_ASSERT(OrderIsPermutation, &order_seen)

endmodule
