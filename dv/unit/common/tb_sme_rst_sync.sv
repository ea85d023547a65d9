// Unit test of sme_rst_sync: asynchronous assertion, release on the second edge
module tb_sme_rst_sync;

  localparam string TestName = "tb_sme_rst_sync";
  localparam int unsigned WatchdogCycles = 5000;
  localparam int unsigned Seed = 1;
  localparam int unsigned Rounds = 200;

  `include "tb_report.svh"

  logic clk;
  logic rst_n;
  logic rst_sync_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    fail($sformatf("watchdog expired after %0d cycles", WatchdogCycles));
  end

  sme_rst_sync u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  initial begin
    void'($urandom(Seed));
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    #1;
    check(rst_sync_n === 1'b0, "output not low at the start of reset");
    repeat (3) @(posedge clk);

    for (int unsigned round = 0; round < Rounds; round++) begin
      // Release between edges, at a random point of the cycle
      @(posedge clk);
      repeat ($urandom_range(1, 8)) #1;
      rst_n = 1'b1;
      @(posedge clk);
      #1;
      check(rst_sync_n === 1'b0, $sformatf("round %0d: released after one edge", round));
      @(posedge clk);
      #1;
      check(rst_sync_n === 1'b1, $sformatf("round %0d: not released after two edges", round));

      // Run for a while, then assert between edges
      repeat ($urandom_range(0, 5)) @(posedge clk);
      @(posedge clk);
      repeat ($urandom_range(1, 4)) #1;
      rst_n = 1'b0;
      #1;
      check(rst_sync_n === 1'b0, $sformatf("round %0d: assertion waited for the clock", round));

      // Sometimes a pulse shorter than a cycle, which must still give a full reset
      if ($urandom_range(1) == 1) begin
        repeat ($urandom_range(1, 3)) #1;
        rst_n = 1'b1;
        check(rst_sync_n === 1'b0, $sformatf("round %0d: short pulse did not hold", round));
        @(posedge clk);
        #1;
        check(rst_sync_n === 1'b0, $sformatf("round %0d: short pulse released early", round));
        @(posedge clk);
        #1;
        check(rst_sync_n === 1'b1, $sformatf("round %0d: short pulse not released", round));
        rst_n = 1'b0;
        #1;
        check(rst_sync_n === 1'b0, $sformatf("round %0d: second assertion missed", round));
      end

      @(posedge clk);
      #1;
      check(rst_sync_n === 1'b0, $sformatf("round %0d: output rose during reset", round));
    end

    $display("PASS %s", TestName);
    $finish;
  end

endmodule
