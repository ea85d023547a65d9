// Error-free stand-ins for the SECDED codecs, read in place of rtl/ecc by the seqfwd proof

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

  assign code_o = {ParityWidth'(0), data_i};

endmodule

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

  // a word with check bits set can only be the poison word here
  assign data_o   = code_i[DataWidth-1:0];
  assign single_o = 1'b0;
  assign double_o = |code_i[CodeWidth-1:DataWidth];

endmodule
