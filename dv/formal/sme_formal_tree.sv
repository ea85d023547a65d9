// Minimum tree of sme_pri, for the proof flow
`include "sme_assert.svh"

module sme_formal_tree
  import sme_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            cand_valid_i,
    input cand_t       [NumCandidates-1:0] cand_i
);

  logic        best_valid;
  best_t       best;
  lookup_ctx_t best_ctx;
  logic        epoch;
  logic        drained;

  sme_pri u_pri (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cand_valid_i(cand_valid_i),
      .cand_i      (cand_i),
      .cand_ctx_i  ('0),
      .best_valid_o(best_valid),
      .best_o      (best),
      .best_ctx_o  (best_ctx),
      .accept_i    (1'b0),
      .epoch_o     (epoch),
      .flip_i      (1'b0),
      .drained_o   (drained)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // The first-match answer is the hit of lowest (prio, policy_id), or no hit. The candidates
  // of one lookup are kept until its answer leaves the tree.
  cand_t [PriLatency-1:0][NumCandidates-1:0] history_q;
  logic  [PriLatency-1:0]                    valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[PriLatency-2:0], cand_valid_i};
  end

  always_ff @(posedge clk_i) begin
    if (cand_valid_i) history_q[0] <= cand_i;
    for (int unsigned stage = 1; stage < PriLatency; stage++) begin
      if (valid_q[stage-1]) history_q[stage] <= history_q[stage-1];
    end
  end

  logic any_hit;
  logic best_seen;
  logic beaten;
  always_comb begin
    any_hit   = 1'b0;
    best_seen = 1'b0;
    beaten    = 1'b0;
    for (int unsigned i = 0; i < NumCandidates; i++) begin
      if (history_q[PriLatency-1][i].hit) begin
        any_hit = 1'b1;
        if ({history_q[PriLatency-1][i].prio, history_q[PriLatency-1][i].policy_id} ==
            {best.prio, best.policy_id}) begin
          best_seen = 1'b1;
        end
        if ({history_q[PriLatency-1][i].prio, history_q[PriLatency-1][i].policy_id} <
            {best.prio, best.policy_id}) begin
          beaten = 1'b1;
        end
      end
    end
  end

  // Properties
  always_ff @(posedge clk_i) begin
    if (rst_ni && valid_q[PriLatency-1]) begin
      assert (best_valid);
      assert (best.found == any_hit);
      assert (!best.found || (best_seen && !beaten));
    end
  end

endmodule
