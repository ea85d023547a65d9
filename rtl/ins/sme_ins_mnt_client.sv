// Maintenance request register of one inserter client, one request in flight
`include "sme_assert.svh"

module sme_ins_mnt_client
  import sme_pkg::*;
(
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

  logic     mnt_valid_q;
  logic     mnt_wait_q;
  mnt_req_t mnt_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mnt_valid_q <= 1'b0;
      mnt_wait_q  <= 1'b0;
    end else begin
      if (issue_i) begin
        mnt_valid_q <= 1'b1;
      end else if (mnt_req_valid_o && mnt_req_ready_i) begin
        mnt_valid_q <= 1'b0;
        mnt_wait_q  <= 1'b1;
      end
      if (done_o) begin
        mnt_wait_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      mnt_req_q <= req_i;
    end
  end

  assign busy_o          = mnt_valid_q || mnt_wait_q;
  assign done_o          = mnt_wait_q && mnt_rsp_valid_i;
  assign mnt_req_valid_o = mnt_valid_q;
  assign mnt_req_o       = mnt_req_q;

  // assertions
  `SME_ASSERT_KNOWN(IssueKnown, issue_i)
  `SME_ASSERT(OneRequestOutstanding, !(mnt_valid_q && mnt_wait_q))
  `SME_ASSERT(RequestHeld, mnt_req_valid_o && !mnt_req_ready_i |=> mnt_req_valid_o && $stable
                           (mnt_req_o))
  `SME_ASSERT(IssueWhenFree, issue_i |-> !busy_o)

endmodule
