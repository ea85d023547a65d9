// Policy actions, counters and result queues
//
// A best hit reads its policy's action and counter rows, is resolved against its own epoch and
// leaves through the result FIFO of its channel 24 cycles after the lookup was accepted, with the
// sequence number of an outbound protect result merged in on the way. Maintenance ops and the
// scrubber take the cycles without a lookup, and every uncorrectable word found is reported.
`include "sme_assert.svh"

module sme_act
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_ecc_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // best hit, at BestStage
    input logic        best_valid_i,
    input best_t       best_i,
    input lookup_ctx_t best_ctx_i,

    // results
    output logic     ob_res_valid_o,
    input  logic     ob_res_ready_i,
    output sel_res_t ob_res_o,
    output logic     ib_res_valid_o,
    input  logic     ib_res_ready_i,
    output sel_res_t ib_res_o,
    output logic     ob_credit_o,
    output logic     ib_credit_o,

    // outbound sequence numbers
    output logic       alloc_ask_valid_o,
    output alloc_req_t alloc_ask_o,
    output logic       alloc_valid_o,
    output alloc_req_t alloc_o,
    input  logic       alloc_rsp_valid_i,
    input  alloc_rsp_t alloc_rsp_i,

    // maintenance
    input  logic     act_req_valid_i,
    output logic     act_req_ready_o,
    input  act_req_t act_req_i,
    output logic     act_rsp_valid_o,
    output act_rsp_t act_rsp_o,

    // uncorrectable words found, for the error log
    output logic        err_valid_o,
    output table_e      err_table_o,
    output logic [31:0] err_address_o,
    output logic [ReportDropWidth-1:0] err_drop_count_o
);

  localparam int unsigned RowWidth = $clog2(NumPolicies);
  localparam int unsigned RowDataWidth = $bits(action_row_t);
  localparam int unsigned RowCodeWidth = RowDataWidth + secded_parity_width(RowDataWidth);
  localparam int unsigned ResolveStage = ActionReadStage + 3;
  localparam int unsigned PushStage = LookupLatency - 1;
  localparam int unsigned ResultDelay = PushStage - ResolveStage;
  localparam int unsigned FifoCountWidth = $clog2(ResultFifoDepth + 1);
  localparam int unsigned MergeIndex = AllocStage + AllocLatency - ResolveStage - 1;
  localparam logic [RowCodeWidth-1:0] ActionPoison = RowCodeWidth'(secded_poison(RowDataWidth));
  localparam int unsigned Finders = 3;
  localparam int unsigned FindAction = 0;
  localparam int unsigned FindCounter = 1;
  localparam int unsigned FindMaint = 2;

  if (ActionReadStage != BestStage + 1 || ResultDelay < 1 || AllocStage != ResolveStage + 1 ||
      MergeIndex + 1 > ResultDelay - 1) begin : g_timing_check
    $error("sme_act: stage plan does not fit the lookup latency");
  end

  typedef struct packed {
    logic                     found;
    logic [PolicyIdWidth-1:0] policy_id;
    lookup_ctx_t              ctx;
  } lookup_t;

  typedef struct packed {
    dir_e     dir;
    logic     alloc;
    sel_res_t res;
  } result_t;

  // ---------------------------------------------------------------------------
  // Initialization sweep
  // ---------------------------------------------------------------------------

  logic                init_busy_q;
  logic [RowWidth-1:0] init_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_row_q  <= '0;
    end else if (init_busy_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == RowWidth'(NumPolicies - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_busy_q;

  // ---------------------------------------------------------------------------
  // Lookup pipeline up to the resolve stage
  // ---------------------------------------------------------------------------

  logic                           read_valid_q;
  lookup_t                        read_q;
  logic                           fetch_valid_q;
  logic                           fetch_maint_q;
  logic                           fetch_scrub_q;
  logic                           fetch_quiet_q;
  logic        [    RowWidth-1:0] fetch_row_q;
  lookup_t                        fetch_q;
  logic                           check_valid_q;
  logic                           check_maint_q;
  logic                           check_scrub_q;
  logic                           check_quiet_q;
  logic                           check_loaded_q;
  logic        [    RowWidth-1:0] check_row_q;
  lookup_t                        check_q;
  logic        [RowCodeWidth-1:0] check_code_q;
  logic                           resolve_valid_q;
  logic                           resolve_maint_q;
  logic                           resolve_scrub_q;
  lookup_t                        resolve_q;
  action_row_t                    resolve_row_q;
  logic                           resolve_bad_q;
  logic                           resolve_single_q;
  logic                           resolve_poisoned_q;

  logic                           lookup_read;
  logic                           fetch_loads;
  action_row_t                    check_row;
  logic                           check_single;
  logic                           check_bad;
  logic                           check_poisoned;

  // maintenance and scrub slot
  logic                           maint_read;
  logic                           maint_scrub;
  logic                           maint_quiet;
  logic                           maint_write;
  logic                           maint_poison;
  logic                           maint_counter;
  logic                           maint_counter_clear;
  logic                           maint_counter_scrub;
  logic        [    RowWidth-1:0] maint_row;
  action_row_t                    maint_wdata;
  logic        [             1:0] maint_present_wdata;
  logic                           maint_present_poison;

  // presence words, read and written beside the action rows of maintenance and the scrubber
  logic                           present_check_valid;
  logic                           present_check_bad;
  logic                           present_check_poisoned;
  logic        [             1:0] resolve_present;
  logic                           resolve_present_single;
  logic                           resolve_present_bad;
  logic                           resolve_present_poisoned;

  // action RAM port
  logic                           action_req;
  logic                           action_we;
  logic        [    RowWidth-1:0] action_addr;
  action_row_t                    action_wdata;
  logic        [RowCodeWidth-1:0] action_wcode;
  logic        [RowCodeWidth-1:0] action_encoded;
  logic        [RowCodeWidth-1:0] action_rcode;

  // error finds of the action, counter, descriptor and presence tables
  logic        [     Finders-1:0]               find;
  table_e      [     Finders-1:0]               find_table;
  logic        [     Finders-1:0][RowWidth-1:0] find_row;
  logic                                         desc_find;
  logic        [    RowWidth-1:0]               desc_find_row;
  logic                                         present_find;
  logic                                         revisit_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q    <= 1'b0;
      fetch_valid_q   <= 1'b0;
      fetch_maint_q   <= 1'b0;
      fetch_scrub_q   <= 1'b0;
      check_valid_q   <= 1'b0;
      check_maint_q   <= 1'b0;
      check_scrub_q   <= 1'b0;
      check_loaded_q  <= 1'b0;
      resolve_valid_q <= 1'b0;
      resolve_maint_q <= 1'b0;
      resolve_scrub_q <= 1'b0;
    end else begin
      read_valid_q    <= best_valid_i;
      fetch_valid_q   <= read_valid_q;
      fetch_maint_q   <= maint_read;
      fetch_scrub_q   <= maint_scrub;
      check_valid_q   <= fetch_valid_q;
      check_maint_q   <= fetch_maint_q;
      check_scrub_q   <= fetch_scrub_q;
      check_loaded_q  <= fetch_loads;
      resolve_valid_q <= check_valid_q;
      resolve_maint_q <= check_maint_q;
      resolve_scrub_q <= check_scrub_q;
    end
  end

  assign fetch_loads = (fetch_valid_q && fetch_q.found) || fetch_maint_q;

  always_ff @(posedge clk_i) begin
    if (best_valid_i) begin
      read_q <= '{found: best_i.found, policy_id: best_i.policy_id, ctx: best_ctx_i};
    end
    if (read_valid_q) begin
      fetch_q <= read_q;
    end
    if (fetch_valid_q) begin
      check_q <= fetch_q;
    end
    if (lookup_read || maint_read) begin
      fetch_row_q   <= action_addr;
      fetch_quiet_q <= maint_quiet;
    end
    if (fetch_loads) begin
      check_code_q  <= action_rcode;
      check_row_q   <= fetch_row_q;
      check_quiet_q <= fetch_quiet_q;
    end
    if (check_valid_q) begin
      resolve_q <= check_q;
    end
    if (check_valid_q || check_maint_q) begin
      resolve_row_q      <= check_row;
      resolve_bad_q      <= check_bad;
      resolve_single_q   <= check_single;
      resolve_poisoned_q <= check_poisoned;
    end
  end

  // Action RAM, shared by the sweep, lookups and the maintenance slot
  assign lookup_read  = read_valid_q && read_q.found;
  assign action_req   = init_busy_q || lookup_read || maint_read || maint_write;
  assign action_we    = init_busy_q || maint_write;
  assign action_wdata = init_busy_q ? '0 : maint_wdata;
  assign action_wcode = maint_poison && !init_busy_q ? ActionPoison : action_encoded;

  always_comb begin
    if (init_busy_q) begin
      action_addr = init_row_q;
    end else if (maint_read || maint_write) begin
      action_addr = maint_row;
    end else begin
      action_addr = RowWidth'(read_q.policy_id);
    end
  end

  sme_secded_enc #(
      .DataWidth(RowDataWidth)
  ) u_action_enc (
      .data_i(action_wdata),
      .code_o(action_encoded)
  );

  sme_ram_1rw #(
      .Width(RowCodeWidth),
      .Depth(NumPolicies)
  ) u_action_ram (
      .clk_i  (clk_i),
      .req_i  (action_req),
      .we_i   (action_we),
      .addr_i (action_addr),
      .wdata_i(action_wcode),
      .rdata_o(action_rcode)
  );

  sme_secded_dec #(
      .DataWidth(RowDataWidth)
  ) u_action_dec (
      .code_i  (check_code_q),
      .data_o  (check_row),
      .single_o(check_single),
      .double_o(check_bad)
  );

  assign check_poisoned = check_code_q == ActionPoison;

  // The presence word of a row takes the same accesses, apart from lookup reads
  sme_act_presence u_presence (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .req_i                (init_busy_q || maint_read || maint_write),
      .we_i                 (init_busy_q || maint_write),
      .addr_i               (action_addr),
      .wdata_i              (init_busy_q ? 2'b00 : maint_present_wdata),
      .poison_i             (maint_present_poison && !init_busy_q),
      .check_valid_o        (present_check_valid),
      .check_uncorrectable_o(present_check_bad),
      .check_poisoned_o     (present_check_poisoned),
      .present_o            (resolve_present),
      .single_o             (resolve_present_single),
      .uncorrectable_o      (resolve_present_bad),
      .poisoned_o           (resolve_present_poisoned)
  );

  // ---------------------------------------------------------------------------
  // Resolve and counters
  // ---------------------------------------------------------------------------

  sel_res_t resolve_res;
  logic     resolve_matched;

  sme_act_resolve u_resolve (
      .found_i            (resolve_q.found),
      .policy_id_i        (resolve_q.policy_id),
      .ctx_i              (resolve_q.ctx),
      .row_i              (resolve_row_q),
      .row_uncorrectable_i(resolve_bad_q),
      .res_o              (resolve_res),
      .matched_o          (resolve_matched)
  );

  logic        counter_valid;
  logic [63:0] counter_packets;
  logic [63:0] counter_bytes;
  logic        counter_uncorrectable;

  sme_act_counter u_counter (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_write_i       (init_busy_q),
      .init_row_i         (init_row_q),
      .op_valid_i         (lookup_read || maint_counter),
      .op_lookup_i        (!maint_counter),
      .op_clear_i         (maint_counter && maint_counter_clear),
      .op_scrub_i         (maint_counter && maint_counter_scrub),
      .op_row_i           (maint_counter ? maint_row : RowWidth'(read_q.policy_id)),
      .count_i            (resolve_valid_q && resolve_matched),
      .length_i           (resolve_q.ctx.length),
      .rsp_valid_o        (counter_valid),
      .rsp_packets_o      (counter_packets),
      .rsp_bytes_o        (counter_bytes),
      .rsp_uncorrectable_o(counter_uncorrectable),
      .report_valid_o     (find[FindCounter]),
      .report_row_o       (find_row[FindCounter])
  );

  // ---------------------------------------------------------------------------
  // Maintenance
  // ---------------------------------------------------------------------------

  sme_act_maint u_maint (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .init_write_i           (init_busy_q),
      .init_row_i             (init_row_q),
      .init_done_i            (!init_busy_q),
      .act_req_valid_i        (act_req_valid_i),
      .act_req_ready_o        (act_req_ready_o),
      .act_req_i              (act_req_i),
      .act_rsp_valid_o        (act_rsp_valid_o),
      .act_rsp_o              (act_rsp_o),
      .slot_free_i            (!best_valid_i),
      .row_o                  (maint_row),
      .action_read_o          (maint_read),
      .action_scrub_o         (maint_scrub),
      .action_quiet_o         (maint_quiet),
      .action_write_o         (maint_write),
      .action_poison_o        (maint_poison),
      .action_wdata_o         (maint_wdata),
      .action_valid_i         (resolve_maint_q),
      .action_scrub_i         (resolve_scrub_q),
      .action_rdata_i         (resolve_row_q),
      .action_single_i        (resolve_single_q),
      .action_uncorrectable_i (resolve_bad_q),
      .action_poisoned_i      (resolve_poisoned_q),
      .present_wdata_o        (maint_present_wdata),
      .present_poison_o       (maint_present_poison),
      .present_i              (resolve_present),
      .present_single_i       (resolve_present_single),
      .present_uncorrectable_i(resolve_present_bad),
      .present_poisoned_i     (resolve_present_poisoned),
      .revisit_valid_i        (revisit_valid),
      .revisit_row_i          (check_row_q),
      .counter_op_o           (maint_counter),
      .counter_clear_o        (maint_counter_clear),
      .counter_scrub_o        (maint_counter_scrub),
      .counter_valid_i        (counter_valid),
      .counter_packets_i      (counter_packets),
      .counter_bytes_i        (counter_bytes),
      .counter_uncorrectable_i(counter_uncorrectable),
      .desc_report_valid_o    (desc_find),
      .desc_report_row_o      (desc_find_row)
  );

  // ---------------------------------------------------------------------------
  // Error reports
  // ---------------------------------------------------------------------------

  // Every action read reports, except the scrubber's second look at a row handed to it. A reader
  // other than the scrubber hands over a bad row that is not yet poison, and the scrubber reads
  // it again and poisons it, so that a maintenance write in between is respected. Presence words
  // are read by maintenance and the scrubber only, and go the same way.
  assign find[FindAction] = check_loaded_q && check_bad && !check_quiet_q;
  assign find_row[FindAction] = check_row_q;
  assign find_table[FindAction] = TABLE_ACTION;
  assign find_table[FindCounter] = TABLE_COUNTER;
  assign present_find = present_check_valid && present_check_bad && !check_quiet_q;
  assign revisit_valid = !check_scrub_q && ((check_loaded_q && check_bad && !check_poisoned) ||
      (present_check_valid && present_check_bad && !present_check_poisoned));

  // Descriptor and presence finds share a source. Both come from one maintenance op and one scrub
  // step at a time, at most two in a cycle and three in any four, so a presence find that meets a
  // descriptor find waits in one held report and is passed on the next cycle.
  logic                held_valid_q;
  logic [RowWidth-1:0] held_row_q;
  logic                hold;

  assign find[FindMaint] = desc_find || held_valid_q || present_find;
  assign find_table[FindMaint] = desc_find ? TABLE_DESCRIPTOR : TABLE_PRESENCE;
  assign find_row[FindMaint] = desc_find ? desc_find_row : held_valid_q ? held_row_q : check_row_q;
  assign hold = present_find && (desc_find || held_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else begin
      held_valid_q <= hold || (held_valid_q && desc_find);
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold) begin
      held_row_q <= check_row_q;
    end
  end

  // Reports go out one a cycle, each source through its own queue
  logic [Finders-1:0][31:0] find_address;

  for (genvar finder = 0; finder < Finders; finder++) begin : g_find_address
    assign find_address[finder] = 32'(find_row[finder]);
  end

  sme_ecc_report_merge #(
      .NumSources(Finders),
      .Depth     (ReportQueueDepth)
  ) u_report_merge (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .src_valid_i  (find),
      .src_table_i  (find_table),
      .src_address_i(find_address),
      .err_valid_o  (err_valid_o),
      .err_table_o  (err_table_o),
      .err_address_o(err_address_o),
      .drop_count_o (err_drop_count_o)
  );

  // ---------------------------------------------------------------------------
  // Result delay line and FIFOs
  // ---------------------------------------------------------------------------

  logic    [ResultDelay-1:0] delay_valid_q;
  result_t [ResultDelay-1:0] delay_q;
  logic    [LengthWidth-1:0] alloc_length_q;
  logic                      resolve_alloc;
  result_t                   merged;

  assign resolve_alloc = resolve_q.ctx.dir == DIR_OUT && resolve_res.reason == REASON_MATCH &&
                         resolve_res.action == ACTION_PROTECT;

  // Sequence number answer
  // A refused allocation keeps the policy and SA handle so that software can tell which SA
  // refused the packet.
  alloc_status_e alloc_status;

  // A missing answer fails closed.
  assign alloc_status = alloc_rsp_valid_i ? alloc_rsp_i.status : ALLOC_ERROR;

  always_comb begin
    merged = delay_q[MergeIndex];
    if (delay_q[MergeIndex].alloc) begin
      unique case (alloc_status)
        ALLOC_OK: begin
          merged.res.seq = alloc_rsp_i.seq;
        end
        ALLOC_STOPPED: begin
          merged.res.action = ACTION_DISCARD;
          merged.res.reason = REASON_SA_STOPPED;
        end
        ALLOC_STALE: begin
          merged.res.action = ACTION_DISCARD;
          merged.res.reason = REASON_SA_STALE;
        end
        default: begin
          merged.res.action = ACTION_DISCARD;
          merged.res.reason = REASON_SA_ERROR;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[ResultDelay-2:0], resolve_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (resolve_valid_q) begin
      delay_q[0]     <= '{dir: resolve_q.ctx.dir, alloc: resolve_alloc, res: resolve_res};
      alloc_length_q <= resolve_q.ctx.length;
    end
    for (int unsigned stage = 1; stage < ResultDelay; stage++) begin
      if (delay_valid_q[stage-1]) begin
        delay_q[stage] <= stage == MergeIndex + 1 ? merged : delay_q[stage-1];
      end
    end
  end

  logic                      ob_push;
  logic                      ob_push_ready;
  logic                      ib_push;
  logic                      ib_push_ready;
  logic [FifoCountWidth-1:0] ob_count;
  logic [FifoCountWidth-1:0] ib_count;

  // The handle is asked for from the action ECC register a cycle ahead, so that the SA state
  // master can be read in time. The result rules keep or drop the ask in the next cycle.
  action_e    ask_action;
  sa_handle_t ask_sa;

  assign ask_action = resolve_row_q.copy[resolve_q.ctx.epoch].action;
  assign ask_sa = resolve_row_q.copy[resolve_q.ctx.epoch].sa;
  assign alloc_ask_valid_o = resolve_valid_q && resolve_q.found && resolve_q.ctx.dir == DIR_OUT &&
                             ask_action == ACTION_PROTECT;
  assign alloc_ask_o = '{sa: ask_sa, length: resolve_q.ctx.length};

  assign alloc_valid_o = delay_valid_q[0] && delay_q[0].alloc;
  assign alloc_o = '{sa: delay_q[0].res.sa, length: alloc_length_q};

  assign ob_push = delay_valid_q[ResultDelay-1] && delay_q[ResultDelay-1].dir == DIR_OUT;
  assign ib_push = delay_valid_q[ResultDelay-1] && delay_q[ResultDelay-1].dir == DIR_IN;

  sme_fifo #(
      .Width($bits(sel_res_t)),
      .Depth(ResultFifoDepth)
  ) u_ob_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ob_push),
      .push_ready_o(ob_push_ready),
      .push_data_i (delay_q[ResultDelay-1].res),
      .pop_valid_o (ob_res_valid_o),
      .pop_ready_i (ob_res_ready_i),
      .pop_data_o  (ob_res_o),
      .count_o     (ob_count)
  );

  sme_fifo #(
      .Width($bits(sel_res_t)),
      .Depth(ResultFifoDepth)
  ) u_ib_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ib_push),
      .push_ready_o(ib_push_ready),
      .push_data_i (delay_q[ResultDelay-1].res),
      .pop_valid_o (ib_res_valid_o),
      .pop_ready_i (ib_res_ready_i),
      .pop_data_o  (ib_res_o),
      .count_o     (ib_count)
  );

  assign ob_credit_o = ob_res_valid_o && ob_res_ready_i;
  assign ib_credit_o = ib_res_valid_o && ib_res_ready_i;

  // Occupancy is only read by the assertions
  logic unused_count;
  assign unused_count = ^{ob_count, ib_count};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `SME_ASSERT_KNOWN(BestValidKnown, best_valid_i)
  `SME_ASSERT_KNOWN(InitDoneKnown, init_done_o)
  `SME_ASSERT_KNOWN(OutputValidsKnown, {ob_res_valid_o, ib_res_valid_o, act_req_ready_o,
                                        act_rsp_valid_o})
  `SME_ASSERT(RspKnown, act_rsp_valid_o |-> !$isunknown(act_rsp_o))
  `SME_ASSERT_KNOWN(ReadyKnown, {ob_res_ready_i, ib_res_ready_i})
  `SME_ASSERT(BestKnown, best_valid_i |-> !$isunknown({best_i, best_ctx_i}))
  `SME_ASSERT(BestRowInRange, best_valid_i && best_i.found |-> 32'(best_i.policy_id) < NumPolicies)
  `SME_ASSERT(NoLookupDuringInit, init_busy_q |-> !best_valid_i)
  `SME_ASSERT(OneActionAccess, $onehot0({init_busy_q, read_valid_q, maint_read, maint_write}))
  `SME_ASSERT(OneCounterOp, !(read_valid_q && maint_counter))
  `SME_ASSERT(ObNoPushWhenFull, ob_push |-> ob_push_ready)
  `SME_ASSERT(IbNoPushWhenFull, ib_push |-> ib_push_ready)
  `SME_ASSERT(ObCountBound, 32'(ob_count) <= ResultFifoDepth)
  `SME_ASSERT(IbCountBound, 32'(ib_count) <= ResultFifoDepth)
  `SME_ASSERT_KNOWN(AllocRspValidKnown, alloc_rsp_valid_i)
  `SME_ASSERT(AllocRspOnTime,
              alloc_rsp_valid_i == (delay_valid_q[MergeIndex] && delay_q[MergeIndex].alloc))
  `SME_ASSERT(AllocRspKnown, alloc_rsp_valid_i |-> !$isunknown(alloc_rsp_i))
  `SME_ASSERT(AllocOnlyOutbound, alloc_valid_o |-> delay_q[0].dir == DIR_OUT)
  `SME_ASSERT(AllocWasAsked, alloc_valid_o |-> $past(alloc_ask_valid_o) && alloc_o == $past(alloc_ask_o))
  `SME_ASSERT(ResultLatency, best_valid_i |-> ##(PushStage-BestStage) (ob_push || ib_push))
  `SME_ASSERT(ObResultHeld, ob_res_valid_o && !ob_res_ready_i |=> ob_res_valid_o && $stable
                            (ob_res_o))
  `SME_ASSERT(IbResultHeld, ib_res_valid_o && !ib_res_ready_i |=> ib_res_valid_o && $stable
                            (ib_res_o))
  `SME_ASSERT(ReportKnown, err_valid_o |-> !$isunknown({err_table_o, err_address_o}))
  `SME_ASSERT(PresenceWithMaintRead, present_check_valid == check_maint_q)
  `SME_ASSERT(OneHeldReport, !(held_valid_q && desc_find && present_find))

endmodule
