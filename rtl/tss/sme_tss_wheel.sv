// Lookup wheel, channel credits and acceptance
//
// A free-running 2-bit phase counter opens phases 0 to 2 to lookups and keeps phase 3 for table
// maintenance. In an open phase a round robin picks ob or ib among the channels that are valid
// and hold a credit for their result queue. Credits start at the queue depth, are taken on
// acceptance and given back by a pulse for every result the action unit pops.
`include "sme_assert.svh"

module sme_tss_wheel
  import sme_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic     init_done_i,
    input  logic     ob_req_valid_i,
    output logic     ob_req_ready_o,
    input  sel_req_t ob_req_i,
    input  logic     ib_req_valid_i,
    output logic     ib_req_ready_o,
    input  sel_req_t ib_req_i,
    input  logic     ob_credit_i,
    input  logic     ib_credit_i,
    input  logic     epoch_i,

    output logic        [1:0] phase_o,
    output logic              accept_o,
    output key_t              accept_key_o,
    output lookup_ctx_t       accept_ctx_o
);

  localparam int unsigned CreditWidth = $clog2(ResultFifoDepth + 1);
  localparam int unsigned Ob = 0;
  localparam int unsigned Ib = 1;

  logic     [1:0]                  phase_q;
  logic                            open;

  logic     [1:0][CreditWidth-1:0] credit_q;
  logic     [1:0]                  credit_back;
  logic     [1:0]                  valid;
  logic     [1:0]                  request;
  logic     [1:0]                  grant;
  logic     [1:0]                  take;
  sel_req_t                        chosen;

  // phase counter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 2'd1;
    end
  end

  assign phase_o     = phase_q;
  assign open        = init_done_i && phase_q != 2'd3;

  // arbitration
  assign valid       = {ib_req_valid_i, ob_req_valid_i};
  assign credit_back = {ib_credit_i, ob_credit_i};

  for (genvar channel = 0; channel < 2; channel++) begin : g_request
    assign request[channel] = valid[channel] && credit_q[channel] != '0;
  end

  sme_rr_arb #(
      .N(2)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (request),
      .grant_o  (grant),
      .advance_i(open)
  );

  assign take           = open ? grant : 2'b00;
  assign ob_req_ready_o = take[Ob];
  assign ib_req_ready_o = take[Ib];
  assign accept_o       = |take;

  // credits
  for (genvar channel = 0; channel < 2; channel++) begin : g_credit
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q[channel] <= CreditWidth'(ResultFifoDepth);
      end else if (take[channel] && !credit_back[channel]) begin
        credit_q[channel] <= credit_q[channel] - 1'b1;
      end else if (credit_back[channel] && !take[channel]) begin
        credit_q[channel] <= credit_q[channel] + 1'b1;
      end
    end

    `SME_ASSERT(CreditNoOverflow,
                credit_back[channel] && !take[channel] |-> credit_q[channel] < CreditWidth'(ResultFifoDepth))
  end

  // key and context of the accepted lookup
  assign chosen = take[Ib] ? ib_req_i : ob_req_i;

  always_comb begin
    accept_key_o          = '0;
    accept_key_o.dir      = take[Ib] ? DIR_IN : DIR_OUT;
    accept_key_o.vrf      = chosen.vrf;
    accept_key_o.family   = chosen.family;
    accept_key_o.src_addr = chosen.src_addr;
    accept_key_o.dst_addr = chosen.dst_addr;
    accept_key_o.proto    = chosen.proto;
    accept_key_o.src_port = chosen.src_port;
    accept_key_o.dst_port = chosen.dst_port;
  end

  // The outbound channel carries no owner, so its fields are zeroed here.
  always_comb begin
    accept_ctx_o             = '0;
    accept_ctx_o.dir         = accept_key_o.dir;
    accept_ctx_o.tag         = chosen.tag;
    accept_ctx_o.epoch       = epoch_i;
    accept_ctx_o.length      = chosen.length;
    accept_ctx_o.owner_valid = take[Ib] && chosen.owner_valid;
    accept_ctx_o.owner       = take[Ib] ? chosen.owner : '0;
    accept_ctx_o.ecc_error   = 1'b0;
  end

  `SME_ASSERT_KNOWN(ValidKnown, valid)
  `SME_ASSERT_KNOWN(CreditKnown, credit_back)
  `SME_ASSERT(TakeOneHot, $onehot0(take))
  `SME_ASSERT(NoAcceptInPhase3, phase_q == 2'd3 |-> !accept_o)
  `SME_ASSERT(TakeHasCredit, take[Ob] |-> credit_q[Ob] != '0)
  `SME_ASSERT(TakeHasCreditIb, take[Ib] |-> credit_q[Ib] != '0)
  `SME_ASSERT_KNOWN(AcceptPayloadKnown, accept_o ? {accept_key_o, accept_ctx_o} : '0)

endmodule
