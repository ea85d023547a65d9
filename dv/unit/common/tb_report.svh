// Verdict helpers for the unit testbenches, which declare TestName first
task automatic fail(input string reason);
  $display("FAIL %s: %s", TestName, reason);
  $fatal(1, "%s", reason);
endtask

task automatic check(input bit condition, input string reason);
  if (!condition) begin
    fail(reason);
  end
endtask
