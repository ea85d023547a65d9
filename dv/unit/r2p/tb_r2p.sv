// Unit testbench of the range-to-prefix expander

module tb_r2p;
  import sme_pkg::*;
  import sme_cfg_pkg::AddrWidth;

  localparam int unsigned MaxCycles = 2_000_000;
  localparam int unsigned RandomCases = 400;

  // count_valid_o must follow start_i within this many cycles
  localparam int unsigned CountLatencyBound = 6;

  // wide enough for the largest address and one block past it
  typedef logic [128:0] wide_t;

  typedef struct {
    wide_t       value;
    int unsigned len;
  } prefix_t;

  typedef prefix_t prefix_list_t[$];
  typedef prefix_entry_t entry_list_t[$];

  typedef enum int unsigned {
    FIELD_SRC,
    FIELD_DST,
    FIELD_SRC_PORT,
    FIELD_DST_PORT
  } field_e;

  localparam int unsigned NumFields = 4;

  logic                                      clk;
  logic                                      rst_n;
  logic                                      start;
  logic                                      ready;
  selector_t                                 selector;
  logic                                      count_valid;
  logic            [ExpansionCountWidth-1:0] count;
  logic                                      too_many;
  logic                                      entry_valid;
  logic                                      entry_ready;
  prefix_entry_t                             entry;
  logic                                      entry_last;

  longint unsigned                           cycle;
  longint unsigned                           worst_latency;
  string                                     current_test;
  int unsigned                               failures;

  sme_r2p dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .start_i      (start),
      .ready_o      (ready),
      .selector_i   (selector),
      .count_valid_o(count_valid),
      .count_o      (count),
      .too_many_o   (too_many),
      .entry_valid_o(entry_valid),
      .entry_ready_i(entry_ready),
      .entry_o      (entry),
      .entry_last_o (entry_last)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", current_test, MaxCycles);
    $fatal(1, "watchdog");
  end

  // ---------------------------------------------------------------------------
  // Model: greedy cover by the largest aligned block at the current address
  // ---------------------------------------------------------------------------

  function automatic prefix_list_t cover_model(wide_t lo, wide_t hi, int unsigned width);
    prefix_list_t list;
    wide_t current;
    int unsigned size_log;
    current = lo;
    while (current <= hi) begin
      size_log = 0;
      while (size_log < width && current[size_log] == 1'b0) size_log++;
      while (current + (wide_t'(1) << size_log) - 1 > hi) size_log--;
      list.push_back('{value: current, len: width - size_log});
      current = current + (wide_t'(1) << size_log);
    end
    return list;
  endfunction

  function automatic int unsigned field_width(field_e field);
    return (field == FIELD_SRC || field == FIELD_DST) ? AddrWidth : PortWidth;
  endfunction

  function automatic prefix_list_t field_cover(selector_t sel, field_e field);
    case (field)
      FIELD_SRC: return cover_model(wide_t'(sel.src_lo), wide_t'(sel.src_hi), AddrWidth);
      FIELD_DST: return cover_model(wide_t'(sel.dst_lo), wide_t'(sel.dst_hi), AddrWidth);
      FIELD_SRC_PORT:
      return cover_model(wide_t'(sel.src_port_lo), wide_t'(sel.src_port_hi), PortWidth);
      default: return cover_model(wide_t'(sel.dst_port_lo), wide_t'(sel.dst_port_hi), PortWidth);
    endcase
  endfunction

  function automatic longint unsigned model_count(selector_t sel);
    longint unsigned product;
    product = 1;
    for (int field = 0; field < NumFields; field++) begin
      product *= field_cover(sel, field_e'(field)).size();
    end
    return product;
  endfunction

  function automatic entry_list_t model_entries(selector_t sel);
    entry_list_t   list;
    prefix_list_t  src;
    prefix_list_t  dst;
    prefix_list_t  src_port;
    prefix_list_t  dst_port;
    prefix_entry_t item;
    src      = field_cover(sel, FIELD_SRC);
    dst      = field_cover(sel, FIELD_DST);
    src_port = field_cover(sel, FIELD_SRC_PORT);
    dst_port = field_cover(sel, FIELD_DST_PORT);
    foreach (src[s]) begin
      foreach (dst[d]) begin
        foreach (src_port[sp]) begin
          foreach (dst_port[dp]) begin
            item                   = '0;
            item.key.dir           = sel.dir;
            item.key.vrf           = sel.vrf;
            item.key.family        = sel.family;
            item.key.src_addr      = src[s].value[AddrWidth-1:0];
            item.key.dst_addr      = dst[d].value[AddrWidth-1:0];
            item.key.proto         = sel.proto_any ? 8'h00 : sel.proto;
            item.key.src_port      = src_port[sp].value[PortWidth-1:0];
            item.key.dst_port      = dst_port[dp].value[PortWidth-1:0];
            item.lens.src_len      = AddrLenWidth'(src[s].len);
            item.lens.dst_len      = AddrLenWidth'(dst[d].len);
            item.lens.proto_exact  = !sel.proto_any;
            item.lens.src_port_len = PortLenWidth'(src_port[sp].len);
            item.lens.dst_port_len = PortLenWidth'(dst_port[dp].len);
            list.push_back(item);
          end
        end
      end
    end
    return list;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------

  function automatic wide_t random_wide(int unsigned width);
    wide_t value;
    for (int unsigned word = 0; word < 5; word++) value[32*word+:32] = $urandom();
    return value & ((wide_t'(1) << width) - 1);
  endfunction

  // a mix of singles, prefixes, short spans, arbitrary ranges and the whole space
  task automatic random_range(input int unsigned width, output wide_t lo, output wide_t hi);
    wide_t       span;
    wide_t       other;
    int unsigned style;
    int unsigned len;
    style = $urandom_range(99);
    lo    = random_wide(width);
    if (style < 15) begin
      hi = lo;
    end else if (style < 35) begin
      len = $urandom_range(width);
      lo  = lo & ~((wide_t'(1) << (width - len)) - 1);
      hi  = lo | ((wide_t'(1) << (width - len)) - 1);
    end else if (style < 65) begin
      span = random_wide($urandom_range(1, 12));
      hi   = lo + span;
      if (hi >= (wide_t'(1) << width)) hi = (wide_t'(1) << width) - 1;
    end else if (style < 92) begin
      other = random_wide(width);
      if (other < lo) begin
        hi = lo;
        lo = other;
      end else begin
        hi = other;
      end
    end else begin
      lo = '0;
      hi = (wide_t'(1) << width) - 1;
    end
  endtask

  function automatic selector_t base_selector();
    selector_t sel;
    sel           = '0;
    sel.dir       = dir_e'($urandom_range(1));
    sel.vrf       = VrfWidth'($urandom());
    sel.family    = (AddrWidth > 32) ? family_e'($urandom_range(1)) : FAMILY_IPV4;
    sel.proto_any = $urandom_range(1);
    sel.proto     = ProtoWidth'($urandom());
    return sel;
  endfunction

  // The bounds are cut to the field's width, so '1 gives the top of any field.
  function automatic void set_range(inout selector_t sel, input field_e field, input wide_t lo,
                                    input wide_t hi);
    case (field)
      FIELD_SRC: begin
        sel.src_lo = lo[AddrWidth-1:0];
        sel.src_hi = hi[AddrWidth-1:0];
      end
      FIELD_DST: begin
        sel.dst_lo = lo[AddrWidth-1:0];
        sel.dst_hi = hi[AddrWidth-1:0];
      end
      FIELD_SRC_PORT: begin
        sel.src_port_lo = lo[PortWidth-1:0];
        sel.src_port_hi = hi[PortWidth-1:0];
      end
      default: begin
        sel.dst_port_lo = lo[PortWidth-1:0];
        sel.dst_port_hi = hi[PortWidth-1:0];
      end
    endcase
  endfunction

  task automatic random_selector(output selector_t sel);
    wide_t lo;
    wide_t hi;
    sel = base_selector();
    for (int field = 0; field < NumFields; field++) begin
      random_range(field_width(field_e'(field)), lo, hi);
      set_range(sel, field_e'(field), lo, hi);
    end
  endtask

  function automatic selector_t single_selector();
    selector_t sel;
    wide_t     value;
    sel = base_selector();
    for (int field = 0; field < NumFields; field++) begin
      value = $urandom();
      set_range(sel, field_e'(field), value, value);
    end
    return sel;
  endfunction

  // ---------------------------------------------------------------------------
  // Driver and checker of one expansion
  // ---------------------------------------------------------------------------

  int unsigned case_errors;

  function automatic void error(string text);
    if (case_errors < 8) $display("  %s: %s", current_test, text);
    case_errors++;
  endfunction

  task automatic drive_start(input selector_t sel, output longint unsigned start_cycle);
    @(negedge clk);
    while (!ready) @(negedge clk);
    start    = 1'b1;
    selector = sel;
    @(posedge clk);
    start_cycle = cycle;
    @(negedge clk);
    start = 1'b0;
    selector = selector_t'({
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    });
  endtask

  // Follows one expansion, started in cycle start_cycle, with entry_ready high in ready_percent
  // of the cycles, checks it against the model and returns the entries seen.
  task automatic collect(input selector_t sel, input int unsigned ready_percent,
                         input longint unsigned start_cycle, output entry_list_t got);
    entry_list_t     expected;
    longint unsigned product;
    longint unsigned expected_count;
    bit              counted;
    bit              refused;
    int unsigned     idle_after;
    bit              count_seen;

    got.delete();
    product = model_count(sel);
    expected.delete();
    if (product <= MaxExpansion) expected = model_entries(sel);
    counted    = 1'b0;
    refused    = 1'b0;
    idle_after = 0;

    forever begin
      entry_ready = ($urandom_range(99) < ready_percent);
      @(posedge clk);

      if (cycle - start_cycle > CountLatencyBound + (MaxExpansion + 1) * 300 / ready_percent) begin
        error("expansion did not finish");
        break;
      end

      // at full rate every cycle after the count carries an entry
      count_seen = counted && !count_valid;
      if (ready_percent == 100 && count_seen && !refused && !entry_valid) begin
        error($sformatf("no entry offered in cycle %0d after the count", cycle - start_cycle));
      end

      if (count_valid) begin
        if (counted) error("second count_valid_o");
        counted = 1'b1;
        if (cycle - start_cycle > worst_latency) worst_latency = cycle - start_cycle;
        if (cycle - start_cycle > CountLatencyBound) begin
          error($sformatf("count after %0d cycles", cycle - start_cycle));
        end
        expected_count = (product > MaxExpansion) ? MaxExpansion + 1 : product;
        if (count != expected_count) begin
          error($sformatf("count %0d, expected %0d", count, expected_count));
        end
        if (too_many != (product > MaxExpansion)) begin
          error($sformatf("too_many %0b for a product of %0d", too_many, product));
        end
        refused = (product > MaxExpansion);
        if (refused && !ready) error("not ready after a refused count");
      end else if (ready && !refused) begin
        error("ready before the expansion ended");
      end

      if (entry_valid) begin
        if (!counted || refused) error("entry without an accepted count");
        if (entry_ready) begin
          got.push_back(entry);
          if (got.size() <= expected.size()) begin
            if (entry !== expected[got.size()-1]) begin
              error($sformatf(
                    "entry %0d is %h, expected %h", got.size() - 1, entry, expected[got.size()-1]));
            end
          end
          if (entry_last != (got.size() == expected.size())) begin
            error(
                $sformatf(
                "entry_last_o %0b on entry %0d of %0d", entry_last, got.size() - 1, expected.size()
                ));
          end
          if (entry_last) begin
            @(negedge clk);
            entry_ready = 1'b0;
            @(posedge clk);
            if (!ready) error("not ready after the last entry");
            if (entry_valid) error("entry after the last one");
            break;
          end
        end
      end

      if (refused) begin
        if (ready) idle_after++;
        if (idle_after == 4) break;
      end
      @(negedge clk);
    end

    @(negedge clk);
    entry_ready = 1'b0;
    if (got.size() != expected.size()) begin
      error($sformatf("%0d entries, expected %0d", got.size(), expected.size()));
    end
  endtask

  task automatic expand(input selector_t sel, input int unsigned ready_percent,
                        output entry_list_t got);
    longint unsigned start_cycle;
    drive_start(sel, start_cycle);
    collect(sel, ready_percent, start_cycle, got);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic begin_test(string name);
    current_test = name;
    case_errors  = 0;
  endtask

  task automatic end_test();
    if (case_errors == 0) begin
      $display("PASS %s", current_test);
    end else begin
      $display("FAIL %s: %0d mismatches", current_test, case_errors);
      failures++;
    end
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic expect_model_size(selector_t sel, longint unsigned size);
    if (model_count(sel) != size) begin
      error($sformatf("testbench case has %0d entries, meant %0d", model_count(sel), size));
    end
  endtask

  // two fields over their whole range and two single values give one entry
  task automatic expand_full_ranges(field_e first, field_e second, output entry_list_t got);
    selector_t sel;
    sel = single_selector();
    set_range(sel, first, '0, '1);
    set_range(sel, second, '0, '1);
    expect_model_size(sel, 1);
    expand(sel, 100, got);
  endtask

  task automatic test_port_full();
    entry_list_t got;
    begin_test("r2p_port_full");
    expand_full_ranges(FIELD_SRC_PORT, FIELD_DST_PORT, got);
    if (got.size() == 1 && (got[0].lens.src_port_len != 0 || got[0].lens.dst_port_len != 0)) begin
      error("full port range is not a zero-length prefix");
    end
    end_test();
  endtask

  task automatic test_port_1_65534();
    selector_t   sel;
    entry_list_t got;
    begin_test("r2p_port_1_65534");
    sel = single_selector();
    set_range(sel, FIELD_DST_PORT, 16'd1, 16'd65534);
    expect_model_size(sel, 30);
    expand(sel, 100, got);
    sel = single_selector();
    set_range(sel, FIELD_SRC_PORT, 16'd1, 16'd65534);
    expand(sel, 60, got);
    end_test();
  endtask

  task automatic test_single_ports();
    selector_t   sel;
    entry_list_t got;
    begin_test("r2p_single_ports");
    sel = single_selector();
    set_range(sel, FIELD_SRC_PORT, '0, '0);
    set_range(sel, FIELD_DST_PORT, '1, '1);
    expect_model_size(sel, 1);
    expand(sel, 100, got);
    for (int unsigned round = 0; round < 8; round++) begin
      expand(single_selector(), 50, got);
    end
    end_test();
  endtask

  task automatic test_addr_62();
    selector_t   sel;
    entry_list_t got;
    begin_test("r2p_addr_62");
    worst_latency = 0;
    sel           = single_selector();
    set_range(sel, FIELD_SRC, AddrWidth'(1), '1 - AddrWidth'(1));
    expect_model_size(sel, 2 * AddrWidth - 2);
    expand(sel, 100, got);
    sel = single_selector();
    set_range(sel, FIELD_DST, AddrWidth'(1), '1 - AddrWidth'(1));
    expand(sel, 40, got);
    $display("  count %0d cycles after start, bound %0d", worst_latency, CountLatencyBound);
    end_test();
  endtask

  task automatic test_addr_full();
    entry_list_t got;
    begin_test("r2p_addr_full");
    expand_full_ranges(FIELD_SRC, FIELD_DST, got);
    if (got.size() == 1 && (got[0].lens.src_len != 0 || got[0].key.src_addr != 0)) begin
      error("full address range is not 0.0.0.0/0");
    end
    end_test();
  endtask

  // [1, 2^9 - 2] covers in 16 prefixes, so two such fields give exactly 256 entries. No product
  // of the four covers can be 257, which is prime, so the smallest refused product is 258.
  task automatic test_cross_limit();
    selector_t   sel;
    entry_list_t got;
    begin_test("r2p_cross_limit");
    sel = single_selector();
    set_range(sel, FIELD_SRC, AddrWidth'(1), AddrWidth'(510));
    set_range(sel, FIELD_DST, AddrWidth'(1), AddrWidth'(510));
    expect_model_size(sel, 256);
    expand(sel, 100, got);
    expand(sel, 30, got);

    // 43 x 6 = 258: [1, 2^31 + 0xffe] has 31 + 12 prefixes, [1, 2^5] has 5 + 1
    sel = single_selector();
    set_range(sel, FIELD_SRC, AddrWidth'(1), AddrWidth'(33'h0_8000_0ffe));
    set_range(sel, FIELD_DST, AddrWidth'(1), AddrWidth'(32));
    expect_model_size(sel, 258);
    expand(sel, 100, got);

    // the largest product of all
    sel = single_selector();
    set_range(sel, FIELD_SRC, AddrWidth'(1), '1 - AddrWidth'(1));
    set_range(sel, FIELD_DST, AddrWidth'(1), '1 - AddrWidth'(1));
    set_range(sel, FIELD_SRC_PORT, 16'd1, 16'd65534);
    set_range(sel, FIELD_DST_PORT, 16'd1, 16'd65534);
    expand(sel, 100, got);
    end_test();
  endtask

  task automatic test_random();
    selector_t   sel;
    entry_list_t got;
    int unsigned accepted;
    int unsigned ready_percent;
    begin_test("r2p_random");
    accepted = 0;
    for (int unsigned round = 0; round < RandomCases; round++) begin
      random_selector(sel);
      case ($urandom_range(
          3
      ))
        0:       ready_percent = 100;
        1:       ready_percent = 70;
        2:       ready_percent = 30;
        default: ready_percent = 5;
      endcase
      expand(sel, ready_percent, got);
      if (model_count(sel) <= MaxExpansion) accepted++;
    end
    $display("  %0d of %0d random selectors accepted", accepted, RandomCases);
    if (accepted < RandomCases / 4 || accepted > RandomCases * 3 / 4) begin
      error("random mix is not balanced between accepted and refused selectors");
    end
    end_test();
  endtask

  task automatic test_repeat();
    selector_t   sel;
    entry_list_t first;
    entry_list_t again;
    begin_test("r2p_repeat");
    for (int unsigned round = 0; round < 20; round++) begin
      do random_selector(sel); while (model_count(sel) > MaxExpansion);
      expand(sel, 100, first);
      expand(sel, 25, again);
      if (first != again) error("re-expansion gave another sequence");
    end
    end_test();
  endtask

  // reset while counting and while emitting, then start in the first cycle after reset
  task automatic test_reset();
    selector_t       sel;
    entry_list_t     got;
    longint unsigned start_cycle;
    begin_test("r2p_reset");
    sel = single_selector();
    set_range(sel, FIELD_SRC, AddrWidth'(1), AddrWidth'(510));
    set_range(sel, FIELD_DST, AddrWidth'(1), AddrWidth'(510));

    for (int unsigned wait_cycles = 3; wait_cycles <= 60; wait_cycles += 57) begin
      @(negedge clk);
      while (!ready) @(negedge clk);
      start       = 1'b1;
      selector    = sel;
      entry_ready = 1'b1;
      @(negedge clk);
      start = 1'b0;
      repeat (wait_cycles) @(negedge clk);
      rst_n = 1'b0;
      #1;
      if (ready !== 1'b1 || count_valid !== 1'b0 || entry_valid !== 1'b0) begin
        error("outputs not idle in reset");
      end
      repeat (2) @(negedge clk);
      entry_ready = 1'b0;
      rst_n       = 1'b1;
      start       = 1'b1;
      selector    = sel;
      @(posedge clk);
      start_cycle = cycle;
      if (!ready) error("not ready in the first cycle after reset");
      @(negedge clk);
      start = 1'b0;
      collect(sel, 100, start_cycle, got);
    end
    end_test();
  endtask

  // all four fields wrap: [1, 6] covers in 4 prefixes in every field
  task automatic test_odometer();
    selector_t   sel;
    entry_list_t got;
    begin_test("r2p_odometer");
    sel = single_selector();
    set_range(sel, FIELD_SRC, AddrWidth'(1), AddrWidth'(6));
    set_range(sel, FIELD_DST, AddrWidth'(1), AddrWidth'(6));
    set_range(sel, FIELD_SRC_PORT, 16'd1, 16'd6);
    set_range(sel, FIELD_DST_PORT, 16'd1, 16'd6);
    expect_model_size(sel, 256);
    expand(sel, 100, got);
    expand(sel, 45, got);

    // 2 x 3 x 43 = 258 over three fields
    sel = single_selector();
    set_range(sel, FIELD_SRC, AddrWidth'(1), AddrWidth'(2));
    set_range(sel, FIELD_DST, AddrWidth'(1), AddrWidth'(33'h0_8000_0ffe));
    set_range(sel, FIELD_DST_PORT, 16'd1, 16'd4);
    expect_model_size(sel, 258);
    expand(sel, 100, got);
    end_test();
  endtask

  // The widest 128-bit range [1, 2^128 - 2] covers in 254 prefixes, [1, 2^65 - 2] in 128 and
  // [1, 2^65 + 2^64 - 2] in 65 + 64, and the port range [1, 2] in 2.
  task automatic test_v6_worst();
    selector_t   sel;
    entry_list_t got;
    begin_test("r2p_v6_worst");

    sel = single_selector();
    set_range(sel, FIELD_SRC, AddrWidth'(1), '1 - AddrWidth'(1));
    expect_model_size(sel, 254);
    expand(sel, 100, got);
    expand(sel, 35, got);

    // against the 30 prefixes of 1-65534, and against itself
    set_range(sel, FIELD_DST_PORT, 16'd1, 16'd65534);
    expect_model_size(sel, 254 * 30);
    expand(sel, 100, got);
    sel = single_selector();
    set_range(sel, FIELD_DST, AddrWidth'(1), '1 - AddrWidth'(1));
    set_range(sel, FIELD_SRC_PORT, 16'd1, 16'd65534);
    expect_model_size(sel, 254 * 30);
    expand(sel, 100, got);
    set_range(sel, FIELD_SRC, AddrWidth'(1), '1 - AddrWidth'(1));
    expect_model_size(sel, 254 * 254 * 30);
    expand(sel, 100, got);

    // 128 x 2 is accepted, 129 x 2 refused
    sel = single_selector();
    set_range(sel, FIELD_SRC, AddrWidth'(1), (AddrWidth'(1) << 65) - AddrWidth'(2));
    set_range(sel, FIELD_DST_PORT, 16'd1, 16'd2);
    expect_model_size(sel, 256);
    expand(sel, 100, got);
    expand(sel, 50, got);
    sel.src_hi = (AddrWidth'(3) << 64) - AddrWidth'(2);
    expect_model_size(sel, 258);
    expand(sel, 100, got);

    // the same with the wide field inside and the pair outside
    sel = single_selector();
    set_range(sel, FIELD_SRC, AddrWidth'(1), AddrWidth'(2));
    set_range(sel, FIELD_DST, AddrWidth'(1), (AddrWidth'(1) << 65) - AddrWidth'(2));
    expect_model_size(sel, 256);
    expand(sel, 100, got);
    sel.dst_hi = (AddrWidth'(3) << 64) - AddrWidth'(2);
    expect_model_size(sel, 258);
    expand(sel, 100, got);

    // an IPv4 range in the top 32 bits against the widest range, then alone
    sel = single_selector();
    sel.src_lo = AddrWidth'(32'h0000_0001) << (AddrWidth - 32);
    sel.src_hi = (AddrWidth'(32'hffff_fffe) << (AddrWidth - 32))
               | ((AddrWidth'(1) << (AddrWidth - 32)) - AddrWidth'(1));
    set_range(sel, FIELD_DST, AddrWidth'(1), '1 - AddrWidth'(1));
    expect_model_size(sel, 62 * 254);
    expand(sel, 100, got);
    sel.dst_lo = sel.dst_hi;
    expect_model_size(sel, 62);
    expand(sel, 100, got);
    end_test();
  endtask

  // Policies started in the first cycle that ready_o is high, a refused count included, checked
  // as one stream against the model.
  task automatic test_back_to_back();
    selector_t       list          [$];
    selector_t       sel;
    entry_list_t     expected;
    longint unsigned product;
    longint unsigned first_cycle;
    int unsigned     policy;
    int unsigned     index;
    int unsigned     ready_percent;
    bit              open;
    bit              offer_due;
    int unsigned     refused;

    begin_test("r2p_back_to_back");
    sel = single_selector();
    set_range(sel, FIELD_SRC, AddrWidth'(1), '1 - AddrWidth'(1));
    list.push_back(sel);
    set_range(sel, FIELD_DST_PORT, 16'd1, 16'd65534);
    list.push_back(sel);
    sel = single_selector();
    set_range(sel, FIELD_SRC, AddrWidth'(1), AddrWidth'(510));
    set_range(sel, FIELD_DST, AddrWidth'(1), AddrWidth'(510));
    list.push_back(sel);
    list.push_back(single_selector());
    list.push_back(single_selector());
    set_range(sel, FIELD_DST_PORT, 16'd1, 16'd2);
    list.push_back(sel);
    list.push_back(single_selector());
    for (int unsigned round = 0; round < 40; round++) begin
      random_selector(sel);
      list.push_back(sel);
    end

    refused     = 0;
    first_cycle = cycle;
    for (int unsigned pass = 0; pass < 2; pass++) begin
      ready_percent = (pass == 0) ? 100 : 60;
      fork
        begin
          @(negedge clk);
          foreach (list[item]) begin
            while (!ready) @(negedge clk);
            start    = 1'b1;
            selector = list[item];
            @(negedge clk);
            start = 1'b0;
            selector = selector_t'({
              $urandom(),
              $urandom(),
              $urandom(),
              $urandom(),
              $urandom(),
              $urandom(),
              $urandom(),
              $urandom()
            });
          end
        end
        begin
          policy    = 0;
          open      = 1'b0;
          offer_due = 1'b0;
          while (policy < list.size()) begin
            entry_ready = ($urandom_range(99) < ready_percent);
            @(posedge clk);
            if (cycle - first_cycle > list.size() * (MaxExpansion + 16) * 4) begin
              error("stream did not finish");
              break;
            end

            if (offer_due && !entry_valid) begin
              error($sformatf("policy %0d: no entry offered at full rate", policy));
            end

            if (count_valid) begin
              if (open) error($sformatf("policy %0d: count while entries are open", policy));
              product = model_count(list[policy]);
              if (count != ((product > MaxExpansion) ? MaxExpansion + 1 : product)) begin
                error($sformatf("policy %0d: count %0d for a product of %0d", policy, count, product
                      ));
              end
              if (too_many != (product > MaxExpansion)) begin
                error($sformatf(
                      "policy %0d: too_many %0b for a product of %0d", policy, too_many, product));
              end
              if (product > MaxExpansion) begin
                policy++;
                refused++;
              end else begin
                expected = model_entries(list[policy]);
                index    = 0;
                open     = 1'b1;
              end
            end

            if (entry_valid && !open)
              error($sformatf("policy %0d: entry before its count", policy));
            if (entry_valid && entry_ready && open) begin
              if (entry !== expected[index]) begin
                error($sformatf(
                      "policy %0d: entry %0d is %h, expected %h",
                      policy,
                      index,
                      entry,
                      expected[index]
                      ));
              end
              if (entry_last != (index + 1 == expected.size())) begin
                error($sformatf(
                      "policy %0d: entry_last_o %0b on entry %0d of %0d",
                      policy,
                      entry_last,
                      index,
                      expected.size()
                      ));
              end
              index++;
              if (entry_last || index == expected.size()) begin
                open = 1'b0;
                policy++;
              end
            end

            offer_due = open && ready_percent == 100;
            @(negedge clk);
          end
          entry_ready = 1'b0;
        end
      join
    end
    $display("  %0d policies back to back, %0d refused", 2 * list.size(), refused);
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    failures     = 0;
    current_test = "r2p_reset_release";
    rst_n        = 1'b0;
    start        = 1'b0;
    selector     = '0;
    entry_ready  = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_port_full();
    test_port_1_65534();
    test_single_ports();
    test_addr_62();
    test_addr_full();
    test_cross_limit();
    test_repeat();
    test_reset();
    test_odometer();
    if (AddrWidth > 64) test_v6_worst();
    test_back_to_back();
    test_random();

    if (failures != 0) $fatal(1, "%0d tests failed", failures);
    $finish;
  end

endmodule
