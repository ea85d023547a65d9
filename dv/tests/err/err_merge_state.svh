// Events at the event merge and the error log, watched by the err_merge tests

// A limit event that gives way to an error log event is raised again within this many cycles
localparam int unsigned MergeRaiseBound = 37;
// and an error log event that meets a limit event waits at most this many
localparam int unsigned MergeLogWaitBound = 1;

typedef struct packed {
  event_e          kind;
  logic [31:0]     handle;
  longint unsigned cycle;
} merge_lost_t;

bit merge_watch = 1'b0;
bit merge_trace = $test$plusargs("merge_trace");

longint unsigned merge_met;
longint unsigned merge_sa_grants;
longint unsigned merge_sa_lost;
longint unsigned merge_sa_drops;
longint unsigned merge_log_grants;
longint unsigned merge_log_drops;
longint unsigned merge_taken;
longint unsigned merge_log_wait;
longint unsigned merge_log_wait_longest;
longint unsigned merge_raise_longest;
longint unsigned merge_raise_late;
longint unsigned merge_clears;
longint unsigned merge_clear_hazards;
longint unsigned merge_fill_cycle;
longint unsigned merge_clear_cycle;
longint unsigned merge_sa_first_cycle;
merge_lost_t merge_lost[$];
int unsigned merge_made[logic [35:0]];
longint unsigned merge_made_cycle[logic [35:0]];
int unsigned merge_made_source[logic [35:0]];
// the error log's sources, lookups first and the bank scrubber second
localparam int unsigned MergeSources = 5;
localparam int unsigned ScrubSource = 1;
evt_t merge_log_events[$];
longint unsigned merge_log_cycles[$];

function automatic void merge_reset();
  merge_met = 0;
  merge_sa_grants = 0;
  merge_sa_lost = 0;
  merge_sa_drops = 0;
  merge_log_grants = 0;
  merge_log_drops = 0;
  merge_taken = 0;
  merge_log_wait = 0;
  merge_log_wait_longest = 0;
  merge_raise_longest = 0;
  merge_raise_late = 0;
  merge_clears = 0;
  merge_clear_hazards = 0;
  merge_fill_cycle = 0;
  merge_clear_cycle = 0;
  merge_sa_first_cycle = 0;
  merge_lost.delete();
  merge_log_events.delete();
  merge_log_cycles.delete();
  merge_made.delete();
  merge_made_cycle.delete();
  merge_made_source.delete();
endfunction

