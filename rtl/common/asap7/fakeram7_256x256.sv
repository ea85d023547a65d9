// Simulation model of the ASAP7 fakeram7_256x256 macro
//
// The kit's Liberty gives 218 ps from clk to rd_out and 50 ps setup and hold on every input (its
// time unit is 1 ns, not the 1 ps of the cell libraries). We model rd_out as holding its value
// except after a read, and a write as leaving rd_out alone. The RAM wrappers rely on both.
`include "sme_assert.svh"

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] mem_q[256];
  logic [255:0] rd_q;

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_q[addr_in] <= wd_in;
      end else begin
        rd_q <= mem_q[addr_in];
      end
    end
  end

  assign rd_out = rd_q;

  `SME_CHECKS_START(clk)
  `SME_ASSERT_CLK(CeKnown, !$isunknown(ce_in), clk, checks_started)
  `SME_ASSERT_CLK(CtrlKnown, ce_in |-> !$isunknown({we_in, addr_in}), clk, checks_started)

endmodule
