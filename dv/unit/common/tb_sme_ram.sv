// Unit test of sme_ram_1rw and sme_ram_1r1w in several sizes, with and without macros
module tb_sme_ram;

  localparam string TestName = "tb_sme_ram";
  localparam int unsigned WatchdogCycles = 100000;

`ifdef SME_ASAP7_MACROS
  localparam bit Macros = 1'b1;
`else
  localparam bit Macros = 1'b0;
`endif

  `include "tb_report.svh"
  `include "tb_clock.svh"

  logic [6:0] done;

  // 1RW: flops, fakeram7_256x256 tiles 2x3, fakeram7_2048x39 tiles 2x2
  tb_ram_1rw_check #(
      .TestName (TestName),
      .Seed     (1),
      .Width    (16),
      .Depth    (24),
      .WantMacro(1'b0)
  ) u_1rw_small (
      .clk   (clk),
      .done_o(done[0])
  );

  tb_ram_1rw_check #(
      .TestName (TestName),
      .Seed     (2),
      .Width    (300),
      .Depth    (600),
      .WantMacro(Macros)
  ) u_1rw_wide (
      .clk   (clk),
      .done_o(done[1])
  );

  tb_ram_1rw_check #(
      .TestName (TestName),
      .Seed     (3),
      .Width    (70),
      .Depth    (3000),
      .WantMacro(Macros)
  ) u_1rw_deep (
      .clk   (clk),
      .done_o(done[2])
  );

  tb_ram_1rw_check #(
      .TestName (TestName),
      .Seed     (4),
      .Width    (64),
      .Depth    (64),
      .WantMacro(1'b0)
  ) u_1rw_limit (
      .clk   (clk),
      .done_o(done[3])
  );

  // 1R1W: flops, fakeregfile_128x64 tiles 2x3 and 2x1
  tb_ram_1r1w_check #(
      .TestName (TestName),
      .Seed     (5),
      .Width    (12),
      .Depth    (20),
      .WantMacro(1'b0)
  ) u_1r1w_small (
      .clk   (clk),
      .done_o(done[4])
  );

  tb_ram_1r1w_check #(
      .TestName (TestName),
      .Seed     (6),
      .Width    (100),
      .Depth    (300),
      .WantMacro(Macros)
  ) u_1r1w_big (
      .clk   (clk),
      .done_o(done[5])
  );

  tb_ram_1r1w_check #(
      .TestName (TestName),
      .Seed     (7),
      .Width    (72),
      .Depth    (64),
      .WantMacro(Macros)
  ) u_1r1w_fifo (
      .clk   (clk),
      .done_o(done[6])
  );

  initial begin
    wait (&done);
    $display("PASS %s", TestName);
    $finish;
  end

  logic unused_rst_n;
  assign unused_rst_n = rst_n;

endmodule
