// Maintenance port of the action, counter and descriptor tables
//
// We run one op at a time. Action rows are read and rewritten, and counter ops are issued, only
// in cycles when no lookup is at the read stage, which the top tells us a cycle ahead. A
// rewrite keeps the other epoch's copy from the row just read, and a row that read back
// uncorrectable is never rewritten. The descriptor RAM belongs to this port alone.
`include "sme_assert.svh"

module sme_act_maint
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_ecc_pkg::*;
#(
    localparam int unsigned RowWidth = $clog2(NumPolicies)
) (
    input logic clk_i,
    input logic rst_ni,

    // initialization sweep
    input logic                init_write_i,
    input logic [RowWidth-1:0] init_row_i,
    input logic                init_done_i,

    // requests from the inserter
    input  logic     act_req_valid_i,
    output logic     act_req_ready_o,
    input  act_req_t act_req_i,
    output logic     act_rsp_valid_o,
    output act_rsp_t act_rsp_o,

    // read stage slot, granted for the next cycle when free
    input  logic                slot_free_i,
    output logic [RowWidth-1:0] row_o,

    // action RAM
    output logic        action_read_o,
    output logic        action_write_o,
    output action_row_t action_wdata_o,
    input  logic        action_valid_i,
    input  action_row_t action_rdata_i,
    input  logic        action_uncorrectable_i,

    // counters
    output logic        counter_op_o,
    output logic        counter_clear_o,
    input  logic        counter_valid_i,
    input  logic [63:0] counter_packets_i,
    input  logic [63:0] counter_bytes_i,
    input  logic        counter_uncorrectable_i
);

  localparam int unsigned DescWidth = $bits(descriptor_t);
  localparam int unsigned DescCodeWidth = DescWidth + secded_parity_width(DescWidth);

  typedef enum logic [3:0] {
    STATE_IDLE,
    STATE_ACTION_READ,
    STATE_ACTION_WAIT,
    STATE_ACTION_WRITE,
    STATE_COUNTER_ISSUE,
    STATE_COUNTER_WAIT,
    STATE_DESC_ISSUE,
    STATE_DESC_FETCH,
    STATE_DESC_CHECK,
    STATE_RESPOND
  } state_e;

  state_e                          state_q;
  state_e                          state_d;
  act_req_t                        req_q;
  act_rsp_t                        rsp_q;
  action_row_t                     write_row_q;
  logic                            slot_read_q;
  logic                            slot_write_q;
  logic                            slot_counter_q;
  logic                            accept;

  action_row_t                     modified_row;

  logic        [DescCodeWidth-1:0] desc_rdata;
  logic        [DescCodeWidth-1:0] desc_code_q;
  logic        [DescCodeWidth-1:0] desc_wcode;
  descriptor_t                     desc_read;
  logic                            desc_single;
  logic                            desc_double;
  logic                            desc_req;
  logic                            desc_we;

  assign accept = act_req_valid_i && act_req_ready_o;
  assign act_req_ready_o = init_done_i && state_q == STATE_IDLE;

  // Row rewrite of WRITE_COPY and RETIRE; for RETIRE, req.epoch is the new epoch
  always_comb begin
    modified_row = action_rdata_i;
    if (req_q.op == ACT_OP_WRITE_COPY) begin
      modified_row.copy[req_q.epoch] = req_q.copy;
    end else if (req_q.revert) begin
      modified_row.copy[req_q.epoch] = action_rdata_i.copy[!req_q.epoch];
    end else begin
      modified_row.copy[!req_q.epoch] = action_rdata_i.copy[req_q.epoch];
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      STATE_IDLE: begin
        if (accept) begin
          unique case (act_req_i.op)
            ACT_OP_READ, ACT_OP_WRITE_COPY, ACT_OP_RETIRE: state_d = STATE_ACTION_READ;
            ACT_OP_COUNTER_READ, ACT_OP_COUNTER_CLEAR: state_d = STATE_COUNTER_ISSUE;
            ACT_OP_DESC_READ, ACT_OP_DESC_WRITE: state_d = STATE_DESC_ISSUE;
            default: state_d = STATE_RESPOND;
          endcase
        end
      end
      STATE_ACTION_READ: begin
        if (slot_free_i) state_d = STATE_ACTION_WAIT;
      end
      STATE_ACTION_WAIT: begin
        if (action_valid_i) begin
          if (req_q.op == ACT_OP_READ || action_uncorrectable_i) begin
            state_d = STATE_RESPOND;
          end else begin
            state_d = STATE_ACTION_WRITE;
          end
        end
      end
      STATE_ACTION_WRITE: begin
        if (slot_free_i) state_d = STATE_RESPOND;
      end
      STATE_COUNTER_ISSUE: begin
        if (slot_free_i) state_d = STATE_COUNTER_WAIT;
      end
      STATE_COUNTER_WAIT: begin
        if (counter_valid_i) state_d = STATE_RESPOND;
      end
      STATE_DESC_ISSUE: begin
        state_d = req_q.op == ACT_OP_DESC_WRITE ? STATE_RESPOND : STATE_DESC_FETCH;
      end
      STATE_DESC_FETCH: state_d = STATE_DESC_CHECK;
      STATE_DESC_CHECK: state_d = STATE_RESPOND;
      STATE_RESPOND: state_d = STATE_IDLE;
      default: state_d = STATE_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= STATE_IDLE;
      slot_read_q    <= 1'b0;
      slot_write_q   <= 1'b0;
      slot_counter_q <= 1'b0;
    end else begin
      state_q        <= state_d;
      slot_read_q    <= state_q == STATE_ACTION_READ && slot_free_i;
      slot_write_q   <= state_q == STATE_ACTION_WRITE && slot_free_i;
      slot_counter_q <= state_q == STATE_COUNTER_ISSUE && slot_free_i;
    end
  end

  // Request and response registers
  always_ff @(posedge clk_i) begin
    if (accept) begin
      req_q <= act_req_i;
      rsp_q <= '0;
    end
    if (state_q == STATE_ACTION_WAIT && action_valid_i) begin
      rsp_q.row           <= action_rdata_i;
      rsp_q.uncorrectable <= action_uncorrectable_i;
      write_row_q         <= modified_row;
    end
    if (state_q == STATE_ACTION_WRITE && slot_free_i) begin
      rsp_q.row <= write_row_q;
    end
    if (state_q == STATE_COUNTER_WAIT && counter_valid_i) begin
      rsp_q.packets       <= counter_packets_i;
      rsp_q.bytes         <= counter_bytes_i;
      rsp_q.uncorrectable <= counter_uncorrectable_i;
    end
    if (state_q == STATE_DESC_FETCH) begin
      desc_code_q <= desc_rdata;
    end
    if (state_q == STATE_DESC_CHECK) begin
      rsp_q.desc          <= desc_read;
      rsp_q.uncorrectable <= desc_double;
    end
  end

  assign act_rsp_valid_o = state_q == STATE_RESPOND;
  assign act_rsp_o       = rsp_q;

  // Slot outputs
  assign row_o           = RowWidth'(req_q.id);
  assign action_read_o   = slot_read_q;
  assign action_write_o  = slot_write_q;
  assign action_wdata_o  = write_row_q;
  assign counter_op_o    = slot_counter_q;
  assign counter_clear_o = req_q.clear || req_q.op == ACT_OP_COUNTER_CLEAR;

  // ---------------------------------------------------------------------------
  // Descriptor RAM
  // ---------------------------------------------------------------------------

  assign desc_req        = init_write_i || state_q == STATE_DESC_ISSUE;
  assign desc_we         = init_write_i || req_q.op == ACT_OP_DESC_WRITE;

  sme_secded_enc #(
      .DataWidth(DescWidth)
  ) u_desc_enc (
      .data_i(init_write_i ? '0 : req_q.desc),
      .code_o(desc_wcode)
  );

  sme_ram_1rw #(
      .Width(DescCodeWidth),
      .Depth(NumPolicies)
  ) u_desc_ram (
      .clk_i  (clk_i),
      .req_i  (desc_req),
      .we_i   (desc_we),
      .addr_i (init_write_i ? init_row_i : row_o),
      .wdata_i(desc_wcode),
      .rdata_o(desc_rdata)
  );

  sme_secded_dec #(
      .DataWidth(DescWidth)
  ) u_desc_dec (
      .code_i  (desc_code_q),
      .data_o  (desc_read),
      .single_o(desc_single),
      .double_o(desc_double)
  );

  // Corrected single-bit errors stay in the RAM until software rewrites the descriptor
  logic unused_desc_single;
  assign unused_desc_single = desc_single;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `SME_ASSERT_KNOWN(ReqValidKnown, act_req_valid_i)
  `SME_ASSERT_KNOWN(SlotFreeKnown, slot_free_i)
  `SME_ASSERT(ReqKnown, act_req_valid_i |-> !$isunknown(act_req_i))
  `SME_ASSERT(ReqHeld, act_req_valid_i && !act_req_ready_o |=> act_req_valid_i && $stable(act_req_i
                                                                                             ))
  `SME_ASSERT(
      ReqOpDefined,
      act_req_valid_i |-> act_req_i.op inside {ACT_OP_READ, ACT_OP_WRITE_COPY, ACT_OP_RETIRE, ACT_OP_COUNTER_READ, ACT_OP_COUNTER_CLEAR, ACT_OP_DESC_READ, ACT_OP_DESC_WRITE})
  `SME_ASSERT(ReqIdInRange, act_req_valid_i |-> 32'(act_req_i.id) < NumPolicies)
  `SME_ASSERT(
      CopyActionDefined,
      act_req_valid_i && act_req_i.op == ACT_OP_WRITE_COPY && act_req_i.copy.present |-> act_req_i.copy.action inside {ACTION_BYPASS, ACTION_DISCARD, ACTION_PROTECT})
  `SME_ASSERT(RspPulse, act_rsp_valid_o |=> !act_rsp_valid_o)
  `SME_ASSERT(SlotOnlyWhenFree, action_read_o || action_write_o || counter_op_o |-> $past
                                (slot_free_i))
  `SME_ASSERT(OneSlotUse, $onehot0({action_read_o, action_write_o, counter_op_o}))
  `SME_ASSERT(NoReqDuringInit, init_write_i |-> state_q == STATE_IDLE)
  `SME_ASSERT(ActionReturnExpected, action_valid_i |-> state_q == STATE_ACTION_WAIT)
  `SME_ASSERT(CounterReturnExpected, counter_valid_i |-> state_q == STATE_COUNTER_WAIT)

endmodule
