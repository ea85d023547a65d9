// SA and commit channels of tb_top

// ready_init sets sa_hold_valid to raise both request valids, with zero payloads,
// through reset and the sweep.
bit sa_hold_valid = 1'b0;

// The SA scoreboard runs for tests that keep the model's SA side informed.
bit sa_model_on = 1'b0;

logic sa_drive_valid;
sa_req_t sa_drive_req;
logic commit_drive_valid;
commit_req_t commit_drive_req;

assign sa_req_valid = sa_hold_valid ? 1'b1 : sa_drive_valid;
assign sa_req = sa_hold_valid ? '0 : sa_drive_req;
assign commit_req_valid = sa_hold_valid ? 1'b1 : commit_drive_valid;
assign commit_req = sa_hold_valid ? '0 : commit_drive_req;

sme_sa_driver sa_driver (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .valid_o(sa_drive_valid),
    .ready_i(sa_req_ready),
    .req_o  (sa_drive_req)
);

sme_crypto_bfm crypto (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .ob_valid_i    (ob_res_valid),
    .ob_ready_i    (ob_res_ready),
    .ob_res_i      (ob_res),
    .sa_valid_i    (sa_res_valid),
    .sa_ready_o    (sa_res_ready),
    .sa_res_i      (sa_res),
    .commit_valid_o(commit_drive_valid),
    .commit_ready_i(commit_req_ready),
    .commit_o      (commit_drive_req),
    .rsp_valid_i   (commit_rsp_valid),
    .rsp_ready_o   (commit_rsp_ready),
    .rsp_i         (commit_rsp)
);

// -----------------------------------------------------------------------------
// Channel rules, in every test
// -----------------------------------------------------------------------------

typedef struct packed {
  sa_req_t         req;
  longint unsigned accept_cycle;
  int unsigned     must_see;
  sa_res_t         res;
  longint unsigned result_cycle;
  int unsigned     may_see;
} sa_check_t;

sa_check_t sa_in_flight[$];
sa_check_t sa_unverified[$];
commit_req_t commits_in_flight[$];
longint unsigned commit_accept_cycles[$];
longint unsigned sa_accepted = 0;
longint unsigned sa_results = 0;
longint unsigned sa_checked = 0;
longint unsigned sa_on_time = 0;
longint unsigned sa_overlapping = 0;
longint unsigned sa_dropped_at_reset = 0;
int unsigned sa_latency_min = '1;
int unsigned sa_latency_max = 0;
longint unsigned commits_accepted = 0;
longint unsigned commit_responses = 0;
longint unsigned commit_status_counts[8] = '{default: 0};
longint unsigned verdict_counts[8] = '{default: 0};

// Inbound numbers committed with OK, per SA, which no number may reach twice.
bit committed_numbers[sa_handle_t][logic [SeqWidth-1:0]];

// The specification does not say whether the SA channels wait for the sweep, so
// checks accepted before a STATUS read showed INIT_DONE are only counted. They
// must still find no SA.
longint unsigned sa_sweep_running_until = 0;
longint unsigned sa_accepted_in_sweep = 0;

// verdicts a test waits for, by tag
sa_res_t sa_verified[logic [TagWidth-1:0]];
bit sa_watched[logic [TagWidth-1:0]];
commit_status_e commit_verified[logic [TagWidth-1:0]];
bit commit_watched[logic [TagWidth-1:0]];

// The error tests call this one as well, so it stays outside the class.
function automatic string sa_result_text(input sa_res_t res);
  return $sformatf("%s SA %0d/%0d seq 0x%016x owner %0d/%0d", res.verdict.name(), res.sa.index,
                   res.sa.gen, res.seq, res.owner.id, res.owner.gen);
endfunction

