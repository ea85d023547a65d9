// Commit and SA command answers of the update pipeline, held until the writes have landed
//
// The master and the replica take LandDelay cycles from the write stage to their tiles, so a
// commit is answered that much later and a command in the cycle after. A check accepted after a
// commit's answer then reads the new row.
`include "sme_assert.svh"

module sme_seq_answer
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_seq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // write stage
    input upd_op_t        write_op_i,
    input commit_status_e commit_status_i,
    input sa_state_t      written_state_i,
    input logic           written_bad_i,

    // answers
    output logic        commit_done_o,
    output commit_rsp_t commit_rsp_o,
    output logic        command_done_o,
    output sa_op_rsp_t  command_rsp_o
);

  logic                          commit_write;
  logic                          command_write;
  logic                          commit_landed;
  logic                          command_landed;
  logic           [TagWidth-1:0] commit_landed_tag;
  commit_status_e                commit_landed_status;

  assign commit_write  = write_op_i.valid && write_op_i.kind == UPD_COMMIT;
  assign command_write = write_op_i.valid && write_op_i.kind == UPD_COMMAND;

  // landing delay
  if (LandDelay == 0) begin : g_landed_now
    assign commit_landed        = commit_write;
    assign command_landed       = command_write;
    assign commit_landed_tag    = write_op_i.tag;
    assign commit_landed_status = commit_status_i;
  end else begin : g_landing
    logic           [LandDelay-1:0]               commit_land_q;
    logic           [LandDelay-1:0]               command_land_q;
    logic           [LandDelay-1:0][TagWidth-1:0] tag_land_q;
    commit_status_e [LandDelay-1:0]               status_land_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        commit_land_q  <= '0;
        command_land_q <= '0;
      end else begin
        commit_land_q[0]  <= commit_write;
        command_land_q[0] <= command_write;
        for (int unsigned stage = 1; stage < LandDelay; stage++) begin
          commit_land_q[stage]  <= commit_land_q[stage-1];
          command_land_q[stage] <= command_land_q[stage-1];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      tag_land_q[0]    <= write_op_i.tag;
      status_land_q[0] <= commit_status_i;
      for (int unsigned stage = 1; stage < LandDelay; stage++) begin
        tag_land_q[stage]    <= tag_land_q[stage-1];
        status_land_q[stage] <= status_land_q[stage-1];
      end
    end

    assign commit_landed        = commit_land_q[LandDelay-1];
    assign command_landed       = command_land_q[LandDelay-1];
    assign commit_landed_tag    = tag_land_q[LandDelay-1];
    assign commit_landed_status = status_land_q[LandDelay-1];
  end

  assign commit_done_o       = commit_landed;
  assign commit_rsp_o.tag    = commit_landed_tag;
  assign commit_rsp_o.status = commit_landed_status;

  // command response, the cycle after its writes have landed
  logic       command_done_q;
  sa_op_rsp_t command_rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      command_done_q <= 1'b0;
    end else begin
      command_done_q <= command_landed;
    end
  end

  always_ff @(posedge clk_i) begin
    if (command_write) begin
      command_rsp_q.valid         <= written_state_i.valid;
      command_rsp_q.dir           <= written_state_i.dir;
      command_rsp_q.esn           <= written_state_i.esn;
      command_rsp_q.stopped       <= written_state_i.stopped;
      command_rsp_q.gen           <= written_state_i.gen;
      command_rsp_q.owner         <= written_state_i.owner;
      command_rsp_q.seq           <= written_state_i.seq;
      command_rsp_q.packets       <= written_state_i.packets;
      command_rsp_q.bytes         <= written_state_i.bytes;
      command_rsp_q.uncorrectable <= written_bad_i;
    end
  end

  logic unused_events;
  assign unused_events  = ^{written_state_i.crossed, written_state_i.reported};

  assign command_done_o = command_done_q;
  assign command_rsp_o  = command_rsp_q;

  `SME_ASSERT(OneCommandInFlight, command_write |=> !command_write [* LandDelay + 1])
  `SME_ASSERT(CommitAnswerKnown, commit_done_o |-> !$isunknown(commit_rsp_o))

endmodule
