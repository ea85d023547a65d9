// Bucket codes of both ways registered, checked and registered again
module sme_sad_bucket_stage
  import sme_pkg::*;
  import sme_sad_pkg::*;
(
    input logic clk_i,

    input logic         [SadWays-1:0] code_load_i,
    input bucket_code_t [SadWays-1:0] code_i,
    input logic         [SadWays-1:0] bucket_load_i,

    output bucket_t [SadWays-1:0] bucket_o
);

  bucket_code_t [SadWays-1:0] code_q;
  bucket_t      [SadWays-1:0] bucket;

  for (genvar way = 0; way < SadWays; way++) begin : g_way
    always_ff @(posedge clk_i) begin
      if (code_load_i[way]) begin
        code_q[way] <= code_i[way];
      end
    end

    sme_sad_decode u_decode (
        .code_i  (code_q[way]),
        .bucket_o(bucket[way])
    );

    always_ff @(posedge clk_i) begin
      if (bucket_load_i[way]) begin
        bucket_o[way] <= bucket[way];
      end
    end
  end

endmodule
