// Commit queue, commit answers and ENGINE_SYNC state
`include "sme_assert.svh"

module sme_seq_commit
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_seq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input logic sync_i,

    // channel
    input  logic        commit_req_valid_i,
    output logic        commit_req_ready_o,
    input  commit_req_t commit_req_i,
    output logic        commit_rsp_valid_o,
    input  logic        commit_rsp_ready_i,
    output commit_rsp_t commit_rsp_o,

    // update pipeline
    output logic          head_valid_o,
    output commit_entry_t head_o,
    input  logic          pop_i,
    input  logic          done_i,
    input  commit_rsp_t   done_rsp_i
);

  localparam int unsigned QueueDepth = 16;
  localparam int unsigned AnswerDepth = 32;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned CreditWidth = $clog2(AnswerDepth + 1);

  logic                                synced_q;
  logic          [    CreditWidth-1:0] credit_q;
  logic                                queue_room;
  logic                                accept;
  logic                                answer_pop;
  logic                                answer_room;
  logic          [QueueCountWidth-1:0] queue_count;
  logic          [    CreditWidth-1:0] answer_count;
  commit_entry_t                       entry;

  // ENGINE_SYNC seen since the reset, stamped on every commit as it is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      synced_q <= 1'b0;
    end else if (sync_i) begin
      synced_q <= 1'b1;
    end
  end

  // A credit stands for one free answer entry, held from acceptance until the answer is popped,
  // so an answer always finds room.
  assign commit_req_ready_o = init_done_i && queue_room && credit_q != '0;
  assign accept             = commit_req_valid_i && commit_req_ready_o;
  assign answer_pop         = commit_rsp_valid_o && commit_rsp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditWidth'(AnswerDepth);
    end else if (accept && !answer_pop) begin
      credit_q <= credit_q - 1'b1;
    end else if (answer_pop && !accept) begin
      credit_q <= credit_q + 1'b1;
    end
  end

  assign entry = '{req: commit_req_i, synced: synced_q};

  sme_fifo #(
      .Width($bits(commit_entry_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(accept),
      .push_ready_o(queue_room),
      .push_data_i (entry),
      .pop_valid_o (head_valid_o),
      .pop_ready_i (pop_i),
      .pop_data_o  (head_o),
      .count_o     (queue_count)
  );

  sme_fifo #(
      .Width($bits(commit_rsp_t)),
      .Depth(AnswerDepth)
  ) u_answers (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(done_i),
      .push_ready_o(answer_room),
      .push_data_i (done_rsp_i),
      .pop_valid_o (commit_rsp_valid_o),
      .pop_ready_i (commit_rsp_ready_i),
      .pop_data_o  (commit_rsp_o),
      .count_o     (answer_count)
  );

  `SME_ASSERT_KNOWN(ReqValidKnown, commit_req_valid_i)
  `SME_ASSERT_KNOWN(RspReadyKnown, commit_rsp_ready_i)
  `SME_ASSERT(ReqKnown, commit_req_valid_i |-> !$isunknown(commit_req_i))
  `SME_ASSERT(ReqHeld, commit_req_valid_i && !commit_req_ready_o |=> commit_req_valid_i && $stable
                       (commit_req_i))
  `SME_ASSERT(RspHeld, commit_rsp_valid_o && !commit_rsp_ready_i |=> commit_rsp_valid_o && $stable
                       (commit_rsp_o))
  `SME_ASSERT(PopOnlyHead, pop_i |-> head_valid_o)
  `SME_ASSERT(AnswerFindsRoom, done_i |-> answer_room)
  `SME_ASSERT(QueueBound, 32'(queue_count) <= QueueDepth)
  `SME_ASSERT(CreditBound, 32'(credit_q) <= AnswerDepth)
  `SME_ASSERT(CreditsCover, 32'(credit_q) + 32'(answer_count) + 32'(queue_count) <= AnswerDepth)

endmodule
