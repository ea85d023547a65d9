// Unit test of sme_ram_pingpong, small and large enough for macros
module tb_sme_ram_pingpong;

  localparam string TestName = "tb_sme_ram_pingpong";
  localparam int unsigned WatchdogCycles = 40000;

  `include "tb_report.svh"
  `include "tb_clock.svh"

  logic [1:0] done;

  tb_pingpong_check #(
      .TestName(TestName),
      .Seed    (1),
      .Width   (24),
      .Depth   (16)
  ) u_small (
      .clk   (clk),
      .rst_n (rst_n),
      .done_o(done[0])
  );

  tb_pingpong_check #(
      .TestName(TestName),
      .Seed    (2),
      .Width   (200),
      .Depth   (512)
  ) u_large (
      .clk   (clk),
      .rst_n (rst_n),
      .done_o(done[1])
  );

  initial begin
    wait (&done);
    $display("PASS %s", TestName);
    $finish;
  end

endmodule
