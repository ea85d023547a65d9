// Four-way minimum of the priority tree, for the proof flow
module sme_formal_group
  import sme_pkg::*;
(
    input cand_t [3:0] cand_i
);

  cand_t winner;

  sme_pri_group u_group (
      .cand_i  (cand_i),
      .winner_o(winner)
  );

  logic chosen;
  logic beaten;
  logic any_hit;

  always_comb begin
    chosen  = 1'b0;
    beaten  = 1'b0;
    any_hit = 1'b0;
    for (int unsigned i = 0; i < 4; i++) begin
      chosen  |= winner == cand_i[i];
      any_hit |= cand_i[i].hit;
      if (cand_i[i].hit && {cand_i[i].prio, cand_i[i].policy_id} < {winner.prio, winner.policy_id}) begin
        beaten = 1'b1;
      end
    end

    // the winner is one of the inputs, a hit whenever there is one, and no hit ranks before it
    assert (chosen);
    assert (winner.hit == any_hit);
    assert (!winner.hit || !beaten);
  end

endmodule
