// Accept cycles and limit events by SA, for the err_edge tests

longint unsigned edge_commit_accepts[logic [TagWidth-1:0]];

always @(negedge clk) begin
  if (rst_n && commit_req_valid && commit_req_ready === 1'b1) edge_commit_accepts[commit_req.tag] = cycle;
end

// Limit events at the event merge while merge_watch is set: offered (granted), taken
// into the queue, and given way to an error log event, each by SA handle.
int unsigned edge_offered[logic [31:0]];
int unsigned edge_taken[logic [31:0]];
int unsigned edge_gave_way[logic [31:0]];

function automatic void edge_reset();
  edge_offered.delete();
  edge_taken.delete();
  edge_gave_way.delete();
endfunction

always @(negedge clk) begin
  if (rst_n && merge_watch) begin
    evt_t sa_event;
    sa_event = dut.u_csr.u_evt_merge.limit_evt_i;
    if (dut.u_csr.u_evt_merge.limit_valid_i && !dut.u_csr.u_evt_merge.log_turn_q) begin
      edge_offered[sa_event.data[0]] = edge_offered.exists(sa_event.data[0]) ? edge_offered[sa_event.data[0]] + 1 : 1;
      if (dut.u_csr.u_evq.evt_taken) begin
        edge_taken[sa_event.data[0]] = edge_taken.exists(sa_event.data[0]) ? edge_taken[sa_event.data[0]] + 1 : 1;
      end
    end
    if (dut.u_csr.u_evt_merge.limit_valid_i && dut.u_csr.u_evt_merge.log_turn_q) begin
      edge_gave_way[sa_event.data[0]] = edge_gave_way.exists(sa_event.data[0]) ?
          edge_gave_way[sa_event.data[0]] + 1 : 1;
    end
  end
end
