// Exact readiness after a reset: request streams and their monitor for the init tests

// The sweep writes every row of the deepest table, and the SA tables hold one row per SA.
localparam longint unsigned SweepRows = 64'(NumSas > NumPolicies ? NumSas : NumPolicies);

// cycles after the sweep in which every accept is checked
localparam int unsigned InitWindow = 64;

localparam longint unsigned NoCycle = '1;

// The inbound SA of init_reset_traffic and the key its checks carry
localparam logic [SaIndexWidth-1:0] InitSaIndex = SaIndexWidth'(14'h0321);
localparam sa_handle_t InitSa = '{index: InitSaIndex, gen: '0};

bit init_watch = 1'b0;
bit init_stream = 1'b0;

// Release of the reset. init_ready_at is the first cycle after the sweep, counted from the
// first rising edge that sees rst_ni high: the block leaves reset on the next edge, then
// sweeps for SweepRows cycles.
bit init_released = 1'b0;
longint unsigned init_high_edge = 0;
longint unsigned init_ready_at = NoCycle;

// what each round saw
longint unsigned init_first_ob = NoCycle;
longint unsigned init_first_ib = NoCycle;
longint unsigned init_first_sa = NoCycle;
longint unsigned init_first_commit = NoCycle;
bit [1:0] init_window_fires[InitWindow];
int unsigned init_window_seen = 0;
int unsigned init_early_ready = 0;
longint unsigned init_last_clear_ar = NoCycle;
longint unsigned init_first_done_ar = NoCycle;
longint unsigned init_first_done_r = NoCycle;
longint unsigned init_first_ar = NoCycle;

// Requests accepted before these cycles were accepted before the command that could change
// their answer was pushed, so they must see empty tables and no ENGINE_SYNC.
longint unsigned init_clean_sel_until = NoCycle;
longint unsigned init_clean_sa_until = NoCycle;
longint unsigned init_clean_commit_until = NoCycle;

// answers that show state from before a reset
int unsigned init_matched = 0;
int unsigned init_passed = 0;
int unsigned init_committed = 0;

// accepted requests waiting for their answers
longint unsigned init_ob_wait[$];
longint unsigned init_ib_wait[$];
longint unsigned init_sa_wait[$];
longint unsigned init_commit_wait[$];
logic [11:0] init_ar_addr[$];
longint unsigned init_ar_cycle[$];

// selector and SA streams
logic [15:0] init_ob_tag = 16'h2000;
logic [15:0] init_ib_tag = 16'h6000;
// Tags from 0x8000 up belong to the error tests' traffic monitor, so these stay below.
logic [15:0] init_sa_tag = 16'h1000;
logic [31:0] init_sa_seq = 32'd100_000;
logic [15:0] init_commit_tag = 16'h4000;
logic [SeqWidth-1:0] init_commit_seq = 1;
bit init_draining = 1'b0;
bit init_ob_fired = 1'b0;
bit init_ib_fired = 1'b0;

function automatic sel_req_t init_lookup(input logic [15:0] tag);
  sel_req_t request = '0;
  request.tag = tag;
  request.vrf = 12'd5;
  request.src_addr = AddrWidth'(32'h0a00_0001) << (AddrWidth - 32);
  request.dst_addr = AddrWidth'(32'h0b00_0001) << (AddrWidth - 32);
  request.proto = 8'd17;
  request.src_port = 16'd5000;
  request.dst_port = 16'd500;
  request.length = 16'd64;
  return request;
endfunction

// the key of sa_add_args with the inbound bit set
function automatic sa_req_t init_check(input logic [15:0] tag, input logic [31:0] seq_low);
  sa_req_t request = '0;
  request.tag = tag;
  request.vrf = 12'd5;
  request.dst_addr = AddrWidth'(32'h0a00_0001) << (AddrWidth - 32);
  request.spi = 32'h0000_1001;
  request.seq_low = seq_low;
  return request;
endfunction

// Both selector channels stay valid through resets, and the next request follows each transfer.
always @(negedge clk) begin
  init_ob_fired = init_stream && rst_n && ob_direct_valid && ob_req_ready === 1'b1;
  init_ib_fired = init_stream && rst_n && ib_direct_valid && ib_req_ready === 1'b1;
end

