// Completion and event queue
//
// Completions and datapath events share one SECDED coded RAM FIFO behind a two-entry input stage,
// which takes them in order, a completion ahead of an event of the same cycle, and passes its
// oldest entry on in every cycle. A completion is taken in the cycle it is offered whenever the
// queue has room. The event's room comes from two flags worked out a cycle ahead, one for a
// cycle with a completion and one without, so evt_ready_o does not depend on evt_valid_i.
`include "sme_assert.svh"

module sme_csr_evq
  import sme_pkg::*;
  import sme_ecc_pkg::*;
#(
    localparam int unsigned CountWidth = $clog2(EvqDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // completion from the sequencer
    input  logic       cpl_valid_i,
    input  evq_entry_t cpl_i,
    output logic       cpl_taken_o,

    // datapath events
    input  logic evt_valid_i,
    input  evt_t evt_i,
    output logic evt_ready_o,
    output logic evt_dropped_o,

    // oldest entry
    output logic                        head_valid_o,
    output evq_entry_t                  head_o,
    input  logic                        pop_i,
    output logic       [CountWidth-1:0] count_o
);

  localparam int unsigned EvqEntryWidth = $bits(evq_entry_t);
  localparam int unsigned CodeWidth = EvqEntryWidth + secded_parity_width(EvqEntryWidth);
  localparam int unsigned OccupancyWidth = CountWidth + 1;
  localparam int unsigned StageDepth = 2;
  localparam int unsigned StageCountWidth = $clog2(StageDepth + 1);

  logic [CountWidth-1:0] fifo_count;
  logic [OccupancyWidth-1:0] occupancy;
  logic [OccupancyWidth-1:0] occupancy_after_cpl;
  logic [OccupancyWidth-1:0] occupancy_next;
  logic [StageCountWidth-1:0] stage_count_next;
  logic popped;
  logic evt_taken;
  logic room_alone_q;
  logic room_with_cpl_q;
  logic stage_empty;
  logic stage_push;
  logic cpl_direct;
  logic cpl_staged;
  logic [StageCountWidth-1:0] stage_base;
  logic [StageCountWidth-1:0] event_slot;
  logic push_valid;
  logic push_ready;
  evq_entry_t push_entry;
  // A net, so that a testbench can force single bits of a stored word
  wire [CodeWidth-1:0] push_code;
  logic [CodeWidth-1:0] pop_code;
  logic [EvqEntryWidth-1:0] pop_data;
  logic pop_single;
  logic pop_double;
  evq_entry_t stored_entry;
  evq_entry_t error_entry;
  evq_entry_t event_entry;

  logic [StageCountWidth-1:0] stage_count_q;
  evq_entry_t [StageDepth-1:0] stage_q;

  // Admission
  // The stage passes one entry on in every cycle and takes at most two, so a completion always
  // finds a slot. An event that arrives with a completion while the stage is full is dropped and
  // counted as for a full queue, because the completion must not wait and sme_seq cannot hold
  // a limit event.
  assign occupancy = OccupancyWidth'(fifo_count) + OccupancyWidth'(stage_count_q);
  assign cpl_taken_o = rst_ni && cpl_valid_i && occupancy < OccupancyWidth'(EvqDepth);
  assign occupancy_after_cpl = occupancy + OccupancyWidth'(cpl_taken_o);
  assign stage_empty = stage_count_q == '0;
  assign stage_push = !stage_empty;
  assign cpl_direct = cpl_taken_o && stage_empty;
  assign cpl_staged = cpl_taken_o && !stage_empty;
  assign stage_base = stage_count_q - StageCountWidth'(stage_push);
  assign event_slot = stage_base + StageCountWidth'(cpl_staged);

  // Event room
  // The event's ready goes to other units in the cycle it is used, so it comes from flops and a
  // mux on the sequencer's completion valid, which is a decode of its state register. Without a
  // completion the stage always has a slot, and with one it has a slot while it holds at most one.
  // The flags are reset to 0, so no event is taken in reset, and they are set at the first edge
  // after it. No source can offer an event before that edge, because every source is reset too.
  assign evt_ready_o = cpl_valid_i ? room_with_cpl_q : room_alone_q;
  assign evt_taken = rst_ni && evt_valid_i && evt_ready_o;
  assign evt_dropped_o = rst_ni && evt_valid_i && !evt_ready_o;

  assign popped = head_valid_o && pop_i;
  assign stage_count_next = event_slot + StageCountWidth'(evt_taken);
  assign occupancy_next = occupancy_after_cpl + OccupancyWidth'(evt_taken) -
                          OccupancyWidth'(popped);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_alone_q    <= 1'b0;
      room_with_cpl_q <= 1'b0;
    end else begin
      room_alone_q <= occupancy_next < OccupancyWidth'(EvqDatapathLimit);
      room_with_cpl_q <= occupancy_next < OccupancyWidth'(EvqDatapathLimit - 1) &&
                         stage_count_next < StageCountWidth'(StageDepth);
    end
  end

  always_comb begin
    event_entry          = '0;
    event_entry.is_event = 1'b1;
    event_entry.kind     = evt_i.kind;
    event_entry.data     = evt_i.data;
  end

  // Input stage, oldest in slot 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_count_q <= '0;
    end else begin
      stage_count_q <= stage_count_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_push) begin
      stage_q[0] <= stage_q[1];
    end
    if (cpl_staged) begin
      stage_q[stage_base[0]] <= cpl_i;
    end
    if (evt_taken) begin
      stage_q[event_slot[0]] <= event_entry;
    end
  end

  // Push port
  assign push_valid = stage_push || cpl_direct;
  assign push_entry = stage_empty ? cpl_i : stage_q[0];

  sme_secded_enc #(
      .DataWidth(EvqEntryWidth)
  ) u_enc (
      .data_i(push_entry),
      .code_o(push_code)
  );

  sme_fifo_ram #(
      .Width(CodeWidth),
      .Depth(EvqDepth)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_code),
      .pop_valid_o (head_valid_o),
      .pop_ready_i (pop_i),
      .pop_data_o  (pop_code),
      .count_o     (fifo_count)
  );

  // Head
  // An uncorrectable head is shown as an ECC event naming this queue, since its own fields
  // can't be trusted.
  sme_secded_dec #(
      .DataWidth(EvqEntryWidth)
  ) u_dec (
      .code_i  (pop_code),
      .data_o  (pop_data),
      .single_o(pop_single),
      .double_o(pop_double)
  );

  assign stored_entry = evq_entry_t'(pop_data);

  always_comb begin
    error_entry          = '0;
    error_entry.is_event = 1'b1;
    error_entry.kind     = EVENT_ECC_UNCORRECTABLE;
    error_entry.data[0]  = 32'(TABLE_EVQ);
  end

  assign head_o  = pop_double ? error_entry : stored_entry;
  assign count_o = fifo_count;

  logic unused_single;
  assign unused_single = pop_single;

  // Assertions
  `SME_ASSERT_KNOWN(CplValidKnown, cpl_valid_i)
  `SME_ASSERT_KNOWN(EvtValidKnown, evt_valid_i)
  `SME_ASSERT_KNOWN(PopKnown, pop_i)
  `SME_ASSERT(CplHeld, cpl_valid_i && !cpl_taken_o |=> cpl_valid_i && $stable(cpl_i))
  `SME_ASSERT(PushHasRoom, push_valid |-> push_ready)
  `SME_ASSERT(CplTakenWithRoom, cpl_valid_i && 32'(occupancy) < EvqDepth |-> cpl_taken_o)
  `SME_ASSERT(StageNeverOverrun, 32'(stage_count_q) <= StageDepth)
  `SME_ASSERT(QueueNeverOver, 32'(occupancy) <= EvqDepth)
  `SME_ASSERT(NoEventRightAfterReset, !$past(rst_ni) |-> !evt_valid_i)

`ifndef SYNTHESIS
  // Shadow of the entry kinds in queue order, to count the events held at any time
  logic [StageDepth-1:0] stage_kind_q;
  logic push_is_event;
  logic [EvqDepth-1:0] kind_q;
  logic [$clog2(EvqDepth)-1:0] kind_write_q;
  logic [$clog2(EvqDepth)-1:0] kind_read_q;
  logic [CountWidth-1:0] events_q;
  logic [CountWidth-1:0] events_d;
  logic head_is_event;

  assign head_is_event = kind_q[kind_read_q];
  assign push_is_event = !stage_empty && stage_kind_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_kind_q <= '0;
    end else begin
      if (stage_push) begin
        stage_kind_q[0] <= stage_kind_q[1];
      end
      if (cpl_staged) begin
        stage_kind_q[stage_base[0]] <= 1'b0;
      end
      if (evt_taken) begin
        stage_kind_q[event_slot[0]] <= 1'b1;
      end
    end
  end

  always_comb begin
    events_d = events_q;
    if (evt_taken) begin
      events_d = events_d + 1'b1;
    end
    if (head_valid_o && pop_i && head_is_event) begin
      events_d = events_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q       <= '0;
      kind_write_q <= '0;
      kind_read_q  <= '0;
      events_q     <= '0;
    end else begin
      if (push_valid) begin
        kind_q[kind_write_q] <= push_is_event;
        kind_write_q         <= kind_write_q + 1'b1;
      end
      if (head_valid_o && pop_i) begin
        kind_read_q <= kind_read_q + 1'b1;
      end
      events_q <= events_d;
    end
  end

  // the room rule of the specification, which the flags must give in every cycle
  logic room_rule;
  assign room_rule = event_slot < StageCountWidth'(StageDepth) &&
                     occupancy_after_cpl < OccupancyWidth'(EvqDatapathLimit);

  `SME_ASSERT(EventRoomExact, $past(rst_ni) |-> evt_ready_o == room_rule)
  `SME_ASSERT(EventsKeepLastEntry, 32'(events_q) <= EvqDatapathLimit)
  `SME_ASSERT(HeadKindMatches,
              head_valid_o && !pop_double |-> stored_entry.is_event == head_is_event)
`endif

endmodule
