// SA update pipeline: slot schedule, SA state master, forwarding and write-back
//
// One op a cycle runs issue, tile read, tile output, group register, ECC, compute and write. An
// op reads the master before the ops ahead of it have landed their writes through the master's
// write tree, so it takes the newest row from every one of them: the compute stage chooses among
// the four nearest, and the ECC stage folds the farther ones into the RAM word.
`include "sme_assert.svh"

module sme_seq_update
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_ecc_pkg::*;
  import sme_seq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // initialization sweep
    input logic                  init_write_i,
    input logic [SaRowWidth-1:0] init_row_i,
    input logic                  init_done_i,
    input logic [           1:0] phase_i,

    // outbound allocations, asked at issue and kept or dropped a cycle later
    input  logic       alloc_ask_valid_i,
    input  alloc_req_t alloc_ask_i,
    input  logic       alloc_valid_i,
    input  alloc_req_t alloc_i,
    output logic       alloc_rsp_valid_o,
    output alloc_rsp_t alloc_rsp_o,

    // commit queue head and answers
    input  logic          commit_valid_i,
    input  commit_entry_t commit_i,
    output logic          commit_pop_o,
    output logic          commit_done_o,
    output commit_rsp_t   commit_rsp_o,

    // SA commands
    input  logic       sa_op_valid_i,
    output logic       sa_op_ready_o,
    input  sa_op_t     sa_op_i,
    output logic       sa_op_rsp_valid_o,
    output sa_op_rsp_t sa_op_rsp_o,
    output logic       sync_o,

    // check replica write port
    output logic                         replica_we_o,
    output logic        [SaRowWidth-1:0] replica_row_o,
    output sa_replica_t                  replica_data_o,
    output logic                         replica_poison_o,

    // sme_life
    output upd_op_t    read_op_o,
    output sa_op_t     command_o,
    output upd_op_t    decode_op_o,
    input  logic       limits_bad_i,
    input  sa_bounds_t bounds_i,

    // lifetime events
    output logic evt_valid_o,
    output evt_t evt_o,
    input  logic evt_ready_i,
    input  logic evt_yield_i,

    // uncorrectable master rows met by ops
    output logic                  report_valid_o,
    output logic [SaRowWidth-1:0] report_row_o
);

  localparam int unsigned StateParity = secded_parity_width(StateWidth);
  localparam int unsigned StateCodeWidth = StateWidth + StateParity;
  localparam int unsigned SegmentCodeWidth = WindowSegmentWidth + secded_parity_width(
      WindowSegmentWidth
  );
  localparam int unsigned WindowCodeWidth = WindowSegments * SegmentCodeWidth;
  localparam int unsigned MasterCodeWidth = StateCodeWidth + WindowCodeWidth;

  localparam logic [StateCodeWidth-1:0] StatePoison = StateCodeWidth'(secded_poison(StateWidth));
  localparam logic [WindowCodeWidth-1:0] WindowPoison =
      {WindowSegments{SegmentCodeWidth'(secded_poison(
      WindowSegmentWidth
  ))}};

  // Ops behind the write stage that are kept: rows for the compares, data for the sources
  localparam int unsigned HistoryRows = FarSources + 1;
  localparam int unsigned HistoryDepth = FarSources + NearSources - 2;

  if (NearSources != 4 || FarSources < 1 || WriteStage != ReadStage + AllocLatency ||
      ForwardSources != NearSources + FarSources) begin : g_plan_check
    $error("sme_seq_update: stage plan does not match the forwarding sources");
  end

  // ---------------------------------------------------------------------------
  // Slot schedule and issue
  // ---------------------------------------------------------------------------

  logic [SlotWidth-3:0] slot_high_q;
  logic [SlotWidth-1:0] slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_high_q <= '0;
    end else if (phase_i == 2'd3) begin
      slot_high_q <= slot_high_q + 1'b1;
    end
  end

  assign slot = {slot_high_q, phase_i};

  // command holding register, kept until the answer so that later stages can read it
  sa_op_t                   command_q;
  logic                     command_full_q;
  logic                     command_waiting_q;
  logic                     command_accept;

  logic    [SaRowWidth-1:0] scrub_row_q;
  logic                     running;
  logic                     issue_alloc;
  logic                     issue_command;
  logic                     issue_scrub;
  logic                     issue_commit;
  logic                     issue_event;
  logic                     event_waiting;
  logic    [SaRowWidth-1:0] event_row;
  upd_op_t                  issue_op;

  logic                     command_slot;
  logic                     scrub_slot;
  logic                     event_in_command_slot;
  logic                     event_in_scrub_slot;
  logic                     event_turn_q;
  logic                     event_passed_q;

  // An event op takes the command slot when no command waits, and every other command slot when
  // one does. An event op that a command has just passed takes the next scrub slot instead, so it
  // posts within 37 cycles of its row being queued even though it posts six cycles after issue.
  assign running = !init_write_i;
  assign command_slot = running && !alloc_ask_valid_i && slot == CommandSlot;
  assign scrub_slot = running && slot == ScrubSlot;
  assign event_in_command_slot = command_slot && event_waiting &&
                                 (!command_waiting_q || event_turn_q);
  assign event_in_scrub_slot = scrub_slot && event_waiting && event_passed_q;
  assign issue_alloc = running && alloc_ask_valid_i;
  assign issue_scrub = scrub_slot && !event_in_scrub_slot;
  assign issue_command = command_slot && command_waiting_q && !event_in_command_slot;
  assign issue_commit = running && !alloc_ask_valid_i && !scrub_slot && !command_slot &&
                        commit_valid_i ||
                        command_slot && !issue_command && !event_in_command_slot && commit_valid_i;
  assign issue_event = event_in_command_slot || event_in_scrub_slot ||
                       running && !alloc_ask_valid_i && !scrub_slot && !command_slot &&
                       !commit_valid_i && event_waiting;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_turn_q   <= 1'b0;
      event_passed_q <= 1'b0;
    end else begin
      if (issue_command) begin
        event_turn_q <= 1'b1;
      end else if (event_in_command_slot) begin
        event_turn_q <= 1'b0;
      end

      if (issue_event) begin
        event_passed_q <= 1'b0;
      end else if (issue_command && event_waiting) begin
        event_passed_q <= 1'b1;
      end
    end
  end

  always_comb begin
    issue_op       = '0;
    issue_op.valid = issue_alloc || issue_command || issue_scrub || issue_commit || issue_event;
    if (issue_alloc) begin
      issue_op.kind     = UPD_ALLOC;
      issue_op.index    = SaRowWidth'(alloc_ask_i.sa.index);
      issue_op.index_ok = 32'(alloc_ask_i.sa.index) < NumSas;
      issue_op.gen      = alloc_ask_i.sa.gen;
      issue_op.length   = alloc_ask_i.length;
    end else if (issue_command) begin
      issue_op.kind     = UPD_COMMAND;
      issue_op.index    = command_q.index;
      issue_op.index_ok = 1'b1;
      issue_op.gen      = command_q.gen;
    end else if (issue_scrub) begin
      issue_op.kind     = UPD_SCRUB;
      issue_op.index    = scrub_row_q;
      issue_op.index_ok = 1'b1;
    end else if (issue_event) begin
      issue_op.kind     = UPD_EVENT;
      issue_op.index    = event_row;
      issue_op.index_ok = 1'b1;
    end else begin
      issue_op.kind     = UPD_COMMIT;
      issue_op.index    = SaRowWidth'(commit_i.req.sa.index);
      issue_op.index_ok = 32'(commit_i.req.sa.index) < NumSas;
      issue_op.gen      = commit_i.req.sa.gen;
      issue_op.length   = commit_i.req.length;
      issue_op.seq      = commit_i.req.seq;
      issue_op.icv_ok   = commit_i.req.icv_ok;
      issue_op.synced   = commit_i.synced;
      issue_op.tag      = commit_i.req.tag;
    end
  end

  assign commit_pop_o = issue_commit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_row_q <= '0;
    end else if (issue_scrub) begin
      scrub_row_q <= scrub_row_q == SaRowWidth'(NumSas - 1) ? '0 : scrub_row_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Rows that still owe events
  // ---------------------------------------------------------------------------

  // A row that finds all eight entries in use is left to its next op or scrub visit, which raise
  // what it still owes. Repeated rows are not merged, since an event op that finds nothing owed
  // is harmless.
  localparam int unsigned EventRows = 8;

  event_set_t                           post;
  logic                                 more;
  logic       [         SaRowWidth-1:0] again_row;
  event_set_t                           reported;
  logic                                 again;
  logic                                 unused_event_room;
  logic       [$clog2(EventRows+1)-1:0] unused_event_count;

  // The queue's answer comes from its flops and the merge's turn flop, so the event offered by
  // the write stage is marked reported in the cycle it is taken. A taken event asks for the next
  // one. One that gave way asks for itself again, because it was neither queued nor dropped. After
  // a drop the rest waits for the row's next op or scrub visit, so a full queue is not asked again
  // every few cycles.
  assign reported = evt_ready_i ? post : '0;
  assign again    = (evt_ready_i && more) || (evt_yield_i && post != '0);

  sme_fifo #(
      .Width(SaRowWidth),
      .Depth(EventRows)
  ) u_event_rows (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(again),
      .push_ready_o(unused_event_room),
      .push_data_i (again_row),
      .pop_valid_o (event_waiting),
      .pop_ready_i (issue_event),
      .pop_data_o  (event_row),
      .count_o     (unused_event_count)
  );

  // ---------------------------------------------------------------------------
  // Command holding register
  // ---------------------------------------------------------------------------

  logic command_answer;

  assign sa_op_ready_o  = init_done_i && !command_full_q;
  assign command_accept = sa_op_valid_i && sa_op_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      command_full_q    <= 1'b0;
      command_waiting_q <= 1'b0;
    end else begin
      if (command_accept) begin
        command_full_q    <= 1'b1;
        command_waiting_q <= 1'b1;
      end else begin
        if (issue_command) begin
          command_waiting_q <= 1'b0;
        end
        if (command_answer) begin
          command_full_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (command_accept) begin
      command_q <= sa_op_i;
    end
  end

  assign command_o = command_q;

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------

  upd_op_t read_q;
  upd_op_t read_kept;
  upd_op_t fetch_q;
  upd_op_t ram_q;
  upd_op_t decode_q;
  upd_op_t compute_q;
  upd_op_t write_q;

  // An allocation that the result rules refused is dropped here, before it can spend a number.
  always_comb begin
    read_kept = read_q;
    if (read_q.kind == UPD_ALLOC && !alloc_valid_i) begin
      read_kept.valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q    <= '0;
      fetch_q   <= '0;
      ram_q     <= '0;
      decode_q  <= '0;
      compute_q <= '0;
      write_q   <= '0;
    end else begin
      read_q    <= issue_op;
      fetch_q   <= read_kept;
      ram_q     <= fetch_q;
      decode_q  <= ram_q;
      compute_q <= decode_q;
      write_q   <= compute_q;
    end
  end

  // sme_life reads the limits a stage after the tile read, so that its bounds meet the op in
  // the compute stage
  assign read_op_o   = fetch_q;
  assign decode_op_o = decode_q;

  // ---------------------------------------------------------------------------
  // Master
  // ---------------------------------------------------------------------------

  // The master takes the issue cycle's address into its own per-group copies of the read stage
  // register, and its group registers feed decode_code_q.
  logic                       master_we;
  logic [     SaRowWidth-1:0] master_wrow;
  logic [MasterCodeWidth-1:0] master_wcode;
  logic [MasterCodeWidth-1:0] master_rcode;
  logic [MasterCodeWidth-1:0] decode_code_q;

  sme_ram_1r1w_groups #(
      .Width       (MasterCodeWidth),
      .Depth       (NumSas),
      .GroupRows   (MasterGroupRows),
      .ReadLatency (MasterReadLatency),
      .WriteLatency(MasterWriteLatency)
  ) u_master (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (issue_op.valid),
      .raddr_i(issue_op.index),
      .rdata_o(master_rcode),
      .we_i   (master_we),
      .waddr_i(master_wrow),
      .wdata_i(master_wcode)
  );

  always_ff @(posedge clk_i) begin
    if (ram_q.valid) begin
      decode_code_q <= master_rcode;
    end
  end

  // ---------------------------------------------------------------------------
  // ECC stage and forward matches
  // ---------------------------------------------------------------------------

  sa_state_t                       decoded_state;
  sa_window_t                      decoded_window;
  logic                            state_single;
  logic                            state_double;
  logic       [WindowSegments-1:0] window_single;
  logic       [WindowSegments-1:0] window_double;

  sme_secded_dec #(
      .DataWidth(StateWidth)
  ) u_state_dec (
      .code_i  (decode_code_q[StateCodeWidth-1:0]),
      .data_o  (decoded_state),
      .single_o(state_single),
      .double_o(state_double)
  );

  for (genvar segment = 0; segment < WindowSegments; segment++) begin : g_window_dec
    sme_secded_dec #(
        .DataWidth(WindowSegmentWidth)
    ) u_dec (
        .code_i  (decode_code_q[StateCodeWidth+segment*SegmentCodeWidth+:SegmentCodeWidth]),
        .data_o  (decoded_window[segment*WindowSegmentWidth+:WindowSegmentWidth]),
        .single_o(window_single[segment]),
        .double_o(window_double[segment])
    );
  end

  // corrected words are written back by the op itself or by the next scrub of the row
  logic unused_single;
  assign unused_single = state_single ^ (^window_single);

  // Ops behind the write stage, youngest first
  logic    [ HistoryRows-1:0]                 history_valid_q;
  logic    [ HistoryRows-1:0][SaRowWidth-1:0] history_row_q;
  sa_row_t [HistoryDepth-1:0]                 history_data_q;
  logic    [HistoryDepth-1:0]                 history_bad_q;

  // Far sources, compared in the group register stage. An op there meets them next cycle at
  // history entries 2 and on, and the ECC stage takes the youngest in place of the RAM word.
  logic    [  FarSources-1:0]                 far_match;
  logic    [  FarSources-1:0]                 far_forward;
  logic    [  FarSources-1:0]                 far_forward_q;
  sa_row_t                                    far_row;
  logic                                       far_bad;

  for (genvar source = 0; source < FarSources; source++) begin : g_far_match
    assign far_match[source] = history_valid_q[source+1] && history_row_q[source+1] == ram_q.index;
  end

  always_comb begin
    far_forward = '0;
    for (int unsigned source = 0; source < FarSources; source++) begin
      far_forward[source] = far_match[source] && !(|far_forward);
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_q.valid) begin
      far_forward_q <= far_forward;
    end
  end

  always_comb begin
    far_row = '0;
    far_bad = 1'b0;
    for (int unsigned source = 0; source < FarSources; source++) begin
      if (far_forward_q[source]) begin
        far_row = history_data_q[source+2];
        far_bad = history_bad_q[source+2];
      end
    end
  end

  sa_row_t                       operand_ram_q;
  logic                          operand_ram_bad_q;
  logic        [NearSources-1:0] forward_q;
  logic        [NearSources-1:0] match;
  logic        [NearSources-1:0] forward;
  commit_aux_t                   aux_q;

  // the near sources of the compute stage next cycle are the ops now one stage further on
  assign match[0] = compute_q.valid && compute_q.index == decode_q.index;
  assign match[1] = write_q.valid && write_q.index == decode_q.index;
  for (genvar source = 2; source < NearSources; source++) begin : g_match
    assign match[source] = history_valid_q[source-2] && history_row_q[source-2] == decode_q.index;
  end

  // youngest source wins, chosen here so that the compute stage starts from a one-hot select
  always_comb begin
    forward = '0;
    for (int unsigned source = 0; source < NearSources; source++) begin
      forward[source] = match[source] && !(|forward);
    end
  end

  always_ff @(posedge clk_i) begin
    if (decode_q.valid) begin
      if (|far_forward_q) begin
        operand_ram_q     <= far_row;
        operand_ram_bad_q <= far_bad;
      end else begin
        operand_ram_q     <= '{state: decoded_state, window: decoded_window};
        operand_ram_bad_q <= state_double || |window_double;
      end
      forward_q <= forward;
      aux_q     <= commit_aux(decode_q.seq);
    end
  end

  // ---------------------------------------------------------------------------
  // Compute stage
  // ---------------------------------------------------------------------------

  sa_row_t                   write_row_q;
  logic                      write_bad_q;
  sa_row_t                   written_row;
  sa_row_t [NearSources-1:0] source_row;
  logic    [NearSources-1:0] source_bad;
  sa_row_t                   operand;
  logic                      operand_bad;

  // the write stage's row as it lands, with the event taken this cycle
  always_comb begin
    written_row                = write_row_q;
    written_row.state.reported = write_row_q.state.reported | reported;
  end

  assign source_row[0] = written_row;
  assign source_bad[0] = write_bad_q;
  for (genvar source = 1; source < NearSources; source++) begin : g_source
    assign source_row[source] = history_data_q[source-1];
    assign source_bad[source] = history_bad_q[source-1];
  end

  always_comb begin
    operand     = operand_ram_q;
    operand_bad = operand_ram_bad_q;
    for (int unsigned source = 0; source < NearSources; source++) begin
      if (forward_q[source]) begin
        operand     = source_row[source];
        operand_bad = source_bad[source];
      end
    end
  end

  sa_row_t               next_row;
  logic                  next_bad;
  logic                  next_write;
  logic                  next_replica_write;
  logic                  next_poison;
  logic                  next_counted;
  logic                  next_advance;
  logic                  soft_reach;
  logic                  hard_reach;
  event_set_t            owed;
  alloc_status_e         alloc_status;
  logic           [63:0] alloc_seq;
  commit_status_e        commit_status;

  sme_seq_reach u_reach (
      .op_i        (compute_q),
      .state_i     (operand.state),
      .bounds_i    (bounds_i),
      .soft_reach_o(soft_reach),
      .hard_reach_o(hard_reach)
  );

  sme_seq_compute u_compute (
      .op_i           (compute_q),
      .aux_i          (aux_q),
      .command_i      (command_q),
      .operand_i      (operand),
      .operand_bad_i  (operand_bad),
      .limits_bad_i   (limits_bad_i),
      .soft_reach_i   (soft_reach),
      .hard_reach_i   (hard_reach),
      .advance_o      (next_advance),
      .counted_o      (next_counted),
      .next_o         (next_row),
      .next_bad_o     (next_bad),
      .write_o        (next_write),
      .replica_write_o(next_replica_write),
      .poison_o       (next_poison),
      .owed_o         (owed),
      .alloc_status_o (alloc_status),
      .alloc_seq_o    (alloc_seq),
      .commit_status_o(commit_status)
  );

  logic unused_compute;
  assign unused_compute = next_counted ^ next_advance;

  // write stage offers what the op owes
  sme_seq_event u_event (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .compute_valid_i(compute_q.valid),
      .owed_i         (owed),
      .owed_index_i   (compute_q.index),
      .owed_gen_i     (operand.state.gen),
      .evt_valid_o    (evt_valid_o),
      .evt_o          (evt_o),
      .post_o         (post),
      .more_o         (more),
      .again_row_o    (again_row)
  );

  // ---------------------------------------------------------------------------
  // Write stage
  // ---------------------------------------------------------------------------

  logic                  write_en_q;
  logic                  replica_en_q;
  logic                  report_q;
  logic                  poison_q;
  alloc_status_e         alloc_status_q;
  logic           [63:0] alloc_seq_q;
  commit_status_e        commit_status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_en_q   <= 1'b0;
      replica_en_q <= 1'b0;
      report_q     <= 1'b0;
    end else begin
      write_en_q   <= compute_q.valid && next_write;
      replica_en_q <= compute_q.valid && next_replica_write;
      report_q     <= compute_q.valid && compute_q.index_ok && operand_bad;
    end
  end

  always_ff @(posedge clk_i) begin
    if (compute_q.valid) begin
      write_row_q     <= next_row;
      write_bad_q     <= next_bad;
      poison_q        <= next_poison;
      alloc_status_q  <= alloc_status;
      alloc_seq_q     <= alloc_seq;
      commit_status_q <= commit_status;
    end
  end

  // The event taken this cycle flips one reported bit. The code is linear, so its check bits are
  // added to the row's code instead of encoding after the late taken signal.
  sa_state_t                       reported_delta;
  logic      [ StateCodeWidth-1:0] state_code;
  logic      [ StateCodeWidth-1:0] delta_code;
  logic      [WindowCodeWidth-1:0] window_code;

  always_comb begin
    reported_delta          = '0;
    reported_delta.reported = reported;
  end

  sme_secded_enc #(
      .DataWidth(StateWidth)
  ) u_state_enc (
      .data_i(init_write_i ? '0 : write_row_q.state),
      .code_o(state_code)
  );

  sme_secded_enc #(
      .DataWidth(StateWidth)
  ) u_delta_enc (
      .data_i(init_write_i ? '0 : reported_delta),
      .code_o(delta_code)
  );

  for (genvar segment = 0; segment < WindowSegments; segment++) begin : g_window_enc
    sme_secded_enc #(
        .DataWidth(WindowSegmentWidth)
    ) u_enc (
        .data_i(init_write_i ? '0 :
                               write_row_q.window[segment*WindowSegmentWidth+:WindowSegmentWidth]),
        .code_o(window_code[segment*SegmentCodeWidth+:SegmentCodeWidth])
    );
  end

  assign master_we = init_write_i || write_en_q;
  assign master_wrow = init_write_i ? init_row_i : write_q.index;
  assign master_wcode = !init_write_i && poison_q ? {WindowPoison, StatePoison} :
                                                    {window_code, state_code ^ delta_code};

  assign replica_we_o = init_write_i || replica_en_q;
  assign replica_row_o = init_write_i ? init_row_i : write_q.index;
  assign replica_data_o = init_write_i ? '0 : replica_of(write_row_q);
  assign replica_poison_o = !init_write_i && poison_q;

  // history behind the write stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_valid_q <= '0;
    end else begin
      history_valid_q[0] <= write_q.valid;
      for (int unsigned entry = 1; entry < HistoryRows; entry++) begin
        history_valid_q[entry] <= history_valid_q[entry-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    history_row_q[0]  <= write_q.index;
    history_data_q[0] <= written_row;
    history_bad_q[0]  <= write_bad_q;
    for (int unsigned entry = 1; entry < HistoryRows; entry++) begin
      history_row_q[entry] <= history_row_q[entry-1];
    end
    for (int unsigned entry = 1; entry < HistoryDepth; entry++) begin
      history_data_q[entry] <= history_data_q[entry-1];
      history_bad_q[entry]  <= history_bad_q[entry-1];
    end
  end

  // An op that met an uncorrectable row, read or forwarded, reports it from the write stage.
  assign report_valid_o = report_q;
  assign report_row_o = write_q.index;

  // Answers
  assign alloc_rsp_valid_o = write_q.valid && write_q.kind == UPD_ALLOC;
  assign alloc_rsp_o.status = alloc_status_q;
  assign alloc_rsp_o.seq = alloc_seq_q;

  // commits and commands, once their writes have landed
  sme_seq_answer u_answer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_op_i     (write_q),
      .commit_status_i(commit_status_q),
      .written_state_i(written_row.state),
      .written_bad_i  (write_bad_q),
      .commit_done_o  (commit_done_o),
      .commit_rsp_o   (commit_rsp_o),
      .command_done_o (command_answer),
      .command_rsp_o  (sa_op_rsp_o)
  );

  assign sa_op_rsp_valid_o = command_answer;

  assign sync_o = write_q.valid && write_q.kind == UPD_COMMAND && command_q.op == SA_OP_SYNC;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `SME_ASSERT_KNOWN(AllocValidKnown, {alloc_ask_valid_i, alloc_valid_i})
  `SME_ASSERT_KNOWN(PhaseKnown, phase_i)
  `SME_ASSERT(AllocKnown, alloc_ask_valid_i |-> !$isunknown(alloc_ask_i))
  `SME_ASSERT(NoAllocInFreePhase, alloc_ask_valid_i |-> phase_i != FreePhase)
  `SME_ASSERT(NoAllocDuringInit, alloc_ask_valid_i |-> !init_write_i)
  `SME_ASSERT(AllocKeptOnlyWhenAsked, alloc_valid_i |-> read_q.valid && read_q.kind == UPD_ALLOC)
  `SME_ASSERT(AllocKeptAsAsked, alloc_valid_i |-> alloc_i == $past(alloc_ask_i))
  // The release edge itself is not checked, because disable iff sees the new reset value there
  // while the wheel still holds its reset phase.
  `SME_ASSERT(PhaseCounts, $past(rst_ni) |-> phase_i == $past(phase_i) + 2'd1)
  `SME_ASSERT(OneIssue, $onehot0(
                            {issue_alloc, issue_command, issue_scrub, issue_commit, issue_event}))
  `SME_ASSERT(AllocLatencyFixed, alloc_valid_i |-> ##(AllocLatency) alloc_rsp_valid_o)
  `SME_ASSERT(AllocAnsweredOnlyWhenAsked, alloc_rsp_valid_o |-> $past(alloc_valid_i, AllocLatency))
  `SME_ASSERT(CommitLatencyFixed, commit_pop_o |-> ##(WriteStage+LandDelay) commit_done_o)
  `SME_ASSERT(CommandLatencyFixed, issue_command |-> ##(WriteStage+LandDelay+1) sa_op_rsp_valid_o)
  `SME_ASSERT(CommandHeld, sa_op_valid_i && !sa_op_ready_o |=> sa_op_valid_i && $stable(sa_op_i))
  `SME_ASSERT(OneForwardSource, compute_q.valid |-> $onehot0(forward_q))
  `SME_ASSERT(OneFarSource, decode_q.valid |-> $onehot0(far_forward_q))
  `SME_ASSERT(NoWriteDuringInit, init_write_i |-> !write_en_q && !replica_en_q)
  `SME_ASSERT(ReplicaWithMaster, replica_en_q |-> write_en_q)
  `SME_ASSERT(CommitKnown, commit_pop_o |-> !$isunknown(commit_i))
  `SME_ASSERT(OpIndexKnown, read_q.valid |-> !$isunknown(read_q.index))
  `SME_ASSERT(AnswersKnown, write_q.valid |-> !$isunknown({alloc_status_q, commit_status_q}))
  `SME_ASSERT(EventAnswersKnown, post != '0 |-> !$isunknown({evt_ready_i, evt_yield_i}))
  `SME_ASSERT(ReadyOrYield, !(evt_ready_i && evt_yield_i))

endmodule
