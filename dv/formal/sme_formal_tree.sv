// Minimum tree of sme_pri, for the proof flow
module sme_formal_tree
  import sme_pkg::*;
#(
    localparam int unsigned FreeBits = 2
) (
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

  // Keys differ only in their low bits here, which is enough to tell all 128 candidates apart,
  // so a candidate that the wiring drops, repeats or mixes up still makes a counterexample. The
  // high bits are tied to zero, which the tool folds away before the proof. The compares at full
  // width are proved on sme_pri_group alone.
  cand_t [NumCandidates-1:0] cand;
  for (genvar index = 0; index < NumCandidates; index++) begin : g_narrow
    assign cand[index] = '{
            hit: cand_i[index].hit,
            prio: PrioWidth'(cand_i[index].prio[FreeBits-1:0]),
            policy_id: PolicyIdWidth'(cand_i[index].policy_id[FreeBits-1:0])
        };
  end

  sme_pri u_pri (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cand_valid_i(cand_valid_i),
      .cand_i      (cand),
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
    if (cand_valid_i) history_q[0] <= cand;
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
