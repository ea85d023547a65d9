// Unit test of sme_rr_arb for several requester counts
module tb_sme_rr_arb;

  localparam string TestName = "tb_sme_rr_arb";
  localparam int unsigned WatchdogCycles = 20000;

  `include "tb_report.svh"
  `include "tb_clock.svh"

  localparam int unsigned Configs = 5;
  localparam int unsigned ConfigN[Configs] = '{1, 2, 3, 5, 16};

  logic [Configs-1:0] done;

  for (genvar i = 0; i < Configs; i++) begin : g_config
    tb_rr_arb_check #(
        .TestName(TestName),
        .Seed    (i + 1),
        .N       (ConfigN[i])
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
