// Sequence numbers through sme_seq_update, its forwarding and its master RAM, for the proof flow
module sme_formal_seqfwd
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_ecc_pkg::*;
  import sme_seq_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           init_done_i,
    input logic                           alloc_ask_valid_i,
    input alloc_req_t                     alloc_ask_i,
    input logic                           alloc_keep_i,
    input logic                           commit_valid_i,
    input commit_entry_t                  commit_i,
    input logic                           sa_op_valid_i,
    input sa_op_t                         sa_op_i,
    input logic                           limits_bad_i,
    input sa_bounds_t                     bounds_i,
    input logic                           evt_ready_i,
    input logic                           evt_yield_i,
    input logic          [SaRowWidth-1:0] pick_row_i,
    input logic          [  SeqWidth-1:0] pick_seq_i
);

  localparam int unsigned StateCodeWidth = StateWidth + secded_parity_width(StateWidth);
  localparam int unsigned SegmentCodeWidth = WindowSegmentWidth + secded_parity_width(
      WindowSegmentWidth
  );
  localparam int unsigned MasterCodeWidth = StateCodeWidth + WindowSegments * SegmentCodeWidth;

  // Reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // Wheel phase, from any start
  logic [1:0] phase_q;
  always_ff @(posedge clk_i) phase_q <= phase_q + 2'd1;

  // Initialization sweep, as sme_seq runs it
  logic                  init_busy_q;
  logic [SaRowWidth-1:0] init_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_row_q  <= '0;
    end else if (init_busy_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == SaRowWidth'(NumSas - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  // Unit under proof
  logic           alloc_valid;
  alloc_req_t     alloc;
  logic           alloc_rsp_valid;
  alloc_rsp_t     alloc_rsp;
  logic           commit_pop;
  logic           commit_done;
  commit_rsp_t    commit_rsp;
  logic           sa_op_ready;
  logic           sa_op_rsp_valid;
  sa_op_rsp_t     sa_op_rsp;
  logic           sync;
  logic           replica_we;
  logic [SaRowWidth-1:0] replica_row;
  sa_replica_t    replica_data;
  logic           replica_poison;
  upd_op_t        read_op;
  sa_op_t         command;
  upd_op_t        decode_op;
  logic           evt_valid;
  evt_t           evt;
  logic           report_valid;
  logic [SaRowWidth-1:0] report_row;

  sme_seq_update u_update (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .init_write_i        (init_busy_q),
      .init_row_i          (init_row_q),
      .init_done_i         (init_done_i),
      .phase_i             (phase_q),
      .alloc_ask_valid_i   (alloc_ask_valid_i),
      .alloc_ask_i         (alloc_ask_i),
      .alloc_valid_i       (alloc_valid),
      .alloc_i             (alloc),
      .alloc_rsp_valid_o   (alloc_rsp_valid),
      .alloc_rsp_o         (alloc_rsp),
      .commit_valid_i      (commit_valid_i),
      .commit_i            (commit_i),
      .commit_pop_o        (commit_pop),
      .commit_done_o       (commit_done),
      .commit_rsp_o        (commit_rsp),
      .sa_op_valid_i       (sa_op_valid_i),
      .sa_op_ready_o       (sa_op_ready),
      .sa_op_i             (sa_op_i),
      .sa_op_rsp_valid_o   (sa_op_rsp_valid),
      .sa_op_rsp_o         (sa_op_rsp),
      .sync_o              (sync),
      .replica_we_o        (replica_we),
      .replica_row_o       (replica_row),
      .replica_data_o      (replica_data),
      .replica_poison_o    (replica_poison),
      .read_op_o           (read_op),
      .command_o           (command),
      .decode_op_o         (decode_op),
      .limits_bad_i        (limits_bad_i),
      .bounds_i            (bounds_i),
      .evt_valid_o         (evt_valid),
      .evt_o               (evt),
      .evt_ready_i         (evt_ready_i),
      .evt_yield_i         (evt_yield_i),
      .report_valid_o      (report_valid),
      .report_row_o        (report_row)
  );

  // Driving side. An allocation is never asked in the free phase or during the sweep, and an
  // ask in the read stage is kept or dropped freely a cycle later. The SA command channel may
  // open early, which lets a command wait for the first command slot.
  always_comb assume (!alloc_ask_valid_i || (phase_q != FreePhase && !init_busy_q));

  alloc_req_t alloc_ask_q;

  always_ff @(posedge clk_i) begin
    alloc_ask_q <= alloc_ask_i;
  end

  assign alloc_valid = alloc_keep_i && u_update.read_q.valid && u_update.read_q.kind == UPD_ALLOC;
  assign alloc       = alloc_ask_q;

  // The queue's ready and the log's turn are never high together, and either may be high with no
  // event on offer. The limits and their bounds are left free, since the proof is about
  // forwarding.
  always_comb assume (!(evt_ready_i && evt_yield_i));

  logic       owed_valid_q;
  event_set_t owed_q;

  assign owed_valid_q = u_update.u_event.owed_valid_q;
  assign owed_q       = u_update.u_event.owed_q;

  // Pipeline as the proof reads it
  upd_op_t        compute_op;
  upd_op_t        write_op;
  sa_op_t         command_held;
  sa_row_t        operand;
  logic           operand_bad;
  alloc_status_e  alloc_status;
  logic    [63:0] alloc_seq;
  commit_status_e commit_status;
  logic           write_en;
  sa_row_t        written_row;

  assign compute_op    = u_update.compute_q;
  assign write_op      = u_update.write_q;
  assign command_held  = u_update.command_q;
  assign operand       = u_update.operand;
  assign operand_bad   = u_update.operand_bad;
  assign alloc_status  = u_update.alloc_status;
  assign alloc_seq     = u_update.alloc_seq;
  assign commit_status = u_update.commit_status;
  assign write_en      = u_update.write_en_q;
  assign written_row   = u_update.written_row;

  // Ops in every stage, read to write
  localparam int unsigned Stages = WriteStage - ReadStage + 1;

  upd_op_t stage_op[Stages];
  assign stage_op[0] = u_update.read_q;
  assign stage_op[1] = u_update.fetch_q;
  assign stage_op[2] = u_update.ram_q;
  assign stage_op[3] = u_update.decode_q;
  assign stage_op[4] = compute_op;
  assign stage_op[5] = write_op;

  logic [Stages-1:0] command_in_flight;
  for (genvar stage = 0; stage < Stages; stage++) begin : g_command
    assign command_in_flight[stage] = stage_op[stage].valid && stage_op[stage].kind == UPD_COMMAND;
  end

  // Sequential reference: every row as the ops wrote it back, in op order
  sa_row_t shadow_q[NumSas];

  always_ff @(posedge clk_i) begin
    if (init_busy_q) begin
      shadow_q[init_row_q] <= '0;
    end else if (write_en) begin
      shadow_q[write_op.index] <= written_row;
    end
  end

  // the row the op in the compute stage must start from
  sa_row_t expected;
  assign expected = write_en && write_op.index == compute_op.index ? written_row :
                                                                     shadow_q[compute_op.index];

  // Master words the reference rows encode to
  logic [MasterCodeWidth-1:0] shadow_code[NumSas];

  for (genvar row = 0; row < NumSas; row++) begin : g_code
    logic [StateCodeWidth-1:0] state_code;
    logic [WindowSegments-1:0][SegmentCodeWidth-1:0] window_code;

    sme_secded_enc #(
        .DataWidth(StateWidth)
    ) u_state_enc (
        .data_i(shadow_q[row].state),
        .code_o(state_code)
    );

    for (genvar segment = 0; segment < WindowSegments; segment++) begin : g_segment
      sme_secded_enc #(
          .DataWidth(WindowSegmentWidth)
      ) u_enc (
          .data_i(shadow_q[row].window[segment*WindowSegmentWidth+:WindowSegmentWidth]),
          .code_o(window_code[segment])
      );
    end

    assign shadow_code[row] = {window_code, state_code};
  end

  // One SA row and one number, picked freely in the reset cycle and held
  logic [SaRowWidth-1:0] watched_row_q;
  logic [  SeqWidth-1:0] watched_seq_q;

  always_ff @(posedge clk_i) begin
    if (!started_q) begin
      watched_row_q <= pick_row_i;
      watched_seq_q <= pick_seq_i;
    end
  end

  // Answers of the op in the write stage
  logic renewal;
  logic alloc_ok;
  logic commit_ok;
  logic watched_alloc;
  logic watched_commit;

  assign renewal = write_op.valid && write_op.kind == UPD_COMMAND &&
                   write_op.index == watched_row_q &&
                   command_held.op inside {SA_OP_ADD, SA_OP_DELETE};
  assign alloc_ok = alloc_rsp_valid && alloc_rsp.status == ALLOC_OK;
  assign commit_ok = commit_done && commit_rsp.status == COMMIT_OK;
  assign watched_alloc = alloc_ok && write_op.index == watched_row_q &&
                         alloc_rsp.seq == watched_seq_q;
  assign watched_commit = commit_ok && write_op.index == watched_row_q &&
                          write_op.seq == watched_seq_q;

  // the watched number committed again, whatever the answer
  logic watched_commit_seen;
  assign watched_commit_seen = commit_done && write_op.index == watched_row_q &&
                               write_op.seq == watched_seq_q;

  // the watched number has been taken since the row's last add or delete
  logic allocated_q;
  logic committed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q <= 1'b0;
      committed_q <= 1'b0;
    end else if (renewal) begin
      allocated_q <= 1'b0;
      committed_q <= 1'b0;
    end else begin
      allocated_q <= allocated_q || watched_alloc;
      committed_q <= committed_q || watched_commit;
    end
  end

  // Window rules of the compute stage, proved on sme_seq_compute alone by the seqwin proof,
  // which gives it the commit helpers of its own number
  logic compute_renewal;
  logic compute_commit_ok;

  assign compute_renewal = compute_op.kind == UPD_COMMAND &&
                           command_held.op inside {SA_OP_ADD, SA_OP_DELETE};
  assign compute_commit_ok = compute_op.kind == UPD_COMMIT && commit_status == COMMIT_OK;

  always_comb begin
    if (u_update.aux_q == commit_aux(compute_op.seq)) begin
      assume (!compute_commit_ok || holds(u_update.next_row, compute_op.seq));
      assume (!compute_commit_ok || !holds(operand, compute_op.seq));
      assume (compute_renewal || !holds(operand, watched_seq_q) ||
              holds(u_update.next_row, watched_seq_q));
    end
  end

  // A row holds a number when the number is at or below its top, and in its window unless
  // 256 or more below
  function automatic logic holds(sa_row_t row, logic [SeqWidth-1:0] seq);
    logic [SeqWidth-1:0] below_top;
    below_top = row.state.seq - seq;
    return row.state.seq >= seq &&
           (below_top >= SeqWidth'(WindowSize) || row.window[seq[WindowPosWidth-1:0]]);
  endfunction

  sa_row_t watched;
  logic    write_keeps_watched;
  assign watched = shadow_q[watched_row_q];
  assign write_keeps_watched = write_op.valid && write_op.index == watched_row_q && !renewal;

  // Ops behind the write stage, kept here as deep as the oldest read in flight. The unit keeps
  // the rows only as far as its far sources reach, one entry short of its data.
  localparam int unsigned Ages = WriteStage - ReadStage;
  localparam int unsigned DataAges = FarSources + NearSources - 2;
  localparam int unsigned RowAges = FarSources + 1;

  logic    [    Ages-1:0]                 history_valid;
  logic    [    Ages-1:0][SaRowWidth-1:0] history_row;
  sa_row_t [DataAges-1:0]                 history_data;
  logic    [DataAges-1:0]                 history_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_valid <= '0;
    end else begin
      history_valid <= {history_valid[Ages-2:0], write_op.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    history_row <= {history_row[Ages-2:0], write_op.index};
  end

  assign history_data = u_update.history_data_q;
  assign history_bad  = u_update.history_bad_q;

  function automatic logic written_since(logic [SaRowWidth-1:0] index, logic write_valid,
                                         logic [SaRowWidth-1:0] write_index, int unsigned ages,
                                         logic [Ages-1:0] valid,
                                         logic [Ages-1:0][SaRowWidth-1:0] rows);
    logic found;
    found = write_valid && write_index == index;
    for (int unsigned age = 0; age < ages; age++) begin
      found = found || (valid[age] && rows[age] == index);
    end
    return found;
  endfunction

  logic                fetch_fresh;
  logic                ram_fresh;
  logic                decode_fresh;
  logic [DataAges-1:0] history_fresh;

  assign fetch_fresh = !written_since(u_update.fetch_q.index, write_op.valid, write_op.index, 1,
                                      history_valid, history_row);
  assign ram_fresh = !written_since(u_update.ram_q.index, write_op.valid, write_op.index, 2,
                                    history_valid, history_row);
  assign decode_fresh = !written_since(u_update.decode_q.index, write_op.valid, write_op.index, 3,
                                       history_valid, history_row);
  // forward selects the ops in the ECC and compute stages must hold, youngest first
  logic [FarSources-1:0] far_expected;
  logic [NearSources-1:0] near_expected;
  logic compute_fresh;

  always_comb begin
    far_expected = '0;
    for (int unsigned source = 0; source < FarSources; source++) begin
      far_expected[source] = history_valid[source+2] &&
                             history_row[source+2] == u_update.decode_q.index && !(|far_expected);
    end
    near_expected    = '0;
    near_expected[0] = write_op.valid && write_op.index == compute_op.index;
    for (int unsigned source = 1; source < NearSources; source++) begin
      near_expected[source] = history_valid[source-1] &&
                              history_row[source-1] == compute_op.index && !(|near_expected);
    end
  end

  assign compute_fresh = !written_since(compute_op.index, write_op.valid, write_op.index, 3,
                                        history_valid, history_row);

  for (genvar age = 0; age < DataAges; age++) begin : g_history_fresh
    assign history_fresh[age] = !written_since(history_row[age], write_op.valid, write_op.index,
                                               age, history_valid, history_row);
  end

  // Properties
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // the compute stage starts from the row as every older op left it
      if (compute_op.valid) begin
        assert (!operand_bad);
        assert (operand == expected);
      end

      // an allocation takes the next number and never wraps
      if (compute_op.valid && compute_op.kind == UPD_ALLOC && alloc_status == ALLOC_OK) begin
        assert (alloc_seq == expected.state.seq + 64'd1);
        assert (alloc_seq != '0);
        assert (expected.state.esn || alloc_seq <= 64'h0000_0000_ffff_ffff);
      end

      // a number is allocated or committed OK once per add or delete of its SA
      cover (allocated_q && alloc_ok && write_op.index == watched_row_q);
      cover (committed_q && watched_commit_seen);
      assert (!(allocated_q && watched_alloc));
      assert (!(committed_q && watched_commit));

      // Strengthening
      for (int unsigned row = 0; row < NumSas; row++) begin
        if (!init_busy_q || row < 32'(init_row_q)) begin
          assert (u_update.u_master.g_array.mem_q[row] == shadow_code[row]);
        end
      end
      if (init_busy_q) begin
        for (int unsigned stage = 0; stage < Stages; stage++) assert (!stage_op[stage].valid);
        assert (u_update.history_valid_q == '0 && history_valid == '0);
        assert (!allocated_q && !committed_q);
      end
      assert (!u_update.command_waiting_q || u_update.command_full_q);
      assert ($countones({command_in_flight, u_update.u_answer.command_done_q}) <= 1);
      if (u_update.u_answer.command_done_q) begin
        assert (u_update.command_full_q && !u_update.command_waiting_q);
      end
      for (int unsigned stage = 0; stage < Stages; stage++) begin
        if (stage_op[stage].valid) begin
          assert (stage_op[stage].kind inside {UPD_ALLOC, UPD_COMMIT, UPD_COMMAND, UPD_SCRUB,
                                               UPD_EVENT});
        end
        if (stage_op[stage].valid && stage_op[stage].kind == UPD_COMMAND) begin
          assert (u_update.command_full_q && !u_update.command_waiting_q);
          assert (stage_op[stage].index == command_held.index &&
                  stage_op[stage].gen == command_held.gen);
        end
      end

      // reads in flight hold the master word of their row, unless a younger write will be
      // forwarded over it
      if (u_update.read_q.valid) begin
        assert (u_update.u_master.g_array.g_address.re_q);
        assert (u_update.u_master.g_array.g_address.raddr_q == u_update.read_q.index);
      end
      if (u_update.fetch_q.valid) assert (u_update.u_master.g_array.g_group_register.group_read_q);
      if (u_update.fetch_q.valid && fetch_fresh) begin
        assert (u_update.u_master.g_array.tile_q == shadow_code[u_update.fetch_q.index]);
      end
      if (u_update.ram_q.valid && ram_fresh) begin
        assert (u_update.u_master.g_array.g_group_register.group_q ==
                shadow_code[u_update.ram_q.index]);
      end
      if (u_update.decode_q.valid && decode_fresh) begin
        assert (u_update.decode_code_q == shadow_code[u_update.decode_q.index]);
      end
      if (u_update.decode_q.valid) assert (u_update.far_forward_q == far_expected);
      if (compute_op.valid) begin
        assert (u_update.aux_q == commit_aux(compute_op.seq));
        assert (u_update.forward_q == near_expected);
        if (compute_fresh) begin
          assert (!u_update.operand_ram_bad_q);
          assert (u_update.operand_ram_q == shadow_q[compute_op.index]);
        end
      end

      // rows in the write stage and behind it
      assert (!write_en || (write_op.valid && !u_update.poison_q));
      assert (owed_valid_q == write_op.valid);
      if (write_op.valid) assert ((owed_q & u_update.write_row_q.state.reported) == '0);
      if (write_op.valid) begin
        assert (!u_update.write_bad_q);
        if (!write_en) assert (written_row == shadow_q[write_op.index]);
      end
      for (int unsigned age = 0; age < DataAges; age++) begin
        if (history_valid[age]) begin
          assert (!history_bad[age]);
          if (history_fresh[age]) assert (history_data[age] == shadow_q[history_row[age]]);
        end
      end
      for (int unsigned age = 0; age < RowAges; age++) begin
        assert (u_update.history_valid_q[age] == history_valid[age]);
        if (history_valid[age]) assert (u_update.history_row_q[age] == history_row[age]);
      end

      // answers in the write stage are what the row took
      if (alloc_ok) assert (write_en && written_row.state.seq == alloc_rsp.seq);
      if (commit_ok) assert (write_en && holds(written_row, write_op.seq));

      // the watched number stays taken
      if (allocated_q) begin
        assert (watched.state.seq >= watched_seq_q);
        if (write_keeps_watched) assert (written_row.state.seq >= watched_seq_q);
      end
      if (committed_q) begin
        assert (holds(watched, watched_seq_q));
        if (write_keeps_watched) assert (holds(written_row, watched_seq_q));
      end
    end
  end

endmodule
