// SECDED decoder, one combinational stage
//
// The syndrome is one balanced XOR tree per check bit. A syndrome equal to a data column flips
// that data bit, one equal to a unit vector is an error in a check bit, and any other nonzero
// syndrome is uncorrectable. Odd syndromes that match no column (three or more errors, or the
// poison word) are therefore reported as uncorrectable rather than miscorrected.
module sme_secded_dec
  import sme_ecc_pkg::*;
#(
    parameter  int unsigned DataWidth   = 64,
    localparam int unsigned ParityWidth = secded_parity_width(DataWidth),
    localparam int unsigned CodeWidth   = DataWidth + ParityWidth
) (
    input  logic [CodeWidth-1:0] code_i,
    output logic [DataWidth-1:0] data_o,
    output logic                 single_o,
    output logic                 double_o
);

  localparam secded_columns_t Columns = secded_columns(DataWidth);
  localparam secded_rows_t Rows = secded_rows(DataWidth);

  if (DataWidth < 2 || DataWidth > SecdedMaxDataWidth) begin : g_width_check
    $error("sme_secded_dec: DataWidth %0d outside 2..%0d", DataWidth, SecdedMaxDataWidth);
  end

  logic [  DataWidth-1:0] data;
  logic [ParityWidth-1:0] check;
  logic [ParityWidth-1:0] syndrome;
  logic [  DataWidth-1:0] data_flip;
  logic [ParityWidth-1:0] check_flip;

  assign data  = code_i[DataWidth-1:0];
  assign check = code_i[CodeWidth-1:DataWidth];

  // Syndrome
  always_comb begin
    for (int unsigned row = 0; row < ParityWidth; row++) begin
      syndrome[row] = check[row] ^ (^(data & Rows[row][DataWidth-1:0]));
    end
  end

  // Error position
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
      data_flip[bit_index] = syndrome == Columns[bit_index][ParityWidth-1:0];
    end
    for (int unsigned row = 0; row < ParityWidth; row++) begin
      check_flip[row] = syndrome == ParityWidth'(2 ** row);
    end
  end

  assign data_o   = data ^ data_flip;
  assign single_o = |{data_flip, check_flip};
  assign double_o = |syndrome && !single_o;

endmodule