// scoreboard
class sa_harness;
  static function automatic void sample_sa_channels();
    sa_check_t check_entry;
    commit_req_t req;
    int unsigned latency;
    string message;
    commit_status_e expected;
    longint unsigned accept_cycle;

    if ($isunknown({sa_req_ready, sa_res_valid, commit_req_ready, commit_rsp_valid})) begin
      note_error("SA or commit channel ready or valid unknown");
    end

    // checks accepted now must see every commit answered in an earlier cycle
    if (sa_req_valid && sa_req_ready === 1'b1) begin
      if (cycle < sa_sweep_running_until) sa_accepted_in_sweep++;
      check_entry = '0;
      check_entry.req = sa_req;
      check_entry.accept_cycle = cycle;
      check_entry.must_see = commit_responses;
      sa_in_flight.push_back(check_entry);
      sa_accepted++;
    end

    if (commit_rsp_valid === 1'b1 && commit_rsp_ready) begin
      commit_responses++;
      if (commits_in_flight.size() == 0) begin
        note_error($sformatf("commit response tag 0x%04x without a commit", commit_rsp.tag));
      end else begin
        req = commits_in_flight.pop_front();
        accept_cycle = commit_accept_cycles.pop_front();
        if (commit_rsp.tag !== req.tag) begin
          note_error($sformatf("commit response tag 0x%04x, expected 0x%04x", commit_rsp.tag,
                               req.tag));
        end
        commit_status_counts[commit_rsp.status]++;
        if (commit_rsp.status == COMMIT_OK) begin
          if (committed_numbers.exists(req.sa) && committed_numbers[req.sa].exists(req.seq)) begin
            note_error($sformatf("SA %0d/%0d number 0x%016x committed twice", req.sa.index,
                                 req.sa.gen, req.seq));
          end
          committed_numbers[req.sa][req.seq] = 1'b1;
        end
        if (sa_model_on) begin
          if (!ref_model::ref_sa_commit_response(req, commit_rsp.status, accept_cycle, expected, message)) begin
            note_error(message);
          end
        end
        if (commit_watched.exists(req.tag)) begin
          commit_verified[req.tag] = commit_rsp.status;
          commit_watched.delete(req.tag);
        end
      end
    end

    if (commit_req_valid && commit_req_ready === 1'b1) begin
      commits_accepted++;
      commits_in_flight.push_back(commit_req);
      commit_accept_cycles.push_back(cycle);
    end

    if (sa_res_valid === 1'b1 && sa_res_ready) begin
      sa_results++;
      if (sa_res.verdict <= VERDICT_ERROR) verdict_counts[sa_res.verdict]++;
      if (sa_in_flight.size() == 0) begin
        note_error($sformatf("SA result tag 0x%04x without a check in flight", sa_res.tag));
      end else begin
        check_entry = sa_in_flight.pop_front();
        latency = int'(cycle - check_entry.accept_cycle);
        if (sa_res.tag !== check_entry.req.tag) begin
          note_error($sformatf("SA result tag 0x%04x, expected 0x%04x", sa_res.tag,
                               check_entry.req.tag));
        end
        if (latency < LookupLatency) begin
          note_error($sformatf("SA result tag 0x%04x after %0d cycles", sa_res.tag, latency));
        end
        if (latency < sa_latency_min) sa_latency_min = latency;
        if (latency > sa_latency_max) sa_latency_max = latency;
        if (latency == LookupLatency) sa_on_time++;
        check_entry.res = sa_res;
        check_entry.result_cycle = cycle;
        check_entry.may_see = commits_accepted;
        if (sa_model_on) sa_unverified.push_back(check_entry);
        else if (sa_watched.exists(sa_res.tag)) sa_verified[sa_res.tag] = sa_res;
      end
    end else if (sa_in_flight.size() != 0 && sa_res_ready &&
                 sa_in_flight[0].accept_cycle + LookupLatency == cycle) begin
      note_error($sformatf("SA check tag 0x%04x: no result %0d cycles after acceptance with ready high",
                           sa_in_flight[0].req.tag, LookupLatency));
    end

    if (sa_in_flight.size() > ResultFifoDepth) begin
      note_error($sformatf("%0d SA checks outstanding, the result queue holds %0d",
                           sa_in_flight.size(), ResultFifoDepth));
    end
    if (commits_in_flight.size() > ResultFifoDepth) begin
      note_error($sformatf("%0d commits outstanding, the response queue holds %0d",
                           commits_in_flight.size(), ResultFifoDepth));
    end
  endfunction

  // A check is judged once every commit it may have seen is answered and every SA
  // command pushed before its result has completed.
  static function automatic void verify_sa_checks(input bit at_reset = 1'b0);
    sa_check_t check_entry;
    sa_res_t expected;
    string message;
    while (sa_unverified.size() != 0 && sa_unverified[0].may_see <= commit_responses &&
           !ref_model::ref_sa_commands_open(sa_unverified[0].result_cycle)) begin
      check_entry = sa_unverified.pop_front();
      sa_checked++;
      if (check_entry.may_see != check_entry.must_see) sa_overlapping++;
      if (!ref_model::ref_sa_check_verify(check_entry.req, check_entry.res, check_entry.must_see,
                               check_entry.may_see, check_entry.accept_cycle,
                               check_entry.result_cycle, expected, message)) begin
        note_error({message, $sformatf(" (accepted in cycle %0d)", check_entry.accept_cycle)});
      end
      if (sa_watched.exists(check_entry.req.tag)) begin
        sa_verified[check_entry.req.tag] = check_entry.res;
        sa_watched.delete(check_entry.req.tag);
      end
    end
  endfunction

  // The reset loses every check and commit in flight. Checks already answered are
  // judged where the model can still tell, the rest are dropped and counted.
  static function automatic void sa_scoreboard_reset();
    verify_sa_checks();
    sa_dropped_at_reset += sa_in_flight.size() + sa_unverified.size();
    sa_in_flight.delete();
    sa_unverified.delete();
    commits_in_flight.delete();
    commit_accept_cycles.delete();
    commits_accepted = 0;
    commit_responses = 0;
    committed_numbers.delete();
    sa_watched.delete();
    commit_watched.delete();
  endfunction
endclass

always @(negedge clk) begin
  ref_model::ref_sa_clock(cycle);
  if (!rst_n) begin
    if (sa_res_valid === 1'b1 || commit_rsp_valid === 1'b1) note_error("SA or commit response valid in reset");
    if (sa_req_ready === 1'b1 || commit_req_ready === 1'b1) note_error("SA or commit request ready in reset");
  end else begin
    sa_harness::sample_sa_channels();
  end
  if (sa_model_on) sa_harness::verify_sa_checks();
end

// Tests of other areas leave the SA side to this file, so their resets clear it here.
always @(negedge rst_n) begin
  if (!sa_model_on) sa_harness::sa_scoreboard_reset();
end

`include "sa/sa_dispatch.svh"
