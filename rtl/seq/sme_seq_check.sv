// SA check pipeline: check replica, RFC 4303 inference, window test and result queue
//
// Every SAD hit reads its SA's replica row, whose word comes back through the row groups three
// cycles later, and the number's high half is inferred and the window tested in two stages each. The verdict waits in a delay line so that
// it reaches the result FIFO LookupLatency - 1 cycles after the SA request was accepted.
`include "sme_assert.svh"

module sme_seq_check
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_ecc_pkg::*;
  import sme_ram_pkg::*;
  import sme_seq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // SAD hits
    input logic     hit_valid_i,
    input sad_hit_t hit_i,

    // results
    output logic    sa_res_valid_o,
    input  logic    sa_res_ready_i,
    output sa_res_t sa_res_o,

    // replica write port
    input logic                         replica_we_i,
    input logic        [SaRowWidth-1:0] replica_row_i,
    input sa_replica_t                  replica_data_i,
    input logic                         replica_poison_i,

    // uncorrectable replica words read for an SA found
    output logic                  report_valid_o,
    output logic [SaRowWidth-1:0] report_row_o
);

  localparam int unsigned HeadCodeWidth = ReplicaHeadWidth + secded_parity_width(ReplicaHeadWidth);
  localparam int unsigned SegmentCodeWidth = WindowSegmentWidth + secded_parity_width(
      WindowSegmentWidth
  );
  localparam int unsigned ReplicaCodeWidth = HeadCodeWidth + WindowSegments * SegmentCodeWidth;
  localparam logic [ReplicaCodeWidth-1:0] ReplicaPoison = {
    {WindowSegments{SegmentCodeWidth'(secded_poison(WindowSegmentWidth))}},
    HeadCodeWidth'(secded_poison(ReplicaHeadWidth))
  };
  localparam int unsigned ResultStage = 8;
  localparam int unsigned PushStage = LookupLatency - 1 - SadLatency;
  localparam int unsigned ResultDelay = PushStage - ResultStage;
  localparam int unsigned FifoCountWidth = $clog2(ResultFifoDepth + 1);
  localparam logic [31:0] LowBack = 32'(WindowSize - 1);

  localparam int unsigned ReplicaReadLatency = 1 + GroupReadExtra;

  if (ResultDelay < 1) begin : g_timing_check
    $error("sme_seq_check: stage plan does not fit the lookup latency");
  end

  // ---------------------------------------------------------------------------
  // Replica
  // ---------------------------------------------------------------------------

  logic [ReplicaCodeWidth-1:0] replica_wcode;
  logic [ReplicaCodeWidth-1:0] encoded;
  logic [ReplicaCodeWidth-1:0] replica_rcode;

  sme_secded_enc #(
      .DataWidth(ReplicaHeadWidth)
  ) u_head_enc (
      .data_i(replica_data_i.head),
      .code_o(encoded[HeadCodeWidth-1:0])
  );

  for (genvar segment = 0; segment < WindowSegments; segment++) begin : g_window_enc
    sme_secded_enc #(
        .DataWidth(WindowSegmentWidth)
    ) u_enc (
        .data_i(replica_data_i.window[segment*WindowSegmentWidth+:WindowSegmentWidth]),
        .code_o(encoded[HeadCodeWidth+segment*SegmentCodeWidth+:SegmentCodeWidth])
    );
  end

  assign replica_wcode = replica_poison_i ? ReplicaPoison : encoded;

  logic     lookup_valid_q;
  sad_hit_t lookup_q;

  // the wrapper holds the address copies that lookup_q would be, so it takes the hit itself
  sme_ram_1r1w_groups #(
      .Width       (ReplicaCodeWidth),
      .Depth       (NumSas),
      .GroupRows   (ReplicaGroupRows),
      .ReadLatency (ReplicaReadLatency),
      .WriteLatency(ReplicaWriteLatency)
  ) u_replica (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (hit_valid_i),
      .raddr_i(hit_i.index),
      .rdata_o(replica_rcode),
      .we_i   (replica_we_i),
      .waddr_i(replica_row_i),
      .wdata_i(replica_wcode)
  );

  // ---------------------------------------------------------------------------
  // Read and decode
  // ---------------------------------------------------------------------------

  logic                               group_valid_q;
  sad_hit_t                           group_q;
  logic                               fetch_valid_q;
  sad_hit_t                           fetch_q;
  logic                               decode_valid_q;
  sad_hit_t                           decode_q;
  logic        [ReplicaCodeWidth-1:0] decode_code_q;
  sa_replica_t                        decoded;
  logic        [    WindowSegments:0] decoded_single;
  logic        [    WindowSegments:0] decoded_double;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
      group_valid_q  <= 1'b0;
      fetch_valid_q  <= 1'b0;
      decode_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= hit_valid_i;
      group_valid_q  <= lookup_valid_q;
      fetch_valid_q  <= group_valid_q;
      decode_valid_q <= fetch_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hit_valid_i) begin
      lookup_q <= hit_i;
    end
    if (lookup_valid_q) begin
      group_q <= lookup_q;
    end
    if (group_valid_q) begin
      fetch_q <= group_q;
    end
    if (fetch_valid_q) begin
      decode_q      <= fetch_q;
      decode_code_q <= replica_rcode;
    end
  end

  sme_secded_dec #(
      .DataWidth(ReplicaHeadWidth)
  ) u_head_dec (
      .code_i  (decode_code_q[HeadCodeWidth-1:0]),
      .data_o  (decoded.head),
      .single_o(decoded_single[WindowSegments]),
      .double_o(decoded_double[WindowSegments])
  );

  for (genvar segment = 0; segment < WindowSegments; segment++) begin : g_window_dec
    sme_secded_dec #(
        .DataWidth(WindowSegmentWidth)
    ) u_dec (
        .code_i  (decode_code_q[HeadCodeWidth+segment*SegmentCodeWidth+:SegmentCodeWidth]),
        .data_o  (decoded.window[segment*WindowSegmentWidth+:WindowSegmentWidth]),
        .single_o(decoded_single[segment]),
        .double_o(decoded_double[segment])
    );
  end

  // the scrubber rewrites the replica from the master, so a corrected word needs nothing here
  logic unused_single;
  assign unused_single = ^decoded_single;

  logic                  report_q;
  logic [SaRowWidth-1:0] report_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q <= 1'b0;
    end else begin
      report_q <= decode_valid_q && decode_q.found && |decoded_double;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decode_valid_q) begin
      report_row_q <= decode_q.index;
    end
  end

  assign report_valid_o = report_q;
  assign report_row_o   = report_row_q;

  // ---------------------------------------------------------------------------
  // High half inference, RFC 4303 Appendix A with W = WindowSize
  // ---------------------------------------------------------------------------

  typedef struct packed {
    sad_hit_t    hit;
    logic        bad;
    sa_replica_t row;
  } row_stage_t;

  logic              infer_valid_q;
  row_stage_t        infer_q;
  logic              infer_top_far_q;
  logic       [31:0] infer_bound_q;
  logic       [31:0] infer_high_up_q;
  logic       [31:0] infer_high_down_q;
  logic              infer_high_max_q;
  logic              infer_high_zero_q;

  logic              select_valid_q;
  row_stage_t        select_q;
  logic       [63:0] select_seq_q;
  logic              select_range_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      infer_valid_q  <= 1'b0;
      select_valid_q <= 1'b0;
    end else begin
      infer_valid_q  <= decode_valid_q;
      select_valid_q <= infer_valid_q;
    end
  end

  // bound Tl - W + 1 and the candidate high halves
  always_ff @(posedge clk_i) begin
    if (decode_valid_q) begin
      infer_q           <= '{hit: decode_q, bad: |decoded_double, row: decoded};
      infer_top_far_q   <= decoded.head.top[31:0] >= LowBack;
      infer_bound_q     <= decoded.head.top[31:0] - LowBack;
      infer_high_up_q   <= decoded.head.top[63:32] + 32'd1;
      infer_high_down_q <= decoded.head.top[63:32] - 32'd1;
      infer_high_max_q  <= &decoded.head.top[63:32];
      infer_high_zero_q <= decoded.head.top[63:32] == '0;
    end
  end

  logic        above_bound;
  logic [31:0] high;
  logic        range_bad;

  assign above_bound = infer_q.hit.seq_low >= infer_bound_q;

  always_comb begin
    if (!infer_q.row.head.esn) begin
      high      = '0;
      range_bad = 1'b0;
    end else if (infer_top_far_q) begin
      high      = above_bound ? infer_q.row.head.top[63:32] : infer_high_up_q;
      range_bad = !above_bound && infer_high_max_q;
    end else begin
      high      = above_bound ? infer_high_down_q : infer_q.row.head.top[63:32];
      range_bad = above_bound && infer_high_zero_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (infer_valid_q) begin
      select_q           <= infer_q;
      select_seq_q       <= {high, infer_q.hit.seq_low};
      select_range_bad_q <= range_bad;
    end
  end

  // ---------------------------------------------------------------------------
  // Window test
  // ---------------------------------------------------------------------------

  logic                           compare_valid_q;
  row_stage_t                     compare_q;
  logic       [             63:0] compare_seq_q;
  logic                           compare_range_bad_q;
  logic                           compare_high_above_q;
  logic                           compare_high_equal_q;
  logic                           compare_low_above_q;
  logic                           compare_back_borrow_q;
  logic       [31:WindowPosWidth] compare_back_low_q;
  logic       [             31:0] compare_back_high_q;
  logic       [             31:0] compare_back_high_borrow_q;
  logic                           compare_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
    end else begin
      compare_valid_q <= select_valid_q;
    end
  end

  logic [32:0] back_low;

  assign back_low = {1'b0, select_q.row.head.top[31:0]} - {1'b0, select_seq_q[31:0]};

  // S against T in 32-bit halves, and T - S split the same way
  always_ff @(posedge clk_i) begin
    if (select_valid_q) begin
      compare_q                  <= select_q;
      compare_seq_q              <= select_seq_q;
      compare_range_bad_q        <= select_range_bad_q;
      compare_high_above_q       <= select_seq_q[63:32] > select_q.row.head.top[63:32];
      compare_high_equal_q       <= select_seq_q[63:32] == select_q.row.head.top[63:32];
      compare_low_above_q        <= select_seq_q[31:0] > select_q.row.head.top[31:0];
      compare_back_borrow_q      <= back_low[32];
      compare_back_low_q         <= back_low[31:WindowPosWidth];
      compare_back_high_q        <= select_q.row.head.top[63:32] - select_seq_q[63:32];
      compare_back_high_borrow_q <= select_q.row.head.top[63:32] - select_seq_q[63:32] - 32'd1;
      compare_seen_q             <= select_q.row.window[select_seq_q[WindowPosWidth-1:0]];
    end
  end

  logic            advance;
  logic     [31:0] back_high;
  logic            too_old;
  verdict_e        verdict;
  sa_res_t         result;

  assign advance   = compare_high_above_q || (compare_high_equal_q && compare_low_above_q);
  assign back_high = compare_back_borrow_q ? compare_back_high_borrow_q : compare_back_high_q;
  assign too_old   = !advance && (back_high != '0 || compare_back_low_q != '0);

  always_comb begin
    if (compare_q.hit.uncorrectable) begin
      verdict = VERDICT_ERROR;
    end else if (!compare_q.hit.found) begin
      verdict = VERDICT_NO_SA;
    end else if (compare_q.bad) begin
      verdict = VERDICT_ERROR;
    end else if (!compare_q.row.head.valid) begin
      verdict = VERDICT_NO_SA;
    end else if (compare_q.row.head.stopped) begin
      verdict = VERDICT_STOPPED;
    end else if (compare_range_bad_q || too_old) begin
      verdict = VERDICT_TOO_OLD;
    end else if (!advance && compare_seen_q) begin
      verdict = VERDICT_REPLAY;
    end else begin
      verdict = VERDICT_PASS;
    end
  end

  always_comb begin
    result         = '0;
    result.tag     = compare_q.hit.tag;
    result.verdict = verdict;
    if (verdict != VERDICT_ERROR && verdict != VERDICT_NO_SA) begin
      result.sa.index = SaIndexWidth'(compare_q.hit.index);
      result.sa.gen   = compare_q.row.head.gen;
      result.owner    = compare_q.row.head.owner;
    end
    if (verdict == VERDICT_PASS || verdict == VERDICT_REPLAY) begin
      result.seq = compare_seq_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Delay line and result FIFO
  // ---------------------------------------------------------------------------

  logic    [ResultDelay:0] delay_valid_q;
  sa_res_t [ResultDelay:0] delay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[ResultDelay-1:0], compare_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (compare_valid_q) begin
      delay_q[0] <= result;
    end
    for (int unsigned stage = 1; stage <= ResultDelay; stage++) begin
      if (delay_valid_q[stage-1]) begin
        delay_q[stage] <= delay_q[stage-1];
      end
    end
  end

  logic                      push;
  logic                      push_ready;
  logic [FifoCountWidth-1:0] count;

  assign push = delay_valid_q[ResultDelay];

  sme_fifo #(
      .Width($bits(sa_res_t)),
      .Depth(ResultFifoDepth)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push),
      .push_ready_o(push_ready),
      .push_data_i (delay_q[ResultDelay]),
      .pop_valid_o (sa_res_valid_o),
      .pop_ready_i (sa_res_ready_i),
      .pop_data_o  (sa_res_o),
      .count_o     (count)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `SME_ASSERT_KNOWN(HitValidKnown, hit_valid_i)
  `SME_ASSERT_KNOWN(ResReadyKnown, sa_res_ready_i)
  `SME_ASSERT(HitKnown, hit_valid_i |-> !$isunknown(hit_i))
  `SME_ASSERT(HitIndexInRange, hit_valid_i && hit_i.found |-> 32'(hit_i.index) < NumSas)
  `SME_ASSERT(NoPushWhenFull, push |-> push_ready)
  `SME_ASSERT(CountBound, 32'(count) <= ResultFifoDepth)
  `SME_ASSERT(ResultLatency, hit_valid_i |-> ##(PushStage) push)
  `SME_ASSERT(ResultHeld, sa_res_valid_o && !sa_res_ready_i |=> sa_res_valid_o && $stable(sa_res_o))
  `SME_ASSERT(ResultKnown, sa_res_valid_o |-> !$isunknown(sa_res_o))

`ifndef SYNTHESIS
  // Every hit on its way to the FIFO must already have a place there
  int unsigned hits_in_flight;

  assign hits_in_flight = $countones(
      {
        hit_valid_i,
        lookup_valid_q,
        group_valid_q,
        fetch_valid_q,
        decode_valid_q,
        infer_valid_q,
        select_valid_q,
        compare_valid_q,
        delay_valid_q
      }
  );

  `SME_ASSERT(RoomForHits, 32'(count) + hits_in_flight <= ResultFifoDepth)
`endif

endmodule
