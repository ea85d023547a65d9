// Epoch tags and drain tracking of sme_pri, for the proof flow
module sme_formal_epoch
  import sme_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           accept_i,
    input logic                           flip_i,
    input lookup_ctx_t                    cand_ctx_i,
    input logic                           pick_i
);

  localparam int unsigned DrainStages = ActionReadStage;
  localparam int unsigned AgeWidth = $clog2(DrainStages + 1);

  logic        cand_valid;
  logic        best_valid;
  best_t       best;
  lookup_ctx_t best_ctx;
  logic        epoch;
  logic        drained;

  sme_pri u_pri (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cand_valid_i(cand_valid),
      .cand_i      ('0),
      .cand_ctx_i  (cand_ctx_i),
      .best_valid_o(best_valid),
      .best_o      (best),
      .best_ctx_o  (best_ctx),
      .accept_i    (accept_i),
      .epoch_o     (epoch),
      .flip_i      (flip_i),
      .drained_o   (drained)
  );

  // The candidates play no part in the epoch, so they are tied off. The tree has a proof of its own.

  // Reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // The classifier pipeline in front of sme_pri: a lookup accepted with the current epoch
  // reaches the tree TssLatency cycles later, carrying that epoch. The inserter flips only when
  // drained. Both are asserted in simulation on the driving side.
  logic [TssLatency-1:0] accept_q;
  logic [TssLatency-1:0] accept_epoch_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q       <= '0;
      accept_epoch_q <= '0;
    end else begin
      accept_q       <= {accept_q[TssLatency-2:0], accept_i};
      accept_epoch_q <= {accept_epoch_q[TssLatency-2:0], epoch};
    end
  end

  assign cand_valid = accept_q[TssLatency-1];
  always_comb assume (!cand_valid || cand_ctx_i.epoch == accept_epoch_q[TssLatency-1]);
  always_comb assume (!flip_i || drained);
  always_comb assume (rst_ni || !accept_i);

  // One accepted lookup picked at random is followed until its action read
  logic                tracking_q;
  logic                tracked_epoch_q;
  logic [AgeWidth-1:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q      <= 1'b0;
      tracked_epoch_q <= 1'b0;
      age_q           <= '0;
    end else if (!tracking_q) begin
      if (accept_i && pick_i) begin
        tracking_q      <= 1'b1;
        tracked_epoch_q <= epoch;
        age_q           <= AgeWidth'(1);
      end
    end else if (32'(age_q) == DrainStages) begin
      tracking_q <= 1'b0;
    end else begin
      age_q <= age_q + 1'b1;
    end
  end

  // Every lookup that reaches the tree output was accepted BestStage cycles before
  logic [BestStage-1:0] best_due_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) best_due_q <= '0;
    else best_due_q <= {best_due_q[BestStage-2:0], accept_i};
  end

  // A commit completes after its flip, so every lookup accepted after that carries the new epoch
  logic expected_epoch_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) expected_epoch_q <= 1'b0;
    else expected_epoch_q <= expected_epoch_q ^ flip_i;
  end

  // Properties
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // in flight, the old epoch is never reported drained, so retire cannot touch its fields
      assert (!tracking_q || epoch == tracked_epoch_q || !drained);
      // the lookup is answered from the epoch it was accepted in, BestStage cycles later
      assert (!(tracking_q && 32'(age_q) == BestStage) || (best_valid && best_ctx.epoch == tracked_epoch_q));
      assert (best_valid == best_due_q[BestStage-1]);
      // the epoch moves on the flip and on nothing else
      assert (epoch == expected_epoch_q);
    end
  end

endmodule
