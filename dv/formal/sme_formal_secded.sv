// SECDED round trip and linearity at the widths of the SA state row, for the proof flow
module sme_formal_secded
  import sme_ecc_pkg::*;
#(
    parameter int unsigned DataWidth = 128
) (
    input logic [DataWidth-1:0] first_i,
    input logic [DataWidth-1:0] second_i
);

  localparam int unsigned CodeWidth = DataWidth + secded_parity_width(DataWidth);

  logic [CodeWidth-1:0] first_code;
  logic [CodeWidth-1:0] second_code;
  logic [CodeWidth-1:0] sum_code;
  logic [DataWidth-1:0] decoded;
  logic                 single;
  logic                 double;

  sme_secded_enc #(
      .DataWidth(DataWidth)
  ) u_first_enc (
      .data_i(first_i),
      .code_o(first_code)
  );

  sme_secded_enc #(
      .DataWidth(DataWidth)
  ) u_second_enc (
      .data_i(second_i),
      .code_o(second_code)
  );

  sme_secded_enc #(
      .DataWidth(DataWidth)
  ) u_sum_enc (
      .data_i(first_i ^ second_i),
      .code_o(sum_code)
  );

  sme_secded_dec #(
      .DataWidth(DataWidth)
  ) u_dec (
      .code_i  (first_code),
      .data_o  (decoded),
      .single_o(single),
      .double_o(double)
  );

  // Properties
  always_comb begin
    assert (decoded == first_i && !single && !double);
    assert ((first_code ^ second_code) == sum_code);
  end

endmodule
