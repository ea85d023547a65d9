// Event merge: several event sources share the one event input of sme_csr
//
// The lowest valid source wins and its event passes straight through, so the queue's taken answer
// reaches it in the same cycle. Source 0 is the SA side, which cannot hold an event, so it always
// goes ahead and its event is either queued or counted as dropped in its own cycle. The other
// sources hold their events until granted, which is in a cycle with no lower source valid.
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

  always_comb begin
    grant = '0;
    evt_o = '0;
    for (int unsigned source = 0; source < NumSources; source++) begin
      if (src_valid_i[source] && grant == '0) begin
        grant[source] = 1'b1;
        evt_o         = src_evt_i[source];
      end
    end
  end

  assign evt_valid_o = |grant;
  assign src_grant_o = grant;
  assign src_taken_o = evt_taken_i ? grant : '0;

  `SME_ASSERT_KNOWN(ValidKnown, src_valid_i)
  `SME_ASSERT(TakenOnlyWhenValid, evt_taken_i |-> evt_valid_o)
  `SME_ASSERT(FirstSourceNeverWaits, src_valid_i[0] |-> grant[0])
  `SME_ASSERT(OneGrant, $onehot0(grant))

endmodule
