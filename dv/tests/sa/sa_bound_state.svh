// Commit stream and result cycles watched by the event bound test

bit bound_watch = 1'b0;
longint unsigned bound_commit_gaps = 0;
longint unsigned bound_result_cycle[logic [TagWidth-1:0]];

always @(posedge clk) begin
  if (rst_n && bound_watch && commit_req_valid !== 1'b1) bound_commit_gaps++;
end

always @(negedge clk) begin
  if (rst_n && bound_watch && ob_res_valid === 1'b1 && ob_res_ready) bound_result_cycle[ob_res.tag] = cycle;
end
