// Random and directed check of one sme_ram_1r1w configuration against an array model
module tb_ram_1r1w_check #(
    parameter string       TestName  = "tb_sme_ram",
    parameter int unsigned Seed      = 1,
    parameter int unsigned Width     = 12,
    parameter int unsigned Depth     = 20,
    parameter int unsigned Cycles    = 4000,
    parameter bit          WantMacro = 1'b0
) (
    input  logic clk,
    output logic done_o
);

  `include "tb_report.svh"

  localparam int unsigned AddrWidth = $clog2(Depth);

  logic                 re;
  logic [AddrWidth-1:0] raddr;
  logic [    Width-1:0] rdata;
  logic                 we;
  logic [AddrWidth-1:0] waddr;
  logic [    Width-1:0] wdata;

  sme_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i  (clk),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata)
  );

  logic        [Width-1:0] model      [Depth];
  logic        [Width-1:0] expected;
  bit                      have_read;
  int unsigned             collisions;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    logic [   31:0] chunk = '0;
    for (int unsigned i = 0; i < Width; i++) begin
      if (i % 32 == 0) chunk = $urandom;
      word[i] = chunk[i%32];
    end
    return word;
  endfunction

  // The read sees the model before this cycle's write, which is the old-word rule
  task automatic operate(input bit op_re, input int unsigned op_raddr, input bit op_we,
                         input int unsigned op_waddr);
    check(op_raddr < Depth && op_waddr < Depth, "testbench address out of range");
    re    = op_re;
    raddr = AddrWidth'(op_raddr);
    we    = op_we;
    waddr = AddrWidth'(op_waddr);
    wdata = random_word();
    if (op_re) begin
      expected  = model[op_raddr];
      have_read = 1'b1;
      if (op_we && op_raddr == op_waddr) collisions++;
    end
    if (op_we) begin
      model[op_waddr] = wdata;
    end
    @(negedge clk);
    if (have_read) begin
      check(rdata === expected, $sformatf(
            "%0dx%0d: rdata %h, expected %h (raddr %0d)", Width, Depth, rdata, expected, raddr));
    end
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
    collisions = 0;
    @(negedge clk);

    if (u_dut.UseMacro != WantMacro) begin
      fail($sformatf(
           "%0dx%0d: macro mapping %0d, expected %0d", Width, Depth, u_dut.UseMacro, WantMacro));
    end
    $display("INFO %0dx%0d: %s", Width, Depth, u_dut.UseMacro ? "macro tiles" : "flop array");

    // Fill, then read back while rewriting the row just behind the read
    for (int unsigned a = 0; a < Depth; a++) operate(1'b0, 0, 1'b1, a);
    for (int unsigned a = 0; a < Depth; a++) operate(1'b1, a, a > 0, a > 0 ? a - 1 : 0);

    // Same-cycle read and write of one address returns the old word
    for (int unsigned i = 0; i < 64; i++) begin
      automatic int unsigned a = $urandom_range(Depth - 1);
      operate(1'b1, a, 1'b1, a);
      operate(1'b1, a, 1'b0, 0);
    end

    // Read data holds while writes go on
    operate(1'b1, 0, 1'b0, 0);
    for (int unsigned i = 0; i < 8; i++) operate(1'b0, 0, 1'b1, $urandom_range(Depth - 1));

    // Random mix, a quarter of the reads hitting the written address
    for (int unsigned i = 0; i < Cycles; i++) begin
      automatic int unsigned write_addr = $urandom_range(Depth - 1);
      automatic
      int unsigned
      read_addr = $urandom_range(
          3
      ) == 0 ? write_addr : $urandom_range(
          Depth - 1
      );
      operate($urandom_range(3) != 0, read_addr, $urandom_range(1) == 1, write_addr);
    end

    check(collisions >= 64, $sformatf(
          "%0dx%0d: only %0d same-address cycles", Width, Depth, collisions));
    re = 1'b0;
    we = 1'b0;
    done_o = 1'b1;
  end

endmodule
