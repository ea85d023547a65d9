// Unit test of sme_secded_enc and sme_secded_dec at the segment widths in use
module tb_sme_secded;

  localparam string TestName = "tb_sme_secded";
  localparam int unsigned WatchdogCycles = 20000;

  `include "tb_report.svh"
  `include "tb_clock.svh"

  localparam int unsigned Configs = 4;
  localparam int unsigned ConfigWidth[Configs] = '{32, 203, 212, 399};
  localparam int unsigned ConfigParity[Configs] = '{7, 9, 9, 10};
  localparam bit ConfigExhaustive[Configs] = '{1, 0, 0, 0};

  logic [Configs-1:0] done;

  for (genvar i = 0; i < Configs; i++) begin : g_config
    tb_secded_check #(
        .TestName         (TestName),
        .Seed             (i + 1),
        .DataWidth        (ConfigWidth[i]),
        .ParityWidth      (ConfigParity[i]),
        .ExhaustiveDoubles(ConfigExhaustive[i])
    ) u_check (
        .clk   (clk),
        .done_o(done[i])
    );
  end

  initial begin
    wait (&done);
    $display("PASS %s", TestName);
    $finish;
  end

  logic unused_rst_n;
  assign unused_rst_n = rst_n;

endmodule
