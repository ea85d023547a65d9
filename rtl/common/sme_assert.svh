// Assertion macros for every sme_ module
`ifndef SME_ASSERT_SVH
`define SME_ASSERT_SVH

`ifndef SYNTHESIS

`define SME_ASSERT_CLK(name, prop, clk, rst_n) \
  name : assert property (@(posedge (clk)) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed", `"name`");

`define SME_ASSERT(name, prop) `SME_ASSERT_CLK(name, prop, clk_i, rst_ni)

`define SME_ASSERT_KNOWN(name, sig) `SME_ASSERT(name, !$isunknown(sig))

// For checks in modules without a reset, pass checks_started as their rst_n. An asynchronous
// reset held low from time 0 takes effect only at the first clock edge in simulation, so the
// inputs of such a module can be random until then.
`define SME_CHECKS_START(clk) \
  logic checks_started; \
  initial checks_started = 1'b0; \
  always @(posedge (clk)) checks_started <= 1'b1;

`else

`define SME_ASSERT_CLK(name, prop, clk, rst_n)
`define SME_ASSERT(name, prop)
`define SME_ASSERT_KNOWN(name, sig)
`define SME_CHECKS_START(clk)

`endif

// The proof flow reads only a clocked property of one expression, so under FORMAL the property
// must be a plain expression (no implication or sequence). Simulation checks it like an assertion.
`ifdef FORMAL
`define SME_ASSUME(name, prop) \
  name : assume property (@(posedge clk_i) !rst_ni || (prop));
`elsif SYNTHESIS
`define SME_ASSUME(name, prop)
`else
`define SME_ASSUME(name, prop) \
  name : assume property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("assumption %s failed", `"name`");
`endif

`endif
