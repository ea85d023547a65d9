// SA lifetimes: the limits table and the bounds of the limit compares
//
// Ops read their SA's limits in the read stage, where SA_OP_ADD and SA_OP_LIMITS write them
// instead. After the ECC stage the limits become bounds for the op (limit less one, limit less the
// length), which go to the compute stage of sme_seq_update from a register. The compares and the
// event port sit there, in the same cycle as the row they judge.
`include "sme_assert.svh"

module sme_life
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_ecc_pkg::*;
  import sme_ram_pkg::*;
  import sme_seq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // initialization sweep
    input logic                  init_write_i,
    input logic [SaRowWidth-1:0] init_row_i,

    // op in the read stage
    input upd_op_t read_op_i,
    input sa_op_t  command_i,

    // op in the ECC stage, and the bounds it meets in the compute stage
    input  upd_op_t    decode_op_i,
    output logic       limits_bad_o,
    output sa_bounds_t bounds_o,

    // uncorrectable limits words read by ops
    output logic                  report_valid_o,
    output logic [SaRowWidth-1:0] report_row_o
);

  localparam int unsigned LimitsParity = secded_parity_width(LimitsWidth);
  localparam int unsigned LimitsCodeWidth = LimitsWidth + LimitsParity;
  localparam logic [LimitsCodeWidth-1:0] LimitsPoison = LimitsCodeWidth'(secded_poison(
      LimitsWidth
  ));

  // ---------------------------------------------------------------------------
  // Limits table, even and odd rows in two banks
  // ---------------------------------------------------------------------------

  localparam int unsigned Banks = 2;
  localparam int unsigned LimitsRowWidth = SaRowWidth - 1;
  localparam int unsigned LimitsBankRows = NumSas / Banks;
  localparam int unsigned LimitsReadLatency = ram_1rw_read_latency(
      LimitsCodeWidth, LimitsBankRows, LimitsGroupRows
  );
  localparam int unsigned LimitsWriteLatency = ram_1rw_write_latency(
      LimitsCodeWidth, LimitsBankRows, LimitsGroupRows
  );

  if (NumSas % Banks != 0) begin : g_bank_check
    $error("sme_life: the limits banks need an even number of SAs");
  end

  // The bounds are due in the compute stage, two cycles after the RAM register, and the scrub
  // write-back takes a bank in the cycle it finds it free, so each bank must be one row group.
  if (LimitsReadLatency != 1 || LimitsWriteLatency != 0) begin : g_latency_check
    $error("sme_life: a limits bank of more than one row group misses the compute stage");
  end

  logic                                   command_write;
  logic                                   scrub_read;
  logic                                   op_access;
  logic                                   op_read;
  logic                                   op_bank;
  logic                                   writeback;
  logic       [          Banks-1:0]       bank_req;
  logic       [          Banks-1:0]       bank_we;
  logic       [          Banks-1:0][LimitsRowWidth-1:0] bank_row;
  logic       [          Banks-1:0][LimitsCodeWidth-1:0] bank_wcode;
  logic       [          Banks-1:0][LimitsCodeWidth-1:0] bank_rcode;
  logic       [LimitsCodeWidth-1:0]       command_code;
  logic       [LimitsCodeWidth-1:0]       pending_code;
  logic       [LimitsCodeWidth-1:0]       corrected_code;

  // scrub write-back owed
  logic                                   pending_q;
  logic       [     SaRowWidth-1:0]       pending_row_q;
  sa_limits_t                             pending_data_q;
  logic                                   pending_poison_q;

  // scrub read in flight, dropped when a command rewrites its row meanwhile
  logic       [     SaRowWidth-1:0]       scrub_row_q;
  logic                                   scrub_clean_q;

  assign command_write = read_op_i.valid && read_op_i.kind == UPD_COMMAND &&
                         (command_i.op == SA_OP_ADD || command_i.op == SA_OP_LIMITS);
  assign scrub_read = read_op_i.valid && read_op_i.kind == UPD_SCRUB;
  assign op_access = read_op_i.valid && read_op_i.index_ok && read_op_i.kind != UPD_EVENT;
  assign op_read = op_access && !command_write;
  assign op_bank = read_op_i.index[0];

  // A corrected word goes back in the first cycle its bank is free. The scrub op of the next row
  // always leaves it free, so the write-back never takes a scrub slot of its own.
  assign writeback = pending_q && !init_write_i && !(op_access && op_bank == pending_row_q[0]);

  sme_secded_enc #(
      .DataWidth(LimitsWidth)
  ) u_command_enc (
      .data_i(command_i.limits),
      .code_o(command_code)
  );

  sme_secded_enc #(
      .DataWidth(LimitsWidth)
  ) u_pending_enc (
      .data_i(pending_data_q),
      .code_o(corrected_code)
  );

  // an uncorrectable row is written back as poison, never re-encoded
  assign pending_code = pending_poison_q ? LimitsPoison : corrected_code;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic op_here;
    logic writeback_here;

    assign op_here = op_access && op_bank == bank[0];
    assign writeback_here = writeback && pending_row_q[0] == bank[0];

    always_comb begin
      if (init_write_i) begin
        bank_req[bank]   = init_row_i[0] == bank[0];
        bank_we[bank]    = 1'b1;
        bank_row[bank]   = init_row_i[SaRowWidth-1:1];
        bank_wcode[bank] = '0;
      end else if (writeback_here) begin
        bank_req[bank]   = 1'b1;
        bank_we[bank]    = 1'b1;
        bank_row[bank]   = pending_row_q[SaRowWidth-1:1];
        bank_wcode[bank] = pending_code;
      end else begin
        bank_req[bank]   = op_here;
        bank_we[bank]    = command_write;
        bank_row[bank]   = read_op_i.index[SaRowWidth-1:1];
        bank_wcode[bank] = command_code;
      end
    end

    sme_ram_1rw_groups #(
        .Width       (LimitsCodeWidth),
        .Depth       (LimitsBankRows),
        .GroupRows   (LimitsGroupRows),
        .ReadLatency (LimitsReadLatency),
        .WriteLatency(LimitsWriteLatency)
    ) u_table (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_req[bank]),
        .we_i   (bank_we[bank]),
        .addr_i (bank_row[bank]),
        .wdata_i(bank_wcode[bank]),
        .rdata_o(bank_rcode[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Read pipeline: RAM register, then ECC and bounds
  // ---------------------------------------------------------------------------

  logic                             fetch_read_q;
  logic                             fetch_scrub_q;
  logic                             fetch_report_q;
  logic                             fetch_bank_q;
  logic       [     SaRowWidth-1:0] fetch_row_q;
  logic                             decode_read_q;
  logic                             decode_scrub_q;
  logic                             decode_report_q;
  logic       [     SaRowWidth-1:0] decode_row_q;
  logic       [LimitsCodeWidth-1:0] decode_code_q;
  sa_limits_t                       decoded;
  logic                             decoded_single;
  logic                             decoded_double;
  sa_bounds_t                       bounds_q;
  logic                             limits_bad_q;
  logic                             report_q;
  logic       [     SaRowWidth-1:0] report_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_read_q    <= 1'b0;
      fetch_scrub_q   <= 1'b0;
      fetch_report_q  <= 1'b0;
      decode_read_q   <= 1'b0;
      decode_scrub_q  <= 1'b0;
      decode_report_q <= 1'b0;
      report_q        <= 1'b0;
    end else begin
      fetch_read_q    <= op_read;
      fetch_scrub_q   <= scrub_read;
      fetch_report_q  <= op_read && read_op_i.kind != UPD_COMMAND;
      decode_read_q   <= fetch_read_q;
      decode_scrub_q  <= fetch_scrub_q;
      decode_report_q <= fetch_report_q;
      report_q        <= decode_report_q && decoded_double;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_read) begin
      fetch_bank_q <= op_bank;
      fetch_row_q  <= read_op_i.index;
    end
    if (fetch_read_q) begin
      decode_code_q <= bank_rcode[fetch_bank_q];
      decode_row_q  <= fetch_row_q;
    end
    if (decode_read_q) begin
      bounds_q     <= bounds_of(decoded, decode_op_i.kind == UPD_ALLOC, decode_op_i.length);
      limits_bad_q <= decoded_double;
      report_row_q <= decode_row_q;
    end
  end

  sme_secded_dec #(
      .DataWidth(LimitsWidth)
  ) u_dec (
      .code_i  (decode_code_q),
      .data_o  (decoded),
      .single_o(decoded_single),
      .double_o(decoded_double)
  );

  // outputs straight from registers, so no path crosses sme_life in one cycle
  assign bounds_o       = bounds_q;
  assign limits_bad_o   = limits_bad_q;
  assign report_valid_o = report_q;
  assign report_row_o   = report_row_q;

  // ---------------------------------------------------------------------------
  // Scrub write-back
  // ---------------------------------------------------------------------------

  logic scrub_found;
  logic command_hits_pending;
  logic command_hits_scrub;

  assign scrub_found = decode_scrub_q && scrub_clean_q && !command_hits_scrub &&
                       (decoded_single || decoded_double);
  assign command_hits_pending = command_write && read_op_i.index == pending_row_q;
  assign command_hits_scrub = command_write && read_op_i.index == scrub_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q     <= 1'b0;
      scrub_clean_q <= 1'b0;
    end else begin
      if (scrub_read) begin
        scrub_clean_q <= 1'b1;
      end else if (command_hits_scrub) begin
        scrub_clean_q <= 1'b0;
      end

      if (scrub_found) begin
        pending_q <= 1'b1;
      end else if (writeback || command_hits_pending) begin
        pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (scrub_read) begin
      scrub_row_q <= read_op_i.index;
    end
    if (scrub_found) begin
      pending_row_q    <= scrub_row_q;
      pending_data_q   <= decoded;
      pending_poison_q <= decoded_double;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `SME_ASSERT(NoOpDuringInit, init_write_i |-> !read_op_i.valid)
  `SME_ASSERT(BoundsOfOwnOp,
              decode_read_q |-> decode_op_i.valid && decode_op_i.index == decode_row_q)
  `SME_ASSERT(WritebackBeforeNextScrub, scrub_read && pending_q |-> writeback)
  `SME_ASSERT(NoWritebackDuringInit, init_write_i |-> !writeback)

endmodule
