// Initialization sweep, block sweep end and wheel phase of sme_seq
`include "sme_assert.svh"

module sme_seq_ctrl
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_seq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // sweep of the three SA tables, one row a cycle after reset
    output logic                  init_write_o,
    output logic [SaRowWidth-1:0] init_row_o,

    // the block's sweep
    input  logic peer_done_i,
    output logic init_done_o,

    // wheel phase
    input  logic [1:0] phase_i,
    output logic [1:0] phase_o
);

  // ---------------------------------------------------------------------------
  // Initialization sweep
  // ---------------------------------------------------------------------------

  logic                  init_busy_q;
  logic [SaRowWidth-1:0] init_row_q;
  logic                  init_last;
  logic                  init_done_q;

  assign init_last = init_row_q == SaRowWidth'(NumSas - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_row_q  <= '0;
    end else if (init_busy_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_last) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  // The sweep's writes reach the master and replica tiles through their write trees. The first
  // op that can read a row after the sweep reads its tile SweepLandSlack cycles after the sweep
  // ends, so the trees must be no deeper than that for the sweep to take NumSas cycles.
  if (LandDelay > SweepLandSlack) begin : g_land_check
    $error("sme_seq_ctrl: the SA state write trees are deeper than the sweep allows");
  end

  // The block's sweep ends in this flop, which waits for the other units' sweeps as well. The
  // channels' ready then comes from a flop, not from the AND of four units in sme_top. The SA
  // table is the deepest in every build, so the others finish first and this costs no cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else if (peer_done_i && (init_last || !init_busy_q)) begin
      init_done_q <= 1'b1;
    end
  end

  assign init_write_o = init_busy_q;
  assign init_row_o   = init_row_q;
  assign init_done_o  = init_done_q;

  // ---------------------------------------------------------------------------
  // Wheel phase
  // ---------------------------------------------------------------------------

  // The wheel counts from the same reset, so a flop one step ahead holds the phase of this cycle,
  // and the slot logic starts from a flop rather than from an input port.
  logic [1:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_i + 2'd1;
    end
  end

  assign phase_o = phase_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `SME_ASSERT_KNOWN(InitDoneKnown, init_done_o)
  `SME_ASSERT_KNOWN(PeerDoneKnown, peer_done_i)
  `SME_ASSERT(PeerDoneHeld, peer_done_i |=> peer_done_i)
  `SME_ASSERT(InitAfterOwnSweep, init_done_o |-> !init_busy_q)
  `SME_ASSERT(SweepLandsInTime, LandDelay <= SweepLandSlack)
  `SME_ASSERT(InitAfterPeers, init_done_o |-> $past(peer_done_i))
  `SME_ASSERT(PhaseTracksWheel, phase_q == phase_i)

endmodule
