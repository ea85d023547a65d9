// Unit test of sme_ram_1r1w_groups and sme_ram_1rw_groups, with and without macros
module tb_sme_ram_groups;

  localparam string TestName = "tb_sme_ram_groups";
  localparam int unsigned WatchdogCycles = 200000;

`ifdef SME_ASAP7_MACROS
  localparam bit Macros = 1'b1;
`else
  localparam bit Macros = 1'b0;
`endif

  `include "tb_report.svh"
  `include "tb_clock.svh"

  logic [6:0] done;

  // 32 tile rows in 8 groups, two tree levels
  tb_ram_groups_check #(
      .TestName    (TestName),
      .Seed        (1),
      .Width       (70),
      .Depth       (4096),
      .GroupRows   (4),
      .ReadLatency (3),
      .WriteLatency(2),
      .WantMacro   (Macros)
  ) u_1r1w_eight (
      .clk   (clk),
      .rst_n (rst_n),
      .done_o(done[0])
  );

  // 64 tile rows in 32 groups, three tree levels
  tb_ram_groups_check #(
      .TestName    (TestName),
      .Seed        (2),
      .Width       (40),
      .Depth       (8192),
      .GroupRows   (2),
      .ReadLatency (3),
      .WriteLatency(3),
      .WantMacro   (Macros)
  ) u_1r1w_deep (
      .clk   (clk),
      .rst_n (rst_n),
      .done_o(done[1])
  );

  // one group of flops, read as grouped
  tb_ram_groups_check #(
      .TestName    (TestName),
      .Seed        (3),
      .Width       (20),
      .Depth       (16),
      .GroupRows   (4),
      .ReadLatency (3),
      .WriteLatency(0),
      .WantMacro   (1'b0)
  ) u_1r1w_small (
      .clk   (clk),
      .rst_n (rst_n),
      .done_o(done[2])
  );

  // two tile rows in one group, flat
  tb_ram_groups_check #(
      .TestName    (TestName),
      .Seed        (4),
      .Width       (100),
      .Depth       (256),
      .GroupRows   (2),
      .ReadLatency (1),
      .WriteLatency(0),
      .WantMacro   (Macros)
  ) u_1r1w_flat (
      .clk   (clk),
      .rst_n (rst_n),
      .done_o(done[3])
  );

  // 1RW: fakeram7_2048x39 tiles in 2 groups, fakeram7_256x256 tiles in 16
  tb_ram_groups_check #(
      .TestName    (TestName),
      .Seed        (5),
      .SinglePort  (1'b1),
      .Width       (300),
      .Depth       (4096),
      .GroupRows   (1),
      .ReadLatency (3),
      .WriteLatency(1),
      .WantMacro   (Macros)
  ) u_1rw_deep (
      .clk   (clk),
      .rst_n (rst_n),
      .done_o(done[4])
  );

  tb_ram_groups_check #(
      .TestName    (TestName),
      .Seed        (6),
      .SinglePort  (1'b1),
      .Width       (512),
      .Depth       (4096),
      .GroupRows   (1),
      .ReadLatency (4),
      .WriteLatency(2),
      .WantMacro   (Macros)
  ) u_1rw_wide (
      .clk   (clk),
      .rst_n (rst_n),
      .done_o(done[5])
  );

  tb_ram_groups_check #(
      .TestName    (TestName),
      .Seed        (7),
      .SinglePort  (1'b1),
      .Width       (64),
      .Depth       (64),
      .GroupRows   (1),
      .ReadLatency (1),
      .WriteLatency(0),
      .WantMacro   (1'b0)
  ) u_1rw_flops (
      .clk   (clk),
      .rst_n (rst_n),
      .done_o(done[6])
  );

  initial begin
    wait (&done);
    $display("PASS %s", TestName);
    $finish;
  end

endmodule
