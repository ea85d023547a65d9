// Classifier testbench of sme_top, test picked with +test=NAME
module tb_cls;

  // The clock and reset delays need nanoseconds in every simulator.
  timeunit 1ns; timeprecision 1ps;

  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_ref_pkg::*;

  localparam int unsigned ChannelOut = 0;
  localparam int unsigned ChannelIn = 1;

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

  // SA and commit channels stay idle
  logic               sa_req_valid = 1'b0;
  logic               sa_req_ready;
  sa_req_t            sa_req = '0;
  logic               sa_res_valid;
  sa_res_t            sa_res;
  logic               commit_req_valid = 1'b0;
  logic               commit_req_ready;
  commit_req_t        commit_req = '0;
  logic               commit_rsp_valid;
  commit_rsp_t        commit_rsp;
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
      .sa_res_ready_i    (1'b1),
      .sa_res_o          (sa_res),
      .commit_req_valid_i(commit_req_valid),
      .commit_req_ready_o(commit_req_ready),
      .commit_req_i      (commit_req),
      .commit_rsp_valid_o(commit_rsp_valid),
      .commit_rsp_ready_i(1'b1),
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
      .valid_o(ob_req_valid),
      .ready_i(ob_req_ready),
      .req_o  (ob_req)
  );

  sme_sel_driver ib_driver (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_o(ib_req_valid),
      .ready_i(ib_req_ready),
      .req_o  (ib_req)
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
  // Scoreboard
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
        ref_count_result(res, lookup.req.length);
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

  function automatic void verify_results();
    lookup_t lookup;
    bit found;
    for (int unsigned channel = 0; channel < 2; channel++) begin
      while (unverified[channel].size() != 0 && unverified[channel][0].newest <= ref_version) begin
        lookup = unverified[channel].pop_front();
        found  = 1'b0;
        for (int unsigned version = lookup.oldest; version <= lookup.newest; version++) begin
          if (ref_have_version(
                  version
              ) && ref_classify(
                  version, dir_e'(channel), lookup.req
              ) == lookup.res) begin
            found = 1'b1;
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
        "vrf %0d family %0d src %08x dst %08x proto %0d ports %0d %0d owner %0d %0d/%0d",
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

  function automatic void report_mismatch(input int unsigned channel, input lookup_t lookup);
    string text;
    string fields;
    string closest = "";
    sel_res_t expected;
    for (int unsigned version = lookup.oldest; version <= lookup.newest; version++) begin
      if (!ref_have_version(version)) continue;
      expected = ref_classify(version, dir_e'(channel), lookup.req);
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
            ref_classify(lookup.oldest, dir_e'(channel), lookup.req)
        )
    );
    if (lookup.newest != lookup.oldest) begin
      text = {text, " or ", result_text(ref_classify(lookup.newest, dir_e'(channel), lookup.req))};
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
    ref_prune(oldest);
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
    if (!rst_n) begin
      if (ob_res_valid === 1'b1 || ib_res_valid === 1'b1) note_error("result valid in reset");
      if (ob_req_ready === 1'b1 || ib_req_ready === 1'b1) note_error("request ready in reset");
    end else begin
      check_wheel();
      sample_channel(ChannelOut, ob_req_valid, ob_req_ready, ob_req, ob_res_valid, ob_res_ready,
                     ob_res);
      sample_channel(ChannelIn, ib_req_valid, ib_req_ready, ib_req, ib_res_valid, ib_res_ready,
                     ib_res);
      if (sa_req_ready !== 1'b0) note_error("sa_req_ready_o high, the SA channel is not built");
      if (commit_req_ready !== 1'b0) note_error("commit_req_ready_o high, not built");
      if (sa_res_valid !== 1'b0) note_error("SA result valid, the SA channel is not built");
      if (commit_rsp_valid !== 1'b0) note_error("commit response valid, not built");
    end
    verify_results();
    if (cycle % 256 == 0) prune_snapshots();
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
  // Tests
  // ---------------------------------------------------------------------------

  `include "cls_lib.svh"
  `include "cls_directed_tests.svh"
  `include "cls_load_tests.svh"

  always @(posedge clk) begin
    if (cycle > max_cycles && !test_done) begin
      fail_now($sformatf("watchdog, no verdict after %0d cycles", max_cycles));
    end
  end

  initial begin
    void'($value$plusargs("max_cycles=%d", max_cycles));
    trace_commands = $test$plusargs("trace");
    void'($value$plusargs("command_timeout=%d", command_timeout));
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = seed;
    host.set_seed(seed);
    ob_driver.set_seed(seed * 3 + 1);
    ib_driver.set_seed(seed * 5 + 2);
    ob_sink.set_seed(seed * 7 + 3);
    ib_sink.set_seed(seed * 11 + 4);
    ref_reset();
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "unnamed";
      fail_now("no +test=NAME given");
    end
    $display("test %s seed %0d", test_name, seed);

    case (test_name)
      "cls_port_ranges": test_port_ranges();
      "cls_addr_range": test_addr_range();
      "cls_cross_product": test_cross_product();
      "cls_equal_priority": test_equal_priority();
      "cls_apart": test_apart();
      "cls_ib_rules": test_ib_rules();
      "cls_batch_failed": test_batch_failed();
      "cls_empty_commit": test_empty_commit();
      "cls_tuple_set": test_tuple_set();
      "cls_counters": test_counters();
      "cls_random": test_random();
      "cls_random_wildcard": test_random_wildcard();
      "cls_churn": test_churn();
      "cls_reset_traffic": test_reset_traffic();
      "cls_throughput": test_throughput();
      "cls_latency": test_latency();
      "cls_stall": test_stall();
      "cls_fill": test_fill();
      default: fail_now("unknown test");
    endcase
    finish_test();
  end

endmodule
