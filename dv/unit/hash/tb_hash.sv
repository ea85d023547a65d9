// Unit testbench of the tuple masks and bucket hashes

module tb_hash;
  import sme_pkg::*;
  import sme_cfg_pkg::AddrWidth;
  import sme_cfg_pkg::BankRows;

  localparam int unsigned MaxCycles = 200_000;
  localparam int unsigned KeyBits = $bits(key_t);
  localparam int unsigned StateBits = 4 * ((KeyBits + 3) / 4);
  localparam int unsigned StatKeys = 4096;

  // no row may hold more than 2.5 times the mean load of StatKeys distinct keys
  localparam int unsigned MaxRowLoad = 5 * StatKeys / (2 * BankRows);

  typedef logic [BankRowWidth-1:0] row_t;
  typedef row_t [NumBanks-1:0] rows_t;
  typedef key_t [NumTuples-1:0] keys_t;

  typedef struct {
    logic  valid;
    rows_t rows;
    keys_t masked;
  } expect_t;

  logic                             clk;
  logic                             rst_n;
  logic                             key_valid;
  key_t                             key;
  logic                             hash_valid;
  rows_t                            row;
  keys_t                            masked_key;
  logic                             tuple_write;
  logic            [TupleWidth-1:0] tuple_index;
  tuple_t                           tuple;
  tuple_t          [ NumTuples-1:0] tuples;

  string                            current_test;
  int unsigned                      case_errors;
  int unsigned                      checker_errors;
  int unsigned                      failures;
  longint unsigned                  checked_outputs;

  sme_hash dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .key_valid_i  (key_valid),
      .key_i        (key),
      .hash_valid_o (hash_valid),
      .row_o        (row),
      .masked_key_o (masked_key),
      .tuple_write_i(tuple_write),
      .tuple_index_i(tuple_index),
      .tuple_i      (tuple),
      .tuples_o     (tuples)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", current_test, MaxCycles);
    $fatal(1, "watchdog");
  end

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------

  // tuples after reset: lengths from the interface specification, seeds as documented
  function automatic tuple_t reset_tuple(int unsigned index);
    tuple_t value;
    logic [15:0][63:0] seeds;
    seeds = {
      64'h636920d871574e69,
      64'h0801f2e2858efc16,
      64'h24a19947b3916cf7,
      64'hba7c9045f12c7f99,
      64'hb8e1afed6a267e96,
      64'h2ffd72dbd01adfb7,
      64'hd1310ba698dfb5ac,
      64'h9216d5d98979fb1b,
      64'h3f84d5b5b5470917,
      64'hc0ac29b7c97c50dd,
      64'hbe5466cf34e90c6c,
      64'h452821e638d01377,
      64'h082efa98ec4e6c89,
      64'ha4093822299f31d0,
      64'h13198a2e03707344,
      64'h243f6a8885a308d3
    };
    value = '0;
    case (index)
      0:
      value.lens = '{
          src_len: 32,
          dst_len: 32,
          proto_exact: 1,
          src_port_len: 16,
          dst_port_len: 16
      };
      1:
      value.lens = '{
          src_len: 32,
          dst_len: 32,
          proto_exact: 1,
          src_port_len: 0,
          dst_port_len: 0
      };
      2:
      value.lens = '{
          src_len: 24,
          dst_len: 24,
          proto_exact: 0,
          src_port_len: 0,
          dst_port_len: 0
      };
      3:
      value.lens = '{
          src_len: 16,
          dst_len: 16,
          proto_exact: 0,
          src_port_len: 0,
          dst_port_len: 0
      };
      4:
      value.lens = '{
          src_len: 0,
          dst_len: 0,
          proto_exact: 1,
          src_port_len: 0,
          dst_port_len: 16
      };
      5:
      value.lens = '{
          src_len: 0,
          dst_len: 0,
          proto_exact: 0,
          src_port_len: 0,
          dst_port_len: 12
      };
      6:
      value.lens = '{src_len: 0, dst_len: 0, proto_exact: 0, src_port_len: 0, dst_port_len: 6};
      default: value.lens = '0;
    endcase
    value.seed0 = seeds[2*index];
    value.seed1 = seeds[2*index+1];
    return value;
  endfunction

  function automatic key_t model_mask(key_t value, lens_t lens);
    key_t result;
    int unsigned addr_drop;
    int unsigned port_drop;
    result          = value;
    addr_drop       = AddrWidth - lens.src_len;
    result.src_addr = (value.src_addr >> addr_drop) << addr_drop;
    addr_drop       = AddrWidth - lens.dst_len;
    result.dst_addr = (value.dst_addr >> addr_drop) << addr_drop;
    port_drop       = PortWidth - lens.src_port_len;
    result.src_port = (value.src_port >> port_drop) << port_drop;
    port_drop       = PortWidth - lens.dst_port_len;
    result.dst_port = (value.dst_port >> port_drop) << port_drop;
    if (!lens.proto_exact) result.proto = '0;
    return result;
  endfunction

  function automatic logic [3:0] model_sbox(logic [3:0] value);
    case (value)
      4'h0: return 4'hC;
      4'h1: return 4'h5;
      4'h2: return 4'h6;
      4'h3: return 4'hB;
      4'h4: return 4'h9;
      4'h5: return 4'h0;
      4'h6: return 4'hA;
      4'h7: return 4'hD;
      4'h8: return 4'h3;
      4'h9: return 4'hE;
      4'hA: return 4'hF;
      4'hB: return 4'h8;
      4'hC: return 4'h4;
      4'hD: return 4'h7;
      4'hE: return 4'h1;
      default: return 4'h2;
    endcase
  endfunction

  typedef logic [StateBits-1:0] state_t;

  // Loop bounds held in variables keep Verilator from unrolling the model into every call site,
  // which made the testbench take many minutes to compile.
  int unsigned model_tuples = NumTuples;
  int unsigned model_nibbles = StateBits / 4;
  int unsigned model_bits = StateBits;

  function automatic state_t model_rotate(state_t value, int unsigned amount);
    logic [2*StateBits-1:0] doubled;
    doubled = {value, value} >> amount;
    return doubled[StateBits-1:0];
  endfunction

  // Two rounds, each XORing in the seed (rotated right by 23 bits per round and repeated), then
  // S-boxes on every nibble, then XORing each bit with the bits 11, 22, 47 and 55 above it
  // (cyclically). Then S-boxes again and an XOR fold of bit i into row bit i mod the row width.
  function automatic row_t model_hash(key_t masked, logic [63:0] seed);
    state_t        state;
    state_t        round_key;
    logic   [63:0] rotated;
    row_t          result;
    state = state_t'(masked);
    for (int round = 0; round < 3; round++) begin
      if (round < 2) begin
        rotated   = (seed >> (23 * round)) | (seed << (64 - 23 * round));
        round_key = '0;
        for (int i = 0; i < model_bits; i += 64) round_key |= state_t'(rotated) << i;
        state ^= round_key;
      end
      for (int n = 0; n < model_nibbles; n++) state[4*n+:4] = model_sbox(state[4*n+:4]);
      if (round < 2) begin
        state = state ^ model_rotate(state, 11) ^ model_rotate(state, 22) ^
            model_rotate(state, 47) ^ model_rotate(state, 55);
      end
    end
    result = '0;
    for (int i = 0; i < model_bits; i++) result[i%BankRowWidth] ^= state[i];
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Checker: every output against the model, two cycles after its key
  // ---------------------------------------------------------------------------

  tuple_t  shadow [NumTuples];
  expect_t stage1;
  expect_t stage2;

  function automatic expect_t model_outputs(logic valid, key_t value);
    expect_t result;
    result.valid = valid;
    for (int t = 0; t < model_tuples; t++) begin
      result.masked[t] = model_mask(value, shadow[t].lens);
      if (valid) begin
        result.rows[2*t]   = model_hash(result.masked[t], shadow[t].seed0);
        result.rows[2*t+1] = model_hash(result.masked[t], shadow[t].seed1);
      end else begin
        result.rows[2*t]   = '0;
        result.rows[2*t+1] = '0;
      end
    end
    return result;
  endfunction

  function automatic void checker_error(string text);
    if (checker_errors < 8) $display("  %s: %s", current_test, text);
    checker_errors++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1.valid = 1'b0;
      stage2.valid = 1'b0;
      for (int t = 0; t < NumTuples; t++) shadow[t] = reset_tuple(t);
    end else begin
      for (int t = 0; t < NumTuples; t++) begin
        if (tuples[t] !== shadow[t]) checker_error($sformatf("tuple %0d is %h", t, tuples[t]));
      end
      if (hash_valid !== stage2.valid) begin
        checker_error($sformatf("hash_valid_o %b, expected %b", hash_valid, stage2.valid));
      end else if (stage2.valid) begin
        checked_outputs++;
        for (int b = 0; b < NumBanks; b++) begin
          if (row[b] !== stage2.rows[b]) begin
            checker_error($sformatf("row %0d is %h, expected %h", b, row[b], stage2.rows[b]));
          end
        end
        for (int t = 0; t < NumTuples; t++) begin
          if (masked_key[t] !== stage2.masked[t]) begin
            checker_error($sformatf(
                          "masked key %0d is %h, expected %h", t, masked_key[t], stage2.masked[t]));
          end
        end
      end
      stage2 = stage1;
      stage1 = model_outputs(key_valid, key);
      if (tuple_write) shadow[tuple_index] = tuple;
    end
  end

  // outputs seen, for the statistics
  rows_t observed[$];

  always @(posedge clk) begin
    if (rst_n && hash_valid) observed.push_back(row);
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  function automatic key_t random_key();
    logic [KeyBits-1:0] value;
    for (int word = 0; word * 32 < KeyBits; word++) value[word*32+:32] = $urandom();
    return key_t'(value);
  endfunction

  function automatic tuple_t random_tuple();
    tuple_t value;
    value.lens.src_len      = AddrLenWidth'($urandom_range(AddrWidth));
    value.lens.dst_len      = AddrLenWidth'($urandom_range(AddrWidth));
    value.lens.proto_exact  = $urandom_range(1);
    value.lens.src_port_len = PortLenWidth'($urandom_range(PortWidth));
    value.lens.dst_port_len = PortLenWidth'($urandom_range(PortWidth));
    value.seed0             = {$urandom(), $urandom()};
    value.seed1             = {$urandom(), $urandom()};
    return value;
  endfunction

  // one key per cycle, with an idle cycle in gap_percent of the cycles
  task automatic send(key_t value, int unsigned gap_percent);
    while ($urandom_range(
        99
    ) < gap_percent) begin
      key_valid = 1'b0;
      key       = random_key();
      @(negedge clk);
    end
    key_valid = 1'b1;
    key       = value;
    @(negedge clk);
    key_valid = 1'b0;
  endtask

  task automatic write_tuple(int unsigned index, tuple_t value);
    tuple_write = 1'b1;
    tuple_index = TupleWidth'(index);
    tuple       = value;
    @(negedge clk);
    tuple_write = 1'b0;
    tuple       = random_tuple();
  endtask

  task automatic drain();
    repeat (4) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  function automatic void error(string text);
    if (case_errors < 8) $display("  %s: %s", current_test, text);
    case_errors++;
  endfunction

  task automatic begin_test(string name);
    current_test    = name;
    case_errors     = 0;
    checker_errors  = 0;
    checked_outputs = 0;
    observed.delete();
  endtask

  task automatic end_test(longint unsigned min_checked);
    drain();
    if (checked_outputs < min_checked) begin
      error($sformatf("only %0d outputs checked", checked_outputs));
    end
    if (case_errors == 0 && checker_errors == 0) begin
      $display("PASS %s", current_test);
    end else begin
      $display("FAIL %s: %0d mismatches", current_test, case_errors + checker_errors);
      failures++;
    end
  endtask

  task automatic test_reset_values();
    begin_test("hash_reset_values");
    for (int t = 0; t < NumTuples; t++) begin
      if (tuples[t] !== reset_tuple(t)) error($sformatf("tuple %0d after reset", t));
      if (tuples[t].seed0 == tuples[t].seed1) error($sformatf("tuple %0d ways share a seed", t));
    end
    if (hash_valid !== 1'b0) error("hash_valid_o after reset");
    end_test(0);
  endtask

  task automatic test_random_keys();
    begin_test("hash_random_keys");
    for (int i = 0; i < 1000; i++) send(random_key(), (i < 500) ? 0 : 40);
    end_test(1000);
  endtask

  task automatic test_mask_edges();
    tuple_t value;
    begin_test("hash_mask_edges");
    for (int t = 0; t < NumTuples; t++) begin
      value = random_tuple();
      case (t % 4)
        0: value.lens = '0;
        1:
        value.lens = '{
            src_len: AddrWidth,
            dst_len: AddrWidth,
            proto_exact: 1,
            src_port_len: PortWidth,
            dst_port_len: PortWidth
        };
        2:
        value.lens = '{
            src_len: 1,
            dst_len: AddrWidth - 1,
            proto_exact: 0,
            src_port_len: 1,
            dst_port_len: PortWidth - 1
        };
        default:
        value.lens = '{
            src_len: AddrWidth - 1,
            dst_len: 1,
            proto_exact: 1,
            src_port_len: PortWidth - 1,
            dst_port_len: 1
        };
      endcase
      write_tuple(t, value);
    end
    for (int i = 0; i < 200; i++) send(random_key(), 20);
    send('0, 0);
    send('1, 0);
    end_test(202);
  endtask

  // tuple writes between and right behind keys, each key taking the tuples of its own cycle
  task automatic test_tuple_write();
    begin_test("hash_tuple_write");
    for (int round = 0; round < 40; round++) begin
      fork
        for (int i = 0; i < 10; i++) send(random_key(), 30);
        begin
          repeat ($urandom_range(8)) @(negedge clk);
          write_tuple($urandom_range(NumTuples - 1), random_tuple());
        end
      join
    end
    for (int t = 0; t < NumTuples; t++) write_tuple(t, reset_tuple(t));
    end_test(400);
  endtask

  // Reset in mid-traffic, and a key in the first cycle after reset. The two keys in the
  // pipeline when reset is asserted are lost, so each round checks 4 + round outputs.
  task automatic test_reset_traffic();
    longint unsigned checked_before;
    begin_test("hash_reset_traffic");
    for (int round = 0; round < 4; round++) begin
      checked_before = checked_outputs;
      write_tuple(3, random_tuple());
      for (int i = 0; i < 5 + round; i++) send(random_key(), 0);
      key_valid = 1'b1;
      key       = random_key();
      rst_n     = 1'b0;
      #1;
      if (hash_valid !== 1'b0) error("hash_valid_o during reset");
      if (tuples[3] !== reset_tuple(3)) error("tuple not reset");
      @(negedge clk);
      rst_n = 1'b1;
      key   = random_key();
      @(negedge clk);
      key_valid = 1'b0;
      drain();
      if (checked_outputs - checked_before != 4 + round) begin
        error($sformatf("round %0d checked %0d outputs", round, checked_outputs - checked_before));
      end
    end
    end_test(22);
  endtask

  // the two ways of a tuple must not differ by a constant, and loads must stay below MaxRowLoad
  task automatic check_spread(string what, key_t keys[$], int unsigned first_tuple,
                              int unsigned last_tuple);
    int unsigned loads      [ NumBanks] [BankRows];
    bit          seen       [NumTuples] [   key_t];
    bit          differences[    row_t];
    int unsigned worst;
    key_t        masked;
    if (observed.size() != keys.size()) begin
      error($sformatf("%s: %0d outputs for %0d keys", what, observed.size(), keys.size()));
      return;
    end
    foreach (loads[b, r]) loads[b][r] = 0;
    for (int k = 0; k < keys.size(); k++) begin
      for (int t = first_tuple; t <= last_tuple; t++) begin
        masked = model_mask(keys[k], shadow[t].lens);
        if (!seen[t].exists(masked)) begin
          seen[t][masked] = 1'b1;
          loads[2*t][observed[k][2*t]]++;
          loads[2*t+1][observed[k][2*t+1]]++;
        end
      end
    end
    worst = 0;
    for (int b = 2 * first_tuple; b <= 2 * last_tuple + 1; b++) begin
      for (int r = 0; r < BankRows; r++) begin
        if (loads[b][r] > worst) worst = loads[b][r];
      end
    end
    $display("  %s: largest row load %0d, bound %0d", what, worst, MaxRowLoad);
    if (worst > MaxRowLoad) error($sformatf("%s: a row holds %0d keys", what, worst));
    for (int t = first_tuple; t <= last_tuple; t++) begin
      differences.delete();
      for (int k = 0; k < keys.size(); k++) begin
        differences[observed[k][2*t]^observed[k][2*t+1]] = 1'b1;
      end
      if (differences.size() < BankRows * 3 / 4) begin
        error($sformatf("%s: tuple %0d ways differ by only %0d values", what, t, differences.size()
              ));
      end
    end
  endtask

  task automatic test_spread_random();
    key_t keys[$];
    begin_test("hash_spread_random");
    for (int k = 0; k < StatKeys; k++) keys.push_back(random_key());
    foreach (keys[k]) send(keys[k], 0);
    drain();
    check_spread("random keys", keys, 0, NumTuples - 1);
    end_test(StatKeys);
  endtask

  // consecutive source addresses (IPv4 sits in the top 32 bits) and destination ports
  task automatic test_spread_sequential();
    key_t base;
    key_t keys [$];
    begin_test("hash_spread_sequential");
    base = random_key();
    for (int k = 0; k < StatKeys; k++) begin
      keys.push_back(base);
      keys[k].src_addr = base.src_addr + (AddrWidth'(k) << (AddrWidth - 32));
    end
    foreach (keys[k]) send(keys[k], 0);
    drain();
    check_spread("consecutive sources", keys, 0, 1);
    observed.delete();
    keys.delete();
    for (int k = 0; k < StatKeys; k++) begin
      keys.push_back(base);
      keys[k].dst_port = base.dst_port + PortWidth'(k);
    end
    foreach (keys[k]) send(keys[k], 0);
    drain();
    check_spread("consecutive destination ports", keys, 4, 4);
    end_test(2 * StatKeys);
  endtask

  // one flipped key bit that tuple 0 keeps changes 40 to 60 percent of its row bits on average
  task automatic test_avalanche();
    key_t        keys        [$];
    key_t        flipped_key;
    int unsigned flipped;
    int unsigned total;
    real         fraction;
    begin_test("hash_avalanche");
    for (int k = 0; k < 1000; k++) begin
      keys.push_back(random_key());
      do begin
        flipped_key = key_t'(keys[2*k] ^ (key_t'(1) << $urandom_range(KeyBits - 1)));
      end while (model_mask(
          flipped_key, shadow[0].lens
      ) == model_mask(
          keys[2*k], shadow[0].lens
      ));
      keys.push_back(flipped_key);
    end
    foreach (keys[k]) send(keys[k], 0);
    drain();
    flipped = 0;
    total   = 0;
    if (observed.size() == keys.size()) begin
      for (int k = 0; k < 1000; k++) begin
        for (int w = 0; w < 2; w++) begin
          flipped += $countones(observed[2*k][w] ^ observed[2*k+1][w]);
          total += BankRowWidth;
        end
      end
    end
    fraction = (total == 0) ? 0.0 : real'(flipped) / real'(total);
    $display("  tuple 0: %0.3f of the row bits change", fraction);
    if (fraction < 0.4 || fraction > 0.6) error($sformatf("avalanche fraction %0.3f", fraction));
    end_test(2000);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    failures     = 0;
    current_test = "hash_reset_release";
    rst_n        = 1'b0;
    key_valid    = 1'b0;
    key          = '0;
    tuple_write  = 1'b0;
    tuple_index  = '0;
    tuple        = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    test_reset_values();
    test_random_keys();
    test_spread_random();
    test_spread_sequential();
    test_avalanche();
    test_mask_edges();
    test_tuple_write();
    test_reset_traffic();

    if (failures != 0) $fatal(1, "%0d tests failed", failures);
    $finish;
  end

endmodule
