// Random check of one sme_ram_pingpong configuration
//
// Every word carries its address and a per-address version number. A lookup must return exactly
// the last write accepted before its cycle, and its version must never be lower than the one the
// previous lookup of that address returned.
module tb_pingpong_check #(
    parameter string       TestName = "tb_sme_ram_pingpong",
    parameter int unsigned Seed     = 1,
    parameter int unsigned Width    = 32,
    parameter int unsigned Depth    = 16,
    parameter int unsigned Cycles   = 6000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done_o
);

  `include "tb_report.svh"

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned VersionWidth = 16;

  if (Width < VersionWidth + AddrWidth) begin : g_width_check
    $error("tb_pingpong_check: Width too small for version and address");
  end

  logic                 lkp_req;
  logic [AddrWidth-1:0] lkp_addr;
  logic [    Width-1:0] lkp_rdata;
  logic                 mnt_req;
  logic                 mnt_we;
  logic [AddrWidth-1:0] mnt_addr;
  logic [    Width-1:0] mnt_wdata;
  logic                 mnt_ready;
  logic                 mnt_rvalid;
  logic [    Width-1:0] mnt_rdata;

  sme_ram_pingpong #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .lkp_req_i   (lkp_req),
      .lkp_addr_i  (lkp_addr),
      .lkp_rdata_o (lkp_rdata),
      .mnt_req_i   (mnt_req),
      .mnt_we_i    (mnt_we),
      .mnt_addr_i  (mnt_addr),
      .mnt_wdata_i (mnt_wdata),
      .mnt_ready_o (mnt_ready),
      .mnt_rvalid_o(mnt_rvalid),
      .mnt_rdata_o (mnt_rdata)
  );

  logic        [       Width-1:0] model            [Depth];
  logic        [VersionWidth-1:0] next_version     [Depth];
  logic        [VersionWidth-1:0] seen_version     [Depth];
  bit                             seen             [Depth];

  // Expected read data one cycle on
  bit                             lkp_pending;
  logic        [       Width-1:0] lkp_expected;
  logic        [   AddrWidth-1:0] lkp_pending_addr;
  bit                             mnt_pending;
  logic        [       Width-1:0] mnt_expected;

  int unsigned                    cycle;
  bit                             write_last_cycle;
  int unsigned                    lookups;
  int unsigned                    writes;
  int unsigned                    reads;
  int unsigned                    newer_seen;

  function automatic logic [Width-1:0] make_word(input logic [AddrWidth-1:0] addr,
                                                 input logic [VersionWidth-1:0] version);
    logic [Width-1:0] word;
    logic [31:0] chunk = '0;
    for (int unsigned i = 0; i < Width; i++) begin
      if (i % 32 == 0) chunk = $urandom;
      word[i] = chunk[i%32];
    end
    word[VersionWidth-1:0] = version;
    word[VersionWidth+:AddrWidth] = addr;
    return word;
  endfunction

  // Check the read data of the previous cycle
  task automatic check_outputs();
    check(mnt_rvalid == mnt_pending, $sformatf(
          "%0dx%0d: mnt_rvalid %0b, expected %0b", Width, Depth, mnt_rvalid, mnt_pending));
    if (mnt_pending) begin
      check(mnt_rdata === mnt_expected, $sformatf(
            "%0dx%0d: mnt_rdata %h, expected %h", Width, Depth, mnt_rdata, mnt_expected));
    end
    if (lkp_pending) begin
      logic [VersionWidth-1:0] version = lkp_rdata[VersionWidth-1:0];
      check(lkp_rdata[VersionWidth+:AddrWidth] == lkp_pending_addr, $sformatf(
            "%0dx%0d: lookup of %0d returned a word of address %0d",
            Width,
            Depth,
            lkp_pending_addr,
            lkp_rdata[VersionWidth+:AddrWidth]
            ));
      check(!seen[lkp_pending_addr] || version >= seen_version[lkp_pending_addr], $sformatf(
            "%0dx%0d: lookup of %0d went back from version %0d to %0d",
            Width,
            Depth,
            lkp_pending_addr,
            seen_version[lkp_pending_addr],
            version
            ));
      check(lkp_rdata === lkp_expected, $sformatf(
            "%0dx%0d: lookup of %0d returned %h, expected %h",
            Width,
            Depth,
            lkp_pending_addr,
            lkp_rdata,
            lkp_expected
            ));
      if (seen[lkp_pending_addr] && version > seen_version[lkp_pending_addr]) newer_seen++;
      seen[lkp_pending_addr] = 1'b1;
      seen_version[lkp_pending_addr] = version;
    end
  endtask

  // One cycle: drive, check ready, take the handshake into the model, step the clock
  task automatic step(input bit lookup, input logic [AddrWidth-1:0] lookup_addr);
    bit accepted;
    lkp_req  = lookup;
    lkp_addr = lookup_addr;
    #1;
    check(mnt_ready == (cycle % 2 == 1 || (!mnt_we && !write_last_cycle)), $sformatf(
          "%0dx%0d: mnt_ready %0b in cycle %0d (we %0b)", Width, Depth, mnt_ready, cycle, mnt_we));
    accepted = mnt_req && mnt_ready;

    lkp_pending = lookup;
    lkp_pending_addr = lookup_addr;
    if (lookup) lkp_expected = model[lookup_addr];
    mnt_pending = accepted && !mnt_we;
    if (mnt_pending) mnt_expected = model[mnt_addr];
    if (accepted && mnt_we) begin
      model[mnt_addr] = mnt_wdata;
      writes++;
    end
    if (mnt_pending) reads++;
    if (lookup) lookups++;
    write_last_cycle = accepted && mnt_we;

    @(negedge clk);
    cycle++;
    check_outputs();
    if (accepted) mnt_req = 1'b0;
  endtask

  // Offer a new maintenance request once the last one was taken
  task automatic new_request(input int unsigned write_percent, input int unsigned addr_span);
    if (!mnt_req && $urandom_range(99) < 70) begin
      automatic logic [AddrWidth-1:0] addr = AddrWidth'($urandom_range(addr_span - 1));
      mnt_req  = 1'b1;
      mnt_we   = $urandom_range(99) < write_percent;
      mnt_addr = addr;
      if (mnt_we) begin
        mnt_wdata = make_word(addr, next_version[addr]);
        next_version[addr]++;
      end
    end
  endtask

  initial begin
    void'($urandom(Seed));
    done_o = 1'b0;
    lkp_req = 1'b0;
    lkp_addr = '0;
    mnt_req = 1'b0;
    mnt_we = 1'b0;
    mnt_addr = '0;
    mnt_wdata = '0;
    lkp_pending = 1'b0;
    mnt_pending = 1'b0;
    lkp_expected = '0;
    mnt_expected = '0;
    lkp_pending_addr = '0;
    write_last_cycle = 1'b0;
    lookups = 0;
    writes = 0;
    reads = 0;
    newer_seen = 0;
    for (int unsigned a = 0; a < Depth; a++) begin
      next_version[a] = '0;
      seen_version[a] = '0;
      seen[a] = 1'b0;
    end

    // The phase flop starts even in the first cycle out of reset
    wait (rst_n === 1'b1);
    cycle = 0;

    // Fill every address through the maintenance port
    for (int unsigned a = 0; a < Depth; a++) begin
      mnt_req = 1'b1;
      mnt_we = 1'b1;
      mnt_addr = AddrWidth'(a);
      mnt_wdata = make_word(AddrWidth'(a), next_version[a]);
      next_version[a]++;
      while (mnt_req) step(1'b0, '0);
    end

    // Read every address back through both ports
    for (int unsigned a = 0; a < Depth; a++) begin
      mnt_req  = 1'b1;
      mnt_we   = 1'b0;
      mnt_addr = AddrWidth'(a);
      while (mnt_req) step(1'b1, AddrWidth'(a));
    end

    // Lookups of one hot address while it is rewritten
    for (int unsigned i = 0; i < Cycles / 4; i++) begin
      new_request(80, 1);
      step(1'b1, '0);
    end

    // Random traffic over a few addresses, then over all of them
    for (int unsigned i = 0; i < Cycles / 4; i++) begin
      new_request(60, Depth < 4 ? Depth : 4);
      step($urandom_range(9) != 0, AddrWidth'($urandom_range(Depth < 4 ? Depth - 1 : 3)));
    end
    for (int unsigned i = 0; i < Cycles / 2; i++) begin
      new_request($urandom_range(1) == 1 ? 20 : 80, Depth);
      step($urandom_range(9) != 0, AddrWidth'($urandom_range(Depth - 1)));
    end

    // Finish the last request and its read
    while (mnt_req) step(1'b0, '0);
    step(1'b0, '0);

    check(writes > Cycles / 8 && reads > Cycles / 8 && newer_seen > Cycles / 16, $sformatf(
          "%0dx%0d: too little traffic (%0d writes, %0d reads, %0d lookups saw a newer word)",
          Width,
          Depth,
          writes,
          reads,
          newer_seen
          ));
    $display("INFO %0dx%0d: %0d lookups, %0d writes, %0d reads, %0d lookups saw a newer word",
             Width, Depth, lookups, writes, reads, newer_seen);
    done_o = 1'b1;
  end

endmodule
