// Event stream of evq_event_stream: the error log's event output forced, and the queue's
// handshakes watched

initial begin
  wait (stream_force);
  force dut.u_ecc_log.evt_valid_o = stream_on;
  force dut.u_ecc_log.evt_o = stream_event;
end

// Handshakes at the queue, sampled before the edge that takes them. Entries taken are kept
// in the order the specification gives (a completion ahead of an event of the same cycle),
// bit 32 set for an event, with the event's ordinal or the completion's tag below.
always @(negedge clk) begin
  if (stream_watch && rst_n) begin
    automatic bit cpl_valid = dut.u_csr.u_evq.cpl_valid_i;
    automatic bit cpl_taken = dut.u_csr.u_evq.cpl_taken_o;
    automatic bit evt_valid = dut.u_csr.u_evq.evt_valid_i;
    automatic bit evt_taken = dut.u_csr.u_evq.evt_taken;
    automatic bit evt_dropped = dut.u_csr.u_evq.evt_dropped_o;
    automatic bit popped = dut.u_csr.u_evq.pop_i && dut.u_csr.u_evq.head_valid_o;

    if (cpl_valid && !cpl_taken && stream_held < EvqDepth) stream_wait++;
    else stream_wait = 0;
    if (stream_wait > stream_wait_max) stream_wait_max = stream_wait;

    if (cpl_taken) stream_taken.push_back({1'b0, 16'h0, dut.u_csr.u_evq.cpl_i.tag});
    if (evt_valid) begin
      stream_offered++;
      if (evt_taken) stream_taken.push_back({1'b1, dut.u_csr.u_evq.evt_i.data[1]});
      if (evt_dropped) stream_dropped++;
      if (evt_dropped && stream_held + 32'(cpl_taken) < EvqDatapathLimit) stream_drops_with_room++;
      if (cpl_taken && stream_held < EvqDatapathLimit) stream_meetings++;
    end
    stream_held = stream_held + 32'(cpl_taken) + 32'(evt_taken) - 32'(popped);
  end
end
