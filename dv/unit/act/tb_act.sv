// Unit testbench of sme_act
`timescale 1ns / 1ps

module tb_act;
  import sme_cfg_pkg::*;
  import sme_pkg::*;

  localparam int unsigned WatchdogCycles = 4000000;
  localparam int unsigned TestWatchdogCycles = 1500000;
  localparam int unsigned ResultLatency = LookupLatency - BestStage;
  localparam int unsigned OpTimeout = 500;
  localparam int unsigned DrainTimeout = 5000;
  localparam int unsigned NumReasons = 8;
  // weights of OK, STOPPED, STALE and ERROR
  localparam int unsigned DefaultAllocWeight[4] = '{7, 1, 1, 1};

  typedef struct {
    longint unsigned issue;
    sel_res_t        res;
  } expect_t;

  typedef struct {
    longint unsigned        due;
    sa_handle_t             sa;
    logic [LengthWidth-1:0] length;
    alloc_rsp_t             rsp;
  } alloc_expect_t;

  typedef struct {
    longint unsigned due;
    alloc_rsp_t      rsp;
  } alloc_answer_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic        clk;
  logic        rst_n;
  logic        init_done;
  logic        best_valid;
  best_t       best;
  lookup_ctx_t best_ctx;
  logic        res_valid       [2];
  logic        res_ready       [2];
  sel_res_t    res             [2];
  logic        credit          [2];
  logic        act_req_valid;
  logic        act_req_ready;
  act_req_t    act_req;
  logic        act_rsp_valid;
  act_rsp_t    act_rsp;
  logic        alloc_ask_valid;
  alloc_req_t  alloc_ask;
  logic        alloc_asked = 1'b0;
  alloc_req_t  alloc_asked_req;
  logic        alloc_valid;
  alloc_req_t  alloc;
  logic        alloc_rsp_valid;
  alloc_rsp_t  alloc_rsp;
  logic        err_valid;
  table_e      err_table;
  logic [31:0] err_address;

  sme_act u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .init_done_o      (init_done),
      .best_valid_i     (best_valid),
      .best_i           (best),
      .best_ctx_i       (best_ctx),
      .ob_res_valid_o   (res_valid[DIR_OUT]),
      .ob_res_ready_i   (res_ready[DIR_OUT]),
      .ob_res_o         (res[DIR_OUT]),
      .ib_res_valid_o   (res_valid[DIR_IN]),
      .ib_res_ready_i   (res_ready[DIR_IN]),
      .ib_res_o         (res[DIR_IN]),
      .ob_credit_o      (credit[DIR_OUT]),
      .ib_credit_o      (credit[DIR_IN]),
      .alloc_ask_valid_o(alloc_ask_valid),
      .alloc_ask_o      (alloc_ask),
      .alloc_valid_o    (alloc_valid),
      .alloc_o          (alloc),
      .alloc_rsp_valid_i(alloc_rsp_valid),
      .alloc_rsp_i      (alloc_rsp),
      .act_req_valid_i  (act_req_valid),
      .act_req_ready_o  (act_req_ready),
      .act_req_i        (act_req),
      .act_rsp_valid_o  (act_rsp_valid),
      .act_rsp_o        (act_rsp),
      .err_valid_o      (err_valid),
      .err_table_o      (err_table),
      .err_address_o    (err_address)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // Bookkeeping and verdicts
  // ---------------------------------------------------------------------------

  longint unsigned cycle;
  int unsigned     errors;
  int unsigned     test_errors;

  always @(posedge clk) cycle <= cycle + 1;

  // Each test also has a limit of its own, so a hang in an early test ends the run long
  // before the whole run's limit.
  longint unsigned test_start_cycle;

  initial begin
    cycle  = 0;
    errors = 0;
    test_start_cycle = 0;
    wait (cycle == WatchdogCycles || cycle - test_start_cycle == TestWatchdogCycles);
    $display("FAIL watchdog: no end after %0d cycles", cycle);
    $fatal(1, "watchdog");
  end

  task automatic fail(string what);
    if (test_errors < 12) $error("cycle %0d: %s", cycle, what);
    test_errors++;
    errors++;
  endtask

  // The run stops at the first failing test, because a broken unit can fire assertions in
  // every cycle of the tests that follow, which makes them very slow to run.
  task automatic verdict(string name);
    if (test_errors != 0) begin
      $display("FAIL %s: %0d mismatches", name, test_errors);
      $fatal(1, "%s failed", name);
    end
    $display("PASS %s", name);
    test_start_cycle = cycle;
  endtask

  // ---------------------------------------------------------------------------
  // Reference model: tables as software sees them, and the counter history
  // ---------------------------------------------------------------------------

  action_row_t     model_row     [NumPolicies];
  bit              model_row_bad [NumPolicies];
  descriptor_t     model_desc    [NumPolicies];
  bit              model_desc_bad[NumPolicies];
  bit              counter_bad   [NumPolicies];
  // presence word of each row, one bit per epoch
  logic [1:0]      model_present [NumPolicies];
  bit              model_present_bad[NumPolicies];
  // matched lookups per policy in issue order, and how many of them the last clear took
  longint unsigned inc_cycle     [NumPolicies] [$];
  int unsigned     inc_length    [NumPolicies] [$];
  int unsigned     cleared_upto  [NumPolicies];
  // a clear of an uncorrectable row reports no count, so its cut is only known to lie in a range
  bit              cut_pending   [NumPolicies];
  int unsigned     cut_low       [NumPolicies];
  int unsigned     cut_high      [NumPolicies];
  bit              journal       [NumPolicies];
  logic            epoch_model;
  // when a bad counter or descriptor row was last rewritten
  longint unsigned counter_good_from[NumPolicies];
  longint unsigned desc_good_from   [NumPolicies];
  longint unsigned action_good_from [NumPolicies];
  longint unsigned present_good_from[NumPolicies];

  task automatic model_reset();
    for (int i = 0; i < NumPolicies; i++) begin
      model_row[i]      = '0;
      model_row_bad[i]  = 1'b0;
      model_desc[i]     = '0;
      model_desc_bad[i] = 1'b0;
      counter_bad[i]    = 1'b0;
      model_present[i]  = 2'b00;
      model_present_bad[i] = 1'b0;
      present_good_from[i] = 0;
      inc_cycle[i].delete();
      inc_length[i].delete();
      cleared_upto[i] = 0;
      cut_pending[i]  = 1'b0;
      journal[i]      = 1'b0;
      counter_good_from[i] = 0;
      desc_good_from[i]    = 0;
      action_good_from[i]  = 0;
    end
    epoch_model = 1'b0;
  endtask

  // Result rules, written from the specification of the result
  function automatic sel_res_t expect_result(logic found, logic [PolicyIdWidth-1:0] id,
                                             lookup_ctx_t ctx);
    sel_res_t     r;
    action_copy_t c;
    r = '0;
    r.tag = ctx.tag;
    c = model_row[id].copy[ctx.epoch];
    if (ctx.ecc_error || (found && (model_row_bad[id] || !c.present))) begin
      r.action = ACTION_DISCARD;
      r.reason = REASON_ECC;
      return r;
    end
    if (!found) begin
      r.action = ACTION_DISCARD;
      r.reason = REASON_NO_MATCH;
      return r;
    end
    r.matched    = 1'b1;
    r.policy.id  = id;
    r.policy.gen = c.gen;
    r.action     = c.action;
    r.reason     = REASON_MATCH;
    if (ctx.dir == DIR_IN && ctx.owner_valid) begin
      if (ctx.owner.id != id || ctx.owner.gen != c.gen || c.action != ACTION_PROTECT) begin
        r.action = ACTION_DISCARD;
        r.reason = REASON_IB_MISMATCH;
      end
    end else if (ctx.dir == DIR_IN && c.action == ACTION_PROTECT) begin
      r.action = ACTION_DISCARD;
      r.reason = REASON_IB_CLEAR;
    end
    r.sa = r.action == ACTION_PROTECT ? c.sa : '0;
    return r;
  endfunction

  // Sequence number answer of an outbound protect result
  int unsigned alloc_weight[4];

  function automatic alloc_rsp_t random_alloc_rsp();
    alloc_rsp_t  a;
    int unsigned total;
    int unsigned pick;
    total = 0;
    foreach (alloc_weight[s]) total += alloc_weight[s];
    pick     = $urandom % total;
    a.status = ALLOC_ERROR;
    foreach (alloc_weight[s]) begin
      if (pick < alloc_weight[s]) begin
        a.status = alloc_status_e'(s);
        break;
      end
      pick -= alloc_weight[s];
    end
    a.seq = SeqWidth'({$urandom, $urandom});
    return a;
  endfunction

  function automatic sel_res_t merge_alloc(sel_res_t r, alloc_rsp_t a);
    case (a.status)
      ALLOC_OK: r.seq = a.seq;
      ALLOC_STOPPED: begin
        r.action = ACTION_DISCARD;
        r.reason = REASON_SA_STOPPED;
      end
      ALLOC_STALE: begin
        r.action = ACTION_DISCARD;
        r.reason = REASON_SA_STALE;
      end
      default: begin
        r.action = ACTION_DISCARD;
        r.reason = REASON_SA_ERROR;
      end
    endcase
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Lookup traffic, standing in for sme_pri and sme_tss
  // ---------------------------------------------------------------------------

  bit                   traffic_on;
  int unsigned          issue_percent;
  int unsigned          found_percent;
  int unsigned          ecc_percent;
  int unsigned          active_ids    [$];
  int                   credits       [2];
  int unsigned          ready_mode    [2];
  bit                   ready_burst   [2];
  logic          [15:0] next_tag;
  expect_t              expected      [2] [$];
  alloc_expect_t        alloc_expected[$];
  int unsigned          issued;

  function automatic action_copy_t random_copy();
    action_copy_t c;
    c.present = ($urandom % 6) != 0;
    c.action  = action_e'($urandom % 3);
    c.sa      = sa_handle_t'($urandom);
    c.gen     = PolicyGenWidth'($urandom);
    return c;
  endfunction

  always @(posedge clk) begin
    #1;
    best_valid = 1'b0;
    best       = '0;
    best_ctx   = '0;
    if (rst_n && init_done && traffic_on && cycle % 4 != 3 && $urandom % 100 < issue_percent) begin
      int unsigned dir;
      dir = $urandom % 2;
      if (credits[dir] == 0) dir = 1 - dir;
      if (credits[dir] > 0) begin
        logic         [PolicyIdWidth-1:0] id;
        action_copy_t                     c;
        expect_t                          e;
        id                   = PolicyIdWidth'(active_ids[$urandom%active_ids.size()]);
        c                    = model_row[id].copy[epoch_model];
        best.found           = ($urandom % 100) < found_percent;
        best.prio            = PrioWidth'($urandom);
        best.policy_id       = best.found ? id : PolicyIdWidth'($urandom % NumPolicies);
        best_ctx.dir         = dir_e'(dir);
        best_ctx.tag         = next_tag;
        best_ctx.epoch       = epoch_model;
        best_ctx.length      = LengthWidth'($urandom);
        best_ctx.ecc_error   = ($urandom % 100) < ecc_percent;
        best_ctx.owner_valid = 1'($urandom);
        case ($urandom % 4)
          0, 1: best_ctx.owner = '{id: id, gen: c.gen};
          2: best_ctx.owner = '{id: id, gen: c.gen + 1'b1};
          default: best_ctx.owner = '{id: id ^ PolicyIdWidth'(1 + $urandom % 7), gen: c.gen};
        endcase
        best_valid = 1'b1;
        next_tag++;
        issued++;
        e.issue = cycle;
        e.res   = expect_result(best.found, best.policy_id, best_ctx);
        if (best_ctx.dir == DIR_OUT && e.res.reason == REASON_MATCH &&
            e.res.action == ACTION_PROTECT) begin
          alloc_expect_t a;
          a.due    = cycle + AllocStage - BestStage;
          a.sa     = e.res.sa;
          a.length = best_ctx.length;
          a.rsp    = random_alloc_rsp();
          alloc_expected.push_back(a);
          e.res = merge_alloc(e.res, a.rsp);
        end
        expected[dir].push_back(e);
        credits[dir]--;
        if (e.res.matched) begin
          inc_cycle[id].push_back(cycle);
          inc_length[id].push_back(best_ctx.length);
        end
      end
    end
  end

  // Result backpressure: 0 always ready, 1 random, 2 long bursts, 3 stalled
  always @(posedge clk) begin
    #1;
    for (int ch = 0; ch < 2; ch++) begin
      if ($urandom % 100 < 2) ready_burst[ch] = !ready_burst[ch];
      case (ready_mode[ch])
        0: res_ready[ch] = 1'b1;
        1: res_ready[ch] = ($urandom % 100) < 60;
        2: res_ready[ch] = ready_burst[ch];
        default: res_ready[ch] = 1'b0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Result monitor
  // ---------------------------------------------------------------------------

  bit              head_seen       [         2];
  longint unsigned last_pop        [         2];
  int unsigned     results_checked;
  int unsigned     exact_latency;
  int unsigned     reason_seen     [NumReasons];
  int unsigned     action_seen     [         4];
  int unsigned     max_occupancy;
  int unsigned     full_seen;
  int unsigned     counter_reads;

  always @(negedge clk) begin
    if (rst_n) begin
      for (int ch = 0; ch < 2; ch++) begin
        if (credit[ch] !== (res_valid[ch] && res_ready[ch])) begin
          fail($sformatf(
               "channel %0d credit %b with valid %b ready %b",
               ch,
               credit[ch],
               res_valid[ch],
               res_ready[ch]
               ));
        end
        if (expected[ch].size() > max_occupancy) max_occupancy = expected[ch].size();
        // all credits used and every result due: the queue must be full
        if (expected[ch].size() == ResultFifoDepth &&
            expected[ch][ResultFifoDepth-1].issue + ResultLatency <= cycle) begin
          full_seen++;
        end
        if (res_valid[ch] === 1'b1) begin
          if (expected[ch].size() == 0) begin
            fail($sformatf("channel %0d result %p with none expected", ch, res[ch]));
          end else begin
            if (!head_seen[ch]) begin
              longint unsigned due;
              head_seen[ch] = 1'b1;
              due = expected[ch][0].issue + ResultLatency;
              if (last_pop[ch] + 1 > due) due = last_pop[ch] + 1;
              if (cycle != due) begin
                fail($sformatf(
                     "channel %0d tag %h valid at %0d, due at %0d (best at %0d)",
                     ch,
                     res[ch].tag,
                     cycle,
                     due,
                     expected[ch][0].issue
                     ));
              end
              if (cycle == expected[ch][0].issue + ResultLatency) exact_latency++;
              if (res[ch] !== expected[ch][0].res) begin
                fail($sformatf(
                     "channel %0d result %p, expected %p", ch, res[ch], expected[ch][0].res));
              end
              reason_seen[res[ch].reason]++;
              action_seen[res[ch].action]++;
            end
            if (res_ready[ch]) begin
              void'(expected[ch].pop_front());
              results_checked++;
              head_seen[ch] = 1'b0;
              last_pop[ch]  = cycle;
              credits[ch]++;
            end
          end
        end else if (res_valid[ch] !== 1'b0) begin
          fail($sformatf("channel %0d valid unknown", ch));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation port, answered as the SA update pipeline would
  // ---------------------------------------------------------------------------

  alloc_answer_t alloc_answers[$];
  int unsigned   alloc_seen   [4];

  // check each request against the lookup that caused it
  always @(negedge clk) begin
    if (rst_n) begin
      while (alloc_expected.size() != 0 && alloc_expected[0].due < cycle) begin
        fail($sformatf(
             "no allocation for SA %p, due at %0d", alloc_expected[0].sa, alloc_expected[0].due));
        void'(alloc_expected.pop_front());
      end
      if (alloc_valid === 1'b1 && (!alloc_asked || alloc_asked_req !== alloc)) begin
        fail($sformatf("allocation %p was not asked for in the cycle before", alloc));
      end
      alloc_asked = alloc_ask_valid === 1'b1;
      alloc_asked_req = alloc_ask;
      if (alloc_valid === 1'b1) begin
        alloc_answer_t answer;
        if (alloc_expected.size() != 0 && alloc_expected[0].due == cycle) begin
          if (alloc.sa !== alloc_expected[0].sa || alloc.length !== alloc_expected[0].length) begin
            fail($sformatf(
                 "allocation %p, expected SA %p length %0d",
                 alloc,
                 alloc_expected[0].sa,
                 alloc_expected[0].length
                 ));
          end
          answer.rsp = alloc_expected[0].rsp;
          void'(alloc_expected.pop_front());
        end else begin
          fail($sformatf("allocation %p with none expected", alloc));
          answer.rsp = random_alloc_rsp();
        end
        answer.due = cycle + AllocLatency;
        alloc_answers.push_back(answer);
        alloc_seen[answer.rsp.status]++;
      end else if (alloc_valid !== 1'b0) begin
        fail("allocation valid unknown");
      end
    end
  end

  // Drive noise while idle so that the block must qualify the answer with its valid.
  initial alloc_rsp_valid = 1'b0;
  always @(posedge clk) begin
    #1;
    alloc_rsp_valid = 1'b0;
    alloc_rsp.status = alloc_status_e'($urandom);
    alloc_rsp.seq = SeqWidth'({$urandom, $urandom});
    if (!rst_n) begin
      alloc_answers.delete();
    end else if (alloc_answers.size() != 0 && alloc_answers[0].due == cycle) begin
      alloc_rsp_valid = 1'b1;
      alloc_rsp       = alloc_answers[0].rsp;
      void'(alloc_answers.pop_front());
    end
  end

  task automatic clear_result_state();
    for (int ch = 0; ch < 2; ch++) begin
      expected[ch].delete();
      credits[ch]   = ResultFifoDepth;
      head_seen[ch] = 1'b0;
      last_pop[ch]  = 0;
    end
    alloc_expected.delete();
  endtask

  task automatic clear_coverage();
    counter_reads   = 0;
    results_checked = 0;
    exact_latency   = 0;
    issued          = 0;
    max_occupancy   = 0;
    full_seen       = 0;
    for (int i = 0; i < NumReasons; i++) reason_seen[i] = 0;
    for (int i = 0; i < 4; i++) action_seen[i] = 0;
    for (int i = 0; i < 4; i++) alloc_seen[i] = 0;
  endtask

  // Maintenance responses come exactly once per accepted op
  int ops_open;
  always @(negedge clk) begin
    if (!rst_n) begin
      ops_open = 0;
    end else begin
      if (act_req_valid && act_req_ready) ops_open++;
      if (act_rsp_valid) ops_open--;
      if (ops_open < 0 || ops_open > 1) fail($sformatf("%0d maintenance ops open", ops_open));
    end
  end

  // ---------------------------------------------------------------------------
  // Maintenance driver
  // ---------------------------------------------------------------------------

  longint unsigned op_accepted;
  longint unsigned op_responded;

  task automatic act_op(act_req_t req, output act_rsp_t rsp);
    int unsigned waited;
    @(posedge clk);
    #1;
    act_req_valid = 1'b1;
    act_req       = req;
    waited        = 0;
    forever begin
      @(negedge clk);
      if (act_req_ready) break;
      if (++waited > OpTimeout) begin
        fail($sformatf("op %s not accepted", req.op.name()));
        break;
      end
    end
    op_accepted = cycle;
    @(posedge clk);
    #1;
    act_req_valid = 1'b0;
    act_req       = random_req();
    waited        = 0;
    forever begin
      if (act_rsp_valid) break;
      if (++waited > OpTimeout) begin
        fail($sformatf("op %s got no response", req.op.name()));
        break;
      end
      @(negedge clk);
    end
    op_responded = cycle;
    rsp          = act_rsp;
  endtask

  // Action row ops, each checked against the model

  function automatic act_req_t op_request(act_op_e op, int unsigned id);
    act_req_t req;
    req    = '0;
    req.op = op;
    req.id = PolicyIdWidth'(id);
    return req;
  endfunction

  // the op's name as the failure messages give it
  function automatic string op_label(act_op_e op);
    string name;
    name = op.name();
    return name.substr(7, name.len() - 1);
  endfunction

  // READ and DESC_READ report an uncorrectable word exactly where the model has one, and
  // otherwise the model's row or descriptor
  task automatic op_check_read(int unsigned id, act_op_e op);
    act_rsp_t rsp;
    bit       bad;
    string    mismatch;
    act_op(op_request(op, id), rsp);
    mismatch = "";
    if (op == ACT_OP_READ) begin
      bad = model_row_bad[id];
      if (rsp.row !== model_row[id]) begin
        mismatch = $sformatf("row %p, expected %p", rsp.row, model_row[id]);
      end
    end else begin
      bad = model_desc_bad[id];
      if (rsp.desc !== model_desc[id]) mismatch = "mismatch";
    end
    if (rsp.uncorrectable !== bad) begin
      fail($sformatf("%s %0d uncorrectable %b", op_label(op), id, rsp.uncorrectable));
    end else if (!bad && mismatch != "") begin
      fail($sformatf("%s %0d %s", op_label(op), id, mismatch));
    end
    // a READ also answers with the presence word, whatever the row holds
    if (op == ACT_OP_READ) begin
      if (rsp.present_uncorrectable !== model_present_bad[id]) begin
        fail($sformatf("READ %0d presence uncorrectable %b", id, rsp.present_uncorrectable));
      end else if (!model_present_bad[id] && rsp.present !== model_present[id]) begin
        fail($sformatf("READ %0d presence %b, expected %b", id, rsp.present, model_present[id]));
      end
    end
  endtask

  // Presence word of a row written with the epoch of the write: a present copy, or the hold,
  // which covers the other epoch always and this one unless a repair of the batch wrote the row
  function automatic logic [1:0] row_presence(action_row_t row, logic epoch);
    logic [1:0] p;
    p[epoch]  = row.copy[epoch].present || (row.mark.held && !row.mark.repaired);
    p[!epoch] = row.copy[!epoch].present || row.mark.held;
    return p;
  endfunction

  task automatic op_read(int unsigned id);
    op_check_read(id, ACT_OP_READ);
  endtask

  // WRITE_COPY, WRITE_ROW and RETIRE answer with the row they leave. WRITE_ROW writes the row
  // without reading it: the given copy in one epoch and an absent copy with the same generation
  // in the other. The other two must refuse a bad row.
  task automatic op_row_update(int unsigned id, act_op_e op, logic epoch, action_copy_t c,
                               logic revert, row_mark_t mark = '0);
    act_req_t    req;
    act_rsp_t    rsp;
    action_row_t row;
    req        = op_request(op, id);
    req.epoch  = epoch;
    req.copy   = c;
    req.revert = revert;
    req.mark   = mark;
    act_op(req, rsp);
    if (op != ACT_OP_WRITE_ROW && model_row_bad[id]) begin
      if (rsp.uncorrectable !== 1'b1) begin
        fail($sformatf("%s %0d over a bad row taken", op_label(op), id));
      end
      return;
    end

    row = model_row[id];
    case (op)
      ACT_OP_WRITE_COPY: row.copy[epoch] = c;
      ACT_OP_WRITE_ROW: begin
        row                  = '0;
        row.mark             = mark;
        row.copy[epoch]      = c;
        row.copy[!epoch].gen = c.gen;
        model_row_bad[id]    = 1'b0;
        action_good_from[id] = cycle;
      end
      default: begin
        if (revert) begin
          row.copy[epoch] = row.copy[!epoch];
        end else begin
          row.copy[!epoch] = row.copy[epoch];
          row.mark.held    = row.mark.held && !row.mark.repaired;
        end
        row.mark.repaired = 1'b0;
      end
    endcase
    model_row[id] = row;
    model_present[id]     = row_presence(row, epoch);
    model_present_bad[id] = 1'b0;
    present_good_from[id] = cycle;
    if (op != ACT_OP_RETIRE) journal[id] = 1'b1;
    if (rsp.uncorrectable !== 1'b0 || rsp.row !== row) begin
      fail($sformatf("%s %0d response %p, expected %p", op_label(op), id, rsp.row, row));
    end
  endtask

  task automatic op_write_copy(int unsigned id, logic epoch, action_copy_t c);
    op_row_update(id, ACT_OP_WRITE_COPY, epoch, c, 1'b0);
  endtask

  task automatic op_write_row(int unsigned id, logic epoch, action_copy_t c,
                              row_mark_t mark = '0);
    op_row_update(id, ACT_OP_WRITE_ROW, epoch, c, 1'b0, mark);
  endtask

  task automatic op_retire(int unsigned id, logic new_epoch, logic revert);
    op_row_update(id, ACT_OP_RETIRE, new_epoch, '0, revert);
  endtask

  // Counter ops. The request and its response bound which lookups it can have seen: every
  // lookup issued up to the accepting cycle, none issued at or after the response. Within that
  // window the packet count tells how many it saw, and the byte count must agree.

  function automatic int unsigned issued_by(int unsigned id, longint unsigned last_cycle);
    int unsigned count;
    count = 0;
    for (int unsigned i = 0; i < inc_cycle[id].size(); i++) begin
      if (inc_cycle[id][i] <= last_cycle) count = i + 1;
    end
    return count;
  endfunction

  task automatic check_counter(int unsigned id, act_rsp_t rsp, bit clears);
    int unsigned     cut;
    int unsigned     seen_before;
    int unsigned     first;
    longint unsigned bytes;
    counter_reads++;
    if (counter_bad[id]) begin
      if (rsp.uncorrectable !== 1'b1) fail($sformatf("counter %0d bad row not reported", id));
      if (clears) begin
        counter_bad[id] = 1'b0;
        counter_good_from[id] = cycle;
        cut_pending[id] = 1'b1;
        cut_low[id]     = issued_by(id, op_accepted);
        cut_high[id]    = issued_by(id, op_responded - 1);
      end
      return;
    end
    if (rsp.uncorrectable !== 1'b0) begin
      fail($sformatf("counter %0d reported uncorrectable", id));
      return;
    end
    seen_before = issued_by(id, op_accepted);
    if (cut_pending[id]) begin
      // only resolved by a read that sees every lookup issued so far
      if (seen_before != inc_cycle[id].size()) begin
        fail($sformatf("counter %0d read under traffic while a cut is open", id));
        return;
      end
      if (rsp.packets > longint'(inc_cycle[id].size() - cut_low[id]) ||
          rsp.packets < longint'(inc_cycle[id].size() - cut_high[id])) begin
        fail($sformatf(
             "counter %0d packets %0d after a clear of a bad row, expected %0d to %0d",
             id,
             rsp.packets,
             inc_cycle[id].size() - cut_high[id],
             inc_cycle[id].size() - cut_low[id]
             ));
        return;
      end
      first = inc_cycle[id].size() - int'(rsp.packets);
      cut = inc_cycle[id].size();
      cut_pending[id] = 1'b0;
    end else begin
      first = cleared_upto[id];
      if (rsp.packets > longint'(inc_cycle[id].size() - first)) begin
        fail($sformatf(
             "counter %0d packets %0d, at most %0d", id, rsp.packets, inc_cycle[id].size() - first
             ));
        return;
      end
      cut = first + int'(rsp.packets);
      if (cut < seen_before) begin
        fail($sformatf(
             "counter %0d missed %0d lookups issued before the request", id, seen_before - cut));
      end
      if (cut > 0 && inc_cycle[id][cut-1] >= op_responded) begin
        fail($sformatf("counter %0d counted a lookup issued after the response", id));
      end
    end
    bytes = 0;
    for (int unsigned i = first; i < cut; i++) bytes += inc_length[id][i];
    if (rsp.bytes !== bytes) begin
      fail($sformatf(
           "counter %0d bytes %0d, expected %0d for %0d packets", id, rsp.bytes, bytes, rsp.packets
           ));
    end
    cleared_upto[id] = clears ? cut : first;
  endtask

  task automatic op_counter(int unsigned id, bit read_clear, bit clear_op);
    act_req_t req;
    act_rsp_t rsp;
    req       = op_request(clear_op ? ACT_OP_COUNTER_CLEAR : ACT_OP_COUNTER_READ, id);
    req.clear = read_clear;
    act_op(req, rsp);
    if (!clear_op) check_counter(id, rsp, read_clear);
    else if (counter_bad[id]) check_counter(id, rsp, 1'b1);
    else begin
      // a plain clear reports nothing the model can bound, it only moves the cut
      check_counter(id, rsp, 1'b1);
    end
  endtask

  function automatic descriptor_t random_desc();
    logic [$bits(descriptor_t)+31:0] bits;
    for (int i = 0; i < ($bits(descriptor_t) + 31) / 32; i++) bits[i*32+:32] = $urandom;
    return descriptor_t'(bits[$bits(descriptor_t)-1:0]);
  endfunction

  function automatic act_req_t random_req();
    logic [$bits(act_req_t)+31:0] bits;
    for (int i = 0; i < ($bits(act_req_t) + 31) / 32; i++) bits[i*32+:32] = $urandom;
    return act_req_t'(bits[$bits(act_req_t)-1:0]);
  endfunction

  task automatic op_desc_write(int unsigned id, descriptor_t d);
    act_req_t req;
    act_rsp_t rsp;
    req      = op_request(ACT_OP_DESC_WRITE, id);
    req.desc = d;
    act_op(req, rsp);
    model_desc[id]     = d;
    model_desc_bad[id] = 1'b0;
    desc_good_from[id] = cycle;
  endtask

  task automatic op_desc_read(int unsigned id);
    op_check_read(id, ACT_OP_DESC_READ);
  endtask

  // ---------------------------------------------------------------------------
  // Error injection into the RAM arrays
  // ---------------------------------------------------------------------------

  localparam int unsigned ActionCodeWidth = $bits(
      action_row_t
  ) + sme_ecc_pkg::secded_parity_width(
      $bits(action_row_t)
  );
  localparam int unsigned CounterCodeWidth = 128 + sme_ecc_pkg::secded_parity_width(128);
  localparam int unsigned DescCodeWidth = $bits(
      descriptor_t
  ) + sme_ecc_pkg::secded_parity_width(
      $bits(descriptor_t)
  );
  localparam int unsigned PresentCodeWidth = 2 + sme_ecc_pkg::secded_parity_width(2);

  localparam int unsigned MaxCodeWidth = sme_ecc_pkg::SecdedMaxCodeWidth;
  localparam int unsigned ReportTables = 4;

  typedef logic [MaxCodeWidth-1:0] raw_t;

  // table 0 action, 1 counter, 2 descriptor, 3 presence
  task automatic flip_bits(int unsigned table_index, int unsigned row, int unsigned first,
                           int unsigned second, bit two);
    raw_t flips;
    flips        = '0;
    flips[first] = 1'b1;
    if (two) flips[second] = 1'b1;
    case (table_index)
      0: u_dut.u_action_ram.g_array.mem_q[row] ^= ActionCodeWidth'(flips);
      1: u_dut.u_counter.u_ram.g_array.mem_q[row] ^= CounterCodeWidth'(flips);
      2: u_dut.u_maint.u_desc_ram.g_array.mem_q[row] ^= DescCodeWidth'(flips);
      default: u_dut.u_presence.u_ram.g_array.mem_q[row] ^= PresentCodeWidth'(flips);
    endcase
  endtask

  function automatic void two_positions(int unsigned width, output int unsigned first,
                                        output int unsigned second);
    first  = $urandom % width;
    second = (first + 1 + $urandom % (width - 1)) % width;
  endfunction

  function automatic int unsigned code_width(int unsigned table_index);
    case (table_index)
      0: return ActionCodeWidth;
      1: return CounterCodeWidth;
      2: return DescCodeWidth;
      default: return PresentCodeWidth;
    endcase
  endfunction

  function automatic void mark_bad(int unsigned table_index, int unsigned row);
    case (table_index)
      0: model_row_bad[row] = 1'b1;
      1: counter_bad[row] = 1'b1;
      2: model_desc_bad[row] = 1'b1;
      default: model_present_bad[row] = 1'b1;
    endcase
  endfunction

  task automatic flip_single(int unsigned table_index, int unsigned row);
    flip_bits(table_index, row, $urandom % code_width(table_index), 0, 1'b0);
  endtask

  task automatic flip_double(int unsigned table_index, int unsigned row);
    int unsigned first;
    int unsigned second;
    two_positions(code_width(table_index), first, second);
    flip_bits(table_index, row, first, second, 1'b1);
    mark_bad(table_index, row);
  endtask

  // ---------------------------------------------------------------------------
  // Sequencing helpers
  // ---------------------------------------------------------------------------

  task automatic apply_reset(int unsigned cycles);
    rst_n = 1'b0;
    traffic_on = 1'b0;
    act_req_valid = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    model_reset();
    clear_result_state();
    rst_n = 1'b1;
  endtask

  // Requests an op from the first cycle after reset and checks that it waits for the sweep
  task automatic wait_init_with_early_request();
    longint unsigned start;
    longint unsigned done_at;
    act_req_t        req;
    act_rsp_t        rsp;
    start         = cycle;
    req           = op_request(ACT_OP_READ, $urandom % NumPolicies);
    act_req_valid = 1'b1;
    act_req       = req;
    done_at       = 0;
    forever begin
      @(negedge clk);
      if (init_done && done_at == 0) done_at = cycle;
      if (act_req_ready) break;
      if (cycle - start > NumPolicies + 100) begin
        fail("sweep did not finish");
        break;
      end
    end
    if (!init_done) fail("request taken before init_done");
    if (done_at - start < NumPolicies) fail($sformatf("sweep took %0d cycles", done_at - start));
    op_accepted = cycle;
    @(posedge clk);
    #1;
    act_req_valid = 1'b0;
    while (!act_rsp_valid) @(negedge clk);
    rsp = act_rsp;
    if (rsp.uncorrectable !== 1'b0 || rsp.row !== '0) fail("row not empty after the sweep");
  endtask

  task automatic quiesce();
    int unsigned saved_mode[2];
    int unsigned waited;
    traffic_on = 1'b0;
    saved_mode = ready_mode;
    ready_mode = '{0, 0};
    waited = 0;
    while (expected[0].size() != 0 || expected[1].size() != 0) begin
      @(negedge clk);
      if (++waited > DrainTimeout) begin
        fail($sformatf("results stuck: %0d ob, %0d ib", expected[0].size(), expected[1].size()));
        clear_result_state();
        break;
      end
    end
    repeat (4) @(posedge clk);
    ready_mode = saved_mode;
  endtask

  task automatic set_traffic(int unsigned issue, int unsigned found, int unsigned ecc);
    issue_percent = issue;
    found_percent = found;
    ecc_percent   = ecc;
  endtask

  // lookups on from the next cycle, with the ready mode of each result channel
  task automatic start_traffic(int unsigned ready_out, int unsigned ready_in, int unsigned issue,
                               int unsigned found, int unsigned ecc);
    ready_mode = '{ready_out, ready_in};
    set_traffic(issue, found, ecc);
    traffic_on = 1'b1;
  endtask

  task automatic pick_active(int unsigned count);
    active_ids.delete();
    active_ids.push_back(0);
    active_ids.push_back(NumPolicies - 1);
    while (active_ids.size() < count) begin
      int unsigned id;
      bit          taken;
      id = $urandom % NumPolicies;
      taken = 1'b0;
      foreach (active_ids[i]) if (active_ids[i] == id) taken = 1'b1;
      if (!taken) active_ids.push_back(id);
    end
  endtask

  // Stage copies into the other epoch, flip, then retire once old lookups are gone
  task automatic commit_staged();
    repeat (2) @(posedge clk);
    #1;
    epoch_model = !epoch_model;
    repeat (ActionReadStage + 4) @(posedge clk);
    for (int i = 0; i < NumPolicies; i++) begin
      if (journal[i]) begin
        op_retire(i, epoch_model, 1'b0);
        journal[i] = 1'b0;
      end
    end
  endtask

  task automatic abort_staged();
    for (int i = 0; i < NumPolicies; i++) begin
      if (journal[i]) begin
        op_retire(i, !epoch_model, 1'b1);
        journal[i] = 1'b0;
      end
    end
  endtask

  task automatic stage_random(int unsigned count);
    repeat (count) begin
      op_write_copy(active_ids[$urandom%active_ids.size()], !epoch_model, random_copy());
    end
  endtask

  // a single active policy, committed with the given copy
  task automatic only_policy(int unsigned id, action_copy_t c);
    active_ids.delete();
    active_ids.push_back(id);
    op_write_copy(id, !epoch_model, c);
    commit_staged();
  endtask

  task automatic check_counters_exact();
    foreach (active_ids[i]) op_counter(active_ids[i], 1'b0, 1'b0);
  endtask

  task automatic require(bit condition, string what);
    if (!condition) fail(what);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_init();
    pick_active(8);
    foreach (active_ids[i]) begin
      op_read(active_ids[i]);
      op_desc_read(active_ids[i]);
      op_counter(active_ids[i], 1'b0, 1'b0);
    end
    repeat (20) op_read($urandom % NumPolicies);
  endtask

  // Ready always high: every result exactly ResultLatency cycles after its best
  task automatic test_latency();
    clear_coverage();
    pick_active(16);
    foreach (active_ids[i]) op_write_copy(active_ids[i], !epoch_model, random_copy());
    commit_staged();
    start_traffic(0, 0, 100, 80, 5);
    repeat (3000) @(posedge clk);
    quiesce();
    require(results_checked > 2000, $sformatf("only %0d results", results_checked));
    require(exact_latency == results_checked, $sformatf(
            "%0d of %0d results not at the fixed latency",
            results_checked - exact_latency,
            results_checked
            ));
  endtask

  // Random traffic and backpressure with staging, commits, aborts and counter reads alongside
  task automatic test_random_traffic();
    clear_coverage();
    pick_active(24);
    for (int round = 0; round < 20; round++) begin
      ready_mode = '{$urandom % 4, $urandom % 3};
      set_traffic(40 + $urandom % 61, 60 + $urandom % 41, $urandom % 6);
      traffic_on = 1'b1;
      stage_random(4 + $urandom % 8);
      op_read(active_ids[$urandom%active_ids.size()]);
      op_counter(active_ids[$urandom%active_ids.size()], $urandom % 2, 1'b0);
      if (round % 4 == 3) abort_staged();
      else commit_staged();
      op_read(active_ids[$urandom%active_ids.size()]);
      repeat (300 + $urandom % 500) @(posedge clk);
    end
    quiesce();
    check_counters_exact();
    require(results_checked > 5000, $sformatf("only %0d results", results_checked));
    require(
        reason_seen[REASON_MATCH] > 100 && reason_seen[REASON_NO_MATCH] > 50 &&
            reason_seen[REASON_ECC] > 50 && reason_seen[REASON_IB_MISMATCH] > 50 &&
            reason_seen[REASON_IB_CLEAR] > 20,
        "a result reason was hardly seen");
    require(action_seen[ACTION_BYPASS] > 50 && action_seen[ACTION_PROTECT] > 50,
            "an action was hardly seen");
    require(full_seen > 100, $sformatf("result queues full in only %0d cycles", full_seen));
  endtask

  // Back-to-back lookups on one or two policies, every one a match
  task automatic test_counter_back_to_back();
    clear_coverage();
    active_ids.delete();
    active_ids.push_back(5);
    for (int i = 0; i < 2; i++) begin
      action_copy_t c;
      c = '{present: 1'b1, action: ACTION_BYPASS, sa: '0, gen: 8'(i)};
      op_write_copy(5 + i * 1000, !epoch_model, c);
    end
    commit_staged();
    start_traffic(0, 0, 100, 100, 0);
    repeat (2000) @(posedge clk);
    active_ids.push_back(1005);
    ready_mode = '{1, 2};
    repeat (2000) @(posedge clk);
    quiesce();
    check_counters_exact();
    require(inc_cycle[5].size() > 1500, $sformatf("only %0d increments", inc_cycle[5].size()));
  endtask

  // Reads with clear, plain reads and clears on the policies the traffic is hitting
  task automatic test_counter_clear_race();
    clear_coverage();
    pick_active(4);
    foreach (active_ids[i]) begin
      op_write_copy(active_ids[i], !epoch_model,
                    '{present: 1'b1, action: ACTION_PROTECT, sa: sa_handle_t'(i), gen: 8'h11});
    end
    commit_staged();
    start_traffic(1, 1, 100, 95, 0);
    repeat (400) begin
      int unsigned kind;
      kind = $urandom % 4;
      op_counter(active_ids[$urandom%active_ids.size()], kind != 0, kind == 3);
      repeat ($urandom % 6) @(posedge clk);
    end
    quiesce();
    check_counters_exact();
    require(counter_reads >= 400, "too few counter ops");
  endtask

  // Retire and revert on their own, and lookups of both epochs around them
  task automatic test_retire_revert();
    action_copy_t first;
    action_copy_t second;
    int unsigned  id;
    clear_coverage();
    id = 77;
    active_ids.delete();
    active_ids.push_back(id);
    first  = '{present: 1'b1, action: ACTION_PROTECT, sa: '{index: 14'h123, gen: 8'h45}, gen: 8'h3};
    second = '{present: 1'b1, action: ACTION_BYPASS, sa: '0, gen: 8'h4};

    // revert drops the staged copy
    op_write_copy(id, !epoch_model, first);
    op_read(id);
    op_retire(id, !epoch_model, 1'b1);
    op_read(id);
    journal[id] = 1'b0;

    // commit and retire make both copies equal
    op_write_copy(id, !epoch_model, first);
    commit_staged();
    op_read(id);
    op_write_copy(id, !epoch_model, second);
    start_traffic(2, 1, 100, 100, 0);
    repeat (100) @(posedge clk);
    commit_staged();
    repeat (100) @(posedge clk);
    op_write_copy(id, !epoch_model, '{present: 1'b0, action: ACTION_BYPASS, sa: '0, gen: 8'h5});
    commit_staged();
    repeat (100) @(posedge clk);
    op_read(id);
    quiesce();
    require(reason_seen[REASON_MATCH] > 0 && reason_seen[REASON_ECC] > 0,
            "retired copies never looked up");
  endtask

  // Uncorrectable and corrected words in every table, and the context error flag. Rows with a
  // single-bit error are kept apart from those given a double one, since three flips in one
  // word can alias to a correctable pattern.
  task automatic test_ecc();
    clear_coverage();
    pick_active(8);
    foreach (active_ids[i]) begin
      op_write_copy(
          active_ids[i], !epoch_model,
          '{present: 1'b1, action: action_e'(i % 3), sa: sa_handle_t'(i), gen: 8'(i)});
      op_desc_write(active_ids[i], random_desc());
    end
    commit_staged();
    ready_mode = '{1, 1};
    set_traffic(90, 90, 3);

    // single-bit errors are corrected
    for (int i = 0; i < 3; i++) begin
      for (int unsigned t = 0; t < ReportTables; t++) flip_single(t, active_ids[i]);
    end
    traffic_on = 1'b1;
    repeat (600) @(posedge clk);
    for (int i = 0; i < 3; i++) op_desc_read(active_ids[i]);
    quiesce();
    check_counters_exact();
    for (int i = 0; i < 3; i++) op_read(active_ids[i]);

    // double-bit errors in two action rows, one counter row and one descriptor
    flip_double(0, active_ids[3]);
    flip_double(0, active_ids[4]);
    flip_double(1, active_ids[5]);
    flip_double(2, active_ids[6]);
    traffic_on = 1'b1;
    repeat (1500) @(posedge clk);
    quiesce();
    op_read(active_ids[3]);
    op_write_copy(active_ids[3], !epoch_model, random_copy());
    op_retire(active_ids[4], !epoch_model, 1'b1);
    op_desc_read(active_ids[6]);
    check_counters_exact();

    // a descriptor write rewrites the bad descriptor
    op_desc_write(active_ids[6], random_desc());
    op_desc_read(active_ids[6]);

    // a clear rewrites the bad counter row, racing lookups of the same policy
    repeat (4) active_ids.push_back(active_ids[5]);
    for (int round = 0; round < 8; round++) begin
      if (round > 0) flip_double(1, active_ids[5]);
      set_traffic(100, 100, 0);
      traffic_on = 1'b1;
      repeat ($urandom % 40) @(posedge clk);
      op_counter(active_ids[5], 1'b0, 1'b1);
      repeat (100) @(posedge clk);
      quiesce();
      check_counters_exact();
    end
    require(reason_seen[REASON_ECC] > 100, "too few ECC results");
    require(inc_cycle[active_ids[5]].size() > 300, $sformatf(
            "bad counter row looked up %0d times", inc_cycle[active_ids[5]].size()));
  endtask

  task automatic test_descriptors();
    int unsigned ids[$];
    repeat (40) begin
      int unsigned id;
      id = $urandom % NumPolicies;
      ids.push_back(id);
      op_desc_write(id, random_desc());
    end
    foreach (ids[i]) op_desc_read(ids[i]);
    ids.shuffle();
    foreach (ids[i]) op_desc_read(ids[i]);
  endtask

  // Reset with results queued, lookups in flight and a maintenance op open
  task automatic test_reset_mid_traffic();
    int unsigned id;
    clear_coverage();
    pick_active(8);
    foreach (active_ids[i]) op_write_copy(active_ids[i], epoch_model, random_copy());
    foreach (active_ids[i]) op_desc_write(active_ids[i], random_desc());
    start_traffic(3, 2, 100, 90, 0);
    repeat (300) @(posedge clk);
    #1;
    id            = active_ids[2];
    act_req       = op_request(ACT_OP_WRITE_COPY, id);
    act_req.epoch = !epoch_model;
    act_req.copy  = random_copy();
    act_req_valid = 1'b1;
    @(negedge clk);
    require(act_req_ready, "op not taken before the reset");
    @(posedge clk);
    #1;
    act_req_valid = 1'b0;
    require(expected[0].size() > 0, "no results queued at the reset");
    apply_reset(1 + $urandom % 3);
    wait_init_with_early_request();
    foreach (active_ids[i]) begin
      op_read(active_ids[i]);
      op_desc_read(active_ids[i]);
      op_counter(active_ids[i], 1'b0, 1'b0);
    end
    foreach (active_ids[i]) op_write_copy(active_ids[i], epoch_model, random_copy());
    start_traffic(1, 1, 100, 90, 2);
    repeat (1000) @(posedge clk);
    quiesce();
    check_counters_exact();
    require(results_checked > 300, "too few results after the reset");
  endtask

  // Every allocation status in equal parts, beside outbound results that must not allocate
  task automatic test_alloc_merge();
    clear_coverage();
    pick_active(6);
    foreach (active_ids[i]) begin
      action_copy_t c;
      c = '{present: 1'b1, action: ACTION_PROTECT, sa: sa_handle_t'($urandom), gen: 8'(i)};
      if (i >= 4) c.action = action_e'(i % 2);
      op_write_copy(active_ids[i], !epoch_model, c);
    end
    commit_staged();
    alloc_weight = '{1, 1, 1, 1};
    start_traffic(1, 0, 100, 90, 2);
    repeat (2000) @(posedge clk);
    quiesce();
    alloc_weight = DefaultAllocWeight;
    foreach (alloc_seen[s]) begin
      require(alloc_seen[s] > 30, $sformatf("status %0d answered %0d times", s, alloc_seen[s]));
    end
    require(
        reason_seen[REASON_SA_STOPPED] > 30 && reason_seen[REASON_SA_STALE] > 30 &&
            reason_seen[REASON_SA_ERROR] > 30,
        "an SA reason was hardly seen");
    require(action_seen[ACTION_PROTECT] > 30, "too few protect results");
  endtask

  // ---------------------------------------------------------------------------
  // Error reports, scrubbing and poison
  // ---------------------------------------------------------------------------

  localparam int unsigned RowWidth = $clog2(NumPolicies);
  // A report may trail the rewrite of its row by the depth of the counter pipe and the report
  // registers.
  localparam int unsigned ReportSlack = 16;
  // 1 ms at 400 MHz
  localparam int unsigned PassLimit = 400000;

  typedef struct {
    longint unsigned cycle;
    int unsigned     table_index;
    int unsigned     row;
  } report_t;

  report_t reports[$];
  int unsigned report_bad_address;
  int unsigned report_unexpected;

  function automatic raw_t poison_word(int unsigned table_index);
    case (table_index)
      0: return raw_t'(sme_ecc_pkg::secded_poison($bits(action_row_t)) & {ActionCodeWidth{1'b1}});
      1: return raw_t'(sme_ecc_pkg::secded_poison(128) & {CounterCodeWidth{1'b1}});
      2: return raw_t'(sme_ecc_pkg::secded_poison($bits(descriptor_t)) & {DescCodeWidth{1'b1}});
      default: return raw_t'(sme_ecc_pkg::secded_poison(2) & {PresentCodeWidth{1'b1}});
    endcase
  endfunction

  function automatic raw_t raw_word(int unsigned table_index, int unsigned row);
    case (table_index)
      0: return raw_t'(u_dut.u_action_ram.g_array.mem_q[row]);
      1: return raw_t'(u_dut.u_counter.u_ram.g_array.mem_q[row]);
      2: return raw_t'(u_dut.u_maint.u_desc_ram.g_array.mem_q[row]);
      default: return raw_t'(u_dut.u_presence.u_ram.g_array.mem_q[row]);
    endcase
  endfunction

  function automatic table_e table_code(int unsigned table_index);
    case (table_index)
      0: return TABLE_ACTION;
      1: return TABLE_COUNTER;
      2: return TABLE_DESCRIPTOR;
      default: return TABLE_PRESENCE;
    endcase
  endfunction

  function automatic bit row_known_bad(int unsigned table_index, int unsigned row);
    case (table_index)
      0: return model_row_bad[row] || cycle <= action_good_from[row] + ReportSlack;
      1: return counter_bad[row] || cycle <= counter_good_from[row] + ReportSlack;
      2: return model_desc_bad[row] || cycle <= desc_good_from[row] + ReportSlack;
      default: return model_present_bad[row] || cycle <= present_good_from[row] + ReportSlack;
    endcase
  endfunction

  // Every report names a table of this block, a policy id, and a row known to be bad
  always @(negedge clk) begin
    if (rst_n && init_done) begin
      if (err_valid === 1'b1) begin
        report_t     r;
        int unsigned index;
        index = ReportTables;
        for (int unsigned t = 0; t < ReportTables; t++) begin
          if (err_table === table_code(t)) index = t;
        end
        if (index == ReportTables || $isunknown(err_address) ||
            err_address[31:RowWidth] != '0) begin
          if (report_bad_address < 4) begin
            $error("cycle %0d: report of table %0d address %h", cycle, err_table, err_address);
          end
          report_bad_address++;
          errors++;
        end else begin
          r = '{cycle: cycle, table_index: index, row: int'(err_address)};
          if (!row_known_bad(index, r.row)) begin
            if (report_unexpected < 4) begin
              $error("cycle %0d: report of good row %0d in table %0d", cycle, r.row, index);
            end
            report_unexpected++;
            errors++;
          end
          reports.push_back(r);
        end
      end else if (err_valid !== 1'b0) begin
        fail("report valid unknown");
      end
    end
  end

  function automatic int unsigned reports_of(int unsigned table_index, int unsigned row,
                                             longint unsigned from, longint unsigned upto);
    int unsigned count;
    count = 0;
    foreach (reports[i]) begin
      if (reports[i].table_index == table_index && reports[i].row == row &&
          reports[i].cycle >= from && reports[i].cycle <= upto) begin
        count++;
      end
    end
    return count;
  endfunction

  // Races seen inside the block, so that the race tests can show they met one
  int unsigned counter_races;
  int unsigned action_cancels;
  int unsigned desc_cancels;

  always @(negedge clk) begin
    if (rst_n) begin
      if (u_dut.u_counter.compute_q.valid && u_dut.u_counter.compute_q.scrub &&
          (u_dut.u_counter.compute_single_q || u_dut.u_counter.compute_bad_q) &&
          |u_dut.u_counter.forward) begin
        counter_races++;
      end
      if (u_dut.u_maint.action_stale && (u_dut.u_maint.action_fix_q ||
                                         u_dut.u_maint.action_result &&
                                         u_dut.u_maint.action_flawed)) begin
        action_cancels++;
      end
      if (u_dut.u_maint.desc_stale && (u_dut.u_maint.desc_fix_q ||
                                       u_dut.u_maint.scrub_desc_check_q &&
                                       u_dut.u_maint.desc_flawed)) begin
        desc_cancels++;
      end
    end
  end

  // Waits at a falling edge until the scrubber starts on a row by its walk
  task automatic wait_scrub_start(int unsigned row);
    longint unsigned deadline;
    deadline = cycle + PassLimit;
    forever begin
      @(negedge clk);
      if (u_dut.u_maint.scrub_read_grant && !u_dut.u_maint.revisit_q &&
          u_dut.u_maint.next_row == RowWidth'(row)) begin
        break;
      end
      if (cycle > deadline) begin
        fail($sformatf("scrubber never reached row %0d", row));
        break;
      end
    end
  endtask

  // Waits until the scrubber has reported a poisoned marker row twice more, which takes a full
  // pass over every row in between
  task automatic wait_full_pass(int unsigned marker);
    longint unsigned start;
    start = cycle;
    while (reports_of(1, marker, start, cycle) < 2) begin
      @(negedge clk);
      if (cycle > start + 2 * PassLimit) begin
        fail("no full scrub pass within two pass limits");
        break;
      end
    end
  endtask

  // Single errors are written back unchanged, double errors become poison, and one more flip of
  // a poisoned word leaves it uncorrectable until the next pass poisons it again
  task automatic test_scrub_words();
    int unsigned singles[$];
    int unsigned doubles[$];
    raw_t        original[ReportTables][$];
    int unsigned marker;
    longint unsigned start;
    clear_coverage();
    pick_active(6);
    foreach (active_ids[i]) begin
      op_write_copy(active_ids[i], !epoch_model,
                    '{present: 1'b1, action: ACTION_BYPASS, sa: '0, gen: 8'(i)});
      op_desc_write(active_ids[i], random_desc());
    end
    commit_staged();
    for (int i = 0; i < 4; i++) begin
      singles.push_back(100 + i);
      op_write_copy(100 + i, epoch_model, random_copy());
      op_desc_write(100 + i, random_desc());
      doubles.push_back(200 + i);
      op_write_copy(200 + i, epoch_model, random_copy());
      op_desc_write(200 + i, random_desc());
    end
    marker = 3000;
    flip_double(1, marker);

    // traffic on other rows the whole time
    start_traffic(1, 0, 100, 90, 0);
    start = cycle;
    foreach (singles[i]) begin
      for (int unsigned t = 0; t < ReportTables; t++) begin
        original[t].push_back(raw_word(t, singles[i]));
        flip_single(t, singles[i]);
        flip_double(t, doubles[i]);
      end
    end
    wait_full_pass(marker);
    foreach (singles[i]) begin
      for (int unsigned t = 0; t < ReportTables; t++) begin
        if (raw_word(t, singles[i]) !== original[t][i]) begin
          fail($sformatf("table %0d row %0d not written back", t, singles[i]));
        end
        if (raw_word(t, doubles[i]) !== poison_word(t)) begin
          fail($sformatf("table %0d row %0d not poisoned", t, doubles[i]));
        end
        if (reports_of(t, doubles[i], start, cycle) == 0) begin
          fail($sformatf("table %0d row %0d never reported", t, doubles[i]));
        end
        if (reports_of(t, singles[i], start, cycle) != 0) begin
          fail($sformatf("table %0d row %0d with one flip reported", t, singles[i]));
        end
      end
    end

    // one more flip of a poisoned word
    foreach (doubles[i]) begin
      for (int unsigned t = 0; t < ReportTables; t++) flip_single(t, doubles[i]);
    end
    foreach (doubles[i]) begin
      op_read(doubles[i]);
      op_desc_read(doubles[i]);
      op_counter(doubles[i], 1'b0, 1'b0);
    end
    wait_full_pass(marker);
    foreach (doubles[i]) begin
      for (int unsigned t = 0; t < ReportTables; t++) begin
        if (raw_word(t, doubles[i]) !== poison_word(t)) begin
          fail($sformatf("table %0d row %0d not poisoned again", t, doubles[i]));
        end
      end
    end
    quiesce();
    check_counters_exact();
    foreach (singles[i]) begin
      op_read(singles[i]);
      op_desc_read(singles[i]);
    end
  endtask

  // Lookups, increments and maintenance reads report what they find, and poison it soon after
  task automatic test_reports();
    int unsigned     hot;
    int unsigned     idle;
    longint unsigned start;
    longint unsigned op_start;
    clear_coverage();
    hot  = 40;
    idle = 41;
    only_policy(hot, '{present: 1'b1, action: ACTION_BYPASS, sa: '0, gen: 8'h9});
    repeat (2) @(posedge clk);

    // lookups meet a bad action row and a bad counter row
    flip_double(0, hot);
    flip_double(1, hot);
    start = cycle;
    start_traffic(0, 0, 100, 100, 0);
    repeat (200) @(posedge clk);
    quiesce();
    require(reports_of(0, hot, start, start + 2 * ResultLatency) > 0,
            "lookup of a bad action row not reported at once");
    require(reports_of(1, hot, start, start + 2 * ResultLatency) > 0,
            "increment of a bad counter row not reported at once");
    require(raw_word(0, hot) === poison_word(0), "action row found by lookups not poisoned");
    require(raw_word(1, hot) === poison_word(1), "counter row found by lookups not poisoned");
    require(reason_seen[REASON_ECC] > 100, "too few ECC results");

    // maintenance reads of bad rows
    for (int unsigned t = 0; t < ReportTables; t++) flip_double(t, idle);
    op_start = cycle;
    op_read(idle);
    repeat (ReportSlack) @(posedge clk);
    require(reports_of(0, idle, op_start, cycle) > 0, "READ of a bad row not reported");
    require(reports_of(3, idle, op_start, cycle) > 0, "READ of a bad presence word not reported");
    op_start = cycle;
    op_desc_read(idle);
    repeat (ReportSlack) @(posedge clk);
    require(reports_of(2, idle, op_start, cycle) > 0,
            "DESC_READ of a bad row not reported");
    op_start = cycle;
    op_counter(idle, 1'b0, 1'b0);
    repeat (ReportSlack) @(posedge clk);
    require(reports_of(1, idle, op_start, cycle) > 0,
            "COUNTER_READ of a bad row not reported");
    repeat (100) @(posedge clk);
    for (int unsigned t = 0; t < ReportTables; t++) begin
      require(raw_word(t, idle) === poison_word(t), $sformatf(
              "table %0d row found by maintenance not poisoned", t));
    end

    // a clear still rewrites a poisoned counter row
    op_counter(hot, 1'b0, 1'b1);
    op_counter(hot, 1'b0, 1'b0);
    op_counter(idle, 1'b0, 1'b1);
  endtask

  // An action row poisoned under lookups is repaired by WRITE_ROW: its committed epoch still fails
  // closed without reporting, and after the retire the lookups see the new action
  task automatic test_row_repair();
    int unsigned     hot;
    int unsigned     gone;
    longint unsigned start;
    longint unsigned written;
    int unsigned     ecc_before;
    int unsigned     match_before;
    clear_coverage();
    hot  = 52;
    gone = 53;
    only_policy(hot, '{present: 1'b1, action: ACTION_DISCARD, sa: '0, gen: 8'h7});
    start_traffic(1, 1, 100, 100, 0);
    repeat (100) @(posedge clk);
    require(reason_seen[REASON_MATCH] > 20, "no matches before the error");

    // Poison between lookups, since the model marks the row bad at the flip and a lookup in
    // flight may have read it either way. Discard with ECC, reported and poisoned.
    quiesce();
    ecc_before = reason_seen[REASON_ECC];
    start = cycle;
    flip_double(0, hot);
    traffic_on = 1'b1;
    repeat (300) @(posedge clk);
    require(reason_seen[REASON_ECC] - ecc_before > 50, "too few ECC results on the bad row");
    require(reports_of(0, hot, start, cycle) > 0, "the bad action row was not reported");
    require(raw_word(0, hot) === poison_word(0), "the bad action row was not poisoned");

    // the repair, with lookups still running on the committed epoch
    op_write_row(hot, !epoch_model, '{present: 1'b1, action: ACTION_BYPASS, sa: '0, gen: 8'h7});
    written = cycle;
    repeat (2) @(posedge clk);
    require(raw_word(0, hot) !== poison_word(0), "WRITE_ROW left the poison");
    ecc_before = reason_seen[REASON_ECC];
    repeat (300) @(posedge clk);
    require(reason_seen[REASON_ECC] - ecc_before > 50,
            "the committed epoch of a repaired row did not fail closed");
    require(reports_of(0, hot, written + ReportSlack, cycle) == 0,
            "the repaired row was still reported");

    // after the commit the new action
    match_before = reason_seen[REASON_MATCH];
    commit_staged();
    repeat (300) @(posedge clk);
    require(reason_seen[REASON_MATCH] - match_before > 50, "no matches after the repair");
    quiesce();
    op_read(hot);

    // a row whose policy is gone is cleared with both copies absent
    flip_double(0, gone);
    op_read(gone);
    op_write_row(gone, !epoch_model, '{present: 1'b0, action: ACTION_BYPASS, sa: '0, gen: 8'h2});
    op_read(gone);
    journal[gone] = 1'b0;
  endtask

  // Every row write also writes the policy's presence word, which a READ returns beside the row
  // and keeps when the row turns uncorrectable. A repair's WRITE_ROW with a hold keeps the
  // committed epoch present, and the retire of its COMMIT or ABORT rewrites the word.
  task automatic test_presence();
    int unsigned id;
    longint unsigned start;
    clear_coverage();
    id = 77;
    quiesce();
    op_write_copy(id, !epoch_model, '{present: 1'b1, action: ACTION_BYPASS, sa: '0, gen: 8'h4});
    op_read(id);
    commit_staged();
    op_read(id);

    // repaired delete of the present policy, with its row and then its word uncorrectable
    flip_double(0, id);
    op_read(id);
    op_write_row(id, !epoch_model, '{present: 1'b0, action: ACTION_BYPASS, sa: '0, gen: 8'h4},
                 '{repaired: 1'b1, held: 1'b1});
    op_read(id);
    flip_double(0, id);
    start = cycle;
    flip_double(3, id);
    op_read(id);
    repeat (ReportSlack) @(posedge clk);
    require(reports_of(3, id, start, cycle) > 0, "READ of a bad presence word not reported");
    repeat (100) @(posedge clk);
    require(raw_word(3, id) === poison_word(3), "presence word found by a READ not poisoned");

    // a repaired modify rewrites both, and the abort keeps the hold in both epochs
    op_write_row(id, !epoch_model, '{present: 1'b1, action: ACTION_DISCARD, sa: '0, gen: 8'h4},
                 '{repaired: 1'b1, held: 1'b1});
    op_read(id);
    abort_staged();
    op_read(id);
    require(model_present[id] == 2'b11, "an aborted repair of a present policy lost its presence");

    // a repaired delete of the lost row, then the commit frees it
    op_write_row(id, !epoch_model, '{present: 1'b0, action: ACTION_BYPASS, sa: '0, gen: 8'h4},
                 '{repaired: 1'b1, held: 1'b1});
    commit_staged();
    op_read(id);
    require(model_present[id] == 2'b00, "a committed repaired delete left the policy present");
  endtask

  // A scrub op that meets a flawed counter row while increments of the row are in flight. The
  // flip goes in just before the scrubber reads the row, so no increment has rewritten it yet.
  task automatic test_scrub_counter_race();
    int unsigned hot;
    clear_coverage();
    counter_races = 0;
    hot = 1234;
    only_policy(hot, '{present: 1'b1, action: ACTION_BYPASS, sa: '0, gen: 8'h1});
    start_traffic(0, 0, 100, 100, 0);
    for (int pass = 0; pass < 3; pass++) begin
      wait_scrub_start(hot);
      @(negedge clk);
      flip_single(1, hot);
    end
    quiesce();
    check_counters_exact();
    require(counter_races > 0, "the scrubber never met a flawed row under increments");
    require(inc_cycle[hot].size() > 10000, $sformatf("only %0d increments", inc_cycle[hot].size()));
  endtask

  // Maintenance writes of a row between the scrubber's read and its write-back, at a range of
  // offsets. A write-back that was not cancelled would bring the old row or descriptor back.
  task automatic test_scrub_write_race();
    int unsigned row;
    clear_coverage();
    action_cancels = 0;
    desc_cancels   = 0;
    row = 2345;
    for (int unsigned lead = 0; lead < 10; lead++) begin
      wait_scrub_start(row - 1);
      flip_single(0, row);
      flip_single(2, row);
      repeat (lead) @(posedge clk);
      if (lead % 2 == 0) begin
        op_write_copy(row, $urandom % 2, random_copy());
        op_desc_write(row, random_desc());
      end else begin
        op_desc_write(row, random_desc());
        op_write_copy(row, $urandom % 2, random_copy());
      end
      repeat (20) @(posedge clk);
      op_read(row);
      op_desc_read(row);
    end
    require(action_cancels > 0, "no action write-back was cancelled");
    require(desc_cancels > 0, "no descriptor write-back was cancelled");
  endtask

  // Time between two scrub reports of the same poisoned word, which is one pass over all three
  // tables, with no load and then with lookups in three of four cycles and maintenance
  int unsigned pass_time_max[2];
  // kept outside the task, so that the forked loop is sure to see it cleared
  bit          background_ops;

  task automatic measure_pass(int unsigned load, int unsigned row);
    longint unsigned start;
    longint unsigned last[ReportTables];
    int unsigned     seen[ReportTables];
    bit              done;
    int unsigned     next;
    start = cycle;
    foreach (seen[t]) seen[t] = 0;
    done = 1'b0;
    next = reports.size();
    pass_time_max[load] = 0;
    while (!done) begin
      @(posedge clk);
      for (; next < reports.size(); next++) begin
        report_t r;
        r = reports[next];
        if (r.row == row) begin
          if (seen[r.table_index] > 0 && r.cycle - last[r.table_index] > pass_time_max[load]) begin
            pass_time_max[load] = int'(r.cycle - last[r.table_index]);
          end
          seen[r.table_index]++;
          last[r.table_index] = r.cycle;
        end
      end
      done = 1'b1;
      foreach (seen[t]) if (seen[t] < 3) done = 1'b0;
      if (cycle > start + 3 * PassLimit) begin
        fail("three scrub passes not seen");
        break;
      end
    end
  endtask

  task automatic test_scrub_pass_time();
    int unsigned row;
    clear_coverage();
    row = 4000;
    for (int unsigned t = 0; t < ReportTables; t++) flip_double(t, row);
    measure_pass(0, row);

    pick_active(8);
    foreach (active_ids[i]) begin
      op_write_copy(active_ids[i], !epoch_model,
                    '{present: 1'b1, action: ACTION_BYPASS, sa: '0, gen: 8'(i)});
    end
    commit_staged();
    start_traffic(0, 0, 100, 100, 0);
    background_ops = 1'b1;
    fork
      measure_pass(1, row);
      while (background_ops) begin
        int unsigned id;
        id = active_ids[$urandom%active_ids.size()];
        case ($urandom % 3)
          0: op_read(id);
          1: op_desc_read(id);
          default: op_write_copy(id, !epoch_model, random_copy());
        endcase
      end
    join_any
    background_ops = 1'b0;
    wait fork;
    abort_staged();
    quiesce();
    check_counters_exact();
    $display("scrub pass: %0d cycles idle, %0d cycles at full load", pass_time_max[0],
             pass_time_max[1]);
    require(pass_time_max[0] > 0 && pass_time_max[0] < PassLimit, "pass too long without load");
    require(pass_time_max[1] > 0 && pass_time_max[1] < PassLimit, "pass too long at full load");
    require(results_checked > 3 * int'(pass_time_max[1]) / 2, "lookups did not run at full rate");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    test_errors   = 0;
    traffic_on    = 1'b0;
    act_req_valid = 1'b0;
    act_req       = '0;
    next_tag      = '0;
    ready_mode    = '{0, 0};
    ready_burst   = '{1'b1, 1'b0};
    alloc_weight  = DefaultAllocWeight;
    clear_coverage();
    pick_active(4);
    apply_reset(4);
    wait_init_with_early_request();

    test_init();
    verdict("act_init");

    test_latency();
    verdict("act_latency");

    test_random_traffic();
    verdict("act_random_traffic");

    test_counter_back_to_back();
    verdict("act_counter_back_to_back");

    test_counter_clear_race();
    verdict("act_counter_clear_race");

    test_retire_revert();
    verdict("act_retire_revert");

    test_ecc();
    verdict("act_ecc");

    test_descriptors();
    verdict("act_descriptors");

    test_reset_mid_traffic();
    verdict("act_reset_mid_traffic");

    test_alloc_merge();
    verdict("act_alloc_merge");

    test_reports();
    verdict("act_reports");

    test_row_repair();
    verdict("act_row_repair");

    test_presence();
    verdict("act_presence");

    test_scrub_words();
    verdict("act_scrub_words");

    test_scrub_counter_race();
    verdict("act_scrub_counter_race");

    test_scrub_write_race();
    verdict("act_scrub_write_race");

    test_scrub_pass_time();
    verdict("act_scrub_pass_time");

    if (report_bad_address != 0 || report_unexpected != 0) begin
      $display("FAIL act_report_check: %0d malformed and %0d unexpected reports",
               report_bad_address, report_unexpected);
    end else begin
      $display("PASS act_report_check");
    end

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
