// Cover points of the top-level tests, counted by make coverage

  // register offsets
  localparam logic [11:0] CoverArgFirst = 12'h040;
  localparam logic [11:0] CoverArgLast = 12'h09C;
  localparam logic [11:0] CoverCmdPush = 12'h0A0;
  localparam logic [11:0] CoverIrqStatus = 12'h010;
  localparam logic [11:0] CoverEvqLevel = 12'h01C;
  localparam logic [11:0] CoverAddrEventDrops = 12'h020;
  localparam logic [11:0] CoverEvqHead0 = 12'h0C0;

  localparam int unsigned CoverResultDepth = 32;
  localparam int unsigned CoverEvqDepth = 64;
  localparam int unsigned CoverWindow = 256;

  // lookups, checks and commits in flight
  int unsigned cover_ob_flight = 0;
  int unsigned cover_ib_flight = 0;
  int unsigned cover_sa_flight = 0;
  int unsigned cover_commit_flight = 0;

  // The counters clear on a clock edge in reset rather than at the reset edge, so the
  // reset group still sees what was in flight when the reset came.
  always @(posedge clk) begin
    if (!rst_n) begin
      cover_ob_flight     <= 0;
      cover_ib_flight     <= 0;
      cover_sa_flight     <= 0;
      cover_commit_flight <= 0;
    end else begin
      cover_ob_flight <= cover_ob_flight + 32'(ob_req_valid && ob_req_ready)
          - 32'(ob_res_valid && ob_res_ready);
      cover_ib_flight <= cover_ib_flight + 32'(ib_req_valid && ib_req_ready)
          - 32'(ib_res_valid && ib_res_ready);
      cover_sa_flight <= cover_sa_flight + 32'(sa_req_valid && sa_req_ready)
          - 32'(sa_res_valid && sa_res_ready);
      cover_commit_flight <= cover_commit_flight + 32'(commit_req_valid && commit_req_ready)
          - 32'(commit_rsp_valid && commit_rsp_ready);
    end
  end

  // results that waited on ready before they were taken
  logic cover_ob_waited = 1'b0;
  logic cover_ib_waited = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || (ob_res_valid && ob_res_ready)) cover_ob_waited <= 1'b0;
    else if (ob_res_valid) cover_ob_waited <= 1'b1;
    if (!rst_n || (ib_res_valid && ib_res_ready)) cover_ib_waited <= 1'b0;
    else if (ib_res_valid) cover_ib_waited <= 1'b1;
  end

  // AXI shadow of the staging words and of the words read
  logic [11:0] cover_aw_queue[$];
  logic [35:0] cover_w_queue[$];
  logic [11:0] cover_ar_queue[$];
  logic [31:0] cover_args[24];
  logic        cover_push;
  logic [ 7:0] cover_push_opcode;
  logic        cover_read;
  logic [11:0] cover_read_addr;
  logic [31:0] cover_read_data;

  always @(posedge clk) begin
    logic [11:0] addr;
    logic [35:0] word;

    cover_push <= 1'b0;
    cover_read <= 1'b0;
    if (!rst_n) begin
      cover_aw_queue.delete();
      cover_w_queue.delete();
      cover_ar_queue.delete();
      foreach (cover_args[i]) cover_args[i] <= '0;
    end else begin
      if (awvalid && awready) cover_aw_queue.push_back(awaddr);
      if (wvalid && wready) cover_w_queue.push_back({wstrb, wdata});
      if (arvalid && arready) cover_ar_queue.push_back(araddr);

      // one write a cycle is all the slave takes
      if (cover_aw_queue.size() > 0 && cover_w_queue.size() > 0) begin
        addr = cover_aw_queue.pop_front();
        word = cover_w_queue.pop_front();
        if (addr >= CoverArgFirst && addr <= CoverArgLast) begin
          for (int b = 0; b < 4; b++) begin
            if (word[32+b]) cover_args[(addr-CoverArgFirst)>>2][8*b+:8] <= word[8*b+:8];
          end
        end
        if (addr == CoverCmdPush && word[32]) begin
          cover_push        <= 1'b1;
          cover_push_opcode <= word[7:0];
        end
      end

      if (rvalid && rready && cover_ar_queue.size() > 0) begin
        cover_read      <= 1'b1;
        cover_read_addr <= cover_ar_queue.pop_front();
        cover_read_data <= rdata;
      end
    end
  end

  // selector results
  covergroup cover_ob_result_cg @(posedge clk);
    reason: coverpoint ob_res.reason iff (ob_res_valid && ob_res_ready) {
      bins match = {REASON_MATCH};
      bins no_match = {REASON_NO_MATCH};
      bins ecc = {REASON_ECC};
      bins sa_stopped = {REASON_SA_STOPPED};
      bins sa_stale = {REASON_SA_STALE};
      bins sa_error = {REASON_SA_ERROR};
    }
    action: coverpoint ob_res.action iff (ob_res_valid && ob_res_ready
                                         && ob_res.reason == REASON_MATCH) {
      bins bypass = {ACTION_BYPASS};
      bins discard = {ACTION_DISCARD};
      bins protect = {ACTION_PROTECT};
    }
    waited: coverpoint cover_ob_waited iff (ob_res_valid && ob_res_ready) {
      bins at_once = {1'b0};
      bins held = {1'b1};
    }
    action_waited: cross action, waited;
    esn: coverpoint ob_res.seq[63:32] != 0 iff (ob_res_valid && ob_res_ready
                                                && ob_res.reason == REASON_MATCH
                                                && ob_res.action == ACTION_PROTECT) {
      bins low = {1'b0};
      bins high = {1'b1};
    }
  endgroup

  covergroup cover_ib_result_cg @(posedge clk);
    reason: coverpoint ib_res.reason iff (ib_res_valid && ib_res_ready) {
      bins match = {REASON_MATCH};
      bins no_match = {REASON_NO_MATCH};
      bins ecc = {REASON_ECC};
      bins ib_mismatch = {REASON_IB_MISMATCH};
      bins ib_clear = {REASON_IB_CLEAR};
    }
    action: coverpoint ib_res.action iff (ib_res_valid && ib_res_ready
                                         && ib_res.reason == REASON_MATCH) {
      bins bypass = {ACTION_BYPASS};
      bins discard = {ACTION_DISCARD};
      bins protect = {ACTION_PROTECT};
    }
    waited: coverpoint cover_ib_waited iff (ib_res_valid && ib_res_ready) {
      bins at_once = {1'b0};
      bins held = {1'b1};
    }
    action_waited: cross action, waited;
  endgroup

  // SA checks and commits
  covergroup cover_sa_result_cg @(posedge clk);
    verdict: coverpoint sa_res.verdict iff (sa_res_valid && sa_res_ready) {
      bins pass = {VERDICT_PASS};
      bins replay = {VERDICT_REPLAY};
      bins too_old = {VERDICT_TOO_OLD};
      bins no_sa = {VERDICT_NO_SA};
      bins stopped = {VERDICT_STOPPED};
      bins error = {VERDICT_ERROR};
    }
    // a number inferred just past a wrap of the low half, inside the window
    wrap_edge: coverpoint sa_res.verdict iff (sa_res_valid && sa_res_ready
                                              && sa_res.seq[63:32] != 0
                                              && sa_res.seq[31:0] < CoverWindow) {
      bins pass = {VERDICT_PASS};
      bins replay = {VERDICT_REPLAY};
    }
    stalled: coverpoint sa_res_ready iff (sa_res_valid) {
      bins held = {1'b0};
      bins taken = {1'b1};
    }
  endgroup

  covergroup cover_commit_cg @(posedge clk);
    status: coverpoint commit_rsp.status iff (commit_rsp_valid && commit_rsp_ready) {
      bins ok = {COMMIT_OK};
      bins duplicate = {COMMIT_DUPLICATE};
      bins too_old = {COMMIT_TOO_OLD};
      bins stopped = {COMMIT_STOPPED};
      bins stale = {COMMIT_STALE};
      bins icv_fail = {COMMIT_ICV_FAIL};
      bins error = {COMMIT_ERROR};
    }
    stalled: coverpoint commit_rsp_ready iff (commit_rsp_valid) {
      bins held = {1'b0};
      bins taken = {1'b1};
    }
  endgroup

  // Completions and events as read from EVQ_HEAD0. BAD_ID has no bin, because the id
  // fields are exactly as wide as the tables, and NOT_BUILT none, because every build
  // holds every unit.
  logic cover_head;
  logic cover_completion;
  logic cover_event;
  logic cover_staging;
  logic cover_refused;

  assign cover_head = cover_read && cover_read_addr == CoverEvqHead0 && cover_read_data[31];
  assign cover_completion = cover_head && !cover_read_data[30];
  assign cover_event = cover_head && cover_read_data[30];
  assign cover_refused = cover_read_data[23:16] != CODE_OK;

  covergroup cover_completion_cg @(posedge clk);
    code: coverpoint cover_read_data[23:16] iff (cover_completion) {
      bins ok = {CODE_OK};
      bins bad_opcode = {CODE_BAD_OPCODE};
      bins bad_field = {CODE_BAD_FIELD};
      bins id_in_use = {CODE_ID_IN_USE};
      bins no_policy = {CODE_NO_POLICY};
      bins too_many_entries = {CODE_TOO_MANY_ENTRIES};
      bins table_full = {CODE_TABLE_FULL};
      bins batch_failed = {CODE_BATCH_FAILED};
      bins tables_not_empty = {CODE_TABLES_NOT_EMPTY};
      bins ecc_error = {CODE_ECC_ERROR};
      bins stale_handle = {CODE_STALE_HANDLE};
      bins not_poisoned = {CODE_NOT_POISONED};
      bins engine_not_synced = {CODE_ENGINE_NOT_SYNCED};
      bins key_in_use = {CODE_KEY_IN_USE};
      bins wrong_direction = {CODE_WRONG_DIRECTION};
    }
    opcode: coverpoint cover_read_data[7:0] iff (cover_completion) {
      bins nop = {OP_NOP};
      bins policy_add = {OP_POLICY_ADD};
      bins policy_delete = {OP_POLICY_DELETE};
      bins policy_modify = {OP_POLICY_MODIFY};
      bins commit = {OP_COMMIT};
      bins abort = {OP_ABORT};
      bins tuple_set = {OP_TUPLE_SET};
      bins policy_read = {OP_POLICY_READ};
      bins counter_read = {OP_COUNTER_READ};
      bins slot_clear = {OP_SLOT_CLEAR};
      bins sa_add = {OP_SA_ADD};
      bins sa_delete = {OP_SA_DELETE};
      bins sa_read = {OP_SA_READ};
      bins engine_sync = {OP_ENGINE_SYNC};
      bins sa_modify = {OP_SA_MODIFY};
      bins undefined = {[8'h0A : 8'h0F], [8'h15 : 8'hFF]};
    }
    // the commands that can both succeed and be refused
    checked: coverpoint cover_read_data[7:0] iff (cover_completion) {
      bins policy_add = {OP_POLICY_ADD};
      bins policy_delete = {OP_POLICY_DELETE};
      bins policy_modify = {OP_POLICY_MODIFY};
      bins commit = {OP_COMMIT};
      bins tuple_set = {OP_TUPLE_SET};
      bins slot_clear = {OP_SLOT_CLEAR};
      bins sa_add = {OP_SA_ADD};
      bins sa_delete = {OP_SA_DELETE};
      bins sa_modify = {OP_SA_MODIFY};
    }
    outcome: coverpoint cover_refused iff (cover_completion) {
      bins ok = {1'b0};
      bins refused = {1'b1};
    }
    checked_outcome: cross checked, outcome;
    event_type: coverpoint cover_read_data[7:0] iff (cover_event) {
      bins ecc_uncorrectable = {EVENT_ECC_UNCORRECTABLE};
      bins sa_soft_limit = {EVENT_SA_SOFT_LIMIT};
      bins sa_hard_limit = {EVENT_SA_HARD_LIMIT};
      bins sa_seq_exhausted = {EVENT_SA_SEQ_EXHAUSTED};
    }
  endgroup

  // port ranges and the widest IPv4 address range of a POLICY_ADD push
  typedef enum logic [1:0] {
    COVER_RANGE_OTHER,
    COVER_RANGE_FULL,
    COVER_RANGE_EDGES,
    COVER_RANGE_SINGLE
  } cover_range_e;

  function automatic cover_range_e cover_port_range(logic [31:0] word);
    if (word == 32'hFFFF_0000) return COVER_RANGE_FULL;
    if (word == 32'hFFFE_0001) return COVER_RANGE_EDGES;
    if (word[31:16] == word[15:0]) return COVER_RANGE_SINGLE;
    return COVER_RANGE_OTHER;
  endfunction

  logic cover_add;
  assign cover_add = cover_push && cover_push_opcode == OP_POLICY_ADD;

  covergroup cover_policy_add_cg @(posedge clk);
    src_port: coverpoint cover_port_range(cover_args[4]) iff (cover_add) {
      bins full = {COVER_RANGE_FULL};
      bins edges = {COVER_RANGE_EDGES};
      bins single = {COVER_RANGE_SINGLE};
    }
    dst_port: coverpoint cover_port_range(cover_args[5]) iff (cover_add) {
      bins full = {COVER_RANGE_FULL};
      bins edges = {COVER_RANGE_EDGES};
      bins single = {COVER_RANGE_SINGLE};
    }
    src_addr_edges: coverpoint cover_args[6] == 32'h1 && cover_args[10] == 32'hFFFF_FFFE
                               iff (cover_add) {
      bins edges = {1'b1};
    }
    dst_addr_edges: coverpoint cover_args[14] == 32'h1 && cover_args[18] == 32'hFFFF_FFFE
                               iff (cover_add) {
      bins edges = {1'b1};
    }
  endgroup

  // what was in flight when a reset came
  covergroup cover_reset_cg @(negedge rst_n);
    lookups: coverpoint cover_ob_flight + cover_ib_flight != 0 {bins in_flight = {1'b1};}
    checks: coverpoint cover_sa_flight != 0 {bins in_flight = {1'b1};}
    commits: coverpoint cover_commit_flight != 0 {bins in_flight = {1'b1};}
  endgroup

  cover_ob_result_cg cover_ob_result = new();
  cover_ib_result_cg cover_ib_result = new();
  cover_sa_result_cg cover_sa_result = new();
  cover_commit_cg cover_commit = new();
  cover_completion_cg cover_completion_group = new();
  cover_policy_add_cg cover_policy_add = new();
  cover_reset_cg cover_reset = new();

  // queues at their limits
  CoverObResultsFull :
  cover property (@(posedge clk) disable iff (!rst_n) cover_ob_flight == CoverResultDepth);
  CoverIbResultsFull :
  cover property (@(posedge clk) disable iff (!rst_n) cover_ib_flight == CoverResultDepth);
  CoverSaResultsFull :
  cover property (@(posedge clk) disable iff (!rst_n) cover_sa_flight == CoverResultDepth);
  CoverCommitRefused :
  cover property (@(posedge clk) disable iff (!rst_n)
      cover_commit_flight != 0 && commit_req_valid && !commit_req_ready);
  CoverCommandOverflow :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && bready && bresp == RespSlvErr);
  CoverEventQueueFull :
  cover property (@(posedge clk) disable iff (!rst_n)
      cover_read && cover_read_addr == CoverEvqLevel && cover_read_data[6:0] == 7'(CoverEvqDepth));
  CoverEventDropped :
  cover property (@(posedge clk) disable iff (!rst_n)
      cover_read && cover_read_addr == CoverIrqStatus && cover_read_data[2]);
  CoverEventDrops :
  cover property (@(posedge clk) disable iff (!rst_n)
      cover_read && cover_read_addr == CoverAddrEventDrops && cover_read_data != 0);
  CoverIrqRaised : cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));

  // requests in the first cycle after a reset
  CoverAxiFirstCycle :
  cover property (@(posedge clk) $rose(rst_n) && (awvalid || arvalid));
  CoverLookupFirstCycle :
  cover property (@(posedge clk) $rose(rst_n) && (ob_req_valid || ib_req_valid));
  CoverCheckFirstCycle :
  cover property (@(posedge clk) $rose(rst_n) && sa_req_valid);
  CoverCommitFirstCycle :
  cover property (@(posedge clk) $rose(rst_n) && commit_req_valid);

  // epochs and commits under load
  CoverFlipUnderLoad :
  cover property (@(posedge clk) disable iff (!rst_n)
      dut.flip && ob_req_valid && ib_req_valid && cover_ob_flight != 0 && cover_ib_flight != 0);

  // Pass 1 of the policy command is its rollback, a local enum of the unit.
  CoverRollbackUnderLoad :
  cover property (@(posedge clk) disable iff (!rst_n)
      dut.u_ins.u_policy.pass_q == 3'd1 && ob_req_valid && ib_req_valid);
  CoverWalkUncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n)
      dut.u_ins.walk_done && dut.u_ins.walk_ecc_error);
  CoverCommitStoppedInFlight :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_rsp_valid && commit_rsp_ready && commit_rsp.status == COMMIT_STOPPED
      && cover_commit_flight > 1);
