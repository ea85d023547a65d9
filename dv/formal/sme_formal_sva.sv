// Concurrent copies of the proved properties, bound into the design for the top-level tests

// FIFO order and conservation, for every sme_fifo and sme_fifo_ram
module sme_formal_fifo_sva #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       push_valid_i,
    input logic                       push_ready_o,
    input logic [          Width-1:0] push_data_i,
    input logic                       pop_valid_o,
    input logic                       pop_ready_i,
    input logic [          Width-1:0] pop_data_o,
    input logic [$clog2(Depth+1)-1:0] count_o
);

  logic             push;
  logic             pop;
  logic [Width-1:0] expected_q[$];
  logic [Width-1:0] expected_head;
  int unsigned      held;
  logic             stalled_q;

  // An error test that corrupts a stored entry clears this, because the entry then
  // leaves with other data than it came in with.
  bit               data_checked = 1'b1;

  assign push = push_valid_i && push_ready_o;
  assign pop  = pop_valid_o && pop_ready_i;

  always_comb begin
    held          = expected_q.size();
    expected_head = held != 0 ? expected_q[0] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q.delete();
      stalled_q <= 1'b0;
    end else begin
      if (pop && expected_q.size() != 0) void'(expected_q.pop_front());
      if (push) expected_q.push_back(push_data_i);
      stalled_q <= held != 0 && !pop_valid_o;
    end
  end

  FifoHeld : assert property (@(posedge clk_i) disable iff (!rst_ni) held <= Depth && count_o == held)
    else $error("assertion FifoHeld failed");
  FifoNoPopEmpty : assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_o |-> held != 0)
    else $error("assertion FifoNoPopEmpty failed");
  FifoOrder : assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop && data_checked |-> pop_data_o == expected_head)
    else $error("assertion FifoOrder failed");
  FifoHeadInTime : assert property (@(posedge clk_i) disable iff (!rst_ni) stalled_q |-> pop_valid_o)
    else $error("assertion FifoHeadInTime failed");

endmodule

