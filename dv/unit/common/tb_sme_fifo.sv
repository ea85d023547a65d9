// Unit test of sme_fifo and sme_fifo_ram in several sizes
module tb_sme_fifo;

  localparam string TestName = "tb_sme_fifo";
  localparam int unsigned WatchdogCycles = 60000;

  `include "tb_report.svh"
  `include "tb_clock.svh"

  localparam int unsigned Configs = 8;
  localparam int unsigned ConfigWidth[Configs] = '{8, 8, 16, 32, 8, 16, 40, 100};
  localparam int unsigned ConfigDepth[Configs] = '{1, 2, 3, 8, 2, 5, 64, 64};
  localparam bit ConfigRam[Configs] = '{0, 0, 0, 0, 1, 1, 1, 1};

  logic [Configs-1:0] done;

  for (genvar i = 0; i < Configs; i++) begin : g_config
    tb_fifo_check #(
        .TestName(TestName),
        .Seed    (i + 1),
        .Width   (ConfigWidth[i]),
        .Depth   (ConfigDepth[i]),
        .Ram     (ConfigRam[i])
    ) u_check (
        .clk   (clk),
        .rst_n (rst_n),
        .done_o(done[i])
    );
  end

  initial begin
    wait (&done);
    $display("PASS %s", TestName);
    $finish;
  end

endmodule
