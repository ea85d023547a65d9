// Unit testbench of sme_seq
`timescale 1ns / 1ps

`include "tb_seq_paths.svh"

module tb_seq;
  import sme_cfg_pkg::*;
  import sme_pkg::*;

  localparam int unsigned ScrubPass = NumSas * UpdateSlots;
  localparam int unsigned OwnSweepCycles = NumSas;
  localparam int unsigned HistoryDepth = 512;
  localparam int unsigned OpTimeout = 4000;
  localparam int unsigned EventPrompt = 64;
  localparam longint unsigned DefaultCycleLimit = 3_000_000;
  localparam logic [63:0] LastNumber32 = 64'h0000_0000_ffff_ffff;

  typedef logic [7:0] mask_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic              clk = 1'b0;
  logic              rst_n;
  logic              init_done;
  logic              peer_done = 1'b0;
  logic        [1:0] phase = '0;
  logic              hit_valid = 1'b0;
  sad_hit_t          hit = '0;
  logic              sa_res_valid;
  logic              sa_res_ready = 1'b1;
  sa_res_t           sa_res;
  logic              commit_valid = 1'b0;
  logic              commit_ready;
  commit_req_t       commit_req = '0;
  logic              commit_rsp_valid;
  logic              commit_rsp_ready = 1'b1;
  commit_rsp_t       commit_rsp;
  logic              alloc_ask_valid = 1'b0;
  alloc_req_t        alloc_ask = '0;
  logic              alloc_ask_kept = 1'b0;
  logic              alloc_valid = 1'b0;
  alloc_req_t        alloc_req = '0;
  logic              alloc_rsp_valid;
  alloc_rsp_t        alloc_rsp;
  logic              op_valid = 1'b0;
  logic              op_ready;
  sa_op_t            op_req = '0;
  logic              op_rsp_valid;
  sa_op_rsp_t        op_rsp;
  logic              evt_valid;
  evt_t              evt;
  logic              evt_taken;
  logic              evt_room = 1'b1;
  logic              evt_lost;
  logic              evt_give_way = 1'b0;
  int unsigned       evt_lose_left = 0;
  event_e            evt_lose_kind = EVENT_SA_SOFT_LIMIT;
  logic       [13:0] evt_lose_index = '0;
  logic              err_valid;
  table_e            err_table;
  logic       [31:0] err_address;

  // The event queue takes a posted event when it has room. A chosen event can instead give way,
  // as at the event merge when it is the error log's turn. The bench picks that turn from the
  // event it expects, which the merge would have chosen a cycle ahead. The ready is low on the
  // log's turn, whatever the room.
  logic evt_ready;
  assign evt_lost  = evt_valid && evt_give_way && evt.kind == evt_lose_kind &&
                     evt.data[0][21:8] == evt_lose_index;
  assign evt_ready = evt_room && !evt_lost;
  assign evt_taken = evt_valid && evt_ready;

  sme_seq u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .init_done_o       (init_done),
      .peer_done_i       (peer_done),
      .phase_i           (phase),
      .hit_valid_i       (hit_valid),
      .hit_i             (hit),
      .sa_res_valid_o    (sa_res_valid),
      .sa_res_ready_i    (sa_res_ready),
      .sa_res_o          (sa_res),
      .commit_req_valid_i(commit_valid),
      .commit_req_ready_o(commit_ready),
      .commit_req_i      (commit_req),
      .commit_rsp_valid_o(commit_rsp_valid),
      .commit_rsp_ready_i(commit_rsp_ready),
      .commit_rsp_o      (commit_rsp),
      .alloc_ask_valid_i (alloc_ask_valid),
      .alloc_ask_i       (alloc_ask),
      .alloc_valid_i     (alloc_valid),
      .alloc_i           (alloc_req),
      .alloc_rsp_valid_o (alloc_rsp_valid),
      .alloc_rsp_o       (alloc_rsp),
      .sa_op_valid_i     (op_valid),
      .sa_op_ready_o     (op_ready),
      .sa_op_i           (op_req),
      .sa_op_rsp_valid_o (op_rsp_valid),
      .sa_op_rsp_o       (op_rsp),
      .evt_valid_o       (evt_valid),
      .evt_o             (evt),
      .evt_ready_i       (evt_ready),
      .evt_yield_i       (evt_lost),
      .err_valid_o       (err_valid),
      .err_table_o       (err_table),
      .err_address_o     (err_address)
  );

  always #5 clk = !clk;

  // a falling edge at the start, so the asynchronous reset acts before the first clock
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Verdict
  // ---------------------------------------------------------------------------

  string           test_name = "unnamed";
  int unsigned     error_count = 0;
  string           first_error = "";
  longint unsigned cycle = 0;
  longint unsigned cycle_limit = DefaultCycleLimit;
  bit              test_done = 1'b0;
  bit              stop_requested = 1'b0;

  int unsigned     error_kinds                     [string];

  // The test stops at its first error, because a broken copy of the unit can fail checks
  // and assertions in every cycle and write gigabytes of log. Errors noted in the same cycle
  // are still printed, at most a few of each kind.
  function automatic void note_error(input string message, input string kind = "");
    if (kind == "") kind = message;
    if (!error_kinds.exists(kind)) error_kinds[kind] = 0;
    if (error_kinds[kind] < 5 && error_count < 200)
      $display("error at cycle %0d: %s", cycle, message);
    error_kinds[kind]++;
    if (error_count == 0) first_error = message;
    error_count++;
    stop_requested = 1'b1;
  endfunction

  task automatic finish_test();
    report_counts();
    foreach (error_kinds[kind]) begin
      if (error_kinds[kind] > 1) $display("%0d errors of the kind: %s", error_kinds[kind], kind);
    end
    test_done = 1'b1;
    if (error_count == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %s (%0d errors)", test_name, first_error, error_count);
      $fatal(1, "%s failed", test_name);
    end
  endtask

  // Stops from one place, so a failing check deep in a task ends the run cleanly
  task automatic fail_now(input string message);
    note_error(message);
    stop_requested = 1'b1;
    wait (test_done);
  endtask

  initial begin : stopper
    wait (stop_requested);
    finish_test();
  end

  // the simulator ends the run at the first failed RTL assertion
  final begin
    if (!test_done) $display("FAIL %s: run ended at cycle %0d before the verdict", test_name, cycle);
  end

  // ---------------------------------------------------------------------------
  // Randomness (xorshift32, the same stimulus in both simulators)
  // ---------------------------------------------------------------------------

  logic [31:0] random_state = 32'h1;

  function automatic logic [31:0] random_word();
    if (random_state == 0) random_state = 32'h2545_f491;
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int unsigned random_below(input int unsigned limit);
    return limit == 0 ? 0 : random_word() % limit;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return random_below(100) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // SA model
  // ---------------------------------------------------------------------------

  // master_bad: 1 uncorrectable and not yet met by an allocation or commit, 2 met by one.
  // replica_bad: 1 every check must answer ERROR, 2 a check may answer ERROR.
  typedef struct packed {
    logic                  valid;
    logic                  inbound;
    logic                  esn;
    logic                  stopped;
    logic [SaGenWidth-1:0] gen;
    policy_ref_t           owner;
    logic [63:0]           seq;
    logic [WindowSize-1:0] window;
    logic [63:0]           packets;
    logic [63:0]           bytes;
    sa_limits_t            limits;
    logic                  soft_latched;
    logic                  soft_owed;
    logic                  hard_owed;
    logic                  exhausted_owed;
    logic [1:0]            master_bad;
    logic [1:0]            replica_bad;
  } model_row_t;

  model_row_t      rows                 [int unsigned];
  bit              engine_synced = 1'b0;

  // Every change of a row is kept, so a check can be matched against any state it may have read
  model_row_t      history              [int unsigned] [$];
  longint unsigned history_base         [int unsigned];
  longint unsigned history_done         [int unsigned];

  function automatic model_row_t row_of(input int unsigned index);
    if (rows.exists(index)) return rows[index];
    return '0;
  endfunction

  function automatic sa_handle_t handle_of(input int unsigned index);
    sa_handle_t handle;
    handle.index = SaIndexWidth'(index);
    handle.gen   = row_of(index).gen;
    return handle;
  endfunction

  function automatic void history_touch(input int unsigned index);
    if (!history.exists(index)) begin
      history[index].push_back(row_of(index));
      history_base[index] = 0;
      history_done[index] = 0;
    end
  endfunction

  function automatic longint unsigned record(input int unsigned index);
    history_touch(index);
    history[index].push_back(row_of(index));
    if (history[index].size() > HistoryDepth) begin
      void'(history[index].pop_front());
      history_base[index]++;
    end
    return history_base[index] + history[index].size() - 1;
  endfunction

  function automatic void mark_done(input int unsigned index, input longint unsigned version);
    history_touch(index);
    if (version > history_done[index]) history_done[index] = version;
  endfunction

  // a change that every later request must see at once (backdoor writes, test bookkeeping)
  function automatic void set_row(input int unsigned index, input model_row_t row);
    rows[index] = row;
    mark_done(index, record(index));
  endfunction

  function automatic bit reached(input logic [63:0] count, input logic [63:0] limit);
    return limit != 0 && count >= limit;
  endfunction

  function automatic void apply_limits(inout model_row_t row);
    bit soft_reached;
    bit hard_reached;
    soft_reached = reached(row.packets, row.limits.soft_packets) ||
        reached(row.bytes, row.limits.soft_bytes) || reached(row.seq, row.limits.soft_seq);
    hard_reached = reached(row.packets, row.limits.hard_packets) ||
        reached(row.bytes, row.limits.hard_bytes) || reached(row.seq, row.limits.hard_seq);
    if (soft_reached && !row.soft_latched) begin
      row.soft_latched = 1'b1;
      row.soft_owed    = 1'b1;
    end
    if (hard_reached) begin
      row.stopped   = 1'b1;
      row.hard_owed = 1'b1;
    end
  endfunction

  // Allocation, in acceptance order
  function automatic logic [3:0] alloc_model(input alloc_req_t request, output logic [63:0] number);
    int unsigned index = request.sa.index;
    model_row_t row = row_of(index);
    logic [63:0] last;
    number = '0;
    if (row.master_bad == 2'd1) begin
      row.master_bad = 2'd2;
      row.stopped    = 1'b1;
      rows[index]    = row;
      void'(record(index));
      return 4'(1 << ALLOC_ERROR);
    end
    if (row.master_bad == 2'd2) return 4'((1 << ALLOC_ERROR) | (1 << ALLOC_STOPPED));
    if (!row.valid || row.inbound || row.gen != request.sa.gen) return 4'(1 << ALLOC_STALE);
    if (row.stopped) return 4'(1 << ALLOC_STOPPED);
    last = row.esn ? '1 : LastNumber32;
    if (row.seq == last) begin
      row.stopped        = 1'b1;
      row.exhausted_owed = 1'b1;
      rows[index]        = row;
      void'(record(index));
      return 4'(1 << ALLOC_STOPPED);
    end
    row.seq     = row.seq + 1;
    row.packets = row.packets + 1;
    row.bytes   = row.bytes + 64'(request.length);
    apply_limits(row);
    rows[index] = row;
    void'(record(index));
    number = row.seq;
    return 4'(1 << ALLOC_OK);
  endfunction

  // Commit, in channel order
  function automatic mask_t commit_model(input commit_req_t request);
    int unsigned index = request.sa.index;
    model_row_t row = row_of(index);
    logic [63:0] number = request.seq;
    logic [63:0] distance;
    if (!engine_synced) return mask_t'(1 << COMMIT_STALE);
    if (row.master_bad == 2'd1) begin
      row.master_bad = 2'd2;
      row.stopped    = 1'b1;
      rows[index]    = row;
      return mask_t'(1 << COMMIT_ERROR);
    end
    if (row.master_bad == 2'd2) return mask_t'((1 << COMMIT_ERROR) | (1 << COMMIT_STOPPED));
    if (!row.valid || !row.inbound || row.gen != request.sa.gen) return mask_t'(1 << COMMIT_STALE);
    if (row.stopped) return mask_t'(1 << COMMIT_STOPPED);
    if (!request.icv_ok) return mask_t'(1 << COMMIT_ICV_FAIL);
    if (number > row.seq) begin
      distance = number - row.seq;
      row.window = distance >= WindowSize ? '0 : row.window << distance;
      row.window[0] = 1'b1;
      row.seq = number;
    end else begin
      distance = row.seq - number;
      if (distance >= WindowSize) return mask_t'(1 << COMMIT_TOO_OLD);
      if (row.window[distance]) return mask_t'(1 << COMMIT_DUPLICATE);
      row.window[distance] = 1'b1;
    end
    row.packets = row.packets + 1;
    row.bytes   = row.bytes + 64'(request.length);
    apply_limits(row);
    rows[index] = row;
    return mask_t'(1 << COMMIT_OK);
  endfunction

  // High half of RFC 4303 Appendix A, or 0 when it falls outside 0 to 2^32-1
  function automatic bit infer(input logic [63:0] top, input logic [31:0] low, input logic esn,
                               output logic [63:0] number);
    logic   [31:0] top_low = top[31:0];
    logic   [31:0] bottom = top_low - 32'(WindowSize - 1);
    longint        high = longint'(top[63:32]);
    number = {32'h0, low};
    if (!esn) return 1'b1;
    if (top_low >= 32'(WindowSize - 1)) high = low >= bottom ? high : high + 1;
    else high = low >= bottom ? high - 1 : high;
    if (high < 0 || high > longint'(LastNumber32)) return 1'b0;
    number = {high[31:0], low};
    return 1'b1;
  endfunction

  function automatic verdict_e window_verdict(input model_row_t row, input logic [63:0] number);
    if (number > row.seq) return VERDICT_PASS;
    if (row.seq - number >= WindowSize) return VERDICT_TOO_OLD;
    return row.window[row.seq-number] ? VERDICT_REPLAY : VERDICT_PASS;
  endfunction

  // The result a check gives on one state of its row
  function automatic sa_res_t check_result(input model_row_t row, input sad_hit_t request);
    sa_res_t        result = '0;
    logic    [63:0] number;
    result.tag = request.tag;
    if (request.uncorrectable) begin
      result.verdict = VERDICT_ERROR;
      return result;
    end
    if (!request.found || !row.valid || !row.inbound) begin
      result.verdict = VERDICT_NO_SA;
      return result;
    end
    result.sa.index = SaIndexWidth'(request.index);
    result.sa.gen   = row.gen;
    result.owner    = row.owner;
    if (row.stopped) begin
      result.verdict = VERDICT_STOPPED;
      return result;
    end
    if (!infer(row.seq, request.seq_low, row.esn, number)) begin
      result.verdict = VERDICT_TOO_OLD;
      return result;
    end
    result.verdict = window_verdict(row, number);
    if (result.verdict != VERDICT_TOO_OLD) result.seq = number;
    return result;
  endfunction

  function automatic bit check_fits(input model_row_t row, input sad_hit_t request,
                                    input sa_res_t observed);
    sa_res_t expected;
    if (observed.tag != request.tag) return 1'b0;
    if (row.replica_bad == 2'd1) return observed.verdict == VERDICT_ERROR;
    if (row.replica_bad == 2'd2 && observed.verdict == VERDICT_ERROR) return 1'b1;
    if (row.master_bad == 2'd2 && request.found && !request.uncorrectable && row.valid) begin
      return observed.verdict inside {VERDICT_STOPPED, VERDICT_ERROR};
    end
    if (row.master_bad == 2'd1 && observed.verdict inside {VERDICT_STOPPED, VERDICT_ERROR}) begin
      return 1'b1;
    end
    expected = check_result(row, request);
    if (expected.verdict == VERDICT_ERROR) return observed.verdict == VERDICT_ERROR;
    return observed == expected;
  endfunction

  function automatic string show_result(input sa_res_t result);
    return $sformatf(
        "%s sa (%0d,%0d) seq %h owner (%0d,%0d)",
        result.verdict.name(),
        result.sa.index,
        result.sa.gen,
        result.seq,
        result.owner.id,
        result.owner.gen
    );
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus queues and knobs
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned cycle;
    alloc_req_t      request;
  } alloc_item_t;

  typedef struct {
    longint unsigned due;
    alloc_req_t      request;
    logic [3:0]      allowed;
    logic [63:0]     number;
    bit              logged;
  } alloc_wait_t;

  typedef struct {
    longint unsigned accepted;
    sa_handle_t      handle;
    alloc_rsp_t      response;
  } alloc_log_t;

  typedef struct {
    commit_req_t     request;
    mask_t           allowed;
    longint unsigned version;
    bit              logged;
    longint unsigned accepted;
  } commit_wait_t;

  typedef struct {
    longint unsigned accepted;
    longint unsigned answered;
    commit_req_t     request;
    commit_status_e  status;
  } commit_log_t;

  typedef struct {
    int unsigned index;
    logic [31:0] low;
    logic        found;
    logic        uncorrectable;
    bit          explicit;
    verdict_e    verdict;
    logic [63:0] number;
  } check_item_t;

  typedef struct {
    longint unsigned accepted;
    sad_hit_t        request;
    longint unsigned first_version;
    bit              explicit;
    verdict_e        verdict;
    logic [63:0]     number;
  } check_wait_t;

  typedef struct {
    longint unsigned cycle;
    sad_hit_t        request;
  } hit_item_t;

  function automatic check_item_t new_check_item(input int unsigned index, input logic [31:0] low);
    check_item_t item;
    item.index = index;
    item.low = low;
    item.found = 1'b1;
    item.uncorrectable = 1'b0;
    item.explicit = 1'b0;
    item.verdict = VERDICT_PASS;
    item.number = '0;
    return item;
  endfunction

  alloc_item_t            alloc_script               [$];
  alloc_wait_t            alloc_pending              [$];
  alloc_log_t             alloc_log                  [$];
  commit_req_t            commit_script              [$];
  commit_wait_t           commit_pending             [$];
  commit_log_t            commit_log                 [$];
  check_item_t            check_script               [$];
  check_wait_t            check_pending              [$];
  hit_item_t              hit_line                   [$];
  bit                     logged_rows                [int unsigned];

  // traffic mix
  int unsigned            commit_rate = 80;
  int unsigned            commit_ready_rate = 80;
  int unsigned            result_ready_rate = 80;
  int unsigned            evt_taken_rate = 100;
  int                     evt_room_left = -1;
  int unsigned            check_rate = 100;
  int unsigned            random_alloc_rate = 0;
  int unsigned            refused_alloc_rate = 0;
  int unsigned            random_commit_depth = 0;
  int unsigned            random_check_rate = 0;
  sa_handle_t             alloc_pool                 [$];
  sa_handle_t             commit_pool                [$];
  int unsigned            check_pool                 [$];
  bit                     busy_rows                  [int unsigned];
  int unsigned            in_flight                  [int unsigned];

  // channel state
  int unsigned            credits = ResultFifoDepth;
  bit                     commit_fired = 1'b0;
  bit                     op_waiting = 1'b0;
  bit                     op_fired = 1'b0;
  bit                     op_outstanding = 1'b0;
  bit                     op_done = 1'b0;
  sa_op_t                 op_item;
  sa_op_rsp_t             op_response;
  model_row_t             op_expected;
  longint unsigned        op_version;
  longint unsigned        op_accepted;
  int unsigned            reset_cycles_left = 4;
  int unsigned            peer_delay = 0;
  longint unsigned        peer_cycle = 0;
  logic            [15:0] next_tag = 16'h0100;
  longint unsigned        last_pop = 0;
  int unsigned            ready_run = 0;
  bit                     ecc_events_allowed = 1'b0;
  int unsigned            reset_count = 0;
  longint unsigned        init_cycle = 0;
  longint unsigned        release_cycle = 0;
  longint unsigned        sweep_cycles = 0;
  bit                     init_seen = 1'b0;
  longint unsigned        last_commit_accept = 0;
  longint unsigned        last_op_accept = 0;
  longint unsigned        count_commit_responses = 0;
  longint unsigned        commit_answers             [int unsigned] [$];

  // counters for the figures
  longint unsigned        count_allocs = 0;
  longint unsigned        count_commits = 0;
  longint unsigned        count_checks = 0;
  longint unsigned        count_on_time = 0;
  longint unsigned        count_ops = 0;
  longint unsigned        count_events = 0;
  longint unsigned        count_dropped_events = 0;
  int unsigned            ecc_events                 [int unsigned];
  int unsigned            ecc_reports                [string];
  bit                     ecc_injected               [string];
  int unsigned            outcome_counts             [string];
  longint unsigned        count_loose_checks = 0;
  longint unsigned        count_no_credit = 0;
  longint unsigned        count_commit_blocked = 0;
  int unsigned            event_posts                [string];
  int unsigned            event_takes                [string];
  longint unsigned        event_first_post           [string];
  longint unsigned        event_last_take            [string];
  longint unsigned        event_last_lost            [string];
  longint unsigned        count_lost_events = 0;
  string                  taken_log                  [int unsigned] [$];

  function automatic void count_outcome(input string outcome);
    if (!outcome_counts.exists(outcome)) outcome_counts[outcome] = 0;
    outcome_counts[outcome]++;
  endfunction

  function automatic string event_key(input int unsigned index, input event_e kind);
    return $sformatf("%0d/%s", index, kind.name());
  endfunction

  function automatic int unsigned posts_of(input int unsigned index, input event_e kind);
    string key = event_key(index, kind);
    return event_posts.exists(key) ? event_posts[key] : 0;
  endfunction

  function automatic int unsigned takes_of(input int unsigned index, input event_e kind);
    string key = event_key(index, kind);
    return event_takes.exists(key) ? event_takes[key] : 0;
  endfunction

  function automatic void report_counts();
    $display(
        "%0d cycles, %0d allocations, %0d commits, %0d checks (%0d on time), %0d commands, %0d events taken, %0d dropped",
        cycle, count_allocs, count_commits, count_checks, count_on_time, count_ops, count_events,
        count_dropped_events);
    $display("cycles with every SA credit out: %0d, cycles a commit waited for ready: %0d",
             count_no_credit, count_commit_blocked);
    foreach (outcome_counts[outcome]) $display("  %s: %0d", outcome, outcome_counts[outcome]);
    $display(
        "checks with more than one allowed answer, because a change of their SA overlapped them: %0d",
        count_loose_checks);
    foreach (ecc_events[table_code]) begin
      $display("error reports for table %0d: %0d", table_code, ecc_events[table_code]);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reset of the testbench side
  // ---------------------------------------------------------------------------

  function automatic void clear_model();
    rows.delete();
    history.delete();
    history_base.delete();
    history_done.delete();
    engine_synced = 1'b0;
    credits = ResultFifoDepth;
    alloc_script.delete();
    alloc_pending.delete();
    commit_pending.delete();
    commit_answers.delete();
    in_flight.delete();

    // the crypto engine is not reset and keeps presenting its commit
    if (commit_valid && !commit_fired) begin
      commit_script.delete();
      commit_script.push_back(commit_req);
      note_in_flight(commit_req.sa.index, 1);
    end else begin
      commit_script.delete();
      commit_valid = 1'b0;
    end
    check_script.delete();
    check_pending.delete();
    hit_line.delete();
    commit_fired = 1'b0;
    op_waiting = 1'b0;
    op_valid = 1'b0;
    op_fired = 1'b0;
    op_outstanding = 1'b0;
    last_pop = 0;
    ready_run = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Random traffic generators
  // ---------------------------------------------------------------------------

  function automatic bit row_free(input int unsigned index);
    return !busy_rows.exists(index);
  endfunction

  function automatic void note_in_flight(input int unsigned index, input int step);
    if (!in_flight.exists(index)) in_flight[index] = 0;
    in_flight[index] = int'(in_flight[index]) + step;
  endfunction

  function automatic logic [63:0] random_commit_number(input model_row_t row);
    logic [63:0] top = row.seq;
    logic [63:0] number;
    int unsigned pick = random_below(100);
    int unsigned back = pick < 80 ? random_below(WindowSize) : WindowSize + random_below(64);
    if (pick < 45) number = top + 1 + random_below(4);
    else if (pick < 60) number = top;
    else if (pick < 90) number = top >= back ? top - back : top + 1;
    else number = top + 1 + random_below(600);

    // a number past 2^32-1 never reaches an SA without ESN
    if (!row.esn && number > LastNumber32) number = LastNumber32 - random_below(8);
    return number;
  endfunction

  function automatic void random_commit();
    sa_handle_t  handle;
    commit_req_t request = '0;
    if (commit_pool.size() == 0) return;
    handle = commit_pool[random_below(commit_pool.size())];
    if (!row_free(handle.index)) return;
    request.sa     = handle;
    request.seq    = random_commit_number(row_of(handle.index));
    request.icv_ok = chance(92);
    request.length = 16'(40 + random_below(1460));
    push_commit(request);
  endfunction

  function automatic void push_commit(input commit_req_t request);
    request.tag = next_tag;
    next_tag++;
    commit_script.push_back(request);
    note_in_flight(request.sa.index, 1);
  endfunction

  function automatic void push_check(input int unsigned index, input logic [31:0] low);
    check_script.push_back(new_check_item(index, low));
  endfunction

  function automatic void random_check();
    int unsigned index;
    model_row_t row;
    logic [63:0] number;
    check_item_t item;
    if (check_pool.size() == 0) return;
    index = check_pool[random_below(check_pool.size())];
    row = row_of(index);
    number = row.seq - random_below(WindowSize + 40) + random_below(6);
    item = new_check_item(index, number[31:0]);
    item.found = !chance(3);
    item.uncorrectable = chance(2);
    check_script.push_back(item);
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers, one cycle's inputs at each falling edge
  // ---------------------------------------------------------------------------

  always @(negedge clk) drive();

  task automatic drive();
    if (reset_cycles_left != 0) begin
      if (rst_n) begin
        clear_model();
        reset_count++;
      end
      rst_n = 1'b0;
      reset_cycles_left--;
      phase = '0;
      peer_done = 1'b0;
      hit_valid = 1'b0;
      alloc_valid = 1'b0;
      alloc_ask_valid = 1'b0;
      alloc_ask_kept = 1'b0;
      drive_commits();
      drive_op();
      return;
    end
    if (!rst_n) begin
      rst_n = 1'b1;
      phase = '0;
      release_cycle = cycle;
      init_seen = 1'b0;
    end else begin
      phase = phase + 2'd1;
    end

    // the other units' sweeps, which may end before this unit's own or after it
    if (!peer_done && cycle - release_cycle >= peer_delay) begin
      peer_done  = 1'b1;
      peer_cycle = cycle;
    end

    sa_res_ready = chance(result_ready_rate);
    commit_rsp_ready = chance(commit_ready_rate);
    evt_room = chance(evt_taken_rate) && evt_room_left != 0;
    evt_give_way = evt_lose_left != 0;

    drive_hits();
    drive_allocs();
    drive_commits();
    drive_op();
  endtask

  function automatic void drive_hits();
    check_item_t item;
    check_wait_t waiting;
    hit_item_t   line;
    hit_valid = 1'b0;
    if (hit_line.size() != 0 && hit_line[0].cycle == cycle) begin
      line = hit_line.pop_front();
      hit_valid = 1'b1;
      hit = line.request;
    end

    // the SA hash accepts a lookup when it holds a credit
    if (init_done !== 1'b1 || credits == 0) return;
    if (check_script.size() == 0 && random_check_rate != 0 && chance(random_check_rate)) begin
      random_check();
    end
    if (check_script.size() == 0 || !chance(check_rate)) return;
    item = check_script.pop_front();
    credits--;
    waiting.accepted = cycle;
    waiting.request = '0;
    waiting.request.tag = next_tag;
    next_tag++;
    waiting.request.seq_low = item.low;
    waiting.request.found = item.found;
    waiting.request.uncorrectable = item.uncorrectable;
    waiting.request.index = SaRowWidth'(item.index);
    history_touch(item.index);
    waiting.first_version = history_done[item.index];
    waiting.explicit = item.explicit;
    waiting.verdict = item.verdict;
    waiting.number = item.number;
    check_pending.push_back(waiting);
    line.cycle   = cycle + SadLatency;
    line.request = waiting.request;
    hit_line.push_back(line);
  endfunction

  // An allocation is asked for a cycle ahead of its cycle, which is the one the scripts name,
  // and kept in its cycle. A refused one is asked for and then dropped.
  function automatic void drive_allocs();
    alloc_item_t item;
    longint unsigned next = cycle + 1;
    alloc_valid = alloc_ask_valid && alloc_ask_kept;
    if (alloc_valid) alloc_req = alloc_ask;
    alloc_ask_valid = 1'b0;
    alloc_ask_kept = 1'b0;
    if (alloc_script.size() != 0 && alloc_script[0].cycle != 0 && alloc_script[0].cycle < next) begin
      note_error("testbench missed a scripted allocation slot");
      void'(alloc_script.pop_front());
    end
    if (init_done !== 1'b1 || phase + 2'd1 == 2'd0) begin
      if (alloc_script.size() != 0 && alloc_script[0].cycle == next) begin
        note_error("testbench scripted an allocation in a phase 0 cycle");
        void'(alloc_script.pop_front());
      end
      return;
    end
    if (alloc_script.size() != 0 && (alloc_script[0].cycle == next || alloc_script[0].cycle == 0)) begin
      item = alloc_script.pop_front();
      alloc_ask_valid = 1'b1;
      alloc_ask_kept = 1'b1;
      alloc_ask = item.request;
      return;
    end
    if (random_alloc_rate != 0 && alloc_pool.size() != 0 && chance(random_alloc_rate)) begin
      sa_handle_t handle = alloc_pool[random_below(alloc_pool.size())];
      if (!row_free(handle.index)) return;
      alloc_ask_valid = 1'b1;
      alloc_ask_kept = 1'b1;
      alloc_ask.sa = handle;
      alloc_ask.length = 16'(40 + random_below(1460));
      return;
    end
    if (refused_alloc_rate != 0 && chance(refused_alloc_rate)) begin
      alloc_ask_valid = 1'b1;
      alloc_ask.sa.index = SaIndexWidth'(random_below(NumSas));
      alloc_ask.sa.gen = SaGenWidth'(random_word());
      if (alloc_pool.size() != 0 && chance(70)) alloc_ask.sa = alloc_pool[random_below(alloc_pool.size())];
      alloc_ask.length = 16'(40 + random_below(1460));
    end
  endfunction

  function automatic void drive_commits();
    if (commit_fired) begin
      commit_valid = 1'b0;
      commit_fired = 1'b0;
    end
    if (random_commit_depth != 0 && commit_script.size() < random_commit_depth) random_commit();
    if (!commit_valid && commit_script.size() != 0 && chance(commit_rate)) begin
      commit_valid = 1'b1;
      commit_req   = commit_script[0];
    end
  endfunction

  function automatic void drive_op();
    if (op_fired) begin
      op_valid   = 1'b0;
      op_fired   = 1'b0;
      op_waiting = 1'b0;
    end
    if (op_waiting && !op_valid) begin
      op_valid = 1'b1;
      op_req   = op_item;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Monitors, at each rising edge before the design's registers move
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!test_done) sample ();
    cycle++;
    if (cycle > cycle_limit && !stop_requested) begin
      note_error($sformatf("watchdog: no verdict after %0d cycles", cycle_limit));
      stop_requested = 1'b1;
    end
  end

  // Issue probe: which op entered the update pipeline in which cycle. It only measures how close
  // the stimulus brought two ops on one SA, and checks nothing of the design.
  typedef struct {
    longint unsigned          cycle;
    sme_seq_pkg::upd_kind_e   kind;
    int unsigned              index;
  } issue_t;

  issue_t issues[$];
  bit     probe_on = 1'b0;

  function automatic void probe_issue();
    issue_t entry;
    if (!probe_on || `TB_SEQ_ISSUE.valid !== 1'b1) return;
    entry.cycle = cycle;
    entry.kind  = `TB_SEQ_ISSUE.kind;
    entry.index = `TB_SEQ_ISSUE.index;
    issues.push_back(entry);
  endfunction

  function automatic void sample ();
    probe_issue();
    if (!rst_n) begin
      if (alloc_rsp_valid === 1'b1 || commit_rsp_valid === 1'b1 || sa_res_valid === 1'b1 ||
          op_rsp_valid === 1'b1 || evt_valid === 1'b1) begin
        note_error("an output is valid during reset");
      end
      if ((commit_valid && commit_ready === 1'b1) || (op_valid && op_ready === 1'b1)) begin
        note_error("a transfer is accepted during reset");
      end
      return;
    end
    if ($isunknown(
            {
              alloc_rsp_valid,
              commit_rsp_valid,
              sa_res_valid,
              op_rsp_valid,
              evt_valid,
              commit_ready,
              op_ready,
              init_done
            }
        )) begin
      note_error("a control output is unknown");
    end
    if ((sa_res_valid && $isunknown(
            sa_res
        )) || (commit_rsp_valid && $isunknown(
            commit_rsp
        )) || (alloc_rsp_valid && $isunknown(
            alloc_rsp
        )) || (op_rsp_valid && $isunknown(
            op_rsp
        )) || (evt_valid && $isunknown(
            evt
        ))) begin
      note_error("a valid payload has unknown bits", "unknown payload");
    end
    if (init_done && !init_seen) begin
      init_seen = 1'b1;
      init_cycle = cycle;
      sweep_cycles = cycle - release_cycle;
      check_sweep_end();
    end
    if (init_seen && !init_done) note_error("init_done_o fell without a reset");
    if (credits == 0) count_no_credit++;
    if (commit_valid && !commit_ready && init_done === 1'b1) count_commit_blocked++;
    sample_results();
    sample_allocs();
    sample_commit_responses();
    sample_commits();
    sample_ops();
    sample_events();
    sample_reports();
  endfunction

  // Error reports: tables 6 to 8 with the SA index as the address, and only after an injection
  function automatic void sample_reports();
    string key;
    if (err_valid === 1'b0) return;
    if ($isunknown({err_valid, err_table, err_address})) begin
      note_error("error report with unknown bits");
      return;
    end
    key = $sformatf("%0d/%0d", err_table, err_address);
    if (!(err_table inside {TABLE_SA_MASTER, TABLE_SA_REPLICA, TABLE_SA_LIMIT})) begin
      note_error($sformatf("error report for table %0d", err_table));
    end else if (err_address >= NumSas) begin
      note_error($sformatf("error report address %h", err_address));
    end else if (!ecc_injected.exists(key)) begin
      note_error($sformatf("error report for table %0d row %0d, where no uncorrectable word was put",
                           err_table, err_address), "report without an error");
    end
    if (!ecc_reports.exists(key)) ecc_reports[key] = 0;
    ecc_reports[key]++;
    if (!ecc_events.exists(err_table)) ecc_events[err_table] = 0;
    ecc_events[err_table]++;
  endfunction

  function automatic void sample_results();
    check_wait_t     waiting;
    model_row_t      row;
    bit              fits;
    int unsigned     index;
    longint unsigned first;
    longint unsigned last;

    // the SA hash counts a credit back in the cycle its result leaves
    if (sa_res_valid && sa_res_ready) begin
      credits++;
      if (credits > ResultFifoDepth) note_error("SA result left with every credit in hand");
    end

    // exact latency when the queue was empty and ready high
    if (check_pending.size() != 0 && check_pending[0].accepted + LookupLatency == cycle &&
        last_pop + 2 <= cycle && ready_run >= 3 && !sa_res_valid) begin
      note_error($sformatf(
                 "SA result tag %h not valid %0d cycles after acceptance",
                 check_pending[0].request.tag,
                 LookupLatency
                 ), "result latency");
    end
    ready_run = sa_res_ready ? ready_run + 1 : 0;

    if (!(sa_res_valid && sa_res_ready)) return;
    last_pop = cycle;
    if (check_pending.size() == 0) begin
      note_error($sformatf("SA result with no lookup pending: %s", show_result(sa_res)));
      return;
    end
    waiting = check_pending.pop_front();
    count_checks++;
    if (cycle < waiting.accepted + LookupLatency) begin
      note_error($sformatf("SA result tag %h after %0d cycles", sa_res.tag, cycle - waiting.accepted
                 ), "result early");
    end
    if (cycle == waiting.accepted + LookupLatency) count_on_time++;
    index = waiting.request.index;
    history_touch(index);
    first = waiting.first_version;
    if (first < history_base[index]) first = history_base[index];
    last = history_base[index] + history[index].size() - 1;
    fits = 1'b0;
    count_outcome({"check ", sa_res.verdict.name()});
    if (check_result(
            history[index][first-history_base[index]], waiting.request
        ) != check_result(
            history[index][last-history_base[index]], waiting.request
        )) begin
      count_loose_checks++;
    end
    for (longint unsigned version = first; version <= last; version++) begin
      row = history[index][version-history_base[index]];
      if (check_fits(row, waiting.request, sa_res)) fits = 1'b1;
    end
    if (!fits) begin
      row = history[index][last-history_base[index]];
      note_error($sformatf(
                 "check of SA %0d low %h (found %0d, uncorrectable %0d): got %s tag %h, expected %s tag %h (T %h, states %0d to %0d)",
                 index,
                 waiting.request.seq_low,
                 waiting.request.found,
                 waiting.request.uncorrectable,
                 show_result(
                     sa_res
                 ),
                 sa_res.tag,
                 show_result(
                     check_result(row, waiting.request)
                 ),
                 waiting.request.tag,
                 row.seq,
                 first,
                 last
                 ), "check result");
    end
    if (waiting.explicit && (sa_res.verdict != waiting.verdict || sa_res.seq != waiting.number)) begin
      note_error($sformatf(
                 "check of SA %0d low %h: got %s, the case expects %s seq %h",
                 index,
                 waiting.request.seq_low,
                 show_result(
                     sa_res
                 ),
                 waiting.verdict.name(),
                 waiting.number
                 ));
    end
  endfunction

  function automatic void sample_allocs();
    alloc_wait_t waiting;
    alloc_log_t  entry;

    // responses exactly AllocLatency cycles after the request
    if (alloc_pending.size() != 0 && alloc_pending[0].due == cycle) begin
      waiting = alloc_pending.pop_front();
      note_in_flight(waiting.request.sa.index, -1);
      if (!alloc_rsp_valid) begin
        note_error($sformatf(
                   "no allocation response %0d cycles after the request for SA (%0d,%0d)",
                   AllocLatency,
                   waiting.request.sa.index,
                   waiting.request.sa.gen
                   ), "allocation missing");
      end else begin
        count_outcome({"allocation ", alloc_rsp.status.name()});
        if (waiting.logged) begin
          entry.accepted = cycle - AllocLatency;
          entry.handle   = waiting.request.sa;
          entry.response = alloc_rsp;
          alloc_log.push_back(entry);
        end else if (!waiting.allowed[alloc_rsp.status] ||
                     (alloc_rsp.status == ALLOC_OK && alloc_rsp.seq != waiting.number)) begin
          note_error($sformatf(
                     "allocation on SA (%0d,%0d): got %s seq %h, expected mask %b seq %h",
                     waiting.request.sa.index,
                     waiting.request.sa.gen,
                     alloc_rsp.status.name(),
                     alloc_rsp.seq,
                     waiting.allowed,
                     waiting.number
                     ), "allocation response");
        end
      end
    end else if (alloc_rsp_valid) begin
      note_error("allocation response with no request five cycles before", "allocation extra");
    end

    if (alloc_valid) begin
      if (phase == 2'd0) note_error("testbench drove an allocation in a phase 0 cycle");
      count_allocs++;
      waiting.due = cycle + AllocLatency;
      waiting.request = alloc_req;
      waiting.logged = logged_rows.exists(alloc_req.sa.index);
      waiting.number = '0;
      waiting.allowed = '0;
      if (!waiting.logged) waiting.allowed = alloc_model(alloc_req, waiting.number);
      alloc_pending.push_back(waiting);
      note_in_flight(alloc_req.sa.index, 1);
    end
  endfunction

  function automatic void sample_commits();
    commit_wait_t waiting;
    if (!(commit_valid && commit_ready)) return;
    if (init_done !== 1'b1) note_error("commit accepted before init_done_o");
    commit_fired = 1'b1;
    last_commit_accept = cycle;
    void'(commit_script.pop_front());
    count_commits++;
    waiting.request  = commit_req;
    waiting.accepted = cycle;
    waiting.logged   = logged_rows.exists(commit_req.sa.index);
    waiting.allowed  = '0;
    waiting.version  = 0;
    if (!waiting.logged) begin
      waiting.allowed = commit_model(commit_req);
      waiting.version = record(commit_req.sa.index);
    end
    commit_pending.push_back(waiting);
  endfunction

  function automatic void sample_commit_responses();
    commit_wait_t waiting;
    commit_log_t  entry;
    if (!(commit_rsp_valid && commit_rsp_ready)) return;
    if (commit_pending.size() == 0) begin
      note_error($sformatf("commit response tag %h with no commit pending", commit_rsp.tag));
      return;
    end
    waiting = commit_pending.pop_front();
    count_commit_responses++;
    commit_answers[waiting.request.sa.index].push_back(cycle);
    note_in_flight(waiting.request.sa.index, -1);
    count_outcome({"commit ", commit_rsp.status.name()});
    if (commit_rsp.tag != waiting.request.tag) begin
      note_error($sformatf(
                 "commit response tag %h, expected %h", commit_rsp.tag, waiting.request.tag));
    end
    if (waiting.logged) begin
      entry.accepted = waiting.accepted;
      entry.answered = cycle;
      entry.request  = waiting.request;
      entry.status   = commit_rsp.status;
      commit_log.push_back(entry);
      return;
    end
    if (!waiting.allowed[commit_rsp.status]) begin
      note_error($sformatf(
                 "commit on SA (%0d,%0d) seq %h icv %0d: got %s, expected mask %b",
                 waiting.request.sa.index,
                 waiting.request.sa.gen,
                 waiting.request.seq,
                 waiting.request.icv_ok,
                 commit_rsp.status.name(),
                 waiting.allowed
                 ), "commit response");
    end
    mark_done(waiting.request.sa.index, waiting.version);
  endfunction

  function automatic void sample_ops();
    model_row_t  row;
    int unsigned index;
    if (op_valid && op_ready) begin
      if (init_done !== 1'b1) note_error("SA command accepted before init_done_o");
      op_fired = 1'b1;
      last_op_accept = cycle;
      op_outstanding = 1'b1;
      op_accepted = cycle;
      count_ops++;
      index = op_req.index;
      row = row_of(index);
      op_expected = row;
      case (op_req.op)
        SA_OP_ADD: begin
          row = '0;
          row.valid = 1'b1;
          row.inbound = op_req.dir == DIR_IN;
          row.esn = op_req.esn;
          row.gen = op_req.gen;
          row.owner = op_req.owner;
          row.window[0] = 1'b1;
          row.limits = op_req.limits;
        end
        SA_OP_DELETE: begin
          row.valid = 1'b0;
          row.stopped = 1'b1;
          row.gen = op_req.gen;
        end
        SA_OP_LIMITS: row.limits = op_req.limits;
        SA_OP_SYNC: engine_synced = 1'b1;
        default: ;
      endcase
      if (op_req.op inside {SA_OP_ADD, SA_OP_DELETE, SA_OP_LIMITS}) begin
        rows[index] = row;
        op_version  = record(index);
      end
    end

    if (!op_rsp_valid) return;
    if (!op_outstanding) begin
      note_error("SA command response with no command pending");
      return;
    end
    op_outstanding = 1'b0;
    op_done = 1'b1;
    op_response = op_rsp;
    if (op_req.op inside {SA_OP_ADD, SA_OP_DELETE, SA_OP_LIMITS})
      mark_done(op_req.index, op_version);
    if (op_req.op == SA_OP_READ) compare_read(op_req.index, op_expected, op_rsp);
  endfunction

  function automatic void compare_read(input int unsigned index, input model_row_t row,
                                       input sa_op_rsp_t response);
    string where = $sformatf("SA_OP_READ of row %0d", index);
    if (row.master_bad == 2'd1) begin
      if (!response.uncorrectable) note_error({where, ": uncorrectable row read as correct"});
      return;
    end
    if (row.master_bad == 2'd2) begin
      if (!response.uncorrectable && !response.stopped) begin
        note_error({where, ": row with an uncorrectable master word is neither flagged nor stopped"
                   });
      end
      return;
    end
    if (response.uncorrectable) begin
      note_error({where, ": flagged uncorrectable"});
      return;
    end
    if (response.valid != row.valid || response.gen != row.gen) begin
      note_error($sformatf(
                 "%s: valid %0d gen %0d, expected valid %0d gen %0d",
                 where,
                 response.valid,
                 response.gen,
                 row.valid,
                 row.gen
                 ));
      return;
    end
    if (!row.valid) return;
    if ((response.dir == DIR_IN) != row.inbound || response.esn != row.esn ||
        response.stopped != row.stopped || response.owner != row.owner) begin
      note_error($sformatf(
                 "%s: dir %0d esn %0d stopped %0d owner (%0d,%0d), expected %0d %0d %0d (%0d,%0d)",
                 where,
                 response.dir,
                 response.esn,
                 response.stopped,
                 response.owner.id,
                 response.owner.gen,
                 row.inbound,
                 row.esn,
                 row.stopped,
                 row.owner.id,
                 row.owner.gen
                 ));
    end
    if (response.seq != row.seq || response.packets != row.packets || response.bytes != row.bytes) begin
      note_error($sformatf(
                 "%s: seq %h packets %0d bytes %0d, expected %h %0d %0d",
                 where,
                 response.seq,
                 response.packets,
                 response.bytes,
                 row.seq,
                 row.packets,
                 row.bytes
                 ));
    end
  endfunction

  function automatic void sample_events();
    int unsigned index;
    model_row_t  row;
    bit          owed;
    string       key;
    if (!evt_valid) return;
    // the error log posts ECC_UNCORRECTABLE from the reports on err_*, so this port never does
    if (evt.kind == EVENT_ECC_UNCORRECTABLE) begin
      note_error("ECC_UNCORRECTABLE event on the lifetime event port");
      return;
    end
    index = evt.data[0][21:8];
    row   = row_of(index);
    key   = event_key(index, evt.kind);
    if (!event_posts.exists(key)) begin
      event_posts[key] = 0;
      event_first_post[key] = cycle;
    end
    event_posts[key]++;
    case (evt.kind)
      EVENT_SA_SOFT_LIMIT: owed = row.soft_owed;
      EVENT_SA_HARD_LIMIT: owed = row.hard_owed;
      EVENT_SA_SEQ_EXHAUSTED: owed = row.exhausted_owed;
      default: owed = 1'b0;
    endcase
    if (!owed || evt.data[0][31:22] != 0 || evt.data[0][7:0] != row.gen) begin
      note_error($sformatf(
                 "event %s for SA (%0d,%0d) not owed (row gen %0d, soft %0d hard %0d exhausted %0d owed)",
                 evt.kind.name(),
                 index,
                 evt.data[0][7:0],
                 row.gen,
                 row.soft_owed,
                 row.hard_owed,
                 row.exhausted_owed
                 ), "event not owed");
      return;
    end
    // given way: neither queued nor dropped, and still owed
    if (evt_lost) begin
      count_lost_events++;
      event_last_lost[key] = cycle;
      if (evt_lose_left > 0) evt_lose_left--;
      return;
    end
    if (!evt_taken) begin
      count_dropped_events++;
      return;
    end
    count_events++;
    if (!event_takes.exists(key)) event_takes[key] = 0;
    event_takes[key]++;
    event_last_take[key] = cycle;
    taken_log[index].push_back(evt.kind.name());
    if (evt_room_left > 0) evt_room_left--;
    case (evt.kind)
      EVENT_SA_SOFT_LIMIT: row.soft_owed = 1'b0;
      EVENT_SA_HARD_LIMIT: row.hard_owed = 1'b0;
      default: row.exhausted_owed = 1'b0;
    endcase
    rows[index] = row;
  endfunction

  // ---------------------------------------------------------------------------
  // RAM backdoor, paths from the hierarchy listing in tb_seq_paths.svh
  // ---------------------------------------------------------------------------

  // RAM 0 is the master, 1 the check replica, 2 the limits
`ifdef TB_SEQ_MASTER
  localparam bit HaveBackdoor = 1'b1;

  function automatic int unsigned ram_width(input int unsigned ram);
    case (ram)
      0: return $bits(`TB_SEQ_MASTER[0]);
      1: return $bits(`TB_SEQ_REPLICA[0]);
      default: return $bits(`TB_SEQ_LIMITS_EVEN[0]);
    endcase
  endfunction

  function automatic logic ram_bit(input int unsigned ram, input int unsigned index,
                                   input int unsigned position);
    case (ram)
      0: return `TB_SEQ_MASTER[index][position];
      1: return `TB_SEQ_REPLICA[index][position];
      default:
      return index % 2 == 0 ? `TB_SEQ_LIMITS_EVEN[index/2][position] :
          `TB_SEQ_LIMITS_ODD[index/2][position];
    endcase
  endfunction

  function automatic void ram_flip(input int unsigned ram, input int unsigned index,
                                   input int unsigned position);
    case (ram)
      0: `TB_SEQ_MASTER[index][position] = !`TB_SEQ_MASTER[index][position];
      1: `TB_SEQ_REPLICA[index][position] = !`TB_SEQ_REPLICA[index][position];
      default: begin
        if (index % 2 == 0) begin
          `TB_SEQ_LIMITS_EVEN[index/2][position] = !`TB_SEQ_LIMITS_EVEN[index/2][position];
        end else begin
          `TB_SEQ_LIMITS_ODD[index/2][position] = !`TB_SEQ_LIMITS_ODD[index/2][position];
        end
      end
    endcase
  endfunction

  // The code is linear, so a change of state fields is made by adding its own code to the word.
  localparam int unsigned StateCodeWidth = sme_seq_pkg::StateWidth +
      sme_ecc_pkg::secded_parity_width(sme_seq_pkg::StateWidth);

  sme_seq_pkg::sa_state_t    state_change = '0;
  logic [StateCodeWidth-1:0] state_change_code;

  sme_secded_enc #(
      .DataWidth(sme_seq_pkg::StateWidth)
  ) u_state_change (
      .data_i(state_change),
      .code_o(state_change_code)
  );

  task automatic master_change(input int unsigned index, input sme_seq_pkg::sa_state_t change);
    @(negedge clk);
    state_change = change;
    #1;
    `TB_SEQ_MASTER[index][StateCodeWidth-1:0] =
        `TB_SEQ_MASTER[index][StateCodeWidth-1:0] ^ state_change_code;
    // back on a step boundary, where the phase helpers count from
    step(1);
  endtask
`else
  localparam bit HaveBackdoor = 1'b0;

  function automatic int unsigned ram_width(input int unsigned ram);
    return 1;
  endfunction

  function automatic logic ram_bit(input int unsigned ram, input int unsigned index,
                                   input int unsigned position);
    return 1'b0;
  endfunction

  function automatic void ram_flip(input int unsigned ram, input int unsigned index,
                                   input int unsigned position);
  endfunction

  task automatic master_change(input int unsigned index, input sme_seq_pkg::sa_state_t change);
  endtask
`endif

  task automatic need_backdoor();
    if (!HaveBackdoor)
      fail_now("the SA state RAM paths are not known, so no error can be injected");
  endtask

  // Two neighbouring low bits lie in one SECDED segment whatever the segment width
  task automatic inject(input bit replica, input int unsigned index, input bit double);
    model_row_t row = row_of(index);
    @(negedge clk);
    if (double) begin
      ram_flip(replica, index, 0);
      ram_flip(replica, index, 1);
      if (replica) row.replica_bad = 2'd1;
      else row.master_bad = 2'd1;
      // a poisoned master row poisons the replica row with it
      ecc_injected[$sformatf("%0d/%0d", TABLE_SA_REPLICA, index)] = 1'b1;
      if (!replica) ecc_injected[$sformatf("%0d/%0d", TABLE_SA_MASTER, index)] = 1'b1;
    end else begin
      ram_flip(replica, index, random_below(ram_width(replica)));
    end
    set_row(index, row);
    step(1);
  endtask

  // ---------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------

  task automatic step(input int unsigned cycles = 1);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  // phase of a later cycle, seen from a step boundary
  function automatic logic [1:0] phase_at(input longint unsigned target);
    return 2'(longint'(phase) + longint'(target) - longint'(cycle) + 1);
  endfunction

  function automatic longint unsigned slot_at(input logic [1:0] wanted, input int unsigned ahead);
    longint unsigned target = cycle + ahead;
    while (phase_at(target) != wanted) target++;
    return target;
  endfunction

  task automatic reset_dut(input int unsigned cycles = 3);
    step(1);
    reset_cycles_left = cycles;
    pick_peer_delay();
    while (rst_n) step(1);
    while (!rst_n) step(1);
  endtask

  // Half the resets let the other units finish somewhere in this unit's sweep, and half around
  // its end, up to 24 cycles after it.
  function automatic void pick_peer_delay();
    if (chance(50)) peer_delay = random_below(OwnSweepCycles);
    else peer_delay = OwnSweepCycles - 4 + random_below(28);
  endfunction

  // The block's sweep ends with this unit's own or in the cycle after the other units' end,
  // whichever comes later.
  function automatic void check_sweep_end();
    longint unsigned expected;
    expected = OwnSweepCycles;
    if (peer_cycle + 1 - release_cycle > expected) expected = peer_cycle + 1 - release_cycle;
    if (!peer_done || sweep_cycles != expected) begin
      note_error($sformatf(
                 "init_done_o rose %0d cycles after the release, expected %0d (others done at %0d)",
                 sweep_cycles,
                 expected,
                 peer_cycle - release_cycle
                 ));
    end
  endfunction

  task automatic wait_init();
    int unsigned waited = 0;
    while (!init_seen) begin
      step(1);
      waited++;
      if (waited > NumSas + 4000) fail_now("init_done_o never rose");
    end
  endtask

  task automatic start_test();
    reset_dut(3);
    wait_init();
    $display("init_done_o rose %0d cycles after the reset was released", sweep_cycles);
    if (sweep_cycles > NumSas + 32)
      note_error($sformatf("sweep of %0d cycles for %0d rows", sweep_cycles, NumSas));
  endtask

  function automatic bit traffic_idle();
    return alloc_script.size() == 0 && alloc_pending.size() == 0 && commit_script.size() == 0 &&
        !commit_valid && commit_pending.size() == 0 && check_script.size() == 0 &&
        check_pending.size() == 0 && hit_line.size() == 0 && !op_waiting && !op_outstanding;
  endfunction

  task automatic wait_quiet(input int unsigned limit = 40000);
    int unsigned waited = 0;
    while (!traffic_idle()) begin
      step(1);
      waited++;
      if (waited > limit) begin
        fail_now($sformatf(
                 "traffic did not drain: %0d allocations, %0d commits queued %0d answered-wait, %0d checks, op %0d",
                 alloc_pending.size(),
                 commit_script.size(),
                 commit_pending.size(),
                 check_pending.size() + check_script.size(),
                 op_outstanding
                 ));
      end
    end
  endtask

  task automatic run_op(input sa_op_t request, output sa_op_rsp_t response);
    int unsigned waited = 0;
    int unsigned resets = reset_count;
    op_item = request;
    op_done = 1'b0;
    op_waiting = 1'b1;
    response = '0;
    while (!op_done) begin
      if (reset_count != resets) return;
      step(1);
      waited++;
      if (waited > OpTimeout) fail_now($sformatf("%s got no response", request.op.name()));
    end
    op_waiting = 1'b0;
    response   = op_response;
  endtask

  task automatic sync_engine();
    sa_op_t     request = '0;
    sa_op_rsp_t response;
    request.op = SA_OP_SYNC;
    run_op(request, response);
  endtask

  task automatic read_row(input int unsigned index, output sa_op_rsp_t response);
    sa_op_t request = '0;
    request.op = SA_OP_READ;
    request.index = SaRowWidth'(index);
    run_op(request, response);
  endtask

  task automatic check_row(input int unsigned index);
    sa_op_rsp_t response;
    read_row(index, response);
  endtask

  task automatic add_sa(input int unsigned index, input bit inbound, input bit esn,
                        input sa_limits_t limits, output sa_handle_t handle);
    sa_op_t     request = '0;
    sa_op_rsp_t response;
    read_row(index, response);
    request.op = SA_OP_ADD;
    request.index = SaRowWidth'(index);
    request.gen = response.gen;
    request.dir = inbound ? DIR_IN : DIR_OUT;
    request.esn = esn;
    request.owner.id = PolicyIdWidth'(random_below(NumPolicies));
    request.owner.gen = PolicyGenWidth'(random_word());
    request.limits = limits;
    run_op(request, response);
    handle.index = SaIndexWidth'(index);
    handle.gen   = request.gen;
  endtask

  task automatic delete_sa(input sa_handle_t handle);
    sa_op_t     request = '0;
    sa_op_rsp_t response;
    request.op = SA_OP_DELETE;
    request.index = SaRowWidth'(handle.index);
    request.gen = handle.gen + 1;
    run_op(request, response);
  endtask

  task automatic set_limits(input int unsigned index, input sa_limits_t limits);
    sa_op_t     request = '0;
    sa_op_rsp_t response;
    request.op = SA_OP_LIMITS;
    request.index = SaRowWidth'(index);
    request.limits = limits;
    run_op(request, response);
  endtask

  function automatic void alloc_at(input longint unsigned target, input sa_handle_t handle,
                                   input int unsigned length = 100);
    alloc_item_t item;
    item.cycle = target;
    item.request.sa = handle;
    item.request.length = 16'(length);
    alloc_script.push_back(item);
  endfunction

  function automatic void commit_now(input sa_handle_t handle, input logic [63:0] number,
                                     input bit icv_ok = 1'b1, input int unsigned length = 100);
    commit_req_t request = '0;
    request.sa = handle;
    request.seq = number;
    request.icv_ok = icv_ok;
    request.length = 16'(length);
    push_commit(request);
  endfunction

  function automatic void expect_check(input int unsigned index, input logic [31:0] low,
                                       input verdict_e verdict, input logic [63:0] number);
    check_item_t item = new_check_item(index, low);
    item.explicit = 1'b1;
    item.verdict  = verdict;
    item.number   = number;
    check_script.push_back(item);
  endfunction

  task automatic expect_alloc_count(input int unsigned index, input longint unsigned count);
    if (row_of(index).seq != count) begin
      note_error($sformatf(
                 "SA %0d: the model issued %0d numbers, the case expects %0d",
                 index,
                 row_of(
                     index
                 ).seq,
                 count
                 ));
    end
  endtask

  // every event owed by the model must be taken within one scrub pass
  task automatic drain_events();
    int unsigned waited = 0;
    evt_taken_rate = 100;
    while (owed_events() != 0) begin
      step(1);
      waited++;
      if (waited > ScrubPass + 512) begin
        note_error(
            $sformatf(
            "%0d events still owed one scrub pass (%0d cycles) later", owed_events(), ScrubPass));
        return;
      end
    end
  endtask

  function automatic int unsigned owed_events();
    int unsigned owed = 0;
    foreach (rows[index]) begin
      owed += rows[index].soft_owed + rows[index].hard_owed + rows[index].exhausted_owed;
    end
    return owed;
  endfunction

  task automatic wait_event(input int unsigned index, input event_e kind, input bit taken,
                            input int unsigned patience, input string what);
    int unsigned start = taken ? takes_of(index, kind) : posts_of(index, kind);
    int unsigned waited = 0;
    while ((taken ? takes_of(
        index, kind
    ) : posts_of(
        index, kind
    )) == start) begin
      step(1);
      waited++;
      if (waited > patience) begin
        note_error($sformatf(
                   "%s: no %s event %s for SA %0d within %0d cycles",
                   what,
                   kind.name(),
                   taken ? "taken" : "posted",
                   index,
                   patience
                   ));
        return;
      end
    end
  endtask

  task automatic finish_checks();
    wait_quiet();
    drain_events();
    wait_quiet();
    step(8);
    if (credits != ResultFifoDepth) begin
      note_error($sformatf("%0d SA credits held with no lookup in flight", ResultFifoDepth - credits
                 ));
    end
  endtask

  function automatic sa_limits_t no_limits();
    return '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  `include "tb_seq_tests.svh"

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = seed;
    if (!$value$plusargs("max_cycles=%d", cycle_limit)) cycle_limit = DefaultCycleLimit;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "unnamed";
      fail_now("no +test=NAME given");
    end
    $display("test %s seed %0d", test_name, seed);
    case (test_name)
      "seq_alloc_gap": test_alloc_gap();
      "seq_alloc_stream": test_alloc_stream();
      "seq_commit_stream": test_commit_stream();
      "seq_esn_wrap": test_esn_wrap();
      "seq_exhaust": test_exhaust();
      "seq_limits": test_limits();
      "seq_limit_pairs": test_limit_pairs();
      "seq_events": test_events();
      "seq_event_bound": test_event_bound();
      "seq_event_lost": test_event_lost();
      "seq_event_yield_full": test_event_yield_full();
      "seq_sync": test_sync();
      "seq_delete": test_delete();
      "seq_reset": test_reset();
      "seq_rate": test_rate();
      "seq_scrub_all": test_scrub_all();
      "seq_ecc_master": test_ecc_master();
      "seq_ecc_replica": test_ecc_replica();
      "seq_ecc_bits": test_ecc_bits();
      "seq_ecc_events": test_ecc_events();
      "seq_random": test_random();
      "seq_same_sa": test_same_sa();
      default: fail_now("unknown test");
    endcase
    finish_test();
  end

endmodule
