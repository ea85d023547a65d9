// Sequence numbers across consecutive ops on one SA row, for the proof flow
module sme_formal_seq
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_seq_pkg::*;
(
    input upd_op_t op_i     [3],
    input sa_op_t  command_i[3],
    input sa_row_t row_i,
    input logic    row_bad_i,
    input logic    limits_bad_i[3],
    input logic    soft_reach_i[3],
    input logic    hard_reach_i[3]
);

  // Three ops in a row on one SA. Each starts from the row the one before it left, which is what
  // the forwarding of the update pipeline hands the compute stage.
  sa_row_t        operand      [4];
  logic           operand_bad  [4];
  alloc_status_e  alloc_status [3];
  logic    [63:0] alloc_seq    [3];
  commit_status_e commit_status[3];

  assign operand[0]     = row_i;
  assign operand_bad[0] = row_bad_i;

  for (genvar step = 0; step < 3; step++) begin : g_step
    logic       advance;
    logic       counted;
    logic       write;
    logic       replica_write;
    logic       poison;
    event_set_t owed;

    sme_seq_compute u_compute (
        .op_i           (op_i[step]),
        .aux_i          (commit_aux(op_i[step].seq)),
        .command_i      (command_i[step]),
        .operand_i      (operand[step]),
        .operand_bad_i  (operand_bad[step]),
        .limits_bad_i   (limits_bad_i[step]),
        .soft_reach_i   (soft_reach_i[step]),
        .hard_reach_i   (hard_reach_i[step]),
        .advance_o      (advance),
        .counted_o      (counted),
        .next_o         (operand[step+1]),
        .next_bad_o     (operand_bad[step+1]),
        .write_o        (write),
        .replica_write_o(replica_write),
        .poison_o       (poison),
        .owed_o         (owed),
        .alloc_status_o (alloc_status[step]),
        .alloc_seq_o    (alloc_seq[step]),
        .commit_status_o(commit_status[step])
    );
  end

  logic [2:0] alloc_ok;
  logic [2:0] commit_ok;
  logic [2:0] renewal;
  for (genvar step = 0; step < 3; step++) begin : g_answer
    assign alloc_ok[step]  = op_i[step].kind == UPD_ALLOC && alloc_status[step] == ALLOC_OK;
    assign commit_ok[step] = op_i[step].kind == UPD_COMMIT && commit_status[step] == COMMIT_OK;
    assign renewal[step] = op_i[step].kind == UPD_COMMAND &&
                           command_i[step].op inside {SA_OP_ADD, SA_OP_DELETE};
  end

  // Properties
  always_comb begin
    for (int unsigned step = 0; step < 3; step++) begin
      // an allocation takes the next number of the row, never wrapping
      if (alloc_ok[step]) begin
        assert (operand[step].state.valid && operand[step].state.dir == DIR_OUT &&
                op_i[step].gen == operand[step].state.gen);
        assert (alloc_seq[step] == operand[step].state.seq + 64'd1);
        assert (alloc_seq[step] > operand[step].state.seq);
        assert (operand[step+1].state.seq == alloc_seq[step]);
        assert (operand[step].state.esn || alloc_seq[step] <= 64'h0000_0000_ffff_ffff);
      end

      // nothing but a delete or add moves an outbound row's number back
      if (operand[step].state.valid && operand[step].state.dir == DIR_OUT &&
          !(op_i[step].kind == UPD_COMMAND && command_i[step].op inside {SA_OP_ADD, SA_OP_DELETE})) begin
        assert (operand[step+1].state.seq >= operand[step].state.seq);
      end
    end

    // Two allocations with no add or delete between them take increasing numbers, and after the
    // last add only its own generation allocates
    if (renewal[0]) begin
      if (alloc_ok[1]) assert (command_i[0].op == SA_OP_ADD && op_i[1].gen == command_i[0].gen);
    end else if (alloc_ok[0] && alloc_ok[1]) begin
      assert (alloc_seq[1] > alloc_seq[0]);
    end

    if (renewal[1]) begin
      if (alloc_ok[2]) assert (command_i[1].op == SA_OP_ADD && op_i[2].gen == command_i[1].gen);
    end else begin
      if (alloc_ok[1] && alloc_ok[2]) assert (alloc_seq[2] > alloc_seq[1]);
      if (renewal[0]) begin
        if (alloc_ok[2]) assert (command_i[0].op == SA_OP_ADD && op_i[2].gen == command_i[0].gen);
      end else if (alloc_ok[0] && alloc_ok[2]) begin
        assert (alloc_seq[2] > alloc_seq[0]);
      end
    end

    // an inbound number is committed once, whatever ops come between, unless an add or delete
    // has made the row a new SA
    if (commit_ok[0] && commit_ok[2] && !renewal[1]) begin
      assert (op_i[2].seq != op_i[0].seq);
    end
    if (commit_ok[0] && commit_ok[1]) assert (op_i[1].seq != op_i[0].seq);
    if (commit_ok[1] && commit_ok[2]) assert (op_i[2].seq != op_i[1].seq);
  end

endmodule