// Epoch tags, drain tracking and the cut assumptions of the epoch proof
module sme_formal_epoch_sva
  import sme_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        accept,
    input logic        epoch,
    input logic        flip,
    input logic        drained,
    input logic        mnt_req_valid,
    input logic        cand_valid,
    input lookup_ctx_t cand_ctx,
    input logic        best_valid,
    input lookup_ctx_t best_ctx
);

  localparam int unsigned DrainStages = ActionReadStage;

  // cut of the proof, on the driving side
  CutCandidateFollowsAccept : assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> ##TssLatency (cand_valid && cand_ctx.epoch == $past(epoch, TssLatency)))
    else $error("assertion CutCandidateFollowsAccept failed");
  CutCandidateOnlyAfterAccept : assert property (@(posedge clk_i) disable iff (!rst_ni)
      cand_valid |-> $past(accept, TssLatency))
    else $error("assertion CutCandidateOnlyAfterAccept failed");
  CutFlipWhenDrained : assert property (@(posedge clk_i) disable iff (!rst_ni) flip |-> drained)
    else $error("assertion CutFlipWhenDrained failed");
  CutTableWritesWhenDrained : assert property (@(posedge clk_i) disable iff (!rst_ni)
      mnt_req_valid |-> drained)
    else $error("assertion CutTableWritesWhenDrained failed");

  // properties of the proof
  EpochMovesOnFlip : assert property (@(posedge clk_i) disable iff (!rst_ni)
      1'b1 |=> epoch == ($past(epoch) ^ $past(flip)))
    else $error("assertion EpochMovesOnFlip failed");
  AnsweredFromOwnEpoch : assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> ##BestStage (best_valid && best_ctx.epoch == $past(epoch, BestStage)))
    else $error("assertion AnsweredFromOwnEpoch failed");
  BestOnlyAfterAccept : assert property (@(posedge clk_i) disable iff (!rst_ni)
      best_valid |-> $past(accept, BestStage))
    else $error("assertion BestOnlyAfterAccept failed");

  for (genvar age = 1; age <= DrainStages; age++) begin : g_in_flight
    OldEpochNotDrained : assert property (@(posedge clk_i) disable iff (!rst_ni)
        accept |-> ##age (epoch == $past(epoch, age) || !drained))
      else $error("assertion OldEpochNotDrained failed");
  end

endmodule

// The match stage reads only the fields of the lookup's epoch
module sme_formal_match_sva
  import sme_pkg::*;
  import sme_tss_pkg::*;
#(
    parameter int unsigned Entries = NumCandidates
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     lookup,
    input slot_t                    slot_i,
    input word_t      [Entries-1:0] word_i,
    input logic       [Entries-1:0] key_match_o,
    input logic       [Entries-1:0] uncorrectable,
    input cand_t      [Entries-1:0] cand_o
);

  // We register the expected fields here rather than take them with $past, because
  // a Verilator build samples $past of these combinational nets after the clock edge.
  logic lookup_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lookup_q <= 1'b0;
    else lookup_q <= lookup;
  end

  for (genvar index = 0; index < Entries; index++) begin : g_entry
    logic [PrioWidth-1:0] own_prio;
    logic                 own_hit;
    logic [PrioWidth-1:0] own_prio_q;
    logic                 own_hit_q;

    assign own_prio = word_i[index].entry.prio[slot_i.ctx.epoch];
    assign own_hit  = key_match_o[index] && word_i[index].entry.valid[slot_i.ctx.epoch] &&
                      !uncorrectable[index];

    always_ff @(posedge clk_i) begin
      own_prio_q <= own_prio;
      own_hit_q  <= own_hit;
    end

    MatchOwnEpoch : assert property (@(posedge clk_i) disable iff (!rst_ni)
        lookup_q |-> cand_o[index].prio == own_prio_q && cand_o[index].hit == own_hit_q)
      else $error("assertion MatchOwnEpoch failed");
  end

endmodule

// Sequence numbers in the SA update pipeline. The compute stage must see each row as every
// older op left it, and the numbers it hands out and commits must be new for their SA.
module sme_formal_seq_sva
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_seq_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           init_write_i,
    input logic          [SaRowWidth-1:0] init_row_i,
    input upd_op_t                        compute_q,
    input upd_op_t                        write_q,
    input sa_op_t                         command_q,
    input sa_row_t                        operand,
    input logic                           operand_bad,
    input alloc_status_e                  alloc_status,
    input logic          [          63:0] alloc_seq,
    input commit_status_e                 commit_status,
    input logic                           write_en_q,
    input logic                           poison_q,
    input sa_row_t                        written_row
);

  // rows as written, and numbers taken by each SA since its last add or delete
  sa_row_t     shadow_row     [NumSas];
  logic        shadow_bad     [NumSas];
  logic [63:0] last_alloc     [NumSas];
  logic        allocated      [NumSas];
  int unsigned lifetime       [NumSas];
  bit          committed      [longint unsigned][logic [63:0]];
  sa_row_t     expected;
  logic        expected_bad;
  logic        alloc_ok;
  logic        commit_ok;
  logic        renewal;
  longint unsigned key;

  // Array reads go through scalars, because a simulator samples every array that a
  // concurrent property names, whole, at every time step.
  logic [63:0] previous_alloc;
  logic        was_allocated;
  logic        commit_again_q;

  always_comb begin
    expected     = shadow_row[compute_q.index];
    expected_bad = shadow_bad[compute_q.index];
    if (write_q.valid && write_q.index == compute_q.index) begin
      expected     = written_row;
      expected_bad = poison_q;
    end
  end

  assign alloc_ok  = compute_q.valid && compute_q.kind == UPD_ALLOC && alloc_status == ALLOC_OK;
  assign commit_ok = compute_q.valid && compute_q.kind == UPD_COMMIT && commit_status == COMMIT_OK;
  assign renewal   = compute_q.valid && compute_q.kind == UPD_COMMAND &&
                     command_q.op inside {SA_OP_ADD, SA_OP_DELETE};
  assign key       = {32'(compute_q.index), lifetime[compute_q.index]};

  assign previous_alloc = last_alloc[compute_q.index];
  assign was_allocated  = allocated[compute_q.index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (shadow_bad[row]) begin
        shadow_bad[row] <= 1'b1;
        allocated[row]  <= 1'b0;
        lifetime[row]   <= 0;
      end
      committed.delete();
      commit_again_q <= 1'b0;
    end else begin
      if (init_write_i) begin
        shadow_row[init_row_i] <= '0;
        shadow_bad[init_row_i] <= 1'b0;
      end else if (write_en_q) begin
        shadow_row[write_q.index] <= written_row;
        shadow_bad[write_q.index] <= poison_q;
      end
      if (alloc_ok) begin
        last_alloc[compute_q.index] <= alloc_seq;
        allocated[compute_q.index]  <= 1'b1;
      end
      commit_again_q <= commit_ok && committed.exists(key) && committed[key].exists(compute_q.seq);
      if (commit_ok) committed[key][compute_q.seq] = 1'b1;
      if (renewal) begin
        allocated[compute_q.index] <= 1'b0;
        lifetime[compute_q.index]  <= lifetime[compute_q.index] + 1;
      end
    end
  end

  OperandAsWritten : assert property (@(posedge clk_i) disable iff (!rst_ni)
      compute_q.valid && compute_q.index_ok && !operand_bad && !expected_bad |-> operand == expected)
    else $error("assertion OperandAsWritten failed");
  AllocNext : assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_ok |-> alloc_seq == operand.state.seq + 64'd1 && alloc_seq > operand.state.seq &&
                   operand.state.valid && operand.state.gen == compute_q.gen)
    else $error("assertion AllocNext failed");
  AllocNoWrap32 : assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_ok && !operand.state.esn |-> alloc_seq <= 64'h0000_0000_ffff_ffff)
    else $error("assertion AllocNoWrap32 failed");
  AllocIncreases : assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_ok && was_allocated |-> alloc_seq > previous_alloc)
    else $error("assertion AllocIncreases failed");
  // A repeated commit shows one cycle after the compute stage that made it
  CommitOnce : assert property (@(posedge clk_i) disable iff (!rst_ni) !commit_again_q)
    else $error("assertion CommitOnce failed");