always @(posedge clk) begin
  if (init_stream) begin
    if (!ob_direct_valid || init_ob_fired) begin
      ob_direct_valid <= !init_draining;
      ob_direct_req <= init_lookup(init_ob_tag);
      init_ob_tag <= init_ob_tag + 1'b1;
    end
    if (!ib_direct_valid || init_ib_fired) begin
      ib_direct_valid <= !init_draining;
      ib_direct_req <= init_lookup(init_ib_tag);
      init_ib_tag <= init_ib_tag + 1'b1;
    end
    init_ob_fired = 1'b0;
    init_ib_fired = 1'b0;

    // checks and commits kept on offer, through resets too
    if (!init_draining && sa_driver.backlog() < 8) begin
      sa_driver.send(init_check(init_sa_tag, init_sa_seq));
      init_sa_tag = (init_sa_tag + 1'b1) & 16'h7fff;
      init_sa_seq = init_sa_seq + 1'b1;
    end
    if (!init_draining && crypto.directed.size() < 8) begin
      crypto.inject('{tag: init_commit_tag, sa: InitSa, seq: init_commit_seq, icv_ok: 1'b1,
                      length: 16'd64});
      init_commit_tag = init_commit_tag + 1'b1;
      init_commit_seq = init_commit_seq + 1'b1;
    end
  end
end

always @(negedge rst_n) begin
  init_released = 1'b0;
  init_ready_at = NoCycle;
  init_ob_wait.delete();
  init_ib_wait.delete();
  init_sa_wait.delete();
  init_commit_wait.delete();
  init_ar_addr.delete();
  init_ar_cycle.delete();
end

// cycle still holds the count of the edges before this one
always @(posedge clk) begin
  if (rst_n && !init_released) begin
    init_released = 1'b1;
    init_high_edge = cycle + 1;
    init_ready_at = cycle + 2 + SweepRows;
    init_first_ob = NoCycle;
    init_first_ib = NoCycle;
    init_first_sa = NoCycle;
    init_first_commit = NoCycle;
    init_window_seen = 0;
    init_early_ready = 0;
    init_last_clear_ar = NoCycle;
    init_first_done_ar = NoCycle;
    init_first_done_r = NoCycle;
    init_first_ar = NoCycle;
    init_clean_sel_until = NoCycle;
    init_clean_sa_until = NoCycle;
    init_clean_commit_until = NoCycle;
  end
end

function automatic void init_early(input string channel);
  init_early_ready++;
  if (init_early_ready <= 4) begin
    note_error($sformatf("%s ready high in cycle %0d, the sweep ends before cycle %0d", channel,
                         cycle, init_ready_at));
  end
endfunction

// A result is due exactly LookupLatency cycles after its request, because every result
// channel is always ready in these tests.
function automatic void init_result(input string channel, input bit valid,
                                    ref longint unsigned waiting[$], output longint unsigned accepted);
  accepted = NoCycle;
  if (valid) begin
    if (waiting.size() == 0) begin
      note_error($sformatf("%s result in cycle %0d without a request since the reset", channel,
                           cycle));
    end else begin
      accepted = waiting.pop_front();
      if (cycle != accepted + LookupLatency) begin
        note_error($sformatf("%s result in cycle %0d for the request of cycle %0d", channel, cycle,
                             accepted));
      end
    end
  end else if (waiting.size() != 0 && waiting[0] + LookupLatency == cycle) begin
    note_error($sformatf("%s: no result in cycle %0d for the request of cycle %0d", channel, cycle,
                         waiting[0]));
  end
endfunction

always @(negedge clk) begin
  bit ob_fire;
  bit ib_fire;
  bit sa_fire;
  bit commit_fire;
  bit sweeping;
  longint unsigned accepted;
  longint unsigned ar_cycle;
  logic [11:0] ar_addr;

  if (init_watch && rst_n) begin
    ob_fire = ob_req_valid && ob_req_ready === 1'b1;
    ib_fire = ib_req_valid && ib_req_ready === 1'b1;
    sa_fire = sa_req_valid && sa_req_ready === 1'b1;
    commit_fire = commit_req_valid && commit_req_ready === 1'b1;
    sweeping = !init_released || cycle < init_ready_at;

    // nothing is taken before the sweep ends
    if (sweeping) begin
      if (ob_req_ready !== 1'b0) init_early("ob_req_ready_o");
      if (ib_req_ready !== 1'b0) init_early("ib_req_ready_o");
      if (sa_req_ready !== 1'b0) init_early("sa_req_ready_o");
      if (commit_req_ready !== 1'b0) init_early("commit_req_ready_o");
    end else begin
      if (ob_fire && init_first_ob == NoCycle) init_first_ob = cycle;
      if (ib_fire && init_first_ib == NoCycle) init_first_ib = cycle;
      if (sa_fire && init_first_sa == NoCycle) init_first_sa = cycle;
      if (commit_fire && init_first_commit == NoCycle) init_first_commit = cycle;

      // The SA channel takes one check every cycle, and both commits and checks are
      // taken from the first cycle after the sweep.
      if (cycle < init_ready_at + InitWindow) begin
        if (!(sa_req_valid && ob_req_valid && ib_req_valid && commit_req_valid) &&
            cycle == init_ready_at) begin
          note_error($sformatf("a request valid low in cycle %0d, the first after the sweep",
                               cycle));
        end
        if (sa_req_valid && !sa_fire) begin
          note_error($sformatf("SA check not taken in cycle %0d, %0d cycles after the sweep",
                               cycle, cycle - init_ready_at));
        end
        if (cycle == init_ready_at && commit_req_valid && !commit_fire) begin
          note_error($sformatf("commit not taken in cycle %0d, the first after the sweep",
                               cycle));
        end
        init_window_fires[cycle-init_ready_at] = {ib_fire, ob_fire};
        init_window_seen++;
      end
    end

    // answers, each exactly LookupLatency cycles after its request
    init_result("outbound", ob_res_valid === 1'b1 && ob_res_ready, init_ob_wait, accepted);
    if (accepted != NoCycle) begin
      if (ob_res.matched) init_matched++;
      if (accepted < init_clean_sel_until && (ob_res.matched || ob_res.reason != REASON_NO_MATCH ||
                                              ob_res.action != ACTION_DISCARD ||
                                              ob_res.policy != '0 || ob_res.sa != '0 ||
                                              ob_res.seq != '0)) begin
        note_error($sformatf("outbound tag 0x%04x of cycle %0d on empty tables: matched %0d reason %s action %0d policy %0d",
                             ob_res.tag, accepted, ob_res.matched, ob_res.reason.name(),
                             ob_res.action, ob_res.policy.id));
      end
    end
    init_result("inbound", ib_res_valid === 1'b1 && ib_res_ready, init_ib_wait, accepted);
    if (accepted != NoCycle && accepted < init_clean_sel_until &&
        (ib_res.matched || ib_res.reason != REASON_NO_MATCH || ib_res.action != ACTION_DISCARD ||
         ib_res.policy != '0 || ib_res.sa != '0 || ib_res.seq != '0)) begin
      note_error($sformatf("inbound tag 0x%04x of cycle %0d on empty tables: matched %0d reason %s",
                           ib_res.tag, accepted, ib_res.matched, ib_res.reason.name()));
    end
    init_result("SA", sa_res_valid === 1'b1 && sa_res_ready, init_sa_wait, accepted);
    if (accepted != NoCycle) begin
      if (sa_res.verdict == VERDICT_PASS) init_passed++;
      if (accepted < init_clean_sa_until && (sa_res.verdict != VERDICT_NO_SA || sa_res.sa != '0 ||
                                             sa_res.seq != '0 || sa_res.owner != '0)) begin
        note_error($sformatf("SA check tag 0x%04x of cycle %0d on an empty SA hash: %s",
                             sa_res.tag, accepted, sa_result_text(sa_res)));
      end
    end

    // Commit responses have no fixed latency, only their order and status are checked here.
    if (commit_rsp_valid === 1'b1 && commit_rsp_ready) begin
      if (init_commit_wait.size() == 0) begin
        note_error($sformatf("commit response tag 0x%04x in cycle %0d without a commit since the reset",
                             commit_rsp.tag, cycle));
      end else begin
        accepted = init_commit_wait.pop_front();
        if (commit_rsp.status == COMMIT_OK) init_committed++;
        if (accepted < init_clean_commit_until && commit_rsp.status != COMMIT_STALE) begin
          note_error($sformatf("commit tag 0x%04x of cycle %0d before ENGINE_SYNC answered %s",
                               commit_rsp.tag, accepted, commit_rsp.status.name()));
        end
      end
    end

    if (ob_fire) init_ob_wait.push_back(cycle);
    if (ib_fire) init_ib_wait.push_back(cycle);
    if (sa_fire) init_sa_wait.push_back(cycle);
    if (commit_fire) init_commit_wait.push_back(cycle);

    // STATUS.INIT_DONE against the end of the sweep. A read taken after the sweep must show
    // it, and a read answered before the sweep ended must not.
    // The tests raise a STATUS read as the reset releases, and the block takes it in its
    // first cycle out of reset.
    if (init_released && cycle == init_high_edge + 1) begin
      if (!arvalid) note_error($sformatf("no read on offer in cycle %0d, the first out of reset", cycle));
      else if (arready !== 1'b1) begin
        note_error($sformatf("read not taken in cycle %0d, the first out of reset", cycle));
      end
    end
    if (arvalid && arready === 1'b1 && init_first_ar == NoCycle) init_first_ar = cycle;

    if (arvalid && arready === 1'b1) begin
      init_ar_addr.push_back(araddr);
      init_ar_cycle.push_back(cycle);
    end
    if (rvalid === 1'b1 && rready && init_ar_addr.size() != 0) begin
      ar_addr  = init_ar_addr.pop_front();
      ar_cycle = init_ar_cycle.pop_front();
      if (ar_addr == AddrStatus) begin
        if (rdata[StatusInitDone]) begin
          if (init_first_done_ar == NoCycle) begin
            init_first_done_ar = ar_cycle;
            init_first_done_r  = cycle;
          end
          if (sweeping) begin
            note_error($sformatf("STATUS read answered in cycle %0d shows INIT_DONE, the sweep ends before cycle %0d",
                                 cycle, init_ready_at));
          end
        end else begin
          init_last_clear_ar = ar_cycle;
          if (init_released && ar_cycle >= init_ready_at) begin
            note_error($sformatf("STATUS read taken in cycle %0d shows INIT_DONE clear, the sweep ended before cycle %0d",
                                 ar_cycle, init_ready_at));
          end
        end
      end
    end
  end
end
