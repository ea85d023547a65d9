// Random check of one grouped RAM against a model that lands writes and samples reads by cycle
module tb_ram_groups_check #(
    parameter string       TestName     = "tb_sme_ram_groups",
    parameter int unsigned Seed         = 1,
    parameter bit          SinglePort   = 1'b0,
    parameter int unsigned Width        = 12,
    parameter int unsigned Depth        = 256,
    parameter int unsigned GroupRows    = 1,
    parameter int unsigned ReadLatency  = 1,
    parameter int unsigned WriteLatency = 0,
    parameter int unsigned Cycles       = 4000,
    parameter bit          WantMacro    = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    output logic done_o
);

  `include "tb_report.svh"

  localparam int unsigned AddrWidth = $clog2(Depth);

  // cycle of the tile read after the request, and of the landing write
  localparam int unsigned ReadSample = SinglePort ? WriteLatency : (ReadLatency == 3 ? 1 : 0);

  logic                 re;
  logic [AddrWidth-1:0] raddr;
  logic [    Width-1:0] rdata;
  logic                 we;
  logic [AddrWidth-1:0] waddr;
  logic [    Width-1:0] wdata;
  bit                   dut_macro;

  if (SinglePort) begin : g_1rw
    sme_ram_1rw_groups #(
        .Width       (Width),
        .Depth       (Depth),
        .GroupRows   (GroupRows),
        .ReadLatency (ReadLatency),
        .WriteLatency(WriteLatency)
    ) u_dut (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .req_i  (re || we),
        .we_i   (we),
        .addr_i (we ? waddr : raddr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );
    assign dut_macro = u_dut.UseMacro;
  end else begin : g_1r1w
    sme_ram_1r1w_groups #(
        .Width       (Width),
        .Depth       (Depth),
        .GroupRows   (GroupRows),
        .ReadLatency (ReadLatency),
        .WriteLatency(WriteLatency)
    ) u_dut (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(rdata),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata)
    );
    assign dut_macro = u_dut.UseMacro;
  end

  typedef struct {
    bit                   valid;
    logic [AddrWidth-1:0] addr;
    logic [Width-1:0]     data;
  } pending_t;

  logic        [Width-1:0] model         [Depth];
  pending_t                landing       [int];
  pending_t                sampling      [int];
  logic        [Width-1:0] expected_at   [int];
  logic        [Width-1:0] expected;
  bit                      have_read;
  int unsigned             cycle;
  int unsigned             reads_checked;
  int unsigned             late_reads;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    logic [   31:0] chunk = '0;
    for (int unsigned i = 0; i < Width; i++) begin
      if (i % 32 == 0) chunk = $urandom;
      word[i] = chunk[i%32];
    end
    return word;
  endfunction

  // One cycle: check the word due now, drive the request, then run this cycle's tile read and
  // landing write in the model, the read first.
  task automatic operate(input bit op_re, input int unsigned op_raddr, input bit op_we,
                         input int unsigned op_waddr);
    check(op_raddr < Depth && op_waddr < Depth, "testbench address out of range");
    if (expected_at.exists(cycle)) begin
      expected  = expected_at[cycle];
      have_read = 1'b1;
      expected_at.delete(cycle);
    end
    if (have_read) begin
      check(rdata === expected, $sformatf(
            "%0dx%0d: cycle %0d rdata %h, expected %h", Width, Depth, cycle, rdata, expected));
      reads_checked++;
    end

    if (SinglePort && op_we) op_re = 1'b0;
    re    = op_re;
    raddr = AddrWidth'(op_raddr);
    we    = op_we;
    waddr = AddrWidth'(op_waddr);
    wdata = random_word();
    if (op_we) landing[cycle+WriteLatency] = '{1'b1, waddr, wdata};
    if (op_re) sampling[cycle+ReadSample] = '{1'b1, raddr, '0};

    if (sampling.exists(cycle)) begin
      expected_at[cycle+ReadLatency-ReadSample] = model[sampling[cycle].addr];
      if (landing.exists(cycle) && landing[cycle].addr == sampling[cycle].addr) late_reads++;
      sampling.delete(cycle);
    end
    if (landing.exists(cycle)) begin
      model[landing[cycle].addr] = landing[cycle].data;
      landing.delete(cycle);
    end

    @(negedge clk);
    cycle++;
  endtask

  initial begin
    void'($urandom(Seed));
    done_o = 1'b0;
    re = 1'b0;
    raddr = '0;
    we = 1'b0;
    waddr = '0;
    wdata = '0;
    have_read = 1'b0;
    expected = '0;
    cycle = 0;
    reads_checked = 0;
    late_reads = 0;
    wait (rst_n);
    @(negedge clk);

    check(dut_macro == WantMacro, $sformatf(
          "%0dx%0d: macro mapping %0d, expected %0d", Width, Depth, dut_macro, WantMacro));

    // Fill, then read every row behind a rewrite of the one before
    for (int unsigned a = 0; a < Depth; a++) operate(1'b0, 0, 1'b1, a);
    for (int unsigned a = 0; a < Depth; a++) begin
      operate(1'b1, a, !SinglePort && a > 0, a > 0 ? a - 1 : 0);
    end

    // A read at every distance behind a write of its row
    for (int unsigned distance = 0; distance <= WriteLatency + ReadLatency + 1; distance++) begin
      for (int unsigned i = 0; i < 8; i++) begin
        automatic int unsigned a = $urandom_range(Depth - 1);
        operate(1'b0, 0, 1'b1, a);
        for (int unsigned gap = 0; gap < distance; gap++) operate(1'b0, 0, 1'b0, 0);
        operate(1'b1, a, 1'b0, 0);
      end
    end

    // Read data holds while writes go on
    operate(1'b1, 0, 1'b0, 0);
    for (int unsigned i = 0; i < 12; i++) operate(1'b0, 0, 1'b1, $urandom_range(Depth - 1));

    // Random mix, a quarter of the reads on a recently written row
    for (int unsigned i = 0; i < Cycles; i++) begin
      automatic int unsigned write_addr = $urandom_range(Depth - 1);
      automatic
      int unsigned
      read_addr = $urandom_range(
          3
      ) == 0 ? 32'(waddr) : $urandom_range(
          Depth - 1
      );
      operate($urandom_range(3) != 0, read_addr, $urandom_range(1) == 1, write_addr);
    end

    for (int unsigned i = 0; i < ReadLatency + WriteLatency + 2; i++) operate(1'b0, 0, 1'b0, 0);

    check(SinglePort || WriteLatency == 0 || late_reads >= 8, $sformatf(
          "%0dx%0d: only %0d reads met a landing write", Width, Depth, late_reads));
    $display("INFO %0dx%0d in groups of %0d rows: %s, latencies %0d and %0d, %0d words checked",
             Width, Depth, GroupRows, dut_macro ? "macro tiles" : "flop array", ReadLatency,
             WriteLatency, reads_checked);
    done_o = 1'b1;
  end

endmodule
