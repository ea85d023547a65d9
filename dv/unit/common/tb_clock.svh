// Clock, reset and cycle watchdog for a testbench top, which declares TestName and WatchdogCycles
logic clk;
logic rst_n;

initial begin
  clk = 1'b0;
  forever #5 clk = ~clk;
end

initial begin
  rst_n = 1'b0;
  repeat (3) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
end

initial begin
  repeat (WatchdogCycles) @(posedge clk);
  fail($sformatf("watchdog expired after %0d cycles", WatchdogCycles));
end
