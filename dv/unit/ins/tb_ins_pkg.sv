// Shared helpers of the sme_ins unit testbench
// Loops carry unroll_disable for Verilator, which otherwise unrolls them at every inlined call
// and takes far too long to compile the testbench.
package tb_ins_pkg;

  import sme_cfg_pkg::*;
  import sme_pkg::*;

  localparam int unsigned TooManyCount = MaxExpansion + 1;

  typedef struct packed {
    logic [63:0] value;
    logic [7:0]  len;
  } prefix_t;

  // ---------------------------------------------------------------------------
  // Error bookkeeping shared by the stand-ins and the tests
  // ---------------------------------------------------------------------------

  int unsigned errors;
  string first_error;

  function automatic void tb_error(string what);
    if (first_error == "") begin
      first_error = what;
    end
    if (errors < 20) begin
      $display("ERROR at %0t: %s", $time, what);
    end
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Bank row hash of the table stand-in, written apart from sme_hash
  // ---------------------------------------------------------------------------

  function automatic int unsigned row_hash(key_t masked, logic [63:0] seed);
    logic [127:0] wide;
    logic [ 63:0] mix;
    wide = 128'(masked);
    mix  = seed ^ 64'h243F_6A88_85A3_08D3;
    /*verilator unroll_disable*/
    for (int i = 0; i < 4; i++) begin
      mix = mix ^ 64'(wide[i*32+:32]);
      mix = mix * 64'h9E37_79B9_7F4A_7C15;
      mix = mix ^ (mix >> 31);
    end
    return int'((mix >> 20) % BankRows);
  endfunction

  // ---------------------------------------------------------------------------
  // Range to prefixes, ascending, and the cross product of a selector
  // ---------------------------------------------------------------------------

  function automatic void range_prefixes(input logic [63:0] low, input logic [63:0] high,
                                         input int width, ref prefix_t out[$]);
    logic [63:0] start;
    logic [63:0] size;
    int          len;
    out.delete();
    start = low;
    while (start <= high) begin
      size = 1;
      len  = width;
      while (len > 0 && (start & ((size << 1) - 1)) == 0 && start + (size << 1) - 1 <= high) begin
        size = size << 1;
        len--;
      end
      out.push_back('{value: start, len: 8'(len)});
      start = start + size;
    end
  endfunction

  function automatic int expansion_count(selector_t sel);
    prefix_t src[$], dst[$], sport[$], dport[$];
    range_prefixes(64'(sel.src_lo), 64'(sel.src_hi), AddrWidth, src);
    range_prefixes(64'(sel.dst_lo), 64'(sel.dst_hi), AddrWidth, dst);
    range_prefixes(64'(sel.src_port_lo), 64'(sel.src_port_hi), PortWidth, sport);
    range_prefixes(64'(sel.dst_port_lo), 64'(sel.dst_port_hi), PortWidth, dport);
    return src.size() * dst.size() * sport.size() * dport.size();
  endfunction

  function automatic void expand(input selector_t sel, ref prefix_entry_t out[$]);
    prefix_t src[$], dst[$], sport[$], dport[$];
    prefix_entry_t entry;
    out.delete();
    range_prefixes(64'(sel.src_lo), 64'(sel.src_hi), AddrWidth, src);
    range_prefixes(64'(sel.dst_lo), 64'(sel.dst_hi), AddrWidth, dst);
    range_prefixes(64'(sel.src_port_lo), 64'(sel.src_port_hi), PortWidth, sport);
    range_prefixes(64'(sel.dst_port_lo), 64'(sel.dst_port_hi), PortWidth, dport);
    foreach (src[a]) begin
      foreach (dst[b]) begin
        foreach (sport[c]) begin
          foreach (dport[d]) begin
            entry                   = '0;
            entry.key.dir           = sel.dir;
            entry.key.vrf           = sel.vrf;
            entry.key.family        = sel.family;
            entry.key.src_addr      = AddrWidth'(src[a].value);
            entry.key.dst_addr      = AddrWidth'(dst[b].value);
            entry.key.proto         = sel.proto_any ? '0 : sel.proto;
            entry.key.src_port      = PortWidth'(sport[c].value);
            entry.key.dst_port      = PortWidth'(dport[d].value);
            entry.lens.src_len      = AddrLenWidth'(src[a].len);
            entry.lens.dst_len      = AddrLenWidth'(dst[b].len);
            entry.lens.proto_exact  = !sel.proto_any;
            entry.lens.src_port_len = PortLenWidth'(sport[c].len);
            entry.lens.dst_port_len = PortLenWidth'(dport[d].len);
            out.push_back(entry);
          end
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Tuple registers after reset, from the specification's table
  // ---------------------------------------------------------------------------

  function automatic tuple_t reset_tuple(int index);
    tuple_t tuple;
    tuple = '0;
    unique case (index)
      0:
      tuple.lens = '{
          src_len: 32,
          dst_len: 32,
          proto_exact: 1,
          src_port_len: 16,
          dst_port_len: 16
      };
      1:
      tuple.lens = '{
          src_len: 32,
          dst_len: 32,
          proto_exact: 1,
          src_port_len: 0,
          dst_port_len: 0
      };
      2:
      tuple.lens = '{
          src_len: 24,
          dst_len: 24,
          proto_exact: 0,
          src_port_len: 0,
          dst_port_len: 0
      };
      3:
      tuple.lens = '{
          src_len: 16,
          dst_len: 16,
          proto_exact: 0,
          src_port_len: 0,
          dst_port_len: 0
      };
      4:
      tuple.lens = '{
          src_len: 0,
          dst_len: 0,
          proto_exact: 1,
          src_port_len: 0,
          dst_port_len: 16
      };
      5:
      tuple.lens = '{
          src_len: 0,
          dst_len: 0,
          proto_exact: 0,
          src_port_len: 0,
          dst_port_len: 12
      };
      6:
      tuple.lens = '{src_len: 0, dst_len: 0, proto_exact: 0, src_port_len: 0, dst_port_len: 6};
      default: tuple.lens = '0;
    endcase
    tuple.seed0 = 64'h0123_4567_89AB_CDEF ^ 64'(index * 7919);
    tuple.seed1 = 64'hFEDC_BA98_7654_3210 ^ 64'(index * 104729);
    return tuple;
  endfunction

  function automatic string key_text(key_t key, lens_t lens);
    return $sformatf(
        "d%0d v%0d %h/%0d %h/%0d p%0d/%0d %0d/%0d %0d/%0d",
        key.dir,
        key.vrf,
        key.src_addr,
        lens.src_len,
        key.dst_addr,
        lens.dst_len,
        key.proto,
        lens.proto_exact,
        key.src_port,
        lens.src_port_len,
        key.dst_port,
        lens.dst_port_len
    );
  endfunction

endpackage