endmodule

// Order and latency of the result channels
module sme_formal_result_sva
  import sme_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     ob_accept,
    input logic     ib_accept,
    input sel_req_t ob_req,
    input sel_req_t ib_req,
    input logic     ob_pop,
    input logic     ib_pop,
    input sel_res_t ob_res,
    input sel_res_t ib_res,
    input logic     ob_push,
    input logic     ib_push
);

  logic [TagWidth-1:0] ob_tags_q[$];
  logic [TagWidth-1:0] ib_tags_q[$];
  logic [TagWidth-1:0] ob_expected;
  logic [TagWidth-1:0] ib_expected;

  always_comb begin
    ob_expected = ob_tags_q.size() != 0 ? ob_tags_q[0] : '0;
    ib_expected = ib_tags_q.size() != 0 ? ib_tags_q[0] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ob_tags_q.delete();
      ib_tags_q.delete();
    end else begin
      if (ob_pop && ob_tags_q.size() != 0) void'(ob_tags_q.pop_front());
      if (ib_pop && ib_tags_q.size() != 0) void'(ib_tags_q.pop_front());
      if (ob_accept) ob_tags_q.push_back(ob_req.tag);
      if (ib_accept) ib_tags_q.push_back(ib_req.tag);
    end
  end

  ObInOrder : assert property (@(posedge clk_i) disable iff (!rst_ni)
      ob_pop |-> ob_tags_q.size() != 0 && ob_res.tag == ob_expected)
    else $error("assertion ObInOrder failed");
  IbInOrder : assert property (@(posedge clk_i) disable iff (!rst_ni)
      ib_pop |-> ib_tags_q.size() != 0 && ib_res.tag == ib_expected)
    else $error("assertion IbInOrder failed");
  ObLatency : assert property (@(posedge clk_i) disable iff (!rst_ni)
      ob_accept |-> ##(LookupLatency-1) ob_push)
    else $error("assertion ObLatency failed");
  IbLatency : assert property (@(posedge clk_i) disable iff (!rst_ni)
      ib_accept |-> ##(LookupLatency-1) ib_push)
    else $error("assertion IbLatency failed");

endmodule

// Result rules of sme_act against the row decoded for each lookup, the copy of its own epoch
module sme_formal_act_sva
  import sme_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     check_valid,
    input logic                     check_found,
    input logic [PolicyIdWidth-1:0] check_policy_id,
    input lookup_ctx_t              check_ctx,
    input action_row_t              check_row,
    input logic                     check_bad,
    input logic                     alloc_rsp_valid_i,
    input alloc_rsp_t               alloc_rsp_i,
    input logic                     ob_push,
    input logic                     ib_push,
    input sel_res_t                 push_data
);

  typedef struct packed {
    logic     outbound;
    logic     protect;
    sel_res_t res;
  } expected_t;

  expected_t    expected_q[$];
  expected_t    checked;
  expected_t    head;
  sel_res_t     merged;
  action_copy_t copy;
  logic         answer_valid_q;
  alloc_rsp_t   answer_q;

  // expected result before the allocation answer
  always_comb begin
    copy             = check_row.copy[check_ctx.epoch];
    checked          = '0;
    checked.outbound = check_ctx.dir == DIR_OUT;
    checked.res.tag  = check_ctx.tag;
    if (check_ctx.ecc_error || (check_found && (check_bad || !copy.present))) begin
      checked.res.action = ACTION_DISCARD;
      checked.res.reason = REASON_ECC;
    end else if (!check_found) begin
      checked.res.action = ACTION_DISCARD;
      checked.res.reason = REASON_NO_MATCH;
    end else begin
      checked.res.matched = 1'b1;
      checked.res.policy  = '{id: check_policy_id, gen: copy.gen};
      if (check_ctx.dir == DIR_IN && check_ctx.owner_valid &&
          (check_ctx.owner != checked.res.policy || copy.action != ACTION_PROTECT)) begin
        checked.res.action = ACTION_DISCARD;
        checked.res.reason = REASON_IB_MISMATCH;
      end else if (check_ctx.dir == DIR_IN && !check_ctx.owner_valid &&
                   copy.action == ACTION_PROTECT) begin
        checked.res.action = ACTION_DISCARD;
        checked.res.reason = REASON_IB_CLEAR;
      end else begin
        checked.res.action = copy.action;
        checked.res.reason = REASON_MATCH;
        if (copy.action == ACTION_PROTECT) begin
          checked.res.sa  = copy.sa;
          checked.protect = check_ctx.dir == DIR_OUT;
        end
      end
    end
  end

  // The answer is merged on the way into the last delay stage, one cycle before the push
  always_comb begin
    head   = expected_q.size() != 0 ? expected_q[0] : '0;
    merged = head.res;
    if (head.protect) begin
      if (answer_valid_q && answer_q.status == ALLOC_OK) begin
        merged.seq = answer_q.seq;
      end else begin
        merged.action = ACTION_DISCARD;
        merged.reason = !answer_valid_q ? REASON_SA_ERROR :
                        answer_q.status == ALLOC_STOPPED ? REASON_SA_STOPPED :
                        answer_q.status == ALLOC_STALE ? REASON_SA_STALE : REASON_SA_ERROR;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q.delete();
      answer_valid_q <= 1'b0;
    end else begin
      if ((ob_push || ib_push) && expected_q.size() != 0) void'(expected_q.pop_front());
      if (check_valid) expected_q.push_back(checked);
      answer_valid_q <= alloc_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    answer_q <= alloc_rsp_i;
  end

  ActResultFromOwnCopy : assert property (@(posedge clk_i) disable iff (!rst_ni)
      ob_push || ib_push |-> expected_q.size() != 0 && push_data == merged &&
                             ob_push == head.outbound)
    else $error("assertion ActResultFromOwnCopy failed");

endmodule

// Command queue: every command leaves with its own fields and no uncorrectable flag
module sme_formal_cmdq_sva
  import sme_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic push_valid_i,
    input logic push_ready_o,
    input cmd_t push_i,
    input logic pop_valid_o,
    input logic pop_ready_i,
    input cmd_t pop_o,
    input logic pop_uncorrectable_o
);

  logic push;
  logic pop;
  cmd_t expected_q[$];
  cmd_t expected_head;

  // An error test that makes a stored command uncorrectable clears this
  bit   data_checked = 1'b1;

  assign push = push_valid_i && push_ready_o;
  assign pop  = pop_valid_o && pop_ready_i;

  always_comb expected_head = expected_q.size() != 0 ? expected_q[0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q.delete();
    end else begin
      if (pop && expected_q.size() != 0) void'(expected_q.pop_front());
      if (push) expected_q.push_back(push_i);
    end
  end

  CmdqOwnCommand : assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop && !pop_uncorrectable_o |-> pop_o == expected_head)
    else $error("assertion CmdqOwnCommand failed");
  CmdqNoUncorrectable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_valid_o && data_checked |-> !pop_uncorrectable_o)
    else $error("assertion CmdqNoUncorrectable failed");

