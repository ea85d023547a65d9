// Reference functions of the sme_tss unit testbench: SECDED code, matching and masking
package tb_tss_pkg;

  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_ecc_pkg::*;

  localparam int unsigned CheckBits = secded_parity_width(EntryWidth);
  localparam int unsigned CodeBits = EntryWidth + CheckBits;
  localparam int unsigned RowBits = BucketSlots * CodeBits;

  typedef logic [CodeBits-1:0] tb_code_t;
  typedef logic [NumBanks-1:0][BankRowWidth-1:0] rows_t;
  typedef cand_t [NumCandidates-1:0] cands_t;

  localparam secded_columns_t Columns = secded_columns(EntryWidth);

  // The functions marked no_inline_task are called at many places; Verilator's build takes many
  // minutes when it inlines them at each one.
  localparam tb_code_t Poison = CodeBits'(secded_poison(EntryWidth));

  // ---------------------------------------------------------------------------
  // SECDED, from the code's columns
  // ---------------------------------------------------------------------------

  function automatic logic [CheckBits-1:0] tb_check(logic [EntryWidth-1:0] data);
    /* verilator no_inline_task */
    logic [CheckBits-1:0] check;
    check = '0;
    for (int unsigned bit_index = 0; bit_index < EntryWidth; bit_index++) begin
      if (data[bit_index]) check ^= Columns[bit_index][CheckBits-1:0];
    end
    return check;
  endfunction

  function automatic tb_code_t tb_encode(entry_t entry);
    /* verilator no_inline_task */
    return {tb_check(entry), entry};
  endfunction

  // corrected data and whether the word is uncorrectable
  function automatic void tb_decode(input tb_code_t code, output entry_t entry,
                                    output logic uncorrectable);
    /* verilator no_inline_task */
    logic [ CheckBits-1:0] syndrome;
    logic [EntryWidth-1:0] data;
    data          = code[EntryWidth-1:0];
    syndrome      = code[CodeBits-1:EntryWidth] ^ tb_check(data);
    uncorrectable = 1'b0;
    if (syndrome != '0 && $countones(syndrome) != 1) begin
      uncorrectable = 1'b1;
      for (int unsigned bit_index = 0; bit_index < EntryWidth; bit_index++) begin
        if (Columns[bit_index][CheckBits-1:0] == syndrome) begin
          data[bit_index] = !data[bit_index];
          uncorrectable   = 1'b0;
        end
      end
    end
    entry = entry_t'(data);
  endfunction

  // ---------------------------------------------------------------------------
  // Prefix matching, field by field
  // ---------------------------------------------------------------------------

  // the top len bits of a field kept, the rest cleared
  function automatic logic [127:0] keep_prefix(logic [127:0] value, int unsigned len,
                                               int unsigned width);
    /* verilator no_inline_task */
    logic [127:0] result;
    result = '0;
    for (int unsigned position = 0; position < width; position++) begin
      if (width - 1 - position < len) result[position] = value[position];
    end
    return result;
  endfunction

  function automatic key_t tb_mask(key_t key, lens_t lens);
    /* verilator no_inline_task */
    key_t result;
    result          = key;
    result.src_addr = AddrWidth'(keep_prefix(128'(key.src_addr), lens.src_len, AddrWidth));
    result.dst_addr = AddrWidth'(keep_prefix(128'(key.dst_addr), lens.dst_len, AddrWidth));
    result.proto    = lens.proto_exact ? key.proto : '0;
    result.src_port = PortWidth'(keep_prefix(128'(key.src_port), lens.src_port_len, PortWidth));
    result.dst_port = PortWidth'(keep_prefix(128'(key.dst_port), lens.dst_port_len, PortWidth));
    return result;
  endfunction

  function automatic logic tb_match(key_t key, entry_t entry);
    /* verilator no_inline_task */
    return tb_mask(key, entry.lens) == entry.key;
  endfunction

  function automatic logic tb_covers(lens_t entry_lens, lens_t tuple_lens);
    return entry_lens.src_len >= tuple_lens.src_len && entry_lens.dst_len >= tuple_lens.dst_len &&
           (entry_lens.proto_exact || !tuple_lens.proto_exact) &&
           entry_lens.src_port_len >= tuple_lens.src_port_len &&
           entry_lens.dst_port_len >= tuple_lens.dst_port_len;
  endfunction

  // ---------------------------------------------------------------------------
  // Error report addresses, as the specification packs them
  // ---------------------------------------------------------------------------

  typedef struct packed {
    table_e      table_id;
    logic [31:0] address;
  } site_t;

  function automatic site_t bank_site(int unsigned bank, int unsigned row, int unsigned slot);
    return '{table_id: TABLE_BANK, address: 32'(bank * 65536 + row * 256 + slot)};
  endfunction

  function automatic site_t stash_site(int unsigned slot);
    return '{table_id: TABLE_STASH, address: 32'(slot)};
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

  function automatic int unsigned longer(int unsigned base, int unsigned width);
    if (chance(60)) return base;
    return base + pick(width - base + 1);
  endfunction

  function automatic lens_t random_lens();
    lens_t lens;
    lens.src_len      = AddrLenWidth'(pick(AddrWidth + 1));
    lens.dst_len      = AddrLenWidth'(pick(AddrWidth + 1));
    lens.proto_exact  = chance(50);
    lens.src_port_len = PortLenWidth'(pick(PortWidth + 1));
    lens.dst_port_len = PortLenWidth'(pick(PortWidth + 1));
    return lens;
  endfunction

  // lengths at least as long as the tuple's in every field
  function automatic lens_t covering_lens(lens_t tuple_lens);
    lens_t lens;
    lens.src_len      = AddrLenWidth'(longer(tuple_lens.src_len, AddrWidth));
    lens.dst_len      = AddrLenWidth'(longer(tuple_lens.dst_len, AddrWidth));
    lens.proto_exact  = tuple_lens.proto_exact || chance(30);
    lens.src_port_len = PortLenWidth'(longer(tuple_lens.src_port_len, PortWidth));
    lens.dst_port_len = PortLenWidth'(longer(tuple_lens.dst_port_len, PortWidth));
    return lens;
  endfunction

  function automatic key_t random_key();
    key_t key;
    key.dir      = chance(50) ? DIR_IN : DIR_OUT;
    key.vrf      = VrfWidth'(pick(3));
    key.family   = FAMILY_IPV4;
    key.src_addr = AddrWidth'($urandom());
    key.dst_addr = AddrWidth'($urandom());
    key.proto    = chance(50) ? 8'd6 : (chance(50) ? 8'd17 : 8'd50);
    key.src_port = PortWidth'($urandom());
    key.dst_port = PortWidth'($urandom());
    return key;
  endfunction

  // a lookup key that agrees with key on the prefixes of lens and is random elsewhere
  function automatic key_t key_within(key_t key, lens_t lens);
    key_t noise;
    key_t result;
    noise        = random_key();
    noise.dir    = key.dir;
    noise.vrf    = key.vrf;
    noise.family = key.family;
    result       = tb_mask(key, lens);
    result.src_addr |= noise.src_addr & ~AddrWidth'(keep_prefix('1, lens.src_len, AddrWidth));
    result.dst_addr |= noise.dst_addr & ~AddrWidth'(keep_prefix('1, lens.dst_len, AddrWidth));
    result.proto = lens.proto_exact ? key.proto : noise.proto;
    result.src_port |= noise.src_port & ~PortWidth'(keep_prefix('1, lens.src_port_len, PortWidth));
    result.dst_port |= noise.dst_port & ~PortWidth'(keep_prefix('1, lens.dst_port_len, PortWidth));
    return result;
  endfunction

  function automatic entry_t random_entry(key_t key, lens_t lens);
    entry_t entry;
    entry.policy_id = PolicyIdWidth'($urandom());
    entry.prio[0]   = PrioWidth'($urandom());
    entry.prio[1]   = PrioWidth'($urandom());
    entry.valid     = chance(10) ? 2'b00 : 2'(1 + pick(3));
    entry.lens      = lens;
    entry.key       = tb_mask(key, lens);
    return entry;
  endfunction

  // non-hit candidates carry whatever the entry held; only hits are compared in full
  function automatic cands_t normalize(cands_t cands);
    /* verilator no_inline_task */
    cands_t result;
    for (int unsigned index = 0; index < NumCandidates; index++) begin
      result[index] = cands[index].hit ? cands[index] : '0;
    end
    return result;
  endfunction

endpackage
