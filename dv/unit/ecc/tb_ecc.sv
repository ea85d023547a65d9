// Unit testbench of the error log, the event merge and the report merge
`timescale 1ns / 1ps

module tb_ecc;
  import sme_pkg::*;

  localparam int unsigned Sources = 3;
  localparam int unsigned Entries = 16;
  localparam int unsigned TestCycleLimit = 200000;
  localparam int unsigned CountMax = 65535;

  typedef struct packed {
    table_e      table_id;
    logic [31:0] address;
  } site_t;

  // ---------------------------------------------------------------------------
  // DUTs
  // ---------------------------------------------------------------------------

  logic                       clk;
  logic                       rst_n;

  logic   [Sources-1:0]       report_valid;
  table_e [Sources-1:0]       report_table;
  logic   [Sources-1:0][31:0] report_address;
  logic                       evt_valid;
  evt_t                       evt;
  logic                       evt_ready;
  logic                       log_turn_in;
  logic                       log_contend_in;
  logic                       bench_turn;
  logic                       bench_contend;
  logic                       merge_wired;
  logic                       clear;
  logic   [        3:0]       read_index;
  logic                       read_valid;
  table_e                     read_table;
  logic   [       31:0]       read_address;
  logic   [       15:0]       read_count;
  logic   [        4:0]       level;
  logic   [       31:0]       full_count;

  sme_ecc_log #(
      .NumSources(Sources),
      .Entries   (Entries)
  ) u_log (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .report_valid_i  (report_valid),
      .report_table_i  (report_table),
      .report_address_i(report_address),
      .evt_valid_o     (evt_valid),
      .evt_o           (evt),
      .evt_turn_i      (log_turn_in),
      .evt_contend_i   (log_contend_in),
      .clear_i         (clear),
      .read_index_i    (read_index),
      .read_valid_o    (read_valid),
      .read_table_o    (read_table),
      .read_address_o  (read_address),
      .read_count_o    (read_count),
      .level_o         (level),
      .full_count_o    (full_count)
  );

  // The merge answers both sources from its turn flop and the queue's room. With merge_wired
  // set the real log is its second source, as in sme_csr.
  logic [1:0] src_valid;
  evt_t [1:0] src_evt;
  logic       limit_ready;
  logic       merge_log_turn;
  logic       merged_valid;
  evt_t       merged;
  logic       room;

  assign log_turn_in    = merge_wired ? merge_log_turn : bench_turn;
  assign log_contend_in = merge_wired ? src_valid[0] : bench_contend;

  sme_ecc_evt_merge u_merge (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .limit_valid_i(src_valid[0]),
      .limit_evt_i  (src_evt[0]),
      .limit_ready_o(limit_ready),
      .log_valid_i  (merge_wired ? evt_valid : src_valid[1]),
      .log_evt_i    (merge_wired ? evt : src_evt[1]),
      .log_turn_o   (merge_log_turn),
      .evt_valid_o  (merged_valid),
      .evt_o        (merged),
      .room_i       (room)
  );

  localparam int unsigned ReportSources = UnitReportSources;
  localparam int unsigned ReportDepth = ReportQueueDepth;

  logic   [ReportSources-1:0]       rm_valid;
  logic   [ReportSources-1:0]       rm_valid_drive;
  table_e [ReportSources-1:0]       rm_table;
  logic   [ReportSources-1:0][31:0] rm_address;
  logic                             rm_err_valid;
  table_e                           rm_err_table;
  logic   [             31:0]       rm_err_address;
  logic   [ReportDropWidth-1:0]     rm_drops;
  int                               rm_only_source;

  // a test may let one source report alone
  always_comb begin
    for (int s = 0; s < ReportSources; s++) begin
      rm_valid_drive[s] = rm_valid[s] && (rm_only_source < 0 || rm_only_source == s);
    end
  end

  sme_ecc_report_merge #(
      .NumSources(ReportSources),
      .Depth     (ReportDepth)
  ) u_report_merge (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .src_valid_i  (rm_valid_drive),
      .src_table_i  (rm_table),
      .src_address_i(rm_address),
      .err_valid_o  (rm_err_valid),
      .err_table_o  (rm_err_table),
      .err_address_o(rm_err_address),
      .drop_count_o (rm_drops)
  );

  // ---------------------------------------------------------------------------
  // Clock and bookkeeping
  // ---------------------------------------------------------------------------

  longint unsigned cycle;
  string           test_name;
  int unsigned     test_errors;
  int unsigned     total_failed;
  longint unsigned test_start;

  initial clk = 1'b0;
  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string what);
    if (test_errors < 10) $error("%s: %s (cycle %0d)", test_name, what, cycle);
    test_errors++;
  endtask

  task automatic start_test(string name);
    test_name   = name;
    test_errors = 0;
    test_start  = cycle;
  endtask

  task automatic verdict();
    if (test_errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d mismatches", test_name, test_errors);
      total_failed++;
    end
  endtask

  initial begin
    cycle = 0;
    test_start = 0;
    test_name = "setup";
    forever begin
      @(posedge clk);
      if (cycle - test_start > TestCycleLimit) begin
        $display("FAIL %s: watchdog, no end after %0d cycles", test_name, TestCycleLimit);
        $fatal(1, "watchdog");
      end
    end
  end

  function automatic int unsigned pick(int unsigned limit);
    return limit == 0 ? 0 : $urandom_range(limit - 1, 0);
  endfunction

  function automatic logic chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Log model: entries in order of first occurrence, repeats, refusals, owed events
  // ---------------------------------------------------------------------------

  site_t                         model_site    [$];
  int unsigned                   model_count   [$];
  logic                          model_owed    [$];
  site_t                         model_held    [int];
  longint unsigned               model_full;
  int unsigned                   events_seen;
  int unsigned                   held_events_seen;
  int unsigned                   refusals_seen;

  // a report shows in the log three clock edges after it is presented
  logic            [Sources-1:0] stage_valid;
  site_t           [Sources-1:0] stage_site;
  logic            [Sources-1:0] compare_valid;
  site_t           [Sources-1:0] compare_site;

  function automatic int model_find(site_t site);
    foreach (model_site[index]) if (model_site[index] == site) return index;
    return -1;
  endfunction

  function automatic int model_first_owed();
    foreach (model_owed[index]) if (model_owed[index]) return index;
    return -1;
  endfunction

  // the event on offer: an entry emptied by a clear first, lowest slot first
  function automatic int model_first_held();
    int slot;
    if (model_held.first(slot)) return slot;
    return -1;
  endfunction

  function automatic site_t model_offer();
    int held;
    held = model_first_held();
    return held >= 0 ? model_held[held] : model_site[model_first_owed()];
  endfunction

  function automatic logic model_any_owed();
    return model_first_held() >= 0 || model_first_owed() >= 0;
  endfunction

  task automatic model_reset();
    model_site.delete();
    model_count.delete();
    model_owed.delete();
    model_held.delete();
    model_full    = 0;
    stage_valid   = '0;
    compare_valid = '0;
  endtask

  // One clock edge: event taken, clear, then the oldest staged reports in source order. New
  // entries stop below the lowest slot that holds an event of an emptied entry, counted
  // before this edge's event leaves.
  task automatic model_edge(logic taken, logic cleared);
    int owed;
    int held;
    int ceiling;
    ceiling = Entries;
    held = model_first_held();
    if (held >= 0) ceiling = held;
    if (cleared) begin
      foreach (model_owed[index]) if (model_owed[index] && index < ceiling) ceiling = index;
    end
    owed = model_first_owed();
    if (taken && held >= 0) model_held.delete(held);
    else if (taken && owed >= 0) model_owed[owed] = 1'b0;
    if (cleared) begin
      foreach (model_owed[index]) if (model_owed[index]) model_held[index] = model_site[index];
      model_site.delete();
      model_count.delete();
      model_owed.delete();
      model_full = 0;
    end
    for (int unsigned source = 0; source < Sources; source++) begin
      if (compare_valid[source]) begin
        int found;
        found = model_find(compare_site[source]);
        if (found >= 0) begin
          if (model_count[found] < CountMax) model_count[found]++;
        end else if (model_site.size() < ceiling) begin
          model_site.push_back(compare_site[source]);
          model_count.push_back(0);
          model_owed.push_back(1'b1);
        end else begin
          model_full++;
          refusals_seen++;
        end
      end
    end
    compare_valid = stage_valid;
    compare_site  = stage_site;
    for (int unsigned source = 0; source < Sources; source++) begin
      stage_valid[source] = report_valid[source];
      stage_site[source]  = '{table_id: report_table[source], address: report_address[source]};
    end
  endtask

  // every output against the model, just before an edge
  task automatic check_outputs();
    site_t offer;
    if (level !== 5'(model_site.size())) begin
      fail($sformatf("level %0d, expected %0d", level, model_site.size()));
    end
    if (full_count !== 32'(model_full)) begin
      fail($sformatf("full count %0d, expected %0d", full_count, model_full));
    end
    if (evt_valid !== model_any_owed()) begin
      fail($sformatf("event valid %0b, expected %0b", evt_valid, model_any_owed()));
    end else if (model_any_owed()) begin
      offer = model_offer();
      if (evt.kind !== EVENT_ECC_UNCORRECTABLE || evt.data[0] !== 32'(offer.table_id) ||
          evt.data[1] !== offer.address || evt.data[2] !== '0 || evt.data[3] !== '0) begin
        fail($sformatf("event %h, expected %s %h", evt, offer.table_id.name(), offer.address));
      end
    end
    if (read_index < model_site.size()) begin
      if (read_valid !== 1'b1 || read_table !== model_site[read_index].table_id ||
          read_address !== model_site[read_index].address ||
          read_count !== 16'(model_count[read_index])) begin
        fail($sformatf(
             "entry %0d reads %0b %s %h count %0d, expected %s %h count %0d",
             read_index,
             read_valid,
             read_table.name(),
             read_address,
             read_count,
             model_site[read_index].table_id.name(),
             model_site[read_index].address,
             model_count[read_index]
             ));
      end
    end else if (read_valid !== 1'b0 || read_address !== '0 || read_count !== '0) begin
      fail($sformatf("unused entry %0d reads valid %0b", read_index, read_valid));
    end
  endtask

  // Stimulus changes at the falling edge, the model and checks run just before each rising edge.
  int unsigned ready_rate;
  int unsigned clear_rate;
  int unsigned report_rate;
  int unsigned pool;
  logic        log_checks_on;
  logic        read_hold;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else if (log_checks_on) begin
      check_outputs();
      if (evt_valid && evt_ready) events_seen++;
      if (evt_valid && evt_ready && model_first_held() >= 0) held_events_seen++;
      model_edge(evt_valid && evt_ready, clear);
    end
  end

  function automatic site_t pool_site(int unsigned index);
    site_t site;
    site.table_id = index % 3 == 0 ? TABLE_STASH : TABLE_BANK;
    site.address  = 32'(index * 32'h0001_0101);
    return site;
  endfunction

  always @(negedge clk) begin
    for (int unsigned source = 0; source < Sources; source++) begin
      site_t site;
      site = pool_site(pick(pool));
      report_valid[source] = log_checks_on && chance(report_rate);
      report_table[source] = site.table_id;
      report_address[source] = site.address;
    end
    // The log's event goes on its turn or when no limit event contends, and the bench picks one
    // of those at random for an event it lets go.
    evt_ready = evt_valid && chance(ready_rate);
    if (evt_ready) begin
      case ($urandom_range(2))
        0: {bench_turn, bench_contend} = 2'b10;
        1: {bench_turn, bench_contend} = 2'b11;
        default: {bench_turn, bench_contend} = 2'b00;
      endcase
    end else begin
      {bench_turn, bench_contend} = 2'b01;
    end
    clear     = log_checks_on && chance(clear_rate);
    if (!read_hold) read_index = 4'(pick(Entries));
  end

  // ---------------------------------------------------------------------------
  // Log tests
  // ---------------------------------------------------------------------------

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic run_log(string name, int unsigned cycles, int unsigned sites, int unsigned rate,
                         int unsigned ready, int unsigned clears);
    start_test(name);
    log_checks_on = 1'b0;
    reset_dut();
    events_seen   = 0;
    refusals_seen = 0;
    pool          = sites;
    report_rate   = rate;
    ready_rate    = ready;
    clear_rate    = clears;
    @(negedge clk);
    log_checks_on = 1'b1;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    log_checks_on = 1'b0;
    $display("%s: %0d events, %0d refusals, %0d entries at the end", name, events_seen,
             refusals_seen, model_site.size());
  endtask

  // few addresses: many repeats and same-cycle duplicates, the log never fills
  task automatic test_log_repeats();
    run_log("ecc_log_repeats", 4000, 6, 40, 50, 0);
    if (model_site.size() != 6) fail("not every address was logged");
    if (events_seen != 6) fail($sformatf("%0d events for 6 addresses", events_seen));
    verdict();
  endtask

  // more addresses than entries: refusals counted, clears now and then, events held back
  task automatic test_log_full();
    run_log("ecc_log_full", 6000, 40, 30, 20, 1);
    if (refusals_seen == 0) fail("the log never filled");
    if (events_seen < Entries) fail("too few events");
    verdict();
  endtask

  // one hot address from every source until its count saturates
  task automatic test_log_saturate();
    run_log("ecc_log_saturate", CountMax / Sources + 200, 1, 100, 100, 0);
    read_hold  = 1'b1;
    read_index = '0;
    @(negedge clk);
    if (read_count !== 16'(CountMax)) fail($sformatf("count %0d, expected saturation", read_count));
    read_hold = 1'b0;
    if (events_seen != 1) fail($sformatf("%0d events for one address", events_seen));
    verdict();
  endtask

  // reports in the cycle of a clear go into the emptied log
  task automatic test_log_clear();
    start_test("ecc_log_clear");
    log_checks_on = 1'b0;
    reset_dut();
    held_events_seen = 0;
    pool        = 30;
    report_rate = 60;
    ready_rate  = 10;
    clear_rate  = 0;
    @(negedge clk);
    log_checks_on = 1'b1;
    for (int unsigned round = 0; round < 40; round++) begin
      repeat (20 + pick(30)) @(posedge clk);
      // A clear with all sources reporting, and again in the next cycle. We drive just after
      // the bench's own stimulus, which would otherwise overwrite ours.
      @(negedge clk);
      #1;
      clear = 1'b1;
      report_valid = '1;
      @(negedge clk);
      #1;
      clear = chance(50);
    end
    repeat (10) @(posedge clk);
    @(negedge clk);
    log_checks_on = 1'b0;
    $display("ecc_log_clear: %0d events of entries emptied by a clear", held_events_seen);
    if (held_events_seen == 0) fail("no event outlived its entry's clear");
    verdict();
  endtask

  // ---------------------------------------------------------------------------
  // Merge test
  // ---------------------------------------------------------------------------

  // Source 0 stands for the SA side, which offers an event for one cycle only, and source 1 for
  // the error log, which holds its event until granted. The queue takes or drops at random. The
  // log's event waits one round at most, and the SA event of the next round gives way to it.
  task automatic test_merge();
    int unsigned grants[2];
    int unsigned both;
    int unsigned log_offered;
    int unsigned log_waited;
    int unsigned wait_cycles;
    int unsigned sa_lost;
    logic        log_turn;
    start_test("ecc_merge");
    reset_dut();
    grants      = '{0, 0};
    both        = 0;
    log_offered = 0;
    log_waited  = 0;
    wait_cycles = 0;
    sa_lost     = 0;
    log_turn    = 1'b0;
    for (int unsigned step = 0; step < 4000; step++) begin
      logic log_goes;
      @(negedge clk);
      src_valid[0]       = chance(step < 2000 ? 50 : 90);
      src_evt[0]         = '0;
      src_evt[0].kind    = EVENT_SA_SOFT_LIMIT;
      src_evt[0].data[0] = $urandom();
      if (!src_valid[1] && chance(40)) begin
        src_valid[1]       = 1'b1;
        src_evt[1]         = '0;
        src_evt[1].kind    = EVENT_ECC_UNCORRECTABLE;
        src_evt[1].data[0] = $urandom();
        src_evt[1].data[3] = 32'd1;
        log_offered++;
        wait_cycles = 0;
      end
      room = chance(70);
      #1;
      log_goes = src_valid[1] && (log_turn || !src_valid[0]);
      if (merged_valid !== |src_valid) fail("merged valid differs from the sources");
      if (merge_log_turn !== log_turn) begin
        fail($sformatf("log's turn %b, the bench expects %b", merge_log_turn, log_turn));
      end
      if (limit_ready !== (room && !log_turn)) begin
        fail($sformatf("limit ready %b with room %b and the log's turn %b", limit_ready, room,
                       log_turn));
      end
      if (log_goes && merged !== src_evt[1]) fail("the log's event does not go");
      if (!log_goes && src_valid[0] && merged !== src_evt[0]) fail("the limit event does not go");
      if (src_valid[0] && log_turn) sa_lost++;
      if (src_valid[0] && !log_turn) grants[0]++;
      if (log_goes) grants[1]++;
      if (src_valid == 2'b11) both++;
      if (src_valid[1] && !log_goes) begin
        wait_cycles++;
        if (wait_cycles == 1) log_waited++;
        if (wait_cycles > 1) fail($sformatf("the log's event waited %0d cycles", wait_cycles));
      end
      log_turn = src_valid[1] && !log_goes;
      @(posedge clk);
      if (log_goes) src_valid[1] = 1'b0;
    end

    // the log's last event goes once the SA side is quiet
    @(negedge clk);
    src_valid[0] = 1'b0;
    #1;
    if (src_valid[1] && !(log_turn || !src_valid[0])) fail("the log's event waits with no SA event");
    if (src_valid[1]) grants[1]++;
    @(posedge clk);
    src_valid[1] = 1'b0;
    @(negedge clk);
    if (src_valid != '0) fail("an event is still waiting");
    src_valid = '0;
    $display("ecc_merge: %0d and %0d grants, %0d cycles with both valid, %0d of %0d log events waited, %0d SA events gave way",
             grants[0], grants[1], both, log_waited, log_offered, sa_lost);
    if (grants[1] != log_offered) fail("a log event was never granted");
    if (both < 500) fail("too few contended cycles");
    if (sa_lost == 0) fail("no SA event gave way to the log");
    verdict();
  endtask

  // An SA limit event and a new uncorrectable address in the same cycle. The log's event comes
  // out of the real log, and both must reach the queue, the SA event first.
  task automatic test_merge_collision();
    evt_t queued[$];
    start_test("ecc_merge_collision");
    // the bench's own stimulus stays quiet, and we drive just after it at each falling edge
    ready_rate  = 0;
    reset_dut();
    room        = 1'b1;
    merge_wired = 1'b1;

    // a new address into the log, whose event is held until it goes at the merge
    @(negedge clk);
    #1;
    src_valid         = '0;
    report_valid      = '0;
    report_valid[0]   = 1'b1;
    report_table[0]   = TABLE_SA_MASTER;
    report_address[0] = 32'h0000_1234;
    @(negedge clk);
    #1;
    report_valid = '0;
    wait (evt_valid);
    @(negedge clk);
    #1;

    // the SA event arrives in the cycle the log's event is first offered
    for (int unsigned cycles = 0; cycles < 4; cycles++) begin
      src_valid[0]       = cycles == 0;
      src_evt[0]         = '0;
      src_evt[0].kind    = EVENT_SA_HARD_LIMIT;
      src_evt[0].data[0] = 32'h0000_0042;
      if (cycles == 0 && !(src_valid[0] && evt_valid)) fail("the two events did not meet");
      #1;
      if (merged_valid && room) queued.push_back(merged);
      @(negedge clk);
      #1;
    end
    src_valid   = '0;
    merge_wired = 1'b0;

    if (queued.size() != 2) begin
      fail($sformatf("%0d events queued, not 2", queued.size()));
    end else begin
      if (queued[0].kind != EVENT_SA_HARD_LIMIT || queued[0].data[0] != 32'h42) begin
        fail("the SA event was not queued first");
      end
      if (queued[1].kind != EVENT_ECC_UNCORRECTABLE || queued[1].data[0] != 32'(TABLE_SA_MASTER) ||
          queued[1].data[1] != 32'h1234) begin
        fail("the log's event was not queued second");
      end
    end
    if (evt_valid) fail("the log still offers its event");
    verdict();
  endtask

  // ---------------------------------------------------------------------------
  // Report merge test
  // ---------------------------------------------------------------------------

  // Each report's address carries its source in bits 31:30 and a running number below, so
  // every report that comes out can be matched to its source's queue in the model.
  task automatic run_report_merge(int unsigned cycles, int unsigned rate, bit burst,
                                  output int unsigned accepted, output int unsigned dropped);
    logic [29:0] number[ReportSources];
    logic [31:0] model[ReportSources][$];
    int unsigned source;
    int unsigned drops;
    accepted = 0;
    dropped  = 0;
    number   = '{default: '0};
    for (int unsigned step = 0; step < cycles + 64; step++) begin
      @(negedge clk);
      for (int unsigned s = 0; s < ReportSources; s++) begin
        rm_valid[s] = step < cycles && (burst ? step < ReportDepth : chance(rate));
        rm_table[s] = s == 0 ? TABLE_SA_MASTER : s == 1 ? TABLE_SA_REPLICA : TABLE_SA_LIMIT;
        rm_address[s] = {2'(s), number[s]};
      end
      #1;

      // the report out now was granted a cycle ago, and that pop counts before this cycle's pushes
      if (rm_err_valid) begin
        source = int'(rm_err_address[31:30]);
        if (source >= ReportSources || model[source].size() == 0) begin
          fail($sformatf("report 0x%08x came out of no queue", rm_err_address));
        end else begin
          if (rm_err_address != model[source][0]) begin
            fail($sformatf("source %0d sent 0x%08x, expected 0x%08x", source, rm_err_address,
                           model[source][0]));
          end
          if (rm_err_table != rm_table[source]) fail("report came out with the wrong table");
          void'(model[source].pop_front());
        end
      end

      drops = 0;
      for (int unsigned s = 0; s < ReportSources; s++) begin
        if (rm_valid_drive[s]) begin
          if (model[s].size() < ReportDepth) begin
            model[s].push_back(rm_address[s]);
            accepted++;
          end else begin
            drops++;
          end
          number[s]++;
        end
      end
      if (rm_drops != drops) fail($sformatf("%0d drops counted, the model drops %0d", rm_drops,
                                            drops));
      dropped += drops;
    end
    for (int unsigned s = 0; s < ReportSources; s++) begin
      if (model[s].size() != 0) fail($sformatf("%0d reports of source %0d never came out",
                                               model[s].size(), s));
    end
  endtask

  task automatic test_report_merge();
    int unsigned accepted;
    int unsigned dropped;
    start_test("ecc_report_merge");
    reset_dut();

    // a burst of the queue depth from every source at once loses nothing
    run_report_merge(ReportDepth, 100, 1'b1, accepted, dropped);
    if (accepted != ReportSources * ReportDepth || dropped != 0) begin
      fail($sformatf("burst of %0d per source: %0d accepted, %0d dropped", ReportDepth, accepted,
                     dropped));
    end

    // one source reporting in every cycle alone is drained as fast
    rm_only_source = 1;
    run_report_merge(500, 100, 1'b0, accepted, dropped);
    rm_only_source = -1;
    if (dropped != 0) fail($sformatf("a single source dropped %0d of %0d", dropped, accepted));

    // sustained reports from all three overflow, and every drop is counted
    run_report_merge(3000, 60, 1'b0, accepted, dropped);
    $display("ecc_report_merge: %0d reports accepted and %0d dropped at 60%% on every source",
             accepted, dropped);
    if (dropped == 0) fail("no drop under sustained load, so the count went untested");
    verdict();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_ecc: seed %0d", seed);
    rst_n          = 1'b0;
    log_checks_on  = 1'b0;
    read_hold      = 1'b0;
    report_valid   = '0;
    report_table   = '{default: TABLE_BANK};
    report_address = '0;
    evt_ready      = 1'b0;
    clear          = 1'b0;
    read_index     = '0;
    src_valid      = '0;
    src_evt        = '0;
    room           = 1'b0;
    merge_wired    = 1'b0;
    bench_turn     = 1'b0;
    bench_contend  = 1'b1;
    rm_valid       = '0;
    rm_table       = '{default: TABLE_BANK};
    rm_address     = '0;
    rm_only_source = -1;
    total_failed   = 0;
    pool           = 1;
    report_rate    = 0;
    ready_rate     = 0;
    clear_rate     = 0;
    repeat (2) @(negedge clk);

    test_log_repeats();
    test_log_full();
    test_log_clear();
    test_log_saturate();
    test_merge();
    test_merge_collision();
    test_report_merge();

    if (total_failed != 0) $fatal(1, "%0d tests failed", total_failed);
    $finish;
  end

endmodule