endmodule

// Completion and event queue: admission, and every entry at the head once, in the order taken
module sme_formal_evq_sva
  import sme_pkg::*;
#(
    parameter int unsigned CountWidth = 7
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  cpl_valid_i,
    input evq_entry_t            cpl_i,
    input logic                  cpl_taken_o,
    input logic                  evt_valid_i,
    input evq_entry_t            event_entry,
    input logic                  evt_taken_o,
    input logic                  evt_dropped_o,
    input logic                  head_valid_o,
    input evq_entry_t            head_o,
    input logic                  pop_i,
    input logic [CountWidth-1:0] count_o
);

  logic       pop;
  evq_entry_t entries_q[$];
  int unsigned held;
  int unsigned staged;

  // An error test that corrupts a stored entry clears this
  bit data_checked = 1'b1;

  assign pop = head_valid_o && pop_i;

  always_comb begin
    held   = entries_q.size();
    staged = held - 32'(count_o);
  end

  // entries in the order taken, a completion ahead of an event of the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q.delete();
    end else begin
      if (pop && entries_q.size() != 0) void'(entries_q.pop_front());
      if (cpl_taken_o) entries_q.push_back(cpl_i);
      if (evt_taken_o) entries_q.push_back(event_entry);
    end
  end

  EvqTakenOrDropped : assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(evt_taken_o) + 32'(evt_dropped_o) == 32'(evt_valid_i))
    else $error("assertion EvqTakenOrDropped failed");
  EvqDropRule : assert property (@(posedge clk_i) disable iff (!rst_ni)
      evt_valid_i |-> evt_taken_o == (held + 32'(cpl_taken_o) < EvqDatapathLimit &&
                                      !(cpl_taken_o && staged == 2)))
    else $error("assertion EvqDropRule failed");
  EvqCplTakenWithRoom : assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_i |-> cpl_taken_o == (held < EvqDepth))
    else $error("assertion EvqCplTakenWithRoom failed");
  EvqHeld : assert property (@(posedge clk_i) disable iff (!rst_ni)
      held <= EvqDepth && 32'(count_o) <= held && held <= 32'(count_o) + 2)
    else $error("assertion EvqHeld failed");
  EvqOwnEntry : assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop && data_checked |-> entries_q.size() != 0 && head_o == entries_q[0])
    else $error("assertion EvqOwnEntry failed");

