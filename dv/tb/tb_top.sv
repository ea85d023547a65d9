// Top-level testbench of sme_top, test picked with +test=NAME
module tb_top;

  // The clock and reset delays need nanoseconds in every simulator.
  timeunit 1ns; timeprecision 1ps;

  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_ref_pkg::*;

  localparam int unsigned ChannelOut = 0;
  localparam int unsigned ChannelIn = 1;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 4_000_000;

  always #1.25 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // The reset needs a falling edge before the first clock edge, because the
  // asynchronous resets inside only see an edge.
  initial #0.5 rst_n = 1'b0;

  // AXI4-Lite
  logic               awvalid;
  logic               awready;
  logic        [11:0] awaddr;
  logic        [ 2:0] awprot;
  logic               wvalid;
  logic               wready;
  logic        [31:0] wdata;
  logic        [ 3:0] wstrb;
  logic               bvalid;
  logic               bready;
  logic        [ 1:0] bresp;
  logic               arvalid;
  logic               arready;
  logic        [11:0] araddr;
  logic        [ 2:0] arprot;
  logic               rvalid;
  logic               rready;
  logic        [31:0] rdata;
  logic        [ 1:0] rresp;

  // selector channels
  logic               ob_req_valid;
  logic               ob_req_ready;
  sel_req_t           ob_req;
  logic               ob_res_valid;
  logic               ob_res_ready;
  sel_res_t           ob_res;
  logic               ib_req_valid;
  logic               ib_req_ready;
  sel_req_t           ib_req;
  logic               ib_res_valid;
  logic               ib_res_ready;
  sel_res_t           ib_res;

  // A test can drive the request lines itself instead of through the drivers,
  // for example to hold valid high through a reset, which the drivers never do.
  bit                 direct_requests = 1'b0;
  logic               ob_direct_valid = 1'b0;
  sel_req_t           ob_direct_req = '0;
  logic               ib_direct_valid = 1'b0;
  sel_req_t           ib_direct_req = '0;
  logic               ob_drive_valid;
  sel_req_t           ob_drive_req;
  logic               ib_drive_valid;
  sel_req_t           ib_drive_req;

  assign ob_req_valid = direct_requests ? ob_direct_valid : ob_drive_valid;
  assign ob_req       = direct_requests ? ob_direct_req : ob_drive_req;
  assign ib_req_valid = direct_requests ? ib_direct_valid : ib_drive_valid;
  assign ib_req       = direct_requests ? ib_direct_req : ib_drive_req;

  // SA and commit channels, driven and checked in tb_top_sa.svh
  wire                sa_req_valid;
  wire                sa_req_ready;
  wire sa_req_t       sa_req;
  wire                sa_res_valid;
  wire                sa_res_ready;
  wire sa_res_t       sa_res;
  wire                commit_req_valid;
  wire                commit_req_ready;
  wire commit_req_t   commit_req;
  wire                commit_rsp_valid;
  wire                commit_rsp_ready;
  wire commit_rsp_t   commit_rsp;

  logic               irq;

  sme_top dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .s_axi_awvalid_i   (awvalid),
      .s_axi_awready_o   (awready),
      .s_axi_awaddr_i    (awaddr),
      .s_axi_awprot_i    (awprot),
      .s_axi_wvalid_i    (wvalid),
      .s_axi_wready_o    (wready),
      .s_axi_wdata_i     (wdata),
      .s_axi_wstrb_i     (wstrb),
      .s_axi_bvalid_o    (bvalid),
      .s_axi_bready_i    (bready),
      .s_axi_bresp_o     (bresp),
      .s_axi_arvalid_i   (arvalid),
      .s_axi_arready_o   (arready),
      .s_axi_araddr_i    (araddr),
      .s_axi_arprot_i    (arprot),
      .s_axi_rvalid_o    (rvalid),
      .s_axi_rready_i    (rready),
      .s_axi_rdata_o     (rdata),
      .s_axi_rresp_o     (rresp),
      .ob_req_valid_i    (ob_req_valid),
      .ob_req_ready_o    (ob_req_ready),
      .ob_req_i          (ob_req),
      .ob_res_valid_o    (ob_res_valid),
      .ob_res_ready_i    (ob_res_ready),
      .ob_res_o          (ob_res),
      .ib_req_valid_i    (ib_req_valid),
      .ib_req_ready_o    (ib_req_ready),
      .ib_req_i          (ib_req),
      .ib_res_valid_o    (ib_res_valid),
      .ib_res_ready_i    (ib_res_ready),
      .ib_res_o          (ib_res),
      .sa_req_valid_i    (sa_req_valid),
      .sa_req_ready_o    (sa_req_ready),
      .sa_req_i          (sa_req),
      .sa_res_valid_o    (sa_res_valid),
      .sa_res_ready_i    (sa_res_ready),
      .sa_res_o          (sa_res),
      .commit_req_valid_i(commit_req_valid),
      .commit_req_ready_o(commit_req_ready),
      .commit_req_i      (commit_req),
      .commit_rsp_valid_o(commit_rsp_valid),
      .commit_rsp_ready_i(commit_rsp_ready),
      .commit_rsp_o      (commit_rsp),
      .irq_o             (irq)
  );

  sme_axil_host host (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awvalid_o(awvalid),
      .awready_i(awready),
      .awaddr_o (awaddr),
      .awprot_o (awprot),
      .wvalid_o (wvalid),
      .wready_i (wready),
      .wdata_o  (wdata),
      .wstrb_o  (wstrb),
      .bvalid_i (bvalid),
      .bready_o (bready),
      .bresp_i  (bresp),
      .arvalid_o(arvalid),
      .arready_i(arready),
      .araddr_o (araddr),
      .arprot_o (arprot),
      .rvalid_i (rvalid),
      .rready_o (rready),
      .rdata_i  (rdata),
      .rresp_i  (rresp)
  );

  sme_sel_driver ob_driver (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_o(ob_drive_valid),
      .ready_i(ob_req_ready),
      .req_o  (ob_drive_req)
  );

  sme_sel_driver ib_driver (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_o(ib_drive_valid),
      .ready_i(ib_req_ready),
      .req_o  (ib_drive_req)
  );

  sme_sel_sink ob_sink (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(ob_res_valid),
      .ready_o(ob_res_ready),
      .res_i  (ob_res)
  );

  sme_sel_sink ib_sink (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(ib_res_valid),
      .ready_o(ib_res_ready),
      .res_i  (ib_res)
  );

  // ---------------------------------------------------------------------------
  // Verdict
  // ---------------------------------------------------------------------------

  string test_name = "";
  int unsigned seed = 1;
  int unsigned error_count = 0;
  string first_error = "";
  bit test_done = 1'b0;

  // Print errors up to a limit well above what a listed test makes, because dv/summarize
  // matches each error of a known failure against its list. A run with more errors than
  // lines printed is a failure there.
  localparam int unsigned PrintedErrors = 1000;

  // At time 0 the process of the named test claims it once test_started is set, and
  // a name that nobody claims is unknown. An area that dispatches from one process
  // counts itself in test_areas and declines the names it does not own.
  bit test_started = 1'b0;
  int unsigned test_claims = 0;
  int unsigned test_areas = 0;
  int unsigned test_declines = 0;

  // The model scoreboard runs only for tests that keep the model informed. An area
  // counts itself in at time 0 and out again when it declines the test.
  int unsigned model_users = 0;

  // The gw46 runs carry the build in their verdict, so that a known failure can be
  // listed for one build without hiding the same test's failure on the other.
  function automatic string verdict_name();
    return DualStack ? {test_name, "_gw46"} : test_name;
  endfunction

  function automatic void note_error(input string message);
    if (test_done) return;
    if (error_count == 0) first_error = message;
    error_count++;
    if (error_count <= PrintedErrors) $display("[%0t] ERROR %s: %s", $time, test_name, message);
  endfunction

  function automatic void check(input bit condition, input string message);
    if (!condition) note_error(message);
  endfunction

  function automatic void figure(input string name, input string value);
    $display("FIGURE %s %s", name, value);
  endfunction

  function automatic void decline_test();
    test_declines++;
  endfunction

  function automatic void claim_test();
    test_claims++;
  endfunction

  // ---------------------------------------------------------------------------
  // Randomness
  // ---------------------------------------------------------------------------

  // One xorshift32 stream for every process. Processes that draw in the same time step
  // may take their numbers in another order in each simulator, so the two simulators
  // agree on the commands of a seed but not always on its random lookups.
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

  // ---------------------------------------------------------------------------
  // Bus and channel checks
  // ---------------------------------------------------------------------------

  // AXI responses hold until taken, and the only error is SLVERR
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else note_error("B response changed before its handshake");
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else note_error("R response changed before its handshake");
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> bresp == RespOkay || bresp == RespSlvErr)
  else note_error($sformatf("bresp %b", bresp));
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rresp == RespOkay)
  else note_error($sformatf("rresp %b on a read", rresp));
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awready, wready, bvalid, arready, rvalid, irq}
  ))
  else note_error("AXI handshake or irq_o unknown");

  // Every selector result answers an accepted request, in order and with its tag.
  logic [TagWidth-1:0] ob_tags[$];
  logic [TagWidth-1:0] ib_tags[$];
  int unsigned ob_results = 0;
  int unsigned ib_results = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      ob_tags.delete();
      ib_tags.delete();
      if (ob_res_valid === 1'b1 || ib_res_valid === 1'b1) note_error("result valid in reset");
      if (ob_req_ready === 1'b1 || ib_req_ready === 1'b1) note_error("request ready in reset");
    end else begin
      if (ob_req_valid && ob_req_ready === 1'b1) ob_tags.push_back(ob_req.tag);
      if (ib_req_valid && ib_req_ready === 1'b1) ib_tags.push_back(ib_req.tag);
      if (ob_res_valid === 1'b1 && ob_res_ready) begin
        ob_results++;
        if (ob_tags.size() == 0) note_error("outbound result without a request");
        else if (ob_res.tag !== ob_tags.pop_front()) note_error("outbound result tag out of order");
      end
      if (ib_res_valid === 1'b1 && ib_res_ready) begin
        ib_results++;
        if (ib_tags.size() == 0) note_error("inbound result without a request");
        else if (ib_res.tag !== ib_tags.pop_front()) note_error("inbound result tag out of order");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Model scoreboard
  // ---------------------------------------------------------------------------

  // Every accepted lookup waits in flight for its result, then for the model to
  // know every committed list it may have used.
  typedef struct packed {
    sel_req_t        req;
    longint unsigned accept_cycle;
    int unsigned     oldest;
    int unsigned     newest;
    sel_res_t        res;
    longint unsigned result_cycle;
  } lookup_t;

  lookup_t in_flight[2][$];
  lookup_t unverified[2][$];
  sel_res_t verified[2][int unsigned];
  bit watched[2][int unsigned];

  // figures and counts
  longint unsigned accepted[2] = '{0, 0};
  longint unsigned results[2] = '{0, 0};
  longint unsigned checked[2] = '{0, 0};
  longint unsigned on_time[2] = '{0, 0};
  longint unsigned no_match_results = 0;
  longint unsigned matched_results = 0;
  longint unsigned during_commit = 0;
  int unsigned latency_min = '1;
  int unsigned latency_max = 0;
  int unsigned dropped_at_reset = 0;

  // acceptance pattern, for the wheel checks
  logic [3:0] accept_history = '0;
  int unsigned window_accepts_min = 4;
  bit measure_window = 1'b0;
  bit check_alternation = 1'b0;
  int unsigned last_channel = 2;
  int unsigned same_channel_accepts = 0;

  // Lookups accepted before this cycle must have found ready low.
  longint unsigned sweep_running_until = 0;

  function automatic void sample_channel(
      input int unsigned channel, input logic req_valid, input logic req_ready, input sel_req_t req,
      input logic res_valid, input logic res_ready, input sel_res_t res);
    lookup_t lookup;
    int unsigned latency;
    string name = channel == ChannelOut ? "outbound" : "inbound";

    if ($isunknown({req_ready, res_valid}))
      note_error($sformatf("%s ready or valid unknown", name));

    if (res_valid === 1'b1 && res_ready) begin
      results[channel]++;
      if (in_flight[channel].size() == 0) begin
        note_error($sformatf("%s result tag 0x%04x without a request in flight", name, res.tag));
      end else begin
        lookup  = in_flight[channel].pop_front();
        latency = int'(cycle - lookup.accept_cycle);
        if (res.tag !== lookup.req.tag) begin
          note_error($sformatf(
                     "%s result tag 0x%04x, expected 0x%04x", name, res.tag, lookup.req.tag));
        end
        if (latency < LookupLatency) begin
          note_error($sformatf("%s result tag 0x%04x after %0d cycles", name, res.tag, latency));
        end
        if (latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
        if (latency == LookupLatency) on_time[channel]++;
        lookup.res = res;
        lookup.result_cycle = cycle;
        unverified[channel].push_back(lookup);
        ref_model::ref_count_result(res, lookup.req.length);
      end
    end else if (in_flight[channel].size() != 0 && res_ready &&
                 in_flight[channel][0].accept_cycle + LookupLatency == cycle) begin
      note_error($sformatf(
                 "%s tag 0x%04x: no result %0d cycles after acceptance with ready high",
                 name,
                 in_flight[channel][0].req.tag,
                 LookupLatency
                 ));
    end

    if (req_valid && req_ready === 1'b1) begin
      if (cycle < sweep_running_until) begin
        note_error($sformatf("%s lookup accepted before the sweep ended", name));
      end
      lookup = '0;
      lookup.req = req;
      lookup.accept_cycle = cycle;
      lookup.oldest = ref_version;
      lookup.newest = ref_commits_pushed;
      in_flight[channel].push_back(lookup);
      accepted[channel]++;
    end

    if (in_flight[channel].size() > ResultFifoDepth) begin
      note_error($sformatf(
                 "%s: %0d lookups outstanding, the result queue holds %0d",
                 name,
                 in_flight[channel].size(),
                 ResultFifoDepth
                 ));
    end
  endfunction

  // An outbound protect match also takes the next number of its SA, so each lookup
  // is tried against its lists in order and allocates from the first that agrees.
  function automatic void verify_results();
    lookup_t lookup;
    sel_res_t expected;
    bit found;
    for (int unsigned channel = 0; channel < 2; channel++) begin
      while (unverified[channel].size() != 0 && unverified[channel][0].newest <= ref_version) begin
        lookup = unverified[channel].pop_front();
        found  = 1'b0;
        for (int unsigned version = lookup.oldest; version <= lookup.newest && !found; version++) begin
          if (ref_model::ref_have_version(version)) begin
            found = ref_model::ref_sa_outbound_match(dir_e'(channel), ref_model::ref_classify(version, dir_e'(channel),
                                                                        lookup.req), lookup.res,
                                          lookup.req.length, lookup.accept_cycle, expected);
          end
        end
        checked[channel]++;
        if (lookup.newest != lookup.oldest) during_commit++;
        if (lookup.res.matched) matched_results++;
        else if (lookup.res.reason == REASON_NO_MATCH) no_match_results++;
        if (!found) report_mismatch(channel, lookup);
        if (watched[channel].exists(lookup.req.tag)) begin
          verified[channel][lookup.req.tag] = lookup.res;
          watched[channel].delete(lookup.req.tag);
        end
      end
    end
  endfunction

  function automatic string result_text(input sel_res_t res);
    return $sformatf(
        "matched %0d policy %0d gen %0d action %0d reason %s sa %0d/%0d seq %0d",
        res.matched,
        res.policy.id,
        res.policy.gen,
        res.action,
        res.reason.name(),
        res.sa.index,
        res.sa.gen,
        res.seq
    );
  endfunction

  function automatic string request_text(input sel_req_t req);
    return $sformatf(
        "vrf %0d family %0d src %0h dst %0h proto %0d ports %0d %0d owner %0d %0d/%0d",
        req.vrf,
        req.family,
        req.src_addr,
        req.dst_addr,
        req.proto,
        req.src_port,
        req.dst_port,
        req.owner_valid,
        req.owner.id,
        req.owner.gen
    );
  endfunction

  // mismatches by the result fields they differ in, against the closest list
  int unsigned mismatch_kinds[string];

  function automatic string result_diff(input sel_res_t got, input sel_res_t expected);
    string fields = "";
    if (got.matched !== expected.matched) fields = {fields, " matched"};
    if (got.policy !== expected.policy) fields = {fields, " policy"};
    if (got.action !== expected.action) fields = {fields, " action"};
    if (got.reason !== expected.reason) fields = {fields, " reason"};
    if (got.sa !== expected.sa) fields = {fields, " sa"};
    if (got.seq !== expected.seq) fields = {fields, " seq"};
    return fields;
  endfunction

  // expected result of a lookup, with the number its SA would allocate now
  function automatic sel_res_t expected_result(input int unsigned version, input int unsigned channel,
                                               input sel_req_t req);
    sel_res_t expected;
    void'(ref_model::ref_sa_outbound_match(dir_e'(channel), ref_model::ref_classify(version, dir_e'(channel), req), '0,
                                req.length, cycle, expected));
    return expected;
  endfunction

  function automatic void report_mismatch(input int unsigned channel, input lookup_t lookup);
    string text;
    string fields;
    string closest = "";
    sel_res_t expected;
    for (int unsigned version = lookup.oldest; version <= lookup.newest; version++) begin
      if (!ref_model::ref_have_version(version)) continue;
      expected = expected_result(version, channel, lookup.req);
      fields   = result_diff(lookup.res, expected);
      if (closest == "" || fields.len() < closest.len()) closest = fields;
    end
    text = $sformatf(
        "%s tag 0x%04x accepted in cycle %0d (%s): got %s, expected %s",
        channel == ChannelOut ? "outbound" : "inbound",
        lookup.req.tag,
        lookup.accept_cycle,
        request_text(
            lookup.req
        ),
        result_text(
            lookup.res
        ),
        result_text(
            expected_result(lookup.oldest, channel, lookup.req)
        )
    );
    if (lookup.newest != lookup.oldest) begin
      text = {text, " or ", result_text(expected_result(lookup.newest, channel, lookup.req))};
    end
    closest = $sformatf(
        "%s %s result differs in%s",
        channel == ChannelOut ? "outbound" : "inbound",
        lookup.res.reason.name(),
        closest
    );
    if (mismatch_kinds.exists(closest)) mismatch_kinds[closest]++;
    else mismatch_kinds[closest] = 1;
    note_error({text, " (", closest, ")"});
  endfunction

  function automatic void prune_snapshots();
    int unsigned oldest = ref_version;
    for (int unsigned channel = 0; channel < 2; channel++) begin
      if (in_flight[channel].size() != 0 && in_flight[channel][0].oldest < oldest) begin
        oldest = in_flight[channel][0].oldest;
      end
      if (unverified[channel].size() != 0 && unverified[channel][0].oldest < oldest) begin
        oldest = unverified[channel][0].oldest;
      end
    end
    ref_model::ref_prune(oldest);
  endfunction

  // one lookup per cycle, at most three in four cycles, and at least three while
  // both channels are valid with room
  function automatic void check_wheel();
    bit ob_fire = ob_req_valid && ob_req_ready === 1'b1;
    bit ib_fire = ib_req_valid && ib_req_ready === 1'b1;
    int unsigned in_window;
    if (ob_fire && ib_fire) note_error("both channels accepted in one cycle");
    accept_history = {accept_history[2:0], ob_fire || ib_fire};
    in_window = $countones(accept_history);
    if (in_window == 4) note_error("lookups accepted in four consecutive cycles");
    if (measure_window && in_window < window_accepts_min) window_accepts_min = in_window;
    if (check_alternation && (ob_fire || ib_fire)) begin
      if (last_channel == (ob_fire ? ChannelOut : ChannelIn)) same_channel_accepts++;
      last_channel = ob_fire ? ChannelOut : ChannelIn;
    end
  endfunction

  always @(negedge clk) begin
    if (model_users != 0) begin
      if (rst_n) begin
        check_wheel();
        sample_channel(ChannelOut, ob_req_valid, ob_req_ready, ob_req, ob_res_valid, ob_res_ready,
                       ob_res);
        sample_channel(ChannelIn, ib_req_valid, ib_req_ready, ib_req, ib_res_valid, ib_res_ready,
                       ib_res);
      end
      verify_results();
      if (cycle % 256 == 0) prune_snapshots();
    end
  end

  // The reset loses every lookup in flight. Results already taken are checked now
  // where the model can still tell, the rest are dropped and counted.
  function automatic void scoreboard_reset();
    verify_results();
    for (int unsigned channel = 0; channel < 2; channel++) begin
      dropped_at_reset += in_flight[channel].size() + unverified[channel].size();
      in_flight[channel].delete();
      unverified[channel].delete();
      watched[channel].delete();
    end
    accept_history = '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Start, watchdog and tests
  // ---------------------------------------------------------------------------

  // A run in Verilator goes on past $finish in the calling process, which then comes here again.
  task automatic finish_test();
    if (test_done) return;
    if (host.errors != 0) note_error($sformatf("AXI host counted %0d bus faults", host.errors));
    if (ob_sink.errors != 0) note_error({"outbound result channel: ", ob_sink.first_error});
    if (ib_sink.errors != 0) note_error({"inbound result channel: ", ib_sink.first_error});
    // ready_init drives the SA and commit channels itself with zero payloads, so the crypto
    // engine model then sees responses to commits that it never sent.
    if (crypto.errors != 0 && !tb_top.sa_hold_valid) note_error({"crypto engine: ", crypto.first_error});
    if (model_users != 0) begin
      $display(
          "%0d cycles, lookups accepted %0d %0d, results %0d %0d (%0d %0d after exactly %0d cycles), checked %0d %0d (%0d matched, %0d no match, %0d during a commit), %0d dropped by resets",
          cycle, accepted[0], accepted[1], results[0], results[1], on_time[0], on_time[1],
          LookupLatency, checked[0], checked[1], matched_results, no_match_results, during_commit,
          dropped_at_reset);
      if (in_flight[0].size() + in_flight[1].size() + unverified[0].size() +
          unverified[1].size() != 0) begin
        note_error($sformatf(
                   "%0d lookups not checked at the end",
                   in_flight[0].size() + in_flight[1].size() + unverified[0].size() +
                                 unverified[1].size()
                   ));
      end
      foreach (mismatch_kinds[kind]) $display("%0d mismatches: %s", mismatch_kinds[kind], kind);
    end
    test_done = 1'b1;
    if (error_count == 0) begin
      $display("PASS %s", verdict_name());
      $finish;
    end else begin
      $display("ERRORS %s %0d", verdict_name(), error_count);
      $display("FAIL %s: %s", verdict_name(), first_error);
      $fatal(1, "%s failed with %0d errors", test_name, error_count);
    end
  endtask

  // Stops the test from one place, because a task call is inlined wherever it is made.
  bit stop_requested = 1'b0;

  task automatic fail_now(input string message);
    note_error(message);
    stop_requested = 1'b1;
    wait (test_done);
  endtask

  initial begin : stopper
    wait (stop_requested);
    finish_test();
  end

  always @(posedge clk) begin
    if (cycle > max_cycles && !test_done) begin
      fail_now($sformatf("watchdog, no verdict after %0d cycles", max_cycles));
    end
  end

  initial begin : start
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = seed;
    host.set_seed(seed);
    ob_driver.set_seed(seed * 3 + 1);
    ib_driver.set_seed(seed * 5 + 2);
    ob_sink.set_seed(seed * 7 + 3);
    ib_sink.set_seed(seed * 11 + 4);
    ref_model::ref_reset();
    // sme_top holds the SA units
    ref_sa_built = 1'b1;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "unnamed";
      fail_now("no +test=NAME given");
    end
    $display("test %s seed %0d", test_name, seed);
    test_started = 1'b1;

    @(posedge clk);
    if (test_claims + test_areas - test_declines == 0) fail_now("unknown test");
    if (test_claims + test_areas - test_declines > 1) fail_now("test name claimed twice");
  end

  // Runs one test in a process of its own. Verilator inlines every test task into the
  // process that calls it, so one process calling all the tests becomes a single C++
  // function too large to compile in reasonable time.
`define TB_TOP_TEST(NAME, CALL) \
  initial begin \
    wait (test_started); \
    if (test_name == NAME) begin \
      claim_test(); \
      CALL; \
      finish_test(); \
    end \
  end

  `include "tb_cover.svh"
  `include "tb_top_sa.svh"
  `include "ctrl/ctrl_dispatch.svh"
  `include "cls/cls_dispatch.svh"
  `include "err/err_dispatch.svh"

endmodule
