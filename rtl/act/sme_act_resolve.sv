// Classification result from the best hit, the lookup context and its action row
//
// The copy of the lookup's own epoch decides. Any uncorrectable word on the way, or a hit whose
// copy is absent, gives discard with REASON_ECC, because an absent copy under a hit means the
// tables disagree and we fail closed. A row that was not needed (no hit) is ignored.
module sme_act_resolve
  import sme_pkg::*;
(
    input  logic                            found_i,
    input  logic        [PolicyIdWidth-1:0] policy_id_i,
    input  lookup_ctx_t                     ctx_i,
    // a lookup reads only its own copy, and the repair marks belong to maintenance
    /* verilator lint_off UNUSEDSIGNAL */
    input  action_row_t                     row_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            row_uncorrectable_i,
    output sel_res_t                        res_o,
    output logic                            matched_o
);

  action_copy_t copy;
  logic         fail_closed;
  logic         owner_differs;

  assign copy = row_i.copy[ctx_i.epoch];
  assign fail_closed = ctx_i.ecc_error || (found_i && (row_uncorrectable_i || !copy.present));
  assign owner_differs = ctx_i.owner != {policy_id_i, copy.gen};

  always_comb begin
    res_o     = '0;
    res_o.tag = ctx_i.tag;

    if (fail_closed) begin
      res_o.action = ACTION_DISCARD;
      res_o.reason = REASON_ECC;
    end else if (!found_i) begin
      res_o.action = ACTION_DISCARD;
      res_o.reason = REASON_NO_MATCH;
    end else begin
      res_o.matched = 1'b1;
      res_o.policy  = '{id: policy_id_i, gen: copy.gen};
      res_o.action  = copy.action;
      res_o.reason  = REASON_MATCH;

      // Inbound inner-selector check
      if (ctx_i.dir == DIR_IN) begin
        if (ctx_i.owner_valid && (owner_differs || copy.action != ACTION_PROTECT)) begin
          res_o.action = ACTION_DISCARD;
          res_o.reason = REASON_IB_MISMATCH;
        end else if (!ctx_i.owner_valid && copy.action == ACTION_PROTECT) begin
          res_o.action = ACTION_DISCARD;
          res_o.reason = REASON_IB_CLEAR;
        end
      end

      if (res_o.action == ACTION_PROTECT) begin
        res_o.sa = copy.sa;
      end
    end
  end

  assign matched_o = res_o.matched;

  // The packet length is for the counters only
  logic unused_length;
  assign unused_length = ^ctx_i.length;

endmodule
