// Lifetime event port of the SA update pipeline
//
// The op in the compute stage hands over the events it owes, and the write stage offers the first
// of them (soft before hard before exhausted) from its own flops. sme_seq_update applies the
// queue's answer to the row and queues the row for an event op when more is owed or the event
// gave way, so no port of this part depends on that answer.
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

    // offered event, whether more is owed, and the row owing it
    output event_set_t                  post_o,
    output logic                        more_o,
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
  assign post_o      = post;
  assign more_o      = |post && |(owed_q & ~post);
  assign again_row_o = owed_index_q;

  `SME_ASSERT_KNOWN(EvtValidKnown, evt_valid_o)
  `SME_ASSERT(EvtKnown, evt_valid_o |-> !$isunknown({evt_o, more_o}))
  `SME_ASSERT(OneEventPosted, $onehot0(post))

endmodule
