// Window rules of one compute stage that the seqfwd proof takes as given, for the proof flow
module sme_formal_seqwin
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_seq_pkg::*;
(
    input upd_op_t             op_i,
    input sa_op_t              command_i,
    input sa_row_t             operand_i,
    input logic                operand_bad_i,
    input logic                limits_bad_i,
    input logic                soft_reach_i,
    input logic                hard_reach_i,
    input logic [SeqWidth-1:0] seq_i
);

  // A row holds a number when the number is at or below its top, and in its window unless
  // 256 or more below
  function automatic logic holds(sa_row_t row, logic [SeqWidth-1:0] seq);
    logic [SeqWidth-1:0] below_top;
    below_top = row.state.seq - seq;
    return row.state.seq >= seq &&
           (below_top >= SeqWidth'(WindowSize) || row.window[seq[WindowPosWidth-1:0]]);
  endfunction

  logic           advance;
  logic           counted;
  sa_row_t        next;
  logic           next_bad;
  logic           write;
  logic           replica_write;
  logic           poison;
  event_set_t     owed;
  alloc_status_e  alloc_status;
  logic    [63:0] alloc_seq;
  commit_status_e commit_status;

  sme_seq_compute u_compute (
      .op_i           (op_i),
      .aux_i          (commit_aux(op_i.seq)),
      .command_i      (command_i),
      .operand_i      (operand_i),
      .operand_bad_i  (operand_bad_i),
      .limits_bad_i   (limits_bad_i),
      .soft_reach_i   (soft_reach_i),
      .hard_reach_i   (hard_reach_i),
      .advance_o      (advance),
      .counted_o      (counted),
      .next_o         (next),
      .next_bad_o     (next_bad),
      .write_o        (write),
      .replica_write_o(replica_write),
      .poison_o       (poison),
      .owed_o         (owed),
      .alloc_status_o (alloc_status),
      .alloc_seq_o    (alloc_seq),
      .commit_status_o(commit_status)
  );

  logic commit_ok;
  logic renewal;

  assign commit_ok = op_i.kind == UPD_COMMIT && commit_status == COMMIT_OK;
  assign renewal   = op_i.kind == UPD_COMMAND && command_i.op inside {SA_OP_ADD, SA_OP_DELETE};

  // Properties
  always_comb begin
    // a committed number is held by the row the commit leaves
    if (commit_ok) assert (holds(next, op_i.seq));
    // a number the row holds is never committed OK
    if (holds(operand_i, op_i.seq)) assert (!commit_ok);
    // and stays held by every op but an add or delete
    if (holds(operand_i, seq_i) && !renewal) assert (holds(next, seq_i));
  end

endmodule
