// Inbound SA hash: SA key to SA index for every SA channel request
//
// Keys live in two cuckoo ways of five-slot buckets. Each way is a ping-pong pair of single-port
// copies, so lookups read both ways in every cycle while maintenance and the scrubber use each
// copy in its free cycle.
`include "sme_assert.svh"

module sme_sad
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_sad_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,
    input  logic init_done_i,

    input  logic    sa_req_valid_i,
    output logic    sa_req_ready_o,
    input  sa_req_t sa_req_i,
    input  logic    sa_res_valid_i,
    input  logic    sa_res_ready_i,

    output logic     hit_valid_o,
    output sad_hit_t hit_o,

    input  logic     sad_req_valid_i,
    output logic     sad_req_ready_o,
    input  sad_req_t sad_req_i,
    output logic     sad_rsp_valid_o,
    output sad_rsp_t sad_rsp_o,

    // uncorrectable words found, for the error log
    output logic        err_valid_o,
    output table_e      err_table_o,
    output logic [31:0] err_address_o,
    output logic [ReportDropWidth-1:0] err_drop_count_o
);

  if (SadWays != 2) begin : g_ways_check
    $error("sme_sad: built for two ways, SadWays is %0d", SadWays);
  end

  if (AddressRowLsb + SadRowWidth > AddressCopyLsb) begin : g_address_check
    $error("sme_sad: the bucket does not fit its field of the error address");
  end

  logic                                        lkp_req;
  logic         [SadWays-1:0][SadRowWidth-1:0] lkp_row;
  bucket_code_t [SadWays-1:0]                  lkp_code;

  logic         [SadWays-1:0]                  mnt_req;
  logic         [SadWays-1:0]                  mnt_we;
  logic         [SadWays-1:0][SadRowWidth-1:0] mnt_row;
  bucket_code_t [SadWays-1:0]                  mnt_wdata;
  logic         [SadWays-1:0]                  mnt_ready;
  logic         [SadWays-1:0]                  mnt_rvalid;
  logic                                        mnt_idle;

  logic         [SadWays-1:0]                  scrub_req;
  logic         [SadWays-1:0]                  scrub_we;
  logic         [SadWays-1:0][SadRowWidth-1:0] scrub_row;
  bucket_code_t [SadWays-1:0]                  scrub_wdata;
  logic         [SadWays-1:0]                  scrub_rvalid;
  logic                                        scrub_hold;
  logic                                        scrub_busy;

  logic         [SadWays-1:0]                  way_req;
  logic         [SadWays-1:0]                  way_we;
  logic         [SadWays-1:0][SadRowWidth-1:0] way_row;
  bucket_code_t [SadWays-1:0]                  way_wdata;
  logic         [SadWays-1:0]                  way_ready;
  logic         [SadWays-1:0]                  way_rvalid;
  bucket_code_t [SadWays-1:0]                  way_rdata;

  logic                                        lookup_report_valid;
  logic         [                      31:0]   lookup_report_address;
  logic                                        mnt_report_valid;
  logic         [                      31:0]   mnt_report_address;
  logic                                        scrub_report_valid;
  logic         [                      31:0]   scrub_report_address;

  // Copy of the ping-pong phase flop, which resets and toggles exactly as the one in each way.
  // Lookups read copy 0 in even cycles, maintenance reads copy 0 in odd ones, and the read data
  // arrives a cycle later.
  logic odd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      odd_q <= 1'b0;
    end else begin
      odd_q <= !odd_q;
    end
  end

  // lookups
  sme_sad_lookup u_lookup (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_done_i   (init_done_i),
      .sa_req_valid_i(sa_req_valid_i),
      .sa_req_ready_o(sa_req_ready_o),
      .sa_req_i      (sa_req_i),
      .sa_res_valid_i(sa_res_valid_i),
      .sa_res_ready_i(sa_res_ready_i),
      .lkp_req_o       (lkp_req),
      .lkp_row_o       (lkp_row),
      .lkp_copy_i      (odd_q),
      .lkp_code_i      (lkp_code),
      .hit_valid_o     (hit_valid_o),
      .hit_o           (hit_o),
      .report_valid_o  (lookup_report_valid),
      .report_address_o(lookup_report_address)
  );

  // maintenance
  sme_sad_mnt u_mnt (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_o    (init_done_o),
      .hold_i         (scrub_hold),
      .idle_o         (mnt_idle),
      .sad_req_valid_i(sad_req_valid_i),
      .sad_req_ready_o(sad_req_ready_o),
      .sad_req_i      (sad_req_i),
      .sad_rsp_valid_o(sad_rsp_valid_o),
      .sad_rsp_o      (sad_rsp_o),
      .mnt_req_o      (mnt_req),
      .mnt_we_o       (mnt_we),
      .mnt_row_o      (mnt_row),
      .mnt_wdata_o    (mnt_wdata),
      .mnt_ready_i    (mnt_ready),
      .mnt_rvalid_i     (mnt_rvalid),
      .mnt_rdata_i      (way_rdata),
      .mnt_rdata_copy_i (odd_q),
      .report_valid_o   (mnt_report_valid),
      .report_address_o (mnt_report_address)
  );

  // scrubber
  sme_sad_scrub u_scrub (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_o),
      .engine_idle_i   (mnt_idle),
      .hold_o          (scrub_hold),
      .busy_o          (scrub_busy),
      .req_o           (scrub_req),
      .we_o            (scrub_we),
      .row_o           (scrub_row),
      .wdata_o         (scrub_wdata),
      .ready_i         (way_ready),
      .rvalid_i        (scrub_rvalid),
      .rdata_i         (way_rdata),
      .rdata_copy_i    (odd_q),
      .report_valid_o  (scrub_report_valid),
      .report_address_o(scrub_report_address)
  );

  // The scrubber takes the ports only while the engine is idle, and its reads have returned
  // before it lets go, so the read data goes to whichever of the two holds the ports.
  always_comb begin
    if (scrub_busy) begin
      way_req   = scrub_req;
      way_we    = scrub_we;
      way_row   = scrub_row;
      way_wdata = scrub_wdata;
    end else begin
      way_req   = mnt_req;
      way_we    = mnt_we;
      way_row   = mnt_row;
      way_wdata = mnt_wdata;
    end
  end

  assign mnt_ready    = scrub_busy ? '0 : way_ready;
  assign mnt_rvalid   = scrub_busy ? '0 : way_rvalid;
  assign scrub_rvalid = scrub_busy ? way_rvalid : '0;

  // ways
  for (genvar way = 0; way < SadWays; way++) begin : g_way
    sme_ram_pingpong #(
        .Width(BucketWidth),
        .Depth(SadRows)
    ) u_ram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .lkp_req_i   (lkp_req),
        .lkp_addr_i  (lkp_row[way]),
        .lkp_rdata_o (lkp_code[way]),
        .mnt_req_i   (way_req[way]),
        .mnt_we_i    (way_we[way]),
        .mnt_addr_i  (way_row[way]),
        .mnt_wdata_i (way_wdata[way]),
        .mnt_ready_o (way_ready[way]),
        .mnt_rvalid_o(way_rvalid[way]),
        .mnt_rdata_o (way_rdata[way])
    );
  end

  `SME_ASSERT_KNOWN(InitDoneKnown, init_done_i)
  `SME_ASSERT(NoLookupBeforeSweep, sa_req_ready_o |-> init_done_o)
  `SME_ASSERT(NoMaintenanceBeforeSweep, sad_req_ready_o |-> init_done_o)

  `SME_ASSERT(EngineIdleWhileScrubbing, scrub_busy |-> mnt_idle && mnt_req == '0)

  // Error reports, one a cycle, each source through its own queue
  sme_ecc_report_merge #(
      .NumSources(UnitReportSources),
      .Depth     (ReportQueueDepth)
  ) u_report_merge (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .src_valid_i  ({scrub_report_valid, mnt_report_valid, lookup_report_valid}),
      .src_table_i  ({TABLE_SAD, TABLE_SAD, TABLE_SAD}),
      .src_address_i({scrub_report_address, mnt_report_address, lookup_report_address}),
      .err_valid_o  (err_valid_o),
      .err_table_o  (err_table_o),
      .err_address_o(err_address_o),
      .drop_count_o (err_drop_count_o)
  );

endmodule
