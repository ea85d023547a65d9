// Shape of an sme_fifo, bound into it by the m056 place proof
module m056_fifo_check #(
    parameter int unsigned Depth      = 4,
    parameter int unsigned CountWidth = 3,
    parameter int unsigned PtrWidth   = Depth > 2 ? $clog2(Depth - 1) : 1
) (
    input logic                  rst_ni,
    input logic                  head_valid_i,
    input logic [CountWidth-1:0] count_i,
    input logic [CountWidth-1:0] body_count_i,
    input logic                  full_i,
    input logic [  PtrWidth-1:0] read_ptr_i,
    input logic [  PtrWidth-1:0] write_ptr_i
);

  localparam int unsigned BodyDepth = Depth - 1;

  always_comb begin
    if (rst_ni) begin
      assert (32'(count_i) == 32'(head_valid_i) + 32'(body_count_i));
      assert (32'(body_count_i) <= BodyDepth);
      assert (body_count_i == '0 || head_valid_i);
      assert (full_i == (32'(count_i) == Depth));
      assert (32'(read_ptr_i) < BodyDepth);
      assert (32'(write_ptr_i) < BodyDepth);
      assert (32'(write_ptr_i) == (32'(read_ptr_i) + 32'(body_count_i)) % BodyDepth);
    end
  end

endmodule