// A lost limit event counts as raised again when the SA side next posts the same event of
// the same SA, whether or not it wins that round.
always @(negedge clk) begin
  if (rst_n && merge_watch) begin
    logic [1:0] valid;
    logic [1:0] grant;
    logic [1:0] lost;
    logic taken;
    evt_t sa_event;
    longint unsigned delay;
    logic [35:0] site;
    valid = {dut.u_csr.u_evt_merge.log_valid_i, dut.u_csr.u_evt_merge.limit_valid_i};
    grant = {dut.u_csr.u_evt_merge.log_goes,
             dut.u_csr.u_evt_merge.limit_valid_i && !dut.u_csr.u_evt_merge.log_turn_q};
    lost = valid & ~grant;
    taken = dut.u_csr.u_evq.evt_taken;
    sa_event = dut.u_csr.u_evt_merge.limit_evt_i;

    if (merge_trace && valid != '0) begin
      $display("cycle %0d: merge valid %b grant %b lost %b taken %b, limit event %s of 0x%08x", cycle, valid,
               grant, lost, taken, sa_event.kind.name(), sa_event.data[0]);
    end
    if (valid == 2'b11) merge_met++;
    if (valid[0]) begin
      if (merge_sa_first_cycle == 0) merge_sa_first_cycle = cycle;
      for (int k = 0; k < merge_lost.size(); k++) begin
        if (merge_lost[k].kind == sa_event.kind && merge_lost[k].handle == sa_event.data[0]) begin
          delay = cycle - merge_lost[k].cycle;
          if (delay > merge_raise_longest) merge_raise_longest = delay;
          if (delay > MergeRaiseBound) merge_raise_late++;
          merge_lost.delete(k);
          break;
        end
      end
    end
    if (lost[0]) begin
      merge_sa_lost++;
      merge_lost.push_back('{kind: sa_event.kind, handle: sa_event.data[0], cycle: cycle});
    end
    if (grant[0]) begin
      merge_sa_grants++;
      if (!taken) merge_sa_drops++;
    end
    if (grant[1]) begin
      merge_log_grants++;
      if (!taken) merge_log_drops++;
      merge_log_events.push_back(dut.u_csr.u_evt_merge.log_evt_i);
      merge_log_cycles.push_back(cycle);
      if (merge_log_wait > merge_log_wait_longest) merge_log_wait_longest = merge_log_wait;
      merge_log_wait = 0;
    end else if (valid[1]) begin
      merge_log_wait++;
    end
    if (taken) merge_taken++;

    // entries made, by table and address
    if (dut.u_ecc_log.fill != '0) merge_fill_cycle = cycle;
    for (int entry = 0; entry < 16; entry++) begin
      if (dut.u_ecc_log.fill[entry]) begin
        site = {4'(dut.u_ecc_log.fill_site[entry].table_id), dut.u_ecc_log.fill_site[entry].address};
        merge_made[site] = merge_made.exists(site) ? merge_made[site] + 1 : 1;
        merge_made_cycle[site] = cycle;
      end
    end
    // the source of each entry made, by the log's priority order of sources
    for (int source = 0; source < MergeSources; source++) begin
      if (dut.u_ecc_log.allocated[source]) begin
        merge_made_source[{4'(dut.u_ecc_log.cmp_site_q[source].table_id), dut.u_ecc_log.cmp_site_q[source].address}] =
            source;
      end
    end
    if (dut.log_clear) begin
      merge_clears++;
      merge_clear_cycle = cycle;
      if (dut.log_evt_valid && !dut.u_csr.u_evt_merge.log_goes) merge_clear_hazards++;
    end
  end
end

// -----------------------------------------------------------------------------
// Limit operations of err_merge_raise
// -----------------------------------------------------------------------------

// An operation owes further events from the cycle its SA_SOFT_LIMIT is queued until its
// SA_HARD_LIMIT is, and an SA_SOFT_LIMIT that gave way waits like a further event until it
// is queued. Up to this many operations wait at a time, and each one ahead adds
// MergeWaitAhead cycles to the bound of the next.
localparam int unsigned MergeWaitingOps = 8;
localparam int unsigned MergeWaitAhead = 32;

typedef struct {
  longint unsigned answered;
  longint unsigned soft_queued;
  longint unsigned hard_queued;
  int unsigned     soft_lost;
  int unsigned     hard_lost;
  int unsigned     ahead;
  int unsigned     lost_others;
} raise_op_t;

typedef struct {
  event_e          kind;
  logic [31:0]     handle;
  longint unsigned cycle;
  int unsigned     waiting;
  int unsigned     others;
  longint unsigned raised;
} raise_lost_t;

bit raise_watch = 1'b0;
raise_op_t raise_ops[logic [31:0]];
logic [31:0] raise_tags[logic [TagWidth-1:0]];
raise_lost_t raise_lost[$];
longint unsigned raise_commit_gaps = 0;

function automatic int unsigned raise_waiting();
  int unsigned count = 0;
  foreach (raise_ops[handle]) begin
    if ((raise_ops[handle].soft_queued != 0 && raise_ops[handle].hard_queued == 0) ||
        (raise_ops[handle].soft_lost != 0 && raise_ops[handle].soft_queued == 0)) begin
      count++;
    end
  end
  return count;
endfunction

always @(negedge clk) begin
  if (rst_n && raise_watch) begin
    logic [1:0] valid;
    logic [1:0] grant;
    logic [1:0] lost;
    logic taken;
    evt_t sa_event;
    logic [31:0] handle;
    int unsigned waiting;
    valid = {dut.u_csr.u_evt_merge.log_valid_i, dut.u_csr.u_evt_merge.limit_valid_i};
    grant = {dut.u_csr.u_evt_merge.log_goes,
             dut.u_csr.u_evt_merge.limit_valid_i && !dut.u_csr.u_evt_merge.log_turn_q};
    lost = valid & ~grant;
    taken = dut.u_csr.u_evq.evt_taken;
    sa_event = dut.u_csr.u_evt_merge.limit_evt_i;
    handle = sa_event.data[0];

    if (commit_req_valid !== 1'b1) raise_commit_gaps++;
    if (commit_rsp_valid === 1'b1 && commit_rsp_ready && raise_tags.exists(commit_rsp.tag)) begin
      if (raise_ops[raise_tags[commit_rsp.tag]].answered == 0) raise_ops[raise_tags[commit_rsp.tag]].answered = cycle;
    end

    if (valid[0] && raise_ops.exists(handle)) begin
      foreach (raise_lost[k]) begin
        if (raise_lost[k].raised == 0 && raise_lost[k].kind == sa_event.kind && raise_lost[k].handle == handle &&
            raise_lost[k].cycle < cycle) begin
          raise_lost[k].raised = cycle;
        end
      end
    end
    if (lost[0] && raise_ops.exists(handle)) begin
      waiting = raise_waiting();
      raise_lost.push_back('{kind: sa_event.kind, handle: handle, cycle: cycle, waiting: waiting,
                             others: sa_event.kind == EVENT_SA_HARD_LIMIT && waiting != 0 ? waiting - 1 : waiting,
                             raised: 0});
      if (sa_event.kind == EVENT_SA_SOFT_LIMIT && raise_ops[handle].soft_lost == 0) raise_ops[handle].lost_others = waiting;
      if (sa_event.kind == EVENT_SA_SOFT_LIMIT) raise_ops[handle].soft_lost++;
      else raise_ops[handle].hard_lost++;
      if (merge_trace) $display("cycle %0d: limit event %s of 0x%08x gave way, %0d operations waiting", cycle,
                                sa_event.kind.name(), handle, waiting);
    end
    if (grant[0] && taken && raise_ops.exists(handle)) begin
      if (sa_event.kind == EVENT_SA_SOFT_LIMIT && raise_ops[handle].soft_queued == 0) begin
        raise_ops[handle].ahead = raise_waiting();
        raise_ops[handle].soft_queued = cycle;
      end
      if (sa_event.kind == EVENT_SA_HARD_LIMIT && raise_ops[handle].hard_queued == 0) begin
        raise_ops[handle].hard_queued = cycle;
      end
    end
  end
end

// The commit stream of err_merge_raise runs while this is set. It sits at area scope
// because a loop forked with join_none does not see a later write to a local variable.
bit raise_stream_on = 1'b0;
