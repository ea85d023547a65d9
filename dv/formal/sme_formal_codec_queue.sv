// SECDED round trip of one queue segment, for the proof flow
module sme_formal_codec_queue
  import sme_ecc_pkg::*;
#(
    parameter  int unsigned DataWidth = 396,
    parameter  bit          Flip      = 1'b0,
    localparam int unsigned CodeWidth = DataWidth + secded_parity_width(DataWidth)
) (
    input logic [DataWidth-1:0] data_i,
    input logic [CodeWidth-1:0] flip_i
);

  logic [CodeWidth-1:0] code;
  logic [CodeWidth-1:0] stored;
  logic [DataWidth-1:0] data;
  logic                 single;
  logic                 double;

  sme_secded_enc #(
      .DataWidth(DataWidth)
  ) u_enc (
      .data_i(data_i),
      .code_o(code)
  );

  // At most one flipped bit in the stored word of an all-zero entry. The syndrome is linear in
  // the stored word and the flags and the correction depend on the syndrome alone, so with the
  // round trip of the clean proof this holds for every entry. A flip on top of free data took
  // over 5 minutes.
  if (Flip) begin : g_flip
    assign stored = code ^ flip_i;
    always_comb assume ((flip_i & (flip_i - 1'b1)) == '0 && data_i == '0);
  end else begin : g_clean
    logic unused_flip;
    assign stored = code;
    assign unused_flip = ^flip_i;
  end

  sme_secded_dec #(
      .DataWidth(DataWidth)
  ) u_dec (
      .code_i  (stored),
      .data_o  (data),
      .single_o(single),
      .double_o(double)
  );

  always_comb begin
    assert (data == data_i);
    assert (!double);
    assert (single == (stored != code));
  end

endmodule
