// SA lifetimes: the limits table, limit compares and the event port
//
// Every update op reads its SA's limits in its read stage, except command ops, which write them
// there instead (SA_OP_ADD and SA_OP_LIMITS), and a scrub op that owes a write-back. The limits
// reach the compute stage decoded, where we compare the counts the op would leave against them
// and the pipeline turns the result into crossings. The write stage posts at most one owed event
// a cycle, and tells the pipeline which one was taken so that the row can record it.
`include "sme_assert.svh"

module sme_life
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_ecc_pkg::*;
  import sme_seq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // initialization sweep
    input logic                  init_write_i,
    input logic [SaRowWidth-1:0] init_row_i,

    // op in the read stage
    input  upd_op_t read_op_i,
    input  sa_op_t  command_i,
    output logic    writeback_pending_o,

    // compute stage
    input  logic                   compute_valid_i,
    input  dir_e                   dir_i,
    input  logic [   SeqWidth-1:0] seq_i,
    input  logic [ CountWidth-1:0] packets_i,
    input  logic [ CountWidth-1:0] bytes_i,
    input  logic [LengthWidth-1:0] length_i,
    input  logic [   SeqWidth-1:0] commit_seq_i,
    input  logic                   advance_i,
    output logic                   limits_bad_o,
    output logic                   soft_reach_o,
    output logic                   hard_reach_o,

    // events owed by the op in the compute stage
    input  event_set_t                  owed_i,
    input  logic       [SaRowWidth-1:0] owed_index_i,
    input  logic       [SaGenWidth-1:0] owed_gen_i,
    output logic                        evt_valid_o,
    output evt_t                        evt_o,
    input  logic                        evt_taken_i,
    output event_set_t                  reported_o
);

  localparam int unsigned LimitsParity = secded_parity_width(LimitsWidth);
  localparam int unsigned LimitsCodeWidth = LimitsWidth + LimitsParity;
  localparam logic [LimitsCodeWidth-1:0] LimitsPoison = LimitsCodeWidth'(secded_poison(
      LimitsWidth
  ));

  // ---------------------------------------------------------------------------
  // Limits table
  // ---------------------------------------------------------------------------

  logic                             command_write;
  logic                             scrub_read;
  logic                             writeback;
  logic                             table_req;
  logic                             table_we;
  logic       [     SaRowWidth-1:0] table_row;
  sa_limits_t                       table_wdata;
  logic       [LimitsCodeWidth-1:0] table_wcode;
  logic       [LimitsCodeWidth-1:0] table_rcode;
  logic       [LimitsCodeWidth-1:0] encoded;

  // scrub write-back owed
  logic                             pending_q;
  logic       [     SaRowWidth-1:0] pending_row_q;
  sa_limits_t                       pending_data_q;
  logic                             pending_poison_q;

  // scrub read in flight, dropped when a command rewrites its row meanwhile
  logic       [     SaRowWidth-1:0] scrub_row_q;
  logic                             scrub_clean_q;

  assign command_write = read_op_i.valid && read_op_i.kind == UPD_COMMAND &&
                         (command_i.op == SA_OP_ADD || command_i.op == SA_OP_LIMITS);
  assign writeback = read_op_i.valid && read_op_i.kind == UPD_SCRUB &&
                     read_op_i.limits_writeback && pending_q;
  assign scrub_read = read_op_i.valid && read_op_i.kind == UPD_SCRUB && !writeback;

  assign table_req = init_write_i || (read_op_i.valid && read_op_i.index_ok);
  assign table_we = init_write_i || command_write || writeback;

  always_comb begin
    if (init_write_i) begin
      table_row = init_row_i;
    end else if (writeback) begin
      table_row = pending_row_q;
    end else begin
      table_row = read_op_i.index;
    end
  end

  always_comb begin
    if (init_write_i) begin
      table_wdata = '0;
    end else if (writeback) begin
      table_wdata = pending_data_q;
    end else begin
      table_wdata = command_i.limits;
    end
  end

  sme_secded_enc #(
      .DataWidth(LimitsWidth)
  ) u_enc (
      .data_i(table_wdata),
      .code_o(encoded)
  );

  // an uncorrectable row is written back as poison, never re-encoded
  assign table_wcode = writeback && pending_poison_q ? LimitsPoison : encoded;

  sme_ram_1rw #(
      .Width(LimitsCodeWidth),
      .Depth(NumSas)
  ) u_table (
      .clk_i  (clk_i),
      .req_i  (table_req),
      .we_i   (table_we),
      .addr_i (table_row),
      .wdata_i(table_wcode),
      .rdata_o(table_rcode)
  );

  // ---------------------------------------------------------------------------
  // Read pipeline: RAM register, then ECC
  // ---------------------------------------------------------------------------

  logic                             fetch_read_q;
  logic                             fetch_scrub_q;
  logic                             decode_read_q;
  logic                             decode_scrub_q;
  logic       [LimitsCodeWidth-1:0] decode_code_q;
  sa_limits_t                       decoded;
  logic                             decoded_single;
  logic                             decoded_double;
  sa_limits_t                       limits_q;
  logic                             limits_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_read_q   <= 1'b0;
      fetch_scrub_q  <= 1'b0;
      decode_read_q  <= 1'b0;
      decode_scrub_q <= 1'b0;
    end else begin
      fetch_read_q   <= table_req && !table_we;
      fetch_scrub_q  <= scrub_read && table_req;
      decode_read_q  <= fetch_read_q;
      decode_scrub_q <= fetch_scrub_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_read_q) begin
      decode_code_q <= table_rcode;
    end
    if (decode_read_q) begin
      limits_q     <= decoded;
      limits_bad_q <= decoded_double;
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
      if (scrub_read && table_req) begin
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
    if (scrub_read && table_req) begin
      scrub_row_q <= read_op_i.index;
    end
    if (scrub_found) begin
      pending_row_q    <= scrub_row_q;
      pending_data_q   <= decoded;
      pending_poison_q <= decoded_double;
    end
  end

  assign writeback_pending_o = pending_q || scrub_found;

  // ---------------------------------------------------------------------------
  // Limit compares at the compute stage
  // ---------------------------------------------------------------------------

  // Whether value + step reaches limit, as the sign of one three-operand sum, so the loop through
  // the compute stage holds a carry-save row and one carry chain rather than an add and a compare.
  function automatic logic reaches(logic [63:0] value, logic [LengthWidth-1:0] step,
                                   logic [63:0] limit);
    logic [65:0] sum;
    sum = {2'b00, value} + 66'(step) + {2'b11, ~limit} + 66'd1;
    return limit != '0 && !sum[65];
  endfunction

  logic seq_soft;
  logic seq_hard;
  logic inbound;

  assign inbound = dir_i == DIR_IN;

  always_comb begin
    if (!inbound) begin
      seq_soft = reaches(seq_i, LengthWidth'(1), limits_q.soft_seq);
      seq_hard = reaches(seq_i, LengthWidth'(1), limits_q.hard_seq);
    end else if (advance_i) begin
      seq_soft = reaches(commit_seq_i, '0, limits_q.soft_seq);
      seq_hard = reaches(commit_seq_i, '0, limits_q.hard_seq);
    end else begin
      seq_soft = reaches(seq_i, '0, limits_q.soft_seq);
      seq_hard = reaches(seq_i, '0, limits_q.hard_seq);
    end
  end

  assign soft_reach_o = seq_soft || reaches(
      packets_i, LengthWidth'(1), limits_q.soft_packets
  ) || reaches(
      bytes_i, length_i, limits_q.soft_bytes
  );
  assign hard_reach_o = seq_hard || reaches(
      packets_i, LengthWidth'(1), limits_q.hard_packets
  ) || reaches(
      bytes_i, length_i, limits_q.hard_bytes
  );
  assign limits_bad_o = limits_bad_q;

  // ---------------------------------------------------------------------------
  // Event port, at the write stage
  // ---------------------------------------------------------------------------

  // the choice waits for the write stage, off the compute loop
  logic                        owed_valid_q;
  event_set_t                  owed_q;
  logic       [SaRowWidth-1:0] owed_index_q;
  logic       [SaGenWidth-1:0] owed_gen_q;
  event_set_t                  post;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_valid_q <= 1'b0;
    end else begin
      owed_valid_q <= compute_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (compute_valid_i) begin
      owed_q       <= owed_i;
      owed_index_q <= owed_index_i;
      owed_gen_q   <= owed_gen_i;
    end
  end

  // soft before hard before exhaustion, the order in which they are normally crossed
  always_comb begin
    post = '0;
    for (int unsigned kind = 0; kind < NumLimitEvents; kind++) begin
      post[kind] = owed_valid_q && owed_q[kind] && !(|post);
    end
  end

  always_comb begin
    evt_o = '0;
    evt_o.kind    = post[EventSoft] ? EVENT_SA_SOFT_LIMIT :
                    post[EventHard] ? EVENT_SA_HARD_LIMIT : EVENT_SA_SEQ_EXHAUSTED;
    evt_o.data[0] = 32'({SaIndexWidth'(owed_index_q), owed_gen_q});
  end

  assign evt_valid_o = |post;
  assign reported_o  = evt_taken_i ? post : '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `SME_ASSERT_KNOWN(EvtValidKnown, evt_valid_o)
  `SME_ASSERT(EvtKnown, evt_valid_o |-> !$isunknown({evt_o, evt_taken_i}))
  `SME_ASSERT(OneEventPosted, $onehot0(post))
  `SME_ASSERT(TakenOnlyWhenPosted, evt_taken_i |-> evt_valid_o)
  `SME_ASSERT(NoOpDuringInit, init_write_i |-> !read_op_i.valid)
  `SME_ASSERT(OneTableWrite, $onehot0({init_write_i, command_write, writeback}))
  `SME_ASSERT(WritebackOnlyInScrub, writeback |-> !command_write)

endmodule
