// Event merge: several event sources share the one event input of sme_csr
//
// A round robin picks one valid source per cycle and passes its event straight through, so the
// queue's taken answer reaches that source in the same cycle. A source that loses the round gets
// neither a grant nor taken. The SA side then raises its event again later, as for a dropped
// one, and the error log holds its event until it is granted.
`include "sme_assert.svh"

module sme_ecc_evt_merge
  import sme_pkg::*;
#(
    parameter int unsigned NumSources = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // sources
    input  logic [NumSources-1:0] src_valid_i,
    input  evt_t [NumSources-1:0] src_evt_i,
    output logic [NumSources-1:0] src_grant_o,
    output logic [NumSources-1:0] src_taken_o,

    // to the completion and event queue
    output logic evt_valid_o,
    output evt_t evt_o,
    input  logic evt_taken_i
);

  logic [NumSources-1:0] grant;

  sme_rr_arb #(
      .N(NumSources)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (src_valid_i),
      .grant_o  (grant),
      .advance_i(1'b1)
  );

  always_comb begin
    evt_o = '0;
    for (int unsigned source = 0; source < NumSources; source++) begin
      if (grant[source]) begin
        evt_o = src_evt_i[source];
      end
    end
  end

  assign evt_valid_o = |grant;
  assign src_grant_o = grant;
  assign src_taken_o = evt_taken_i ? grant : '0;

  `SME_ASSERT_KNOWN(ValidKnown, src_valid_i)
  `SME_ASSERT(TakenOnlyWhenValid, evt_taken_i |-> evt_valid_o)

endmodule
