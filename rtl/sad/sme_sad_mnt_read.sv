// Maintenance reads of the SA hash: raw row, ECC, slot classes and the error report
`include "sme_assert.svh"

module sme_sad_mnt_read
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_sad_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // way ports
    input logic         [SadWays-1:0] rvalid_i,
    input bucket_code_t [SadWays-1:0] rdata_i,
    input logic                       rdata_copy_i,

    // operation and access
    input logic       [SaRowWidth-1:0]                  key_index_i,
    input sa_key_t                                      key_i,
    input logic                                         search_way_i,
    input slot_mask_t                                   visited_i,
    input logic       [   SadWays-1:0]                  access_mask_i,
    input logic       [   SadWays-1:0][SadRowWidth-1:0] access_row_i,

    // buckets read and their slot classes
    output bucket_t    [SadWays-1:0] bucket_o,
    output slot_mask_t [SadWays-1:0] match_o,
    output slot_mask_t [SadWays-1:0] owned_o,
    output slot_mask_t [SadWays-1:0] free_o,
    output slot_mask_t [SadWays-1:0] movable_o,
    output logic                     done_o,

    // first uncorrectable slot of each read
    output logic        report_valid_o,
    output logic [31:0] report_address_o
);

  typedef logic [SadWays-1:0] way_mask_t;

  way_mask_t                raw_valid_q;
  logic                     raw_copy_q;
  logic                     bucket_copy_q;
  way_mask_t                bucket_valid_q;
  bucket_t    [SadWays-1:0] bucket_q;
  way_mask_t                class_valid_q;
  slot_mask_t [SadWays-1:0] match_q;
  slot_mask_t [SadWays-1:0] owned_q;
  slot_mask_t [SadWays-1:0] free_q;
  slot_mask_t [SadWays-1:0] movable_q;

  // ---------------------------------------------------------------------------
  // Raw row, ECC, slot classes
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (rvalid_i != '0) begin
      raw_copy_q <= rdata_copy_i;
    end
    if (raw_valid_q != '0) begin
      bucket_copy_q <= raw_copy_q;
    end
  end

  sme_sad_bucket_stage u_bucket (
      .clk_i        (clk_i),
      .code_load_i  (rvalid_i),
      .code_i       (rdata_i),
      .bucket_load_i(raw_valid_q),
      .bucket_o     (bucket_q)
  );

  always_ff @(posedge clk_i) begin
    for (int unsigned way = 0; way < SadWays; way++) begin
      if (bucket_valid_q[way]) begin
        for (int unsigned slot = 0; slot < SadSlots; slot++) begin
          logic live;
          live = bucket_q[way].slot[slot].valid && !bucket_q[way].bad[slot];
          match_q[way][slot] <= live && bucket_q[way].slot[slot].key == key_i;
          owned_q[way][slot] <= live && bucket_q[way].slot[slot].key == key_i &&
                                bucket_q[way].slot[slot].index == key_index_i;
          free_q[way][slot] <= !bucket_q[way].slot[slot].valid && !bucket_q[way].bad[slot];
          movable_q[way][slot] <= live && !(way == 32'(search_way_i) && visited_i[slot]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_valid_q    <= '0;
      bucket_valid_q <= '0;
      class_valid_q  <= '0;
    end else begin
      raw_valid_q    <= rvalid_i;
      bucket_valid_q <= raw_valid_q;
      class_valid_q  <= bucket_valid_q;
    end
  end

  assign bucket_o  = bucket_q;
  assign match_o   = match_q;
  assign owned_o   = owned_q;
  assign free_o    = free_q;
  assign movable_o = movable_q;
  assign done_o    = |(class_valid_q & access_mask_i);

  // ---------------------------------------------------------------------------
  // Error report, way 0 first
  // ---------------------------------------------------------------------------

  logic                    report_valid_q;
  logic [            31:0] report_address_q;
  logic                    report_found;
  logic                    report_way;
  logic [SadSlotWidth-1:0] report_slot;

  always_comb begin
    report_found = 1'b0;
    report_way   = 1'b0;
    report_slot  = '0;
    for (int unsigned way = 0; way < SadWays; way++) begin
      if (bucket_valid_q[way] && bucket_q[way].bad != '0 && !report_found) begin
        report_found = 1'b1;
        report_way   = way[0];
        report_slot  = sad_first_slot(bucket_q[way].bad);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_q <= 1'b0;
    end else begin
      report_valid_q <= report_found;
    end
  end

  always_ff @(posedge clk_i) begin
    if (report_found) begin
      report_address_q <=
          sad_error_address(report_way, bucket_copy_q, access_row_i[report_way], report_slot);
    end
  end

  assign report_valid_o   = report_valid_q;
  assign report_address_o = report_address_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `SME_ASSERT(ReadsAligned, rvalid_i != '0 |-> (rvalid_i & ~access_mask_i) == '0)

endmodule
