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

  localparam int unsigned Segments = secded_segments(DataWidth);
  localparam int unsigned LowWidth = secded_low_width(DataWidth);
  localparam int unsigned LowParity = secded_segment_parity_width(LowWidth);

  if (DataWidth < 2 || DataWidth > SecdedMaxWordWidth) begin : g_width_check
    $error("sme_secded_enc: DataWidth %0d outside 2..%0d", DataWidth, SecdedMaxWordWidth);
  end

  logic [ParityWidth-1:0] check;

  // one code per segment
  for (genvar segment = 0; segment < Segments; segment++) begin : g_segment
    localparam int unsigned DataLsb = segment * LowWidth;
    localparam int unsigned Width = (segment == 0) ? LowWidth : DataWidth - LowWidth;
    localparam int unsigned CheckLsb = segment * LowParity;
    localparam int unsigned Parity = secded_segment_parity_width(Width);
    localparam secded_rows_t Rows = secded_rows(Width);

    always_comb begin
      for (int unsigned row = 0; row < Parity; row++) begin
        check[CheckLsb+row] = ^(data_i[DataLsb+:Width] & Rows[row][Width-1:0]);
      end
    end
  end

  assign code_o = {check, data_i};

endmodule
