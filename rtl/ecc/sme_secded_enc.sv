// SECDED encoder, data in the low bits and check bits on top
module sme_secded_enc
  import sme_ecc_pkg::*;
#(
    parameter  int unsigned DataWidth   = 64,
    localparam int unsigned ParityWidth = secded_parity_width(DataWidth),
    localparam int unsigned CodeWidth   = DataWidth + ParityWidth
) (
    input  logic [DataWidth-1:0] data_i,
    output logic [CodeWidth-1:0] code_o
);

  localparam secded_rows_t Rows = secded_rows(DataWidth);

  if (DataWidth < 2 || DataWidth > SecdedMaxDataWidth) begin : g_width_check
    $error("sme_secded_enc: DataWidth %0d outside 2..%0d", DataWidth, SecdedMaxDataWidth);
  end

  logic [ParityWidth-1:0] check;

  always_comb begin
    for (int unsigned row = 0; row < ParityWidth; row++) begin
      check[row] = ^(data_i & Rows[row][DataWidth-1:0]);
    end
  end

  assign code_o = {check, data_i};

endmodule
