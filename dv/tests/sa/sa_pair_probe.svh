// Compute stage watcher of the sa_pair tests

always @(negedge clk) begin
  if (rst_n) begin
    sme_seq_pkg::upd_op_t op;
    int kind;
    int unsigned row;
    longint unsigned distance;
    op = dut.u_seq.u_update.u_formal_seq_sva.compute_q;
    if (op.valid) begin
      kind = pair_class(op.kind.name());
      row = int'(op.index);
      if (kind == PairScrub) begin
        pair_scrub_row = row;
        pair_scrub_cycle = cycle;
        pair_scrubs++;
      end
      if (pair_watch) begin
        if (kind < 0) begin
          pair_other_kinds[op.kind.name()] = pair_other_kinds.exists(op.kind.name()) ?
              pair_other_kinds[op.kind.name()] + 1 : 1;
        end else begin
          if (pair_last.exists(row)) begin
            for (int older = 0; older < PairClasses; older++) begin
              if (pair_last[row][older] == 0) continue;
              distance = cycle - pair_last[row][older];
              if (distance >= 1 && distance <= PairDistances) pair_hits[older][kind][distance]++;
            end
          end else begin
            for (int older = 0; older < PairClasses; older++) pair_last[row][older] = 0;
          end
          pair_last[row][kind] = cycle;
        end
      end
    end
  end
end
