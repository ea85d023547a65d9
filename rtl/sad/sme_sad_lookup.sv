// SA channel lookups: credits, hash, bucket read, ECC, slot compare and the hit
//
// A request is taken in every cycle with init_done_i high and a credit left, and both of its
// buckets are read in the same cycle. A credit comes back in the cycle its result leaves the
// result queue of sme_seq. An uncorrectable slot in either bucket sets uncorrectable in the hit,
// even when the key was found in another slot.
`include "sme_assert.svh"

module sme_sad_lookup
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_sad_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    input  logic    sa_req_valid_i,
    output logic    sa_req_ready_o,
    input  sa_req_t sa_req_i,

    // results leaving the block
    input logic sa_res_valid_i,
    input logic sa_res_ready_i,

    // bucket reads
    output logic                                        lkp_req_o,
    output logic         [SadWays-1:0][SadRowWidth-1:0] lkp_row_o,
    input  logic                                        lkp_copy_i,
    input  bucket_code_t [SadWays-1:0]                  lkp_code_i,

    output logic     hit_valid_o,
    output sad_hit_t hit_o,

    // first uncorrectable slot of a lookup
    output logic        report_valid_o,
    output logic [31:0] report_address_o
);

  localparam int unsigned CreditWidth = $clog2(ResultFifoDepth + 1);

  // Stages, counted in cycles after the accepting cycle
  localparam int unsigned HashStage = 2;
  localparam int unsigned ReadStage = 3;
  localparam int unsigned CodeStage = 5;
  localparam int unsigned SlotStage = 6;
  localparam int unsigned MatchStage = 7;
  localparam int unsigned HitStage = 8;

  if (SadLatency < HitStage) begin : g_latency_check
    $error("sme_sad_lookup: SadLatency %0d below the %0d pipeline stages", SadLatency, HitStage);
  end

  typedef struct packed {
    logic [TagWidth-1:0] tag;
    logic [31:0]         seq_low;
  } context_t;

  logic                                                     accept;
  logic                                                     result_pop;
  logic     [CreditWidth-1:0]                               credit_q;

  logic     [   HitStage-1:1]                               valid_q;
  context_t [   HitStage-1:1]                               context_q;
  sa_key_t  [    SlotStage:1]                               key_q;

  bucket_t  [    SadWays-1:0]                               bucket_q;
  logic     [    SadWays-1:0][SadSlots-1:0]                 match_q;
  logic     [    SadWays-1:0][SadSlots-1:0][SaRowWidth-1:0] index_q;
  logic                                                     bad_q;

  logic                                                     found;
  logic     [ SaRowWidth-1:0]                               index;
  logic                                                     hit_valid_q;
  sad_hit_t                                                 hit_q;

  // acceptance and credits
  assign sa_req_ready_o = init_done_i && credit_q != '0;
  assign accept         = sa_req_valid_i && sa_req_ready_o;

  // We count the result handshake here rather than take a credit from sme_seq, so the place a
  // result frees can be taken in the next cycle. The result ready ends in credit_q, which keeps
  // it off every output of this part and of sme_seq.
  assign result_pop     = sa_res_valid_i && sa_res_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditWidth'(ResultFifoDepth);
    end else if (accept && !result_pop) begin
      credit_q <= credit_q - 1'b1;
    end else if (result_pop && !accept) begin
      credit_q <= credit_q + 1'b1;
    end
  end

  // stage valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[HitStage-2:1], accept};
    end
  end

  // request context
  always_ff @(posedge clk_i) begin
    if (accept) begin
      context_q[1].tag     <= sa_req_i.tag;
      context_q[1].seq_low <= sa_req_i.seq_low;
      key_q[1].vrf         <= sa_req_i.vrf;
      key_q[1].family      <= sa_req_i.family;
      key_q[1].dst_addr    <= sa_req_i.dst_addr;
      key_q[1].spi         <= sa_req_i.spi;
    end
    for (int unsigned stage = 1; stage < HitStage - 1; stage++) begin
      if (valid_q[stage]) begin
        context_q[stage+1] <= context_q[stage];
      end
    end
    for (int unsigned stage = 1; stage < SlotStage; stage++) begin
      if (valid_q[stage]) begin
        key_q[stage+1] <= key_q[stage];
      end
    end
  end

  // hash, one mixer per way
  for (genvar way = 0; way < SadWays; way++) begin : g_hash
    sme_sad_hash #(
        .Seed(SadSeeds[way])
    ) u_hash (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .load_i   (valid_q[1]),
        .advance_i(valid_q[HashStage]),
        .key_i    (key_q[1]),
        .row_o    (lkp_row_o[way])
    );
  end

  assign lkp_req_o = valid_q[ReadStage];

  // bucket rows and copy read, for error reports
  logic [SlotStage:ReadStage+1][SadWays-1:0][SadRowWidth-1:0] read_row_q;
  logic [SlotStage:ReadStage+1]                               read_copy_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[ReadStage]) begin
      read_row_q[ReadStage+1]  <= lkp_row_o;
      read_copy_q[ReadStage+1] <= lkp_copy_i;
    end
    for (int unsigned stage = ReadStage + 1; stage < SlotStage; stage++) begin
      if (valid_q[stage]) begin
        read_row_q[stage+1]  <= read_row_q[stage];
        read_copy_q[stage+1] <= read_copy_q[stage];
      end
    end
  end

  // read data and ECC
  sme_sad_bucket_stage u_bucket (
      .clk_i        (clk_i),
      .code_load_i  ({SadWays{valid_q[ReadStage+1]}}),
      .code_i       (lkp_code_i),
      .bucket_load_i({SadWays{valid_q[CodeStage]}}),
      .bucket_o     (bucket_q)
  );

  // slot compare
  always_ff @(posedge clk_i) begin
    if (valid_q[SlotStage]) begin
      for (int unsigned way = 0; way < SadWays; way++) begin
        for (int unsigned slot = 0; slot < SadSlots; slot++) begin
          match_q[way][slot] <= bucket_q[way].slot[slot].valid && !bucket_q[way].bad[slot] &&
                                bucket_q[way].slot[slot].key == key_q[SlotStage];
          index_q[way][slot] <= bucket_q[way].slot[slot].index;
        end
      end
      bad_q <= |{bucket_q[1].bad, bucket_q[0].bad};
    end
  end

  // error report: first uncorrectable slot, way 0 first
  logic                    report_found;
  logic                    report_way;
  logic [SadSlotWidth-1:0] report_slot;
  logic                    report_valid_q;
  logic [            31:0] report_address_q;

  always_comb begin
    report_found = 1'b0;
    report_way   = 1'b0;
    report_slot  = '0;
    for (int unsigned way = 0; way < SadWays; way++) begin
      for (int unsigned slot = 0; slot < SadSlots; slot++) begin
        if (bucket_q[way].bad[slot] && !report_found) begin
          report_found = 1'b1;
          report_way   = way[0];
          report_slot  = SadSlotWidth'(slot);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_q <= 1'b0;
    end else begin
      report_valid_q <= valid_q[SlotStage] && report_found;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[SlotStage] && report_found) begin
      report_address_q <= sad_error_address(report_way, read_copy_q[SlotStage],
                                            read_row_q[SlotStage][report_way], report_slot);
    end
  end

  assign report_valid_o   = report_valid_q;
  assign report_address_o = report_address_q;

  // first matching slot, way 0 first
  always_comb begin
    found = 1'b0;
    index = '0;
    for (int unsigned way = 0; way < SadWays; way++) begin
      for (int unsigned slot = 0; slot < SadSlots; slot++) begin
        if (match_q[way][slot] && !found) begin
          found = 1'b1;
          index = index_q[way][slot];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_valid_q <= 1'b0;
    end else begin
      hit_valid_q <= valid_q[MatchStage];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[MatchStage]) begin
      hit_q.tag           <= context_q[MatchStage].tag;
      hit_q.seq_low       <= context_q[MatchStage].seq_low;
      hit_q.found         <= found;
      hit_q.uncorrectable <= bad_q;
      hit_q.index         <= index;
    end
  end

  // Fewer stages than SadLatency are made up by a plain delay on the hit.
  if (SadLatency > HitStage) begin : g_delay
    localparam int unsigned Delay = SadLatency - HitStage;

    logic     [Delay-1:0] delay_valid_q;
    sad_hit_t [Delay-1:0] delay_hit_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        delay_valid_q <= '0;
      end else begin
        delay_valid_q[0] <= hit_valid_q;
        for (int unsigned step = 1; step < Delay; step++) begin
          delay_valid_q[step] <= delay_valid_q[step-1];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      delay_hit_q[0] <= hit_q;
      for (int unsigned step = 1; step < Delay; step++) begin
        delay_hit_q[step] <= delay_hit_q[step-1];
      end
    end

    assign hit_valid_o = delay_valid_q[Delay-1];
    assign hit_o       = delay_hit_q[Delay-1];
  end else begin : g_direct
    assign hit_valid_o = hit_valid_q;
    assign hit_o       = hit_q;
  end

  `SME_ASSERT_KNOWN(ReqValidKnown, sa_req_valid_i)
  `SME_ASSERT_KNOWN(ResultHandshakeKnown, {sa_res_valid_i, sa_res_ready_i})
  `SME_ASSERT_KNOWN(ReqKnown, accept ? sa_req_i : '0)
  `SME_ASSERT(ReqHeld, sa_req_valid_i && !sa_req_ready_o |=> sa_req_valid_i && $stable(sa_req_i))
  `SME_ASSERT(AcceptHasCredit, accept |-> credit_q != '0)
  `SME_ASSERT(CreditInRange, 32'(credit_q) <= ResultFifoDepth)
  `SME_ASSERT(PopHasCheck, result_pop |-> credit_q < CreditWidth'(ResultFifoDepth))
  `SME_ASSERT(HitAfterLatency, accept |-> ##SadLatency hit_valid_o)
  `SME_ASSERT(NoHitWithoutAccept, !accept |-> ##SadLatency !hit_valid_o)
  `SME_ASSERT_KNOWN(HitKnown, hit_valid_o ? hit_o : '0)

endmodule
