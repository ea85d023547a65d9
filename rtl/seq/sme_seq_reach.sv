// Limit compares of the compute stage
//
// The counts and number an op would leave are compared with bounds that sme_life worked out a
// stage earlier from the SA's limits and the op, so each compare is a plain magnitude compare on
// the forwarded row. The flags stay combinational, because the next op on the same SA computes
// from this op's row in the next cycle and must already see the stop.
module sme_seq_reach
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_seq_pkg::*;
(
    input  upd_op_t    op_i,
    input  sa_state_t  state_i,
    input  sa_bounds_t bounds_i,
    output logic       soft_reach_o,
    output logic       hard_reach_o
);

  function automatic logic reaches(logic [63:0] value, limit_bound_t bound);
    return bound.on && value >= bound.value;
  endfunction

  // The top of an inbound SA moves to the commit's number when that is higher, so the new top
  // reaches a bound when either does.
  function automatic logic any_reach(limit_bounds_t bounds, logic [CountWidth-1:0] packets,
                                     logic [CountWidth-1:0] bytes, logic [SeqWidth-1:0] seq,
                                     logic commit, logic [SeqWidth-1:0] commit_seq);
    return reaches(packets, bounds.packets) || reaches(bytes, bounds.bytes) ||
        reaches(seq, bounds.seq) || (commit && reaches(commit_seq, bounds.seq));
  endfunction

  logic commit;

  assign commit = op_i.kind == UPD_COMMIT;
  assign soft_reach_o = any_reach(
      bounds_i.soft_bounds, state_i.packets, state_i.bytes, state_i.seq, commit, op_i.seq
  );
  assign hard_reach_o = any_reach(
      bounds_i.hard_bounds, state_i.packets, state_i.bytes, state_i.seq, commit, op_i.seq
  );

endmodule
