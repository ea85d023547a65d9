// Lifetime event port of the SA update pipeline
//
// The op in the compute stage hands over the events it owes, and the write stage posts the first
// of them (soft before hard before exhausted). When the event is taken and more are owed, or the
// event gave way at the event merge, the row goes back to the pipeline for an event op.
`include "sme_assert.svh"

module sme_seq_event
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_seq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // events owed by the op in the compute stage
    input logic                        compute_valid_i,
    input event_set_t                  owed_i,
    input logic       [SaRowWidth-1:0] owed_index_i,
    input logic       [SaGenWidth-1:0] owed_gen_i,

    // event port, at the write stage
    output logic evt_valid_o,
    output evt_t evt_o,
    input  logic evt_taken_i,
    input  logic evt_lost_i,

    // what the write stage's row records, and the row owing more
    output event_set_t                  reported_o,
    output logic                        again_o,
    output logic       [SaRowWidth-1:0] again_row_o
);

  // the choice waits for the write stage, off the compute loop
  logic                        owed_valid_q;
  event_set_t                  owed_q;
  logic       [SaRowWidth-1:0] owed_index_q;
  logic       [SaGenWidth-1:0] owed_gen_q;
  event_set_t                  post;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_valid_q <= 1'b0;
    end else begin
      owed_valid_q <= compute_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (compute_valid_i) begin
      owed_q       <= owed_i;
      owed_index_q <= owed_index_i;
      owed_gen_q   <= owed_gen_i;
    end
  end

  // soft before hard before exhaustion, the order in which they are normally crossed
  always_comb begin
    post = '0;
    for (int unsigned kind = 0; kind < NumLimitEvents; kind++) begin
      post[kind] = owed_valid_q && owed_q[kind] && !(|post);
    end
  end

  always_comb begin
    evt_o = '0;
    evt_o.kind    = post[EventSoft] ? EVENT_SA_SOFT_LIMIT :
                    post[EventHard] ? EVENT_SA_HARD_LIMIT : EVENT_SA_SEQ_EXHAUSTED;
    evt_o.data[0] = 32'({SaIndexWidth'(owed_index_q), owed_gen_q});
  end

  assign evt_valid_o = |post;
  assign reported_o  = evt_taken_i ? post : '0;

  // A taken event asks for the next one, and an event that gave way to an error log event asks
  // for itself again, because it was neither queued nor dropped. After a refusal the rest waits
  // for the row's next op or scrub visit, so a full queue is not asked again every few cycles.
  assign again_o     = (evt_taken_i && |(owed_q & ~post)) || evt_lost_i;
  assign again_row_o = owed_index_q;

  `SME_ASSERT_KNOWN(EvtValidKnown, evt_valid_o)
  `SME_ASSERT(EvtKnown, evt_valid_o |-> !$isunknown({evt_o, evt_taken_i}))
  `SME_ASSERT(OneEventPosted, $onehot0(post))
  `SME_ASSERT(TakenOnlyWhenPosted, evt_taken_i |-> evt_valid_o)
  `SME_ASSERT(LostOnlyWhenPosted, evt_lost_i |-> evt_valid_o && !evt_taken_i)

endmodule
