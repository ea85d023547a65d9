// Event merge: limit events and error log events share the event input of the queue
//
// The SA side cannot hold a limit event, so it has the cycle by default, and the log takes any
// cycle without one. A log event that loses a round gets the next cycle, and the limit event of
// that cycle gives way. The turn is chosen a cycle ahead, so the answers to both sources come
// from flops here and in the queue, never from the offers of the same cycle.
`include "sme_assert.svh"

module sme_ecc_evt_merge
  import sme_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // limit events from sme_seq
    input  logic limit_valid_i,
    input  evt_t limit_evt_i,
    output logic limit_ready_o,

    // error log events, held until they go
    input  logic log_valid_i,
    input  evt_t log_evt_i,
    output logic log_turn_o,

    // to the completion and event queue
    output logic evt_valid_o,
    output evt_t evt_o,
    input  logic room_i
);

  logic log_goes;
  logic log_waits;
  logic limit_lost;
  logic log_turn_q;

  // The log works out log_goes for itself from log_turn_o and the limit offer, because a grant
  // from here would pass from one input port to an output port.
  assign log_goes   = log_valid_i && (log_turn_q || !limit_valid_i);
  assign log_waits  = log_valid_i && !log_goes;
  assign limit_lost = limit_valid_i && log_turn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_turn_q <= 1'b0;
    end else begin
      log_turn_q <= log_waits;
    end
  end

  assign evt_valid_o   = limit_valid_i || log_valid_i;
  assign evt_o         = log_goes ? log_evt_i : limit_evt_i;
  assign limit_ready_o = room_i && !log_turn_q;
  assign log_turn_o    = log_turn_q;

  `SME_ASSERT_KNOWN(ValidKnown, {limit_valid_i, log_valid_i})
  `SME_ASSERT(TurnOnlyWithLogEvent, log_turn_q |-> log_valid_i)
  `SME_ASSERT(LogWaitsOneRound, log_waits |=> log_goes)
  `SME_ASSERT(LimitLosesOnlyOnTurn, limit_lost |-> log_goes && !limit_ready_o)
  `SME_ASSERT(OneSourceGoes, evt_valid_o |-> log_goes != (limit_valid_i && !limit_lost))

endmodule
