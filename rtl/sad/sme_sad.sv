// Inbound SA hash: SA key to SA index for every SA channel request
//
// Keys live in two cuckoo ways of SadRows buckets of five slots, each slot with its own SECDED
// code. Every way is a ping-pong pair of single-port copies, so the lookup pipeline reads both
// ways in every cycle while the maintenance engine reads and writes each copy in its free cycle,
// copy 0 first. A hit leaves SadLatency cycles after its request was accepted.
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
    input  logic    sa_credit_i,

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
    output logic [31:0] err_address_o
);

  if (SadWays != 2) begin : g_ways_check
    $error("sme_sad: built for two ways, SadWays is %0d", SadWays);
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
  bucket_code_t [SadWays-1:0]                  mnt_rdata;

  // lookups
  sme_sad_lookup u_lookup (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_done_i   (init_done_i),
      .sa_req_valid_i(sa_req_valid_i),
      .sa_req_ready_o(sa_req_ready_o),
      .sa_req_i      (sa_req_i),
      .sa_credit_i   (sa_credit_i),
      .lkp_req_o     (lkp_req),
      .lkp_row_o     (lkp_row),
      .lkp_code_i    (lkp_code),
      .hit_valid_o   (hit_valid_o),
      .hit_o         (hit_o)
  );

  // maintenance
  sme_sad_mnt u_mnt (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_o    (init_done_o),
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
      .mnt_rvalid_i   (mnt_rvalid),
      .mnt_rdata_i    (mnt_rdata)
  );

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
        .mnt_req_i   (mnt_req[way]),
        .mnt_we_i    (mnt_we[way]),
        .mnt_addr_i  (mnt_row[way]),
        .mnt_wdata_i (mnt_wdata[way]),
        .mnt_ready_o (mnt_ready[way]),
        .mnt_rvalid_o(mnt_rvalid[way]),
        .mnt_rdata_o (mnt_rdata[way])
    );
  end

  `SME_ASSERT_KNOWN(InitDoneKnown, init_done_i)
  `SME_ASSERT(NoLookupBeforeSweep, sa_req_ready_o |-> init_done_o)
  `SME_ASSERT(NoMaintenanceBeforeSweep, sad_req_ready_o |-> init_done_o)

  // error reports
  assign err_valid_o   = 1'b0;
  assign err_table_o   = TABLE_BANK;
  assign err_address_o = '0;

endmodule
