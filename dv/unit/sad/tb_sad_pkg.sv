// Reference functions of the sme_sad unit testbench: slot code, bucket hash and random keys
package tb_sad_pkg;

  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_ecc_pkg::*;

  // slot layout as the specification packs it: valid, key, SA index
  localparam int unsigned KeyBits = $bits(sa_key_t);
  localparam int unsigned DataBits = 1 + KeyBits + SaRowWidth;
  localparam int unsigned CheckBits = secded_parity_width(DataBits);
  localparam int unsigned CodeBits = DataBits + CheckBits;
  localparam int unsigned RowBits = SadSlots * CodeBits;
  localparam int unsigned TotalSlots = SadWays * SadRows * SadSlots;

  typedef logic [CodeBits-1:0] tb_code_t;
  typedef logic [RowBits-1:0] tb_row_t;

  typedef struct packed {
    logic                  valid;
    sa_key_t               key;
    logic [SaRowWidth-1:0] index;
  } tb_slot_t;

  localparam secded_columns_t Columns = secded_columns(DataBits);
  localparam tb_code_t PoisonCode = tb_code_t'(secded_poison(DataBits));

  // error log address of a slot: way in bit 20, copy in bit 16, bucket from bit 4, slot below
  function automatic logic [31:0] tb_error_address(int unsigned way, int unsigned copy,
                                                   int unsigned row, int unsigned slot);
    return (32'(way) << 20) | (32'(copy) << 16) | (32'(row) << 4) | 32'(slot);
  endfunction

  // ---------------------------------------------------------------------------
  // SECDED, from the code's columns
  // ---------------------------------------------------------------------------

  function automatic logic [CheckBits-1:0] tb_check(logic [DataBits-1:0] data);
    /* verilator no_inline_task */
    logic [CheckBits-1:0] check;
    check = '0;
    for (int unsigned bit_index = 0; bit_index < DataBits; bit_index++) begin
      if (data[bit_index]) check ^= Columns[bit_index][CheckBits-1:0];
    end
    return check;
  endfunction

  function automatic tb_code_t tb_encode(tb_slot_t slot);
    /* verilator no_inline_task */
    return {tb_check(slot), slot};
  endfunction

  function automatic void tb_decode(input tb_code_t code, output tb_slot_t slot,
                                    output logic uncorrectable);
    /* verilator no_inline_task */
    logic [CheckBits-1:0] syndrome;
    logic [ DataBits-1:0] data;
    data          = code[DataBits-1:0];
    syndrome      = code[CodeBits-1:DataBits] ^ tb_check(data);
    uncorrectable = 1'b0;
    if (syndrome != '0 && $countones(syndrome) != 1) begin
      uncorrectable = 1'b1;
      for (int unsigned bit_index = 0; bit_index < DataBits; bit_index++) begin
        if (Columns[bit_index][CheckBits-1:0] == syndrome) begin
          data[bit_index] = !data[bit_index];
          uncorrectable   = 1'b0;
        end
      end
    end
    slot = tb_slot_t'(data);
  endfunction

  // ---------------------------------------------------------------------------
  // Bucket hash: seed, substitution, diffusion and fold, bit by bit
  // ---------------------------------------------------------------------------

  localparam int unsigned StateBits = 4 * ((KeyBits + 3) / 4);
  localparam logic [63:0] WaySeed[2] = '{64'h6a09e667f3bcc908, 64'hbb67ae8584caa73b};
  localparam int unsigned Taps[4] = '{11, 22, 47, 55};
  localparam int unsigned SeedStep = 23;
  localparam int unsigned SboxTable[16] = '{
      'hC,
      'h5,
      'h6,
      'hB,
      'h9,
      'h0,
      'hA,
      'hD,
      'h3,
      'hE,
      'hF,
      'h8,
      'h4,
      'h7,
      'h1,
      'h2
  };

  typedef bit [StateBits-1:0] tb_state_t;

  function automatic tb_state_t tb_sbox(tb_state_t state);
    tb_state_t result;
    for (int unsigned nibble = 0; nibble < StateBits / 4; nibble++) begin
      int unsigned value;
      value = 0;
      for (int unsigned bit_index = 0; bit_index < 4; bit_index++) begin
        value += int'(state[4*nibble+bit_index]) << bit_index;
      end
      value = SboxTable[value];
      for (int unsigned bit_index = 0; bit_index < 4; bit_index++) begin
        result[4*nibble+bit_index] = value[bit_index];
      end
    end
    return result;
  endfunction

  // bit i takes itself and the bits Taps above it, wrapping round
  function automatic tb_state_t tb_spread(tb_state_t state);
    tb_state_t result;
    for (int unsigned bit_index = 0; bit_index < StateBits; bit_index++) begin
      bit value;
      value = state[bit_index];
      for (int unsigned tap = 0; tap < 4; tap++) begin
        value ^= state[(bit_index+Taps[tap])%StateBits];
      end
      result[bit_index] = value;
    end
    return result;
  endfunction

  function automatic tb_state_t tb_round_key(int unsigned way, int unsigned round);
    tb_state_t key;
    for (int unsigned bit_index = 0; bit_index < StateBits; bit_index++) begin
      key[bit_index] = WaySeed[way][(bit_index+SeedStep*round)%64];
    end
    return key;
  endfunction

  function automatic int unsigned tb_row(sa_key_t key, int unsigned way);
    /* verilator no_inline_task */
    tb_state_t   state;
    int unsigned row;
    state = '0;
    for (int unsigned bit_index = 0; bit_index < KeyBits; bit_index++) begin
      state[bit_index] = key[bit_index];
    end
    state = tb_sbox(state ^ tb_round_key(way, 0));
    state = tb_sbox(tb_spread(state) ^ tb_round_key(way, 1));
    state = tb_sbox(tb_spread(state));
    row   = 0;
    for (int unsigned bit_index = 0; bit_index < StateBits; bit_index++) begin
      if (state[bit_index]) row ^= 1 << (bit_index % SadRowWidth);
    end
    return row;
  endfunction

  // ---------------------------------------------------------------------------
  // Random values
  // ---------------------------------------------------------------------------

  function automatic int unsigned pick(int unsigned limit);
    return limit == 0 ? 0 : $urandom_range(limit - 1, 0);
  endfunction

  function automatic logic chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic sa_key_t random_key();
    sa_key_t key;
    key.vrf      = VrfWidth'(pick(4));
    key.family   = chance(50) ? FAMILY_IPV6 : FAMILY_IPV4;
    key.dst_addr = AddrWidth'({$urandom(), $urandom(), $urandom(), $urandom()});
    key.spi      = $urandom();
    return key;
  endfunction

endpackage