endmodule

// Error report merge: queued or counted as dropped, the burst rule, and every report once
module sme_formal_report_merge_sva
  import sme_pkg::*;
#(
    parameter int unsigned NumSources = 3,
    parameter int unsigned Depth      = 4,
    parameter int unsigned DropWidth  = 2
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic   [NumSources-1:0]         src_valid_i,
    input table_e [NumSources-1:0]         src_table_i,
    input logic   [NumSources-1:0][31:0]   src_address_i,
    input logic   [NumSources-1:0]         room,
    input logic   [NumSources-1:0]         grant,
    input logic                            err_valid_o,
    input table_e                          err_table_o,
    input logic   [31:0]                   err_address_o,
    input logic   [DropWidth-1:0]          drop_count_o
);

  logic [35:0] reports_q[NumSources][$];
  int unsigned burst_q[NumSources];
  logic [35:0] expected_q;
  logic        expected_valid_q;
  int unsigned dropped;
  logic [NumSources-1:0] burst_kept;

  always_comb begin
    dropped = 0;
    for (int unsigned s = 0; s < NumSources; s++) begin
      dropped += 32'(src_valid_i[s] && !room[s]);
      burst_kept[s] = !src_valid_i[s] || reports_q[s].size() != 0 && burst_q[s] >= Depth || room[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NumSources; s++) begin
        reports_q[s].delete();
        burst_q[s] = 0;
      end
      expected_valid_q <= 1'b0;
    end else begin
      expected_valid_q <= 1'b0;
      for (int unsigned s = 0; s < NumSources; s++) begin
        if (reports_q[s].size() == 0) burst_q[s] = 0;
        if (grant[s] && reports_q[s].size() != 0) begin
          expected_q       <= reports_q[s].pop_front();
          expected_valid_q <= 1'b1;
        end
        if (src_valid_i[s]) burst_q[s] += 1;
        if (src_valid_i[s] && room[s]) reports_q[s].push_back({src_table_i[s], src_address_i[s]});
      end
    end
  end

  MergeQueuedOrDropped : assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(drop_count_o) == dropped)
    else $error("assertion MergeQueuedOrDropped failed");
  MergeBurstKept : assert property (@(posedge clk_i) disable iff (!rst_ni) &burst_kept)
    else $error("assertion MergeBurstKept failed");
  MergeOneOutPerGrant : assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid_o == expected_valid_q)
    else $error("assertion MergeOneOutPerGrant failed");
  MergeOwnFields : assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid_o |-> {err_table_o, err_address_o} == expected_q)
    else $error("assertion MergeOwnFields failed");

