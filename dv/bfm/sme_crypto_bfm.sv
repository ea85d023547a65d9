// Crypto engine model: takes SA verdicts and outbound results, sends commits
module sme_crypto_bfm
  import sme_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // outbound results, watched only
    input logic     ob_valid_i,
    input logic     ob_ready_i,
    input sel_res_t ob_res_i,

    input  logic    sa_valid_i,
    output logic    sa_ready_o,
    input  sa_res_t sa_res_i,

    output logic        commit_valid_o,
    input  logic        commit_ready_i,
    output commit_req_t commit_o,

    input  logic        rsp_valid_i,
    output logic        rsp_ready_o,
    input  commit_rsp_t rsp_i
);

  typedef struct packed {
    sa_handle_t             sa;
    logic [SeqWidth-1:0]    seq;
    logic [LengthWidth-1:0] length;
  } packet_t;

  typedef struct packed {
    commit_req_t     req;
    longint unsigned accept_cycle;
  } sent_t;

  // knobs
  int unsigned sa_ready_percent = 100;
  int unsigned rsp_ready_percent = 100;
  int unsigned commit_percent = 100;
  int unsigned icv_fail_percent = 0;
  int unsigned reorder_window = 1;
  bit hold_commits = 1'b0;
  bit auto_hold = 1'b1;
  bit resend_after_reset = 1'b1;

  longint unsigned cycle = 0;

  // Packets that passed their check wait here for the ICV. Directed commits go out
  // first, in order. Both survive a reset of the block, which does not reach us.
  packet_t held[$];
  commit_req_t directed[$];
  logic [LengthWidth-1:0] lengths[logic [TagWidth-1:0]];

  sent_t outstanding[$];
  longint unsigned commits_sent = 0;
  longint unsigned commits_resent = 0;
  longint unsigned icv_failures = 0;
  longint unsigned responses = 0;
  longint unsigned lost_at_reset = 0;

  // outbound numbers per SA, which must run 1, 2, 3 and so on
  logic [SeqWidth-1:0] last_issued[sa_handle_t];
  longint unsigned numbers_issued = 0;

  int unsigned errors = 0;
  string first_error = "";

  logic [15:0] next_tag = 16'h4000;
  logic [31:0] random_state = 32'h1;
  logic fired = 1'b0;
  logic sa_held = 1'b0;
  sa_res_t sa_held_res;
  logic rsp_held = 1'b0;
  commit_rsp_t rsp_held_value;

  initial begin
    sa_ready_o = 1'b0;
    rsp_ready_o = 1'b0;
    commit_valid_o = 1'b0;
    commit_o = '0;
  end

  function automatic void set_seed(input int unsigned seed);
    random_state = seed ^ 32'h1656_67b1;
    if (random_state == 0) random_state = 32'h1;
  endfunction

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return next_random() % 100 < percent;
  endfunction

  function automatic void note_error(input string message);
    if (errors == 0) first_error = message;
    errors++;
    $display("[%0t] %m: %s", $time, message);
  endfunction

  function automatic void inject(input commit_req_t req);
    directed.push_back(req);
  endfunction

  function automatic void hold(input packet_t packet);
    held.push_back(packet);
  endfunction

  function automatic void set_length(input logic [TagWidth-1:0] tag,
                                     input logic [LengthWidth-1:0] length);
    lengths[tag] = length;
  endfunction

  // commits not yet answered, queued ones included
  function automatic int unsigned backlog();
    return held.size() + directed.size() + outstanding.size() + int'(commit_valid_o && !fired);
  endfunction

  function automatic commit_req_t next_commit();
    commit_req_t req = '0;
    packet_t packet;
    int unsigned pick;
    if (directed.size() != 0) return directed.pop_front();
    pick = next_random() % (reorder_window < held.size() ? reorder_window : held.size());
    packet = held[pick];
    held.delete(pick);
    req.tag = next_tag++;
    req.sa = packet.sa;
    req.seq = packet.seq;
    req.length = packet.length;
    req.icv_ok = !chance(icv_fail_percent);
    if (!req.icv_ok) icv_failures++;
    return req;
  endfunction

  always @(posedge clk_i) cycle <= cycle + 1;

  // Ready is redrawn every cycle, in reset too, because the engine is not reset.
  always @(posedge clk_i) begin
    sa_ready_o  <= chance(sa_ready_percent);
    rsp_ready_o <= chance(rsp_ready_percent);
  end

  // The commit on offer stays on offer through a reset of the block. Commits sent
  // and not answered at a reset are lost and, with resend_after_reset, sent again.
  always @(posedge clk_i) begin
    if (!commit_valid_o || fired) begin
      if ((directed.size() != 0 || held.size() != 0 && !hold_commits) && chance(commit_percent)) begin
        commit_valid_o <= 1'b1;
        commit_o <= next_commit();
      end else begin
        commit_valid_o <= 1'b0;
      end
    end
  end

  always @(negedge rst_ni) begin
    lost_at_reset += outstanding.size();
    if (resend_after_reset) begin
      for (int k = outstanding.size() - 1; k >= 0; k--) begin
        directed.push_front(outstanding[k].req);
        commits_resent++;
      end
    end
    outstanding.delete();
    last_issued.delete();
  end

  always @(negedge clk_i) begin
    fired <= 1'b0;
    if (rst_ni) begin
      // commits
      if (commit_valid_o && commit_ready_i === 1'b1) begin
        fired <= 1'b1;
        commits_sent++;
        outstanding.push_back('{req: commit_o, accept_cycle: cycle});
      end

      // responses
      if (rsp_held && rsp_valid_i !== 1'b1) note_error("commit response dropped before its handshake");
      else if (rsp_held && rsp_i !== rsp_held_value) note_error("commit response changed before its handshake");
      if (rsp_valid_i === 1'b1 && rsp_ready_o) begin
        responses++;
        if (outstanding.size() == 0) begin
          note_error($sformatf("commit response tag 0x%04x without a commit", rsp_i.tag));
        end else begin
          if (rsp_i.tag !== outstanding[0].req.tag) begin
            note_error($sformatf("commit response tag 0x%04x, expected 0x%04x", rsp_i.tag,
                                 outstanding[0].req.tag));
          end
          void'(outstanding.pop_front());
        end
      end
      rsp_held <= rsp_valid_i === 1'b1 && !rsp_ready_o;
      rsp_held_value <= rsp_i;

      // verdicts
      if (sa_held && sa_valid_i !== 1'b1) note_error("SA result dropped before its handshake");
      else if (sa_held && sa_res_i !== sa_held_res) note_error("SA result changed before its handshake");
      if (sa_valid_i === 1'b1 && sa_ready_o) begin
        if (auto_hold && sa_res_i.verdict == VERDICT_PASS) begin
          held.push_back('{sa: sa_res_i.sa, seq: sa_res_i.seq,
                           length: lengths.exists(sa_res_i.tag) ? lengths[sa_res_i.tag] : 16'd64});
        end
        lengths.delete(sa_res_i.tag);
      end
      sa_held <= sa_valid_i === 1'b1 && !sa_ready_o;
      sa_held_res <= sa_res_i;

      // outbound numbers
      if (ob_valid_i === 1'b1 && ob_ready_i === 1'b1 && ob_res_i.action == ACTION_PROTECT &&
          ob_res_i.reason == REASON_MATCH) begin
        numbers_issued++;
        if (ob_res_i.seq != (last_issued.exists(ob_res_i.sa) ? last_issued[ob_res_i.sa] : 0) + 1) begin
          note_error($sformatf("SA %0d/%0d issued %0d after %0d", ob_res_i.sa.index, ob_res_i.sa.gen,
                               ob_res_i.seq, last_issued.exists(ob_res_i.sa) ?
                               last_issued[ob_res_i.sa] : 0));
        end
        last_issued[ob_res_i.sa] = ob_res_i.seq;
      end
    end else begin
      rsp_held <= 1'b0;
      sa_held  <= 1'b0;
    end
  end

endmodule
