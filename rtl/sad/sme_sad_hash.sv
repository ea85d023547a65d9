// Keyed mixer from an inbound SA key to a bucket row of one way

`include "sme_assert.svh"

// This is the mixer of the policy hash applied to the SA key, with a fixed seed per way. The
// first stage adds the seed, substitutes every nibble, diffuses, adds the seed again rotated and
// substitutes once more. The second stage diffuses and substitutes again and folds the state
// down to a row, so row_o holds the row two cycles after load_i.
module sme_sad_hash
  import sme_pkg::*;
#(
    parameter logic [SeedWidth-1:0] Seed = '0
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      load_i,
    input  logic                      advance_i,
    input  sa_key_t                   key_i,
    output logic    [SadRowWidth-1:0] row_o
);

  localparam int unsigned KeyWidth = $bits(sa_key_t);
  localparam int unsigned StateWidth = 4 * ((KeyWidth + 3) / 4);
  localparam int unsigned NumNibbles = StateWidth / 4;

  // The state XORed with its rotations by these amounts is invertible for the state widths of
  // gw4 (80 bits) and gw46 (176 bits), so distinct keys stay distinct until the fold.
  localparam int unsigned NumTaps = 4;
  localparam int unsigned DiffuseTaps[NumTaps] = '{11, 22, 47, 55};
  localparam int unsigned SeedRotate = 23;

  typedef logic [StateWidth-1:0] state_t;
  typedef logic [SadRowWidth-1:0] row_t;

  // PRESENT S-box, entry 0 rightmost
  localparam logic [15:0][3:0] Sbox = {
    4'h2, 4'h1, 4'h7, 4'h4, 4'h8, 4'hF, 4'hE, 4'h3, 4'hD, 4'hA, 4'h0, 4'h9, 4'hB, 4'h6, 4'h5, 4'hC
  };

  function automatic state_t substitute(state_t value);
    state_t result;
    for (int unsigned nibble = 0; nibble < NumNibbles; nibble++) begin
      result[4*nibble+:4] = Sbox[value[4*nibble+:4]];
    end
    return result;
  endfunction

  function automatic state_t diffuse(state_t value);
    state_t result;
    int unsigned amount;
    result = value;
    for (int unsigned tap = 0; tap < NumTaps; tap++) begin
      amount = DiffuseTaps[tap] % StateWidth;
      result = result ^ (value >> amount) ^ (value << (StateWidth - amount));
    end
    return result;
  endfunction

  function automatic state_t round_key(int unsigned round);
    state_t key;
    for (int unsigned bit_index = 0; bit_index < StateWidth; bit_index++) begin
      key[bit_index] = Seed[(bit_index+SeedRotate*round)%SeedWidth];
    end
    return key;
  endfunction

  function automatic row_t fold(state_t value);
    row_t row;
    row = '0;
    for (int unsigned bit_index = 0; bit_index < StateWidth; bit_index++) begin
      row[bit_index%SadRowWidth] = row[bit_index%SadRowWidth] ^ value[bit_index];
    end
    return row;
  endfunction

  localparam state_t FirstKey = round_key(0);
  localparam state_t SecondKey = round_key(1);

  state_t mix_q;
  row_t   row_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      mix_q <= substitute(diffuse(substitute(state_t'(key_i) ^ FirstKey)) ^ SecondKey);
    end
    if (advance_i) begin
      row_q <= fold(substitute(diffuse(mix_q)));
    end
  end

  assign row_o = row_q;

  `SME_ASSERT_KNOWN(LoadKnown, load_i)
  `SME_ASSERT_KNOWN(AdvanceKnown, advance_i)
  `SME_ASSERT_KNOWN(KeyKnown, load_i ? key_i : '0)

endmodule
