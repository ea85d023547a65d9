// Unit testbench of sme_pri
`timescale 1ns / 1ps

module tb_pri;
  import sme_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned HistoryDepth = 32;

  logic                            clk;
  logic                            rst_n;
  logic                            cand_valid;
  cand_t       [NumCandidates-1:0] cand;
  lookup_ctx_t                     cand_ctx;
  logic                            best_valid;
  best_t                           best;
  lookup_ctx_t                     best_ctx;
  logic                            accept;
  logic                            epoch;
  logic                            flip;
  logic                            drained;

  sme_pri u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cand_valid_i(cand_valid),
      .cand_i      (cand),
      .cand_ctx_i  (cand_ctx),
      .best_valid_o(best_valid),
      .best_o      (best),
      .best_ctx_o  (best_ctx),
      .accept_i    (accept),
      .epoch_o     (epoch),
      .flip_i      (flip),
      .drained_o   (drained)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------

  longint unsigned cycle;
  int unsigned errors;
  int unsigned test_errors;
  int unsigned checked_lookups;
  int unsigned checked_drain;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    cycle  = 0;
    errors = 0;
    wait (cycle == WatchdogCycles);
    $display("FAIL watchdog: no end after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

  task automatic fail(string what);
    if (test_errors < 10) $error("%s", what);
    test_errors++;
    errors++;
  endtask

  task automatic verdict(string name);
    if (test_errors == 0) $display("PASS %s", name);
    else $display("FAIL %s: %0d mismatches", name, test_errors);
    test_errors = 0;
  endtask

  // Expected outputs per cycle, kept by cycle number modulo HistoryDepth
  logic        exp_valid                                                         [HistoryDepth];
  best_t       exp_best                                                          [HistoryDepth];
  lookup_ctx_t exp_ctx                                                           [HistoryDepth];
  logic        acc_valid                                                         [HistoryDepth];
  logic        acc_epoch                                                         [HistoryDepth];
  logic        model_epoch;
  logic        flip_last;
  logic        model_valid_known;  // cleared by reset, history before it is void

  // Linear scan over the candidates, written from the ordering rule alone
  function automatic best_t linear_minimum(cand_t [NumCandidates-1:0] cands);
    best_t result;
    result = '0;
    for (int i = 0; i < NumCandidates; i++) begin
      if (cands[i].hit) begin
        if (!result.found || cands[i].prio < result.prio ||
            (cands[i].prio == result.prio && cands[i].policy_id < result.policy_id)) begin
          result.found = 1'b1;
          result.prio = cands[i].prio;
          result.policy_id = cands[i].policy_id;
        end
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------

  // mode: 0 no hit, 1 one hit, 2 sparse, 3 dense, 4 all hit
  function automatic cand_t [NumCandidates-1:0] random_candidates(
      int unsigned mode, int unsigned prio_range, int unsigned id_range);
    cand_t [NumCandidates-1:0] cands;
    int unsigned percent;
    percent = mode == 2 ? 5 : mode == 3 ? 60 : mode == 4 ? 100 : 0;
    for (int i = 0; i < NumCandidates; i++) begin
      cands[i].hit = ($urandom % 100) < percent;
      cands[i].prio = prio_range == 0 ? PrioWidth'($urandom) : PrioWidth'($urandom % prio_range);
      cands[i].policy_id = id_range == 0 ? PolicyIdWidth'($urandom)
                                         : PolicyIdWidth'($urandom % id_range);
    end
    if (mode == 1) cands[$urandom%NumCandidates].hit = 1'b1;
    return cands;
  endfunction

  function automatic lookup_ctx_t random_ctx();
    lookup_ctx_t ctx;
    ctx.dir = dir_e'($urandom % 2);
    ctx.tag = TagWidth'($urandom);
    ctx.epoch = 1'($urandom);
    ctx.length = LengthWidth'($urandom);
    ctx.owner_valid = 1'($urandom);
    ctx.owner = policy_ref_t'($urandom);
    ctx.ecc_error = 1'($urandom);
    return ctx;
  endfunction

  // Checks of the current cycle, then the expectation for the inputs driven now
  task automatic step(logic drive_valid, cand_t [NumCandidates-1:0] drive_cand,
                      lookup_ctx_t drive_ctx, logic drive_accept, logic drive_flip);
    int unsigned slot;
    int unsigned old_slot;
    logic expect_drained;

    slot = int'(cycle % HistoryDepth);
    old_slot = int'((cycle + HistoryDepth - PriLatency) % HistoryDepth);

    // Tree output
    if (best_valid !== exp_valid[old_slot]) begin
      fail($sformatf("cycle %0d: best_valid %b, expected %b", cycle, best_valid, exp_valid[old_slot]
           ));
    end else if (best_valid) begin
      checked_lookups++;
      if (best.found !== exp_best[old_slot].found ||
          (best.found && (best.prio !== exp_best[old_slot].prio ||
                          best.policy_id !== exp_best[old_slot].policy_id))) begin
        fail($sformatf("cycle %0d: best %p, expected %p", cycle, best, exp_best[old_slot]));
      end
      if (best_ctx !== exp_ctx[old_slot]) begin
        fail($sformatf("cycle %0d: context %p, expected %p", cycle, best_ctx, exp_ctx[old_slot]));
      end
    end

    // Epoch and drain
    if (epoch !== model_epoch) begin
      fail($sformatf("cycle %0d: epoch %b, expected %b", cycle, epoch, model_epoch));
    end
    expect_drained = 1'b1;
    for (int unsigned age = 1; age <= ActionReadStage; age++) begin
      int unsigned past_slot;
      past_slot = int'((cycle + HistoryDepth - age) % HistoryDepth);
      if (acc_valid[past_slot] && acc_epoch[past_slot] != model_epoch) expect_drained = 1'b0;
    end
    if (drained !== expect_drained) begin
      fail($sformatf("cycle %0d: drained %b, expected %b", cycle, drained, expect_drained));
    end
    checked_drain++;

    // Drive this cycle
    cand_valid = drive_valid;
    cand = drive_cand;
    cand_ctx = drive_ctx;
    accept = drive_accept;
    flip = drive_flip && expect_drained;
    exp_valid[slot] = drive_valid;
    exp_best[slot] = linear_minimum(drive_cand);
    exp_ctx[slot] = drive_ctx;
    acc_valid[slot] = drive_accept;
    acc_epoch[slot] = model_epoch;
    flip_last = flip;

    @(posedge clk);
    #1;
    if (flip_last) model_epoch = !model_epoch;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) step(1'b0, '0, '0, 1'b0, 1'b0);
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    cand_valid = 1'b0;
    accept = 1'b0;
    flip = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model_epoch = 1'b0;
    for (int i = 0; i < HistoryDepth; i++) begin
      exp_valid[i] = 1'b0;
      acc_valid[i] = 1'b0;
      acc_epoch[i] = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Random vectors of every density, many equal priorities and ids
  task automatic test_tree_random();
    for (int unsigned n = 0; n < 6000; n++) begin
      int unsigned mode;
      int unsigned prio_range;
      int unsigned id_range;
      mode = $urandom % 5;
      case ($urandom % 4)
        0: prio_range = 1;
        1: prio_range = 4;
        2: prio_range = 64;
        default: prio_range = 0;
      endcase
      case ($urandom % 3)
        0: id_range = 3;
        1: id_range = 40;
        default: id_range = 0;
      endcase
      step(($urandom % 8) != 0, random_candidates(mode, prio_range, id_range), random_ctx(), 1'b0,
           1'b0);
    end
    idle(PriLatency + 1);
  endtask

  // Directed ties: the same key at both ends of the vector, and the extreme keys
  task automatic test_tree_directed();
    cand_t [NumCandidates-1:0] cands;
    for (int unsigned low = 0; low < NumCandidates; low += 7) begin
      cands = '0;
      cands[low] = '{hit: 1'b1, prio: '1, policy_id: '1};
      cands[NumCandidates-1-low] = '{hit: 1'b1, prio: '1, policy_id: '1};
      step(1'b1, cands, random_ctx(), 1'b0, 1'b0);
      cands = '0;
      for (int i = 0; i < NumCandidates; i++) cands[i] = '{hit: 1'b1, prio: '1, policy_id: '1};
      cands[low].prio = '0;
      cands[low].policy_id = PolicyIdWidth'(low);
      step(1'b1, cands, random_ctx(), 1'b0, 1'b0);
      cands[NumCandidates-1-low] = '{hit: 1'b1, prio: '0, policy_id: '0};
      step(1'b1, cands, random_ctx(), 1'b0, 1'b0);
      cands[NumCandidates-1-low].hit = 1'b0;
      step(1'b1, cands, random_ctx(), 1'b0, 1'b0);
    end
    idle(PriLatency + 1);
  endtask

  // Accepts on wheel phases 0 to 2, flips as soon as the model says drained
  task automatic test_drain_flip();
    int unsigned flips;
    int unsigned waits;
    flips = 0;
    for (int unsigned n = 0; n < 8000; n++) begin
      logic accept_now;
      logic flip_now;
      accept_now = (n % 4 != 3) && ($urandom % 4 != 0);
      // long accept-free gaps sometimes, so that flips find a drained pipeline
      if ((n / 64) % 3 == 2) accept_now = accept_now && (n % 64 < 8);
      flip_now = ($urandom % 6) == 0;
      if (flip_now && drained) flips++;
      if (!drained) waits++;
      step(1'b0, '0, '0, accept_now, flip_now);
    end
    idle(ActionReadStage + 2);
    if (flips < 50) fail($sformatf("only %0d flips exercised", flips));
    if (waits < 500) fail($sformatf("only %0d undrained cycles seen", waits));
  endtask

  // Reset with lookups and an undrained epoch in flight, then a lookup in the first cycle
  task automatic test_reset_mid_traffic();
    for (int unsigned n = 0; n < 40; n++) begin
      step(1'b1, random_candidates(3, 4, 10), random_ctx(), n % 4 != 3, n == 20);
    end
    apply_reset();
    if (best_valid !== 1'b0) fail("best_valid high after reset");
    if (epoch !== 1'b0) fail("epoch not 0 after reset");
    if (drained !== 1'b1) fail("not drained after reset");
    step(1'b1, random_candidates(2, 4, 10), random_ctx(), 1'b1, 1'b0);
    for (int unsigned n = 0; n < 30; n++) begin
      step(n % 2 == 0, random_candidates(3, 4, 10), random_ctx(), n % 4 != 3, n == 25);
    end
    idle(ActionReadStage + 2);
  endtask

  initial begin
    test_errors = 0;
    checked_lookups = 0;
    checked_drain = 0;
    model_epoch = 1'b0;
    cand = '0;
    cand_ctx = '0;
    apply_reset();

    test_tree_random();
    if (checked_lookups < 4000) fail($sformatf("only %0d lookups checked", checked_lookups));
    verdict("pri_tree_random");

    test_tree_directed();
    verdict("pri_tree_directed");

    test_drain_flip();
    verdict("pri_drain_flip");

    test_reset_mid_traffic();
    verdict("pri_reset_mid_traffic");

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
