// Result path of sme_act, from the tree output to the result ports, for the proof flow
module sme_formal_act
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_ecc_pkg::*;
#(
    parameter bit CheckResults = 1'b0
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        best_valid_i,
    input best_t       best_i,
    input lookup_ctx_t best_ctx_i,
    input logic        ob_res_ready_i,
    input logic        ib_res_ready_i,
    input alloc_rsp_t  alloc_rsp_i,
    input logic        act_req_valid_i,
    input act_req_t    act_req_i,
    input logic        pick_i
);

  localparam int unsigned RowWidth = $clog2(NumPolicies);
  localparam int unsigned RowDataWidth = $bits(action_row_t);
  localparam int unsigned RowCodeWidth = RowDataWidth + secded_parity_width(RowDataWidth);
  localparam int unsigned CountWidth = $clog2(ResultFifoDepth + 1);

  // Cycles after the tree output
  localparam int unsigned ReadAge = ActionReadStage - BestStage;
  localparam int unsigned CheckAge = ReadAge + 2;
  localparam int unsigned AllocAge = AllocStage - BestStage;
  localparam int unsigned AnswerAge = AllocAge + AllocLatency;
  localparam int unsigned PushAge = LookupLatency - 1 - BestStage;
  localparam int unsigned PortAge = PushAge + 1;
  localparam int unsigned AgeWidth = $clog2(PortAge + 1);

  logic                             init_done;
  logic                             ob_res_valid;
  sel_res_t                         ob_res;
  logic                             ib_res_valid;
  sel_res_t                         ib_res;
  logic                             ob_credit;
  logic                             ib_credit;
  logic                             alloc_ask_valid;
  alloc_req_t                       alloc_ask;
  logic                             alloc_valid;
  alloc_req_t                       alloc;
  logic                             alloc_rsp_valid;
  logic                             act_req_ready;
  logic                             act_rsp_valid;
  act_rsp_t                         act_rsp;
  logic                             err_valid;
  table_e                           err_table;
  logic       [               31:0] err_address;
  logic       [ReportDropWidth-1:0] err_drop_count;

  sme_act u_act (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_done_o      (init_done),
      .best_valid_i     (best_valid_i),
      .best_i           (best_i),
      .best_ctx_i       (best_ctx_i),
      .ob_res_valid_o   (ob_res_valid),
      .ob_res_ready_i   (ob_res_ready_i),
      .ob_res_o         (ob_res),
      .ib_res_valid_o   (ib_res_valid),
      .ib_res_ready_i   (ib_res_ready_i),
      .ib_res_o         (ib_res),
      .ob_credit_o      (ob_credit),
      .ib_credit_o      (ib_credit),
      .alloc_ask_valid_o(alloc_ask_valid),
      .alloc_ask_o      (alloc_ask),
      .alloc_valid_o    (alloc_valid),
      .alloc_o          (alloc),
      .alloc_rsp_valid_i(alloc_rsp_valid),
      .alloc_rsp_i      (alloc_rsp_i),
      .act_req_valid_i  (act_req_valid_i),
      .act_req_ready_o  (act_req_ready),
      .act_req_i        (act_req_i),
      .act_rsp_valid_o  (act_rsp_valid),
      .act_rsp_o        (act_rsp),
      .err_valid_o      (err_valid),
      .err_table_o      (err_table),
      .err_address_o    (err_address),
      .err_drop_count_o (err_drop_count)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // Lookups start after the sweep, and name a row of the table
  always_comb begin
    assume (!best_valid_i || init_done);
    assume (!(best_valid_i && best_i.found) || 32'(best_i.policy_id) < NumPolicies);
  end

  // The update pipeline answers every allocation AllocLatency cycles later
  logic [AllocLatency-1:0] alloc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) alloc_q <= '0;
    else alloc_q <= {alloc_q[AllocLatency-2:0], alloc_valid};
  end

  assign alloc_rsp_valid = alloc_q[AllocLatency-1];

  // Inside the unit
  logic                      ob_push;
  logic                      ib_push;
  sel_res_t                  ob_push_data;
  sel_res_t                  ib_push_data;
  logic                      ob_push_ready;
  logic                      ib_push_ready;
  logic     [CountWidth-1:0] ob_count;
  logic     [CountWidth-1:0] ib_count;

  assign ob_push       = u_act.ob_push;
  assign ib_push       = u_act.ib_push;
  assign ob_push_data  = u_act.u_ob_fifo.push_data_i;
  assign ib_push_data  = u_act.u_ib_fifo.push_data_i;
  assign ob_push_ready = u_act.ob_push_ready;
  assign ib_push_ready = u_act.ib_push_ready;
  assign ob_count      = u_act.ob_count;
  assign ib_count      = u_act.ib_count;

  // Lookups in flight between the tree output and the push, per channel
  logic [PushAge-1:0] ob_due_q;
  logic [PushAge-1:0] ib_due_q;
  logic               ob_best;
  logic               ib_best;

  assign ob_best = best_valid_i && best_ctx_i.dir == DIR_OUT;
  assign ib_best = best_valid_i && best_ctx_i.dir == DIR_IN;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ob_due_q <= '0;
      ib_due_q <= '0;
    end else begin
      ob_due_q <= {ob_due_q[PushAge-2:0], ob_best};
      ib_due_q <= {ib_due_q[PushAge-2:0], ib_best};
    end
  end

  // One lookup picked at random is followed from the tree output to the port
  logic                       tracking_q;
  logic        [AgeWidth-1:0] age_q;
  best_t                      tracked_best_q;
  lookup_ctx_t                tracked_ctx_q;
  logic                       tracked_push;
  logic                       tracked_port;

  assign tracked_push = tracking_q && 32'(age_q) == PushAge;
  assign tracked_port = tracking_q && 32'(age_q) == PortAge;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      age_q      <= '0;
    end else if (!tracking_q) begin
      if (best_valid_i && pick_i) begin
        tracking_q <= 1'b1;
        age_q      <= AgeWidth'(1);
      end
    end else if (tracked_port) begin
      tracking_q <= 1'b0;
    end else begin
      age_q <= age_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!tracking_q && best_valid_i && pick_i) begin
      tracked_best_q <= best_i;
      tracked_ctx_q  <= best_ctx_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!tracking_q || (age_q != '0 && 32'(age_q) <= PortAge));
    end
  end

  if (!CheckResults) begin : g_order
    // Results held in each queue
    logic [CountWidth:0] ob_held_q;
    logic [CountWidth:0] ib_held_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ob_held_q <= '0;
        ib_held_q <= '0;
      end else begin
        ob_held_q <= ob_held_q + (CountWidth + 1)'(ob_push && ob_push_ready) -
                     (CountWidth + 1)'(ob_credit);
        ib_held_q <= ib_held_q + (CountWidth + 1)'(ib_push && ib_push_ready) -
                     (CountWidth + 1)'(ib_credit);
      end
    end

    // Channel credits of the wheel. We take the credit at the tree output instead of at
    // acceptance, BestStage cycles earlier, which only lets more lookups through.
    logic [CountWidth:0] ob_in_flight;
    logic [CountWidth:0] ib_in_flight;

    always_comb begin
      ob_in_flight = '0;
      ib_in_flight = '0;
      for (int unsigned stage = 0; stage < PushAge; stage++) begin
        ob_in_flight = ob_in_flight + (CountWidth + 1)'(ob_due_q[stage]);
        ib_in_flight = ib_in_flight + (CountWidth + 1)'(ib_due_q[stage]);
      end
      assume (!ob_best || 32'(ob_held_q) + 32'(ob_in_flight) < ResultFifoDepth);
      assume (!ib_best || 32'(ib_held_q) + 32'(ib_in_flight) < ResultFifoDepth);
    end

    // The tracked lookup's queue at its push
    logic tracked_empty_q;

    always_ff @(posedge clk_i) begin
      if (tracked_push) begin
        tracked_empty_q <= tracked_ctx_q.dir == DIR_OUT ? ob_held_q == '0 : ib_held_q == '0;
      end
    end

    // Properties
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        // each channel pushes exactly its own lookups, PushAge cycles after the tree output,
        // and never into a full queue
        assert (ob_push == ob_due_q[PushAge-1]);
        assert (ib_push == ib_due_q[PushAge-1]);
        assert (!ob_push || (ob_push_ready && 32'(ob_held_q) < ResultFifoDepth));
        assert (!ib_push || (ib_push_ready && 32'(ib_held_q) < ResultFifoDepth));

        // into an empty queue, the result is at the port in the next cycle
        if (tracked_port && tracked_empty_q) begin
          if (tracked_ctx_q.dir == DIR_OUT)
            assert (ob_res_valid && ob_res.tag == tracked_ctx_q.tag);
            else assert (ib_res_valid && ib_res.tag == tracked_ctx_q.tag);
        end

        // queue counts, for the induction
        assert (CountWidth'(ob_held_q) == ob_count && 32'(ob_held_q) <= ResultFifoDepth);
        assert (CountWidth'(ib_held_q) == ib_count && 32'(ib_held_q) <= ResultFifoDepth);
        assert (u_act.u_ob_fifo.full_q == (32'(ob_count) == ResultFifoDepth));
        assert (u_act.u_ib_fifo.full_q == (32'(ib_count) == ResultFifoDepth));
        assert (ob_res_valid == (ob_count != '0));
        assert (ib_res_valid == (ib_count != '0));
        assert (u_act.u_ob_fifo.body_count_q == ob_count - CountWidth'(ob_res_valid));
        assert (u_act.u_ib_fifo.body_count_q == ib_count - CountWidth'(ib_res_valid));
      end
    end
  end else begin : g_results
    logic        [RowCodeWidth-1:0] word;
    logic        [RowCodeWidth-1:0] tracked_word_q;
    action_row_t                    tracked_row_q;
    logic                           tracked_bad_q;
    alloc_rsp_t                     tracked_answer_q;

    // We take the word from the RAM array at the lookup's action read, and its decoded row from
    // the unit's own decoder at the check stage once that stage is shown to hold the same word.
    // The codec is not what this proof is about.
    assign word = u_act.u_action_ram.g_array.mem_q[RowWidth'(tracked_best_q.policy_id)];

    always_ff @(posedge clk_i) begin
      if (tracking_q && 32'(age_q) == ReadAge) begin
        tracked_word_q <= word;
      end
      if (tracking_q && 32'(age_q) == CheckAge) begin
        tracked_row_q <= u_act.check_row;
        tracked_bad_q <= u_act.check_bad;
      end
      if (tracking_q && 32'(age_q) == AnswerAge) begin
        tracked_answer_q <= alloc_rsp_i;
      end
    end

    // Expected result, from the result rules of the specification
    action_copy_t copy;
    logic         protect_out;
    sel_res_t     expected;
    logic         hit;

    assign hit  = tracking_q && tracked_best_q.found;

    assign copy = tracked_row_q.copy[tracked_ctx_q.epoch];

    always_comb begin
      expected     = '0;
      expected.tag = tracked_ctx_q.tag;
      protect_out  = 1'b0;
      if (tracked_ctx_q.ecc_error || (tracked_best_q.found && (tracked_bad_q || !copy.present))) begin
        expected.action = ACTION_DISCARD;
        expected.reason = REASON_ECC;
      end else if (!tracked_best_q.found) begin
        expected.action = ACTION_DISCARD;
        expected.reason = REASON_NO_MATCH;
      end else begin
        expected.matched = 1'b1;
        expected.policy  = '{id: tracked_best_q.policy_id, gen: copy.gen};
        if (tracked_ctx_q.dir == DIR_IN && tracked_ctx_q.owner_valid &&
            (tracked_ctx_q.owner != expected.policy || copy.action != ACTION_PROTECT)) begin
          expected.action = ACTION_DISCARD;
          expected.reason = REASON_IB_MISMATCH;
        end else if (tracked_ctx_q.dir == DIR_IN && !tracked_ctx_q.owner_valid &&
                     copy.action == ACTION_PROTECT) begin
          expected.action = ACTION_DISCARD;
          expected.reason = REASON_IB_CLEAR;
        end else begin
          expected.action = copy.action;
          expected.reason = REASON_MATCH;
          if (copy.action == ACTION_PROTECT) begin
            expected.sa = copy.sa;
            protect_out = tracked_ctx_q.dir == DIR_OUT;
          end
        end
      end

      // outbound protect takes the update pipeline's answer
      if (protect_out) begin
        unique case (tracked_answer_q.status)
          ALLOC_OK: expected.seq = tracked_answer_q.seq;
          ALLOC_STOPPED: begin
            expected.action = ACTION_DISCARD;
            expected.reason = REASON_SA_STOPPED;
          end
          ALLOC_STALE: begin
            expected.action = ACTION_DISCARD;
            expected.reason = REASON_SA_STALE;
          end
          default: begin
            expected.action = ACTION_DISCARD;
            expected.reason = REASON_SA_ERROR;
          end
        endcase
      end
    end

    // Properties
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        // the hit's own row is read, and reaches the check stage unchanged
        if (hit && 32'(age_q) == ReadAge) begin
          assert (u_act.action_req && !u_act.action_we &&
                  u_act.action_addr == RowWidth'(tracked_best_q.policy_id));
        end
        if (hit && 32'(age_q) == ReadAge + 1) begin
          assert (u_act.action_rcode == tracked_word_q);
        end
        if (hit && 32'(age_q) == CheckAge) begin
          assert (u_act.check_code_q == tracked_word_q);
        end

        // allocations only for outbound protect results at AllocStage
        assert (!alloc_valid || ob_due_q[AllocAge-1]);
        if (tracking_q && 32'(age_q) == AllocAge) begin
          assert (alloc_valid == protect_out);
          assert (!protect_out || (alloc.sa == copy.sa && alloc.length == tracked_ctx_q.length));
        end

        // the pushed result is the tracked lookup's own
        if (tracked_push) begin
          assert ((tracked_ctx_q.dir == DIR_OUT ? ob_push_data : ib_push_data) == expected);
        end
      end
    end
  end

endmodule
