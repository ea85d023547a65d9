// Maintenance request register of one inserter client
//
// A client issues a request whenever the register is free, and several can be outstanding at the
// port. Responses come back in order, so done_o marks the response of the oldest one. A client
// that waits for each response before it issues again sees one request in flight, as before.
`include "sme_assert.svh"

module sme_ins_mnt_client
  import sme_pkg::*;
#(
    parameter int unsigned Outstanding = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // client side
    input  logic     issue_i,
    input  mnt_req_t req_i,
    output logic     busy_o,
    output logic     done_o,

    // table maintenance port
    output logic     mnt_req_valid_o,
    input  logic     mnt_req_ready_i,
    output mnt_req_t mnt_req_o,
    input  logic     mnt_rsp_valid_i
);

  localparam int unsigned CountWidth = $clog2(Outstanding + 1);

  logic                      mnt_valid_q;
  logic     [CountWidth-1:0] mnt_wait_q;
  mnt_req_t                  mnt_req_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mnt_valid_q <= 1'b0;
      mnt_wait_q  <= '0;
    end else begin
      if (issue_i) begin
        mnt_valid_q <= 1'b1;
      end else if (mnt_req_valid_o && mnt_req_ready_i) begin
        mnt_valid_q <= 1'b0;
      end
      mnt_wait_q <= mnt_wait_q + CountWidth'(mnt_req_valid_o && mnt_req_ready_i) -
                    CountWidth'(done_o);
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      mnt_req_q <= req_i;
    end
  end

  assign busy_o          = mnt_valid_q || mnt_wait_q != '0;
  assign done_o          = mnt_wait_q != '0 && mnt_rsp_valid_i;
  assign mnt_req_valid_o = mnt_valid_q;
  assign mnt_req_o       = mnt_req_q;

  // assertions
  `SME_ASSERT_KNOWN(IssueKnown, issue_i)
  `SME_ASSERT(OutstandingBound, 32'(mnt_wait_q) + 32'(mnt_valid_q) <= Outstanding)
  `SME_ASSERT(RequestHeld, mnt_req_valid_o && !mnt_req_ready_i |=> mnt_req_valid_o && $stable
                           (mnt_req_o))
  `SME_ASSERT(IssueWhenFree, issue_i |-> !mnt_valid_q && 32'(mnt_wait_q) < Outstanding)

endmodule
