// Command sequencer of the inserter
//
// Runs one command at a time from sme_csr and posts its completion. The per-policy commands run
// in sme_ins_policy, and we keep the batch mark, the count of present policies and the table-wide
// commands. COMMIT flips the epoch, completes, and then holds every later command off until the
// retire scan has finished. ABORT runs the same scan backwards before it completes.
`include "sme_assert.svh"

module sme_ins_cmd
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_ins_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // commands
    input  logic cmd_valid_i,
    output logic cmd_ready_o,
    // the tag stays with sme_csr, and no command uses the last two argument words
    /* verilator lint_off UNUSEDSIGNAL */
    input  cmd_t cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic cpl_valid_o,
    output cpl_t cpl_o,
    input  logic stage_refused_i,

    // tuples
    output logic                    tuple_write_o,
    output logic   [TupleWidth-1:0] tuple_index_o,
    output tuple_t                  tuple_o,

    // own table maintenance requests
    output logic     mnt_req_valid_o,
    input  logic     mnt_req_ready_i,
    output mnt_req_t mnt_req_o,
    input  logic     mnt_rsp_valid_i,
    // the response carries the fields of every operation, and each client reads its own
    /* verilator lint_off UNUSEDSIGNAL */
    input  mnt_rsp_t mnt_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // epoch
    input  logic epoch_i,
    output logic flip_o,
    input  logic drained_i,
    output logic batch_failed_o,
    output logic busy_o,
    output logic stage_epoch_o,

    // per-policy commands
    output logic                                      policy_start_o,
    output opcode_e                                   policy_opcode_o,
    output logic    [ArgWordsUsed-1:0][         31:0] policy_args_o,
    input  logic                                      policy_done_i,
    input  code_e                                     policy_code_i,
    input  logic    [CplDataWords-1:0][         31:0] policy_data_i,
    input  logic                                      policy_count_up_i,
    input  logic                                      policy_count_down_i,

    // retire scan and journal
    output logic retire_start_o,
    output logic retire_revert_o,
    input  logic retire_done_i,
    input  logic retire_released_i,
    output logic journal_add_o,
    input  logic staged_i
);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_POLICY,
    ST_SLOT_READ,
    ST_SLOT_CLEAR,
    ST_TUPLE_WRITE,
    ST_FLIP,
    ST_FLIP_SETTLE,
    ST_COMPLETE,
    ST_RETIRE
  } cmd_state_e;

  localparam logic [1:0] SlotTableClassifier = 2'd0;

  cmd_state_e                                  state_q;
  cmd_state_e                                  state_d;

  opcode_e                                     opcode_q;
  logic        [       ArgWordsUsed-1:0][31:0] args_q;
  logic                                        stage_epoch_q;
  logic                                        flipped_q;
  logic                                        accept;

  // completion
  logic                                        cpl_valid_q;
  code_e                                       cpl_code_q;
  logic        [       CplDataWords-1:0][31:0] cpl_data_q;
  logic                                        finish;
  code_e                                       finish_code;
  logic        [       CplDataWords-1:0][31:0] finish_data;

  // batch state
  logic                                        batch_failed_q;
  logic        [   PolicyCountWidth-1:0]       present_count_q;
  logic                                        count_up;
  logic                                        count_down;

  logic                                        journal_add;

  // outputs
  logic                                        retire_start_q;
  logic                                        flip_q;
  logic                                        tuple_write_q;

  // mnt client
  logic                                        mnt_issue;
  mnt_req_t                                    mnt_next;
  logic                                        mnt_busy;
  logic                                        mnt_done;

  // ---------------------------------------------------------------------------
  // Command fields
  // ---------------------------------------------------------------------------

  opcode_e                                     opcode;
  logic                                        slot_stash;
  slot_loc_t                                   slot_loc;
  logic        [     StashSlotWidth-1:0]       slot_number;
  logic                                        staging_op;
  logic                                        slot_uncorrectable;

  assign accept        = state_q == ST_IDLE && cmd_valid_i && cmd_ready_o;
  assign opcode        = opcode_q;
  assign slot_stash    = args_q[0][0];
  assign slot_loc.bank = args_q[1][BankWidth-1:0];
  assign slot_loc.row  = args_q[2][BankRowWidth-1:0];
  assign slot_loc.slot = args_q[3][BucketSlotWidth-1:0];
  assign slot_number   = args_q[3][StashSlotWidth-1:0];
  assign staging_op    = opcode inside {OP_POLICY_ADD, OP_POLICY_DELETE, OP_POLICY_MODIFY};

  assign slot_uncorrectable = slot_stash ? mnt_rsp_i.read_uncorrectable[0] :
                                           mnt_rsp_i.read_uncorrectable[slot_loc.slot];

  // TUPLE_SET
  always_comb begin
    tuple_o.lens.src_len      = args_q[1][AddrLenWidth-1:0];
    tuple_o.lens.dst_len      = args_q[1][8+:AddrLenWidth];
    tuple_o.lens.src_port_len = args_q[1][16+:PortLenWidth];
    tuple_o.lens.dst_port_len = args_q[1][24+:PortLenWidth];
    tuple_o.lens.proto_exact  = args_q[1][31];
    tuple_o.seed0             = {args_q[3], args_q[2]};
    tuple_o.seed1             = {args_q[5], args_q[4]};
  end

  assign tuple_index_o = args_q[0][TupleWidth-1:0];

  sme_ins_mnt_client u_mnt (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .issue_i        (mnt_issue),
      .req_i          (mnt_next),
      .busy_o         (mnt_busy),
      .done_o         (mnt_done),
      .mnt_req_valid_o(mnt_req_valid_o),
      .mnt_req_ready_i(mnt_req_ready_i),
      .mnt_req_o      (mnt_req_o),
      .mnt_rsp_valid_i(mnt_rsp_valid_i)
  );

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  always_comb begin
    state_d        = state_q;
    finish         = 1'b0;
    finish_code    = CODE_OK;
    finish_data    = '0;
    mnt_issue      = 1'b0;
    mnt_next       = '0;
    journal_add    = 1'b0;
    count_up       = 1'b0;
    count_down     = 1'b0;

    mnt_next.epoch = stage_epoch_q;

    unique case (state_q)
      ST_IDLE: begin
        if (accept) begin
          unique case (cmd_i.opcode)
            OP_POLICY_ADD, OP_POLICY_DELETE, OP_POLICY_MODIFY, OP_POLICY_READ, OP_COUNTER_READ: begin
              state_d = ST_POLICY;
            end
            // action and counter rows are cleared by the policy engine, which owns the act port
            OP_SLOT_CLEAR: begin
              state_d = cmd_i.args[0][2:1] == SlotTableClassifier ? ST_SLOT_READ : ST_POLICY;
            end
            OP_TUPLE_SET:    state_d = ST_TUPLE_WRITE;
            OP_COMMIT: begin
              if (batch_failed_q) begin
                finish      = 1'b1;
                finish_code = CODE_BATCH_FAILED;
              end else if (!staged_i) begin
                finish         = 1'b1;
                finish_data[0] = 32'(epoch_i);
              end else begin
                state_d = ST_FLIP;
              end
            end
            OP_ABORT:        state_d = ST_RETIRE;
            default: begin
              finish      = 1'b1;
              finish_code = CODE_BAD_OPCODE;
            end
          endcase
        end
      end

      ST_POLICY: begin
        if (policy_done_i) begin
          finish      = 1'b1;
          finish_code = policy_code_i;
          finish_data = policy_data_i;
        end
      end

      // SLOT_CLEAR empties only a word that reads back uncorrectable
      ST_SLOT_READ: begin
        mnt_next.op    = MNT_READ;
        mnt_next.stash = slot_stash;
        mnt_next.bank  = slot_loc.bank;
        mnt_next.row   = slot_loc.row;
        mnt_next.slot  = slot_number;
        mnt_issue      = !mnt_busy;
        if (mnt_done) begin
          if (slot_uncorrectable) begin
            state_d = ST_SLOT_CLEAR;
          end else begin
            finish      = 1'b1;
            finish_code = CODE_NOT_POISONED;
          end
        end
      end

      ST_SLOT_CLEAR: begin
        mnt_next.op         = MNT_WRITE;
        mnt_next.write_mode = WRITE_CLEAR;
        mnt_next.stash      = slot_stash;
        mnt_next.bank       = slot_loc.bank;
        mnt_next.row        = slot_loc.row;
        mnt_next.slot       = slot_stash ? slot_number : StashSlotWidth'(slot_loc.slot);
        mnt_issue           = !mnt_busy;
        if (mnt_done) begin
          finish = 1'b1;
        end
      end

      ST_TUPLE_WRITE: begin
        finish = 1'b1;
        if (present_count_q != '0) begin
          finish_code = CODE_TABLES_NOT_EMPTY;
        end
      end

      // COMMIT: flip, complete, drain, retire
      ST_FLIP: begin
        if (drained_i) begin
          state_d = ST_FLIP_SETTLE;
        end
      end

      ST_FLIP_SETTLE: begin
        finish         = 1'b1;
        finish_data[0] = 32'(stage_epoch_q);
      end

      ST_COMPLETE: begin
        state_d = (opcode == OP_COMMIT && flipped_q) ? ST_RETIRE : ST_IDLE;
        if (staging_op && cpl_code_q == CODE_OK) begin
          journal_add = 1'b1;
          count_up    = policy_count_up_i;
          count_down  = policy_count_down_i;
        end
      end

      ST_RETIRE: begin
        count_down = retire_released_i;
        if (retire_done_i) begin
          if (opcode == OP_ABORT) begin
            finish = 1'b1;
          end else begin
            state_d = ST_IDLE;
          end
        end
      end

      default: begin
        state_d = ST_IDLE;
      end
    endcase

    if (finish) begin
      state_d = ST_COMPLETE;
    end
  end

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= ST_IDLE;
      cpl_valid_q     <= 1'b0;
      batch_failed_q  <= 1'b0;
      present_count_q <= '0;
      flipped_q       <= 1'b0;
      retire_start_q  <= 1'b0;
      flip_q          <= 1'b0;
      tuple_write_q   <= 1'b0;
    end else begin
      state_q        <= state_d;
      cpl_valid_q    <= state_q == ST_COMPLETE;
      // registered, so that the retire takes the command fields loaded at acceptance
      retire_start_q <= state_q != ST_RETIRE && state_d == ST_RETIRE;
      flip_q         <= state_q == ST_FLIP && state_d == ST_FLIP_SETTLE;
      tuple_write_q  <= state_q == ST_TUPLE_WRITE && present_count_q == '0;

      if (accept) begin
        flipped_q <= 1'b0;
      end
      if (flip_q) begin
        flipped_q <= 1'b1;
      end

      // ABORT clears the mark when it starts. A refusal in that same cycle belongs to a command
      // queued before the ABORT, and one during its retire to a command after it.
      if (accept && cmd_i.opcode == OP_ABORT) begin
        batch_failed_q <= 1'b0;
      end else if (stage_refused_i ||
                   (state_q == ST_COMPLETE && staging_op && cpl_code_q != CODE_OK)) begin
        batch_failed_q <= 1'b1;
      end

      if (count_up) begin
        present_count_q <= present_count_q + 1'b1;
      end else if (count_down) begin
        present_count_q <= present_count_q - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Data registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (accept) begin
      opcode_q      <= cmd_i.opcode;
      args_q        <= cmd_i.args[ArgWordsUsed-1:0];
      stage_epoch_q <= !epoch_i;
    end

    if (finish) begin
      cpl_code_q <= finish_code;
      cpl_data_q <= finish_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign cmd_ready_o     = init_done_i && state_q == ST_IDLE && !cpl_valid_q;
  assign busy_o          = state_q != ST_IDLE || cpl_valid_q;
  assign cpl_valid_o     = cpl_valid_q;
  assign cpl_o.code      = cpl_code_q;
  assign cpl_o.data      = cpl_data_q;
  assign batch_failed_o  = batch_failed_q;
  assign stage_epoch_o   = stage_epoch_q;

  assign tuple_write_o   = tuple_write_q;
  assign flip_o          = flip_q;

  // The policy engine starts in the accepting cycle, so its first state already sees the
  // argument registers.
  assign policy_start_o  = accept && state_d == ST_POLICY;
  assign policy_opcode_o = opcode_q;
  assign policy_args_o   = args_q;

  assign retire_start_o  = retire_start_q;
  assign retire_revert_o = opcode == OP_ABORT;
  assign journal_add_o   = journal_add;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `SME_ASSERT_KNOWN(CmdValidKnown, cmd_valid_i)
  `SME_ASSERT_KNOWN(StateKnown, state_q)
  `SME_ASSERT_KNOWN(StageRefusedKnown, stage_refused_i)
  `SME_ASSERT(CmdHeld, cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(cmd_i))
  `SME_ASSERT(NoCommandBeforeInit, !init_done_i |-> !cmd_ready_o)
  `SME_ASSERT(CompletionIsPulse, cpl_valid_o |=> !cpl_valid_o)
  `SME_ASSERT(BusyWhileExecuting, state_q != ST_IDLE |-> busy_o && !cmd_ready_o)
  `SME_ASSERT(FlipOnlyWhenDrained, flip_o |-> drained_i)
  `SME_ASSERT(EpochFollowsFlip, flip_o |=> epoch_i == stage_epoch_q)
  `SME_ASSERT(CompletionAfterFlip,
              cpl_valid_o && opcode == OP_COMMIT && flipped_q |-> epoch_i == stage_epoch_q)
  `SME_ASSERT(PolicyDoneWhileRunning, policy_done_i |-> state_q == ST_POLICY)
  `SME_ASSERT(PresentCountInRange, 32'(present_count_q) <= NumPolicies)
  `SME_ASSERT(NoCountUnderflow, count_down |-> present_count_q != '0)
  `SME_ASSERT(TupleSetOnlyWhenEmpty, tuple_write_o |-> present_count_q == '0)

endmodule