endmodule

// Binds
bind sme_fifo sme_formal_fifo_sva #(
    .Width(Width),
    .Depth(Depth)
) u_formal_fifo_sva (.*);

bind sme_fifo_ram sme_formal_fifo_sva #(
    .Width(Width),
    .Depth(Depth)
) u_formal_fifo_sva (.*);

bind sme_tss_match sme_formal_match_sva #(
    .Entries(Entries)
) u_formal_match_sva (.*);

bind sme_seq_update sme_formal_seq_sva u_formal_seq_sva (.*);

bind sme_top sme_formal_epoch_sva u_formal_epoch_sva (
    .clk_i     (clk_i),
    .rst_ni    (rst_sync_n),
    .accept    (accept),
    .epoch     (epoch),
    .flip      (flip),
    .drained   (drained),
    .mnt_req_valid(mnt_req_valid),
    .cand_valid(cand_valid),
    .cand_ctx  (cand_ctx),
    .best_valid(best_valid),
    .best_ctx  (best_ctx)
);

bind sme_top sme_formal_result_sva u_formal_result_sva (
    .clk_i    (clk_i),
    .rst_ni   (rst_sync_n),
    .ob_accept(ob_req_valid_i && ob_req_ready_o),
    .ib_accept(ib_req_valid_i && ib_req_ready_o),
    .ob_req   (ob_req_i),
    .ib_req   (ib_req_i),
    .ob_pop   (ob_res_valid_o && ob_res_ready_i),
    .ib_pop   (ib_res_valid_o && ib_res_ready_i),
    .ob_res   (ob_res_o),
    .ib_res   (ib_res_o),
    .ob_push  (u_act.ob_push),
    .ib_push  (u_act.ib_push)
);

bind sme_act sme_formal_act_sva u_formal_act_sva (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .check_valid      (check_valid_q),
    .check_found      (check_q.found),
    .check_policy_id  (check_q.policy_id),
    .check_ctx        (check_q.ctx),
    .check_row        (check_row),
    .check_bad        (check_bad),
    .alloc_rsp_valid_i(alloc_rsp_valid_i),
    .alloc_rsp_i      (alloc_rsp_i),
    .ob_push          (ob_push),
    .ib_push          (ib_push),
    .push_data        (u_ob_fifo.push_data_i)
);

bind sme_csr_cmdq sme_formal_cmdq_sva u_formal_cmdq_sva (.*);

bind sme_csr_evq sme_formal_evq_sva #(
    .CountWidth(CountWidth)
) u_formal_evq_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cpl_valid_i  (cpl_valid_i),
    .cpl_i        (cpl_i),
    .cpl_taken_o  (cpl_taken_o),
    .evt_valid_i  (evt_valid_i),
    .event_entry  (event_entry),
    .evt_taken_o  (evt_taken),
    .evt_dropped_o(evt_dropped_o),
    .head_valid_o (head_valid_o),
    .head_o       (head_o),
    .pop_i        (pop_i),
    .count_o      (count_o)
);

bind sme_ecc_report_merge sme_formal_report_merge_sva #(
    .NumSources(NumSources),
    .Depth     (Depth),
    .DropWidth (DropWidth)
) u_formal_report_merge_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .src_valid_i  (src_valid_i),
    .src_table_i  (src_table_i),
    .src_address_i(src_address_i),
    .room         (room),
    .grant        (grant),
    .err_valid_o  (err_valid_o),
    .err_table_o  (err_table_o),
    .err_address_o(err_address_o),
    .drop_count_o (drop_count_o)
);
