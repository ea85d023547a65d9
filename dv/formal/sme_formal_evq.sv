// Admission, order and conservation of the completion and event queue, for the proof flow
`include "sme_formal_track.svh"

module sme_formal_evq
  import sme_pkg::*;
  import sme_ecc_pkg::*;
#(
    parameter int unsigned WaitBound = 0
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       cpl_valid_i,
    input evq_entry_t cpl_i,
    input logic       evt_valid_i,
    input evt_t       evt_i,
    input logic       pop_i,
    input logic       pick_i,
    input logic       pick_event_i
);

  localparam int unsigned Depth = EvqDepth;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned AddressWidth = $clog2(Depth);
  localparam int unsigned EntryWidth = $bits(evq_entry_t);
  localparam int unsigned CodeWidth = EntryWidth + secded_parity_width(EntryWidth);

  logic                        cpl_taken;
  logic                        evt_ready;
  logic                        evt_taken;
  logic                        evt_dropped;
  logic                        head_valid;
  evq_entry_t                  head;
  logic       [CountWidth-1:0] count;
  logic                        pop;

  sme_csr_evq u_evq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cpl_valid_i  (cpl_valid_i),
      .cpl_i        (cpl_i),
      .cpl_taken_o  (cpl_taken),
      .evt_valid_i  (evt_valid_i),
      .evt_i        (evt_i),
      .evt_ready_o  (evt_ready),
      .evt_dropped_o(evt_dropped),
      .head_valid_o (head_valid),
      .head_o       (head),
      .pop_i        (pop_i),
      .count_o      (count)
  );

  assign pop = head_valid && pop_i;
  assign evt_taken = rst_ni && evt_valid_i && evt_ready;

  // Reset in the first cycle only. The event sources are reset with the queue, so none offers an
  // event in the first cycle after it.
  logic started_q = 1'b0;
  logic settled_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_ff @(posedge clk_i) settled_q <= started_q;
  always_comb assume (rst_ni == started_q);
  always_comb assume (settled_q || !evt_valid_i);

  // Entries taken and not yet popped, and those of them not yet counted in count_o. The
  // stage passes its oldest entry on in every cycle that it holds one.
  logic [CountWidth-1:0] held_q;
  logic [CountWidth-1:0] staged;
  logic                  stage_move;
  logic                  cpl_staged;
  logic [CountWidth-1:0] stage_base;
  logic [CountWidth-1:0] room_used;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_q <= '0;
    else held_q <= held_q + CountWidth'(cpl_taken) + CountWidth'(evt_taken) - CountWidth'(pop);
  end

  assign staged = held_q - count;
  assign stage_move = staged != '0;
  assign cpl_staged = cpl_taken && stage_move;
  assign stage_base = staged - CountWidth'(stage_move);
  assign room_used = held_q + CountWidth'(cpl_taken);

  evq_entry_t event_entry;
  always_comb begin
    event_entry          = '0;
    event_entry.is_event = 1'b1;
    event_entry.kind     = evt_i.kind;
    event_entry.data     = evt_i.data;
  end

  // One entry picked at random is followed from the cycle it is taken to its pop. Entries
  // wait in the stage in the order taken, a completion ahead of an event of the same cycle,
  // and a completion that finds the stage empty joins the FIFO at once.
  logic                        tracking;
  logic                        in_stage;
  logic       [ CodeWidth-1:0] tracked_word;
  logic       [CountWidth-1:0] ahead;
  logic                        stage_slot_q;
  evq_entry_t                  tracked_q;
  logic                        tracked_enters;
  logic                        tracked_head;
  logic                        pick_cpl;
  logic                        pick_evt;

  assign pick_cpl = !tracking && pick_i && cpl_taken && !pick_event_i;
  assign pick_evt = !tracking && pick_i && evt_taken && (pick_event_i || !cpl_taken);
  assign tracked_enters = tracking && in_stage && stage_move && !stage_slot_q;

  sme_formal_track #(
      .Staged    (1'b1),
      .Width     (CodeWidth),
      .CountWidth(CountWidth)
  ) u_track (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pick_i      (pick_cpl || pick_evt),
      .outside_i   (pick_evt || stage_move),
      .enter_i     (tracked_enters),
      .word_i      (u_evq.push_code),
      .ahead_i     (count - CountWidth'(pop)),
      .held_i      (count),
      .head_valid_i(head_valid),
      .pop_i       (pop),
      .tracking_o  (tracking),
      .outside_o   (in_stage),
      .word_o      (tracked_word),
      .ahead_o     (ahead),
      .head_o      (tracked_head),
      .leave_o     ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_slot_q <= 1'b0;
      tracked_q    <= '0;
    end else if (pick_cpl) begin
      stage_slot_q <= 1'(stage_base);
      tracked_q    <= cpl_i;
    end else if (pick_evt) begin
      stage_slot_q <= 1'(stage_base + CountWidth'(cpl_staged));
      tracked_q    <= event_entry;
    end else if (tracking && in_stage && !tracked_enters && stage_move) begin
      stage_slot_q <= 1'b0;
    end
  end

  // An entry in the FIFO waits at most one cycle for the head, the read register of the RAM
  logic stalled_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stalled_q <= 1'b0;
    else stalled_q <= count != '0 && !head_valid;
  end

  // Properties
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // an offered event is taken or dropped, never both. It is taken exactly when the
      // entries held, with this cycle's completion, leave it room below EvqDatapathLimit, and
      // the stage is not full with a completion taken in the same cycle. The ready that the
      // sources see is the same whether or not an event is offered.
      assert (2'(evt_taken) + 2'(evt_dropped) == 2'(evt_valid_i));
      assert (!settled_q || evt_ready == (32'(room_used) < EvqDatapathLimit &&
                                          !(cpl_taken && staged == CountWidth'(2))));
      assert (!evt_valid_i || evt_taken == (32'(room_used) < EvqDatapathLimit &&
                                            !(cpl_taken && staged == CountWidth'(2))));
      // a completion is taken only with room, and the task with WaitBound checks its wait
      assert (!cpl_taken || (cpl_valid_i && 32'(held_q) < Depth));
      if (WaitBound == 0) assert (!cpl_valid_i || cpl_taken || 32'(held_q) == Depth);
      assert (32'(held_q) <= Depth);
      assert (count <= held_q && staged <= CountWidth'(2));
      assert (!stalled_q || head_valid);
      assert (!head_valid || count != '0);
      // the tracked entry enters the FIFO as itself and leaves after exactly the entries ahead
      assert (!pick_cpl || stage_move || u_evq.push_entry == cpl_i);
      assert (!tracked_enters || u_evq.push_entry == tracked_q);
      assert (!tracked_head || u_evq.pop_code == tracked_word);
    end
  end

  // With WaitBound set, a completion offered while the queue has room is taken within
  // WaitBound cycles, counting the cycle it is offered in.
  if (WaitBound != 0) begin : g_wait
    logic [7:0] waited_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) waited_q <= '0;
      else if (cpl_valid_i && !cpl_taken && 32'(held_q) < Depth) waited_q <= waited_q + 1'b1;
      else waited_q <= '0;
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni) assert (32'(waited_q) < WaitBound);
    end
  end

  // Stage and FIFO state that makes the proof inductive
  logic                    fifo_head;
  logic [  CountWidth-1:0] stored;
  logic [AddressWidth-1:0] tracked_row;
  logic [AddressWidth-1:0] write_row;

  assign fifo_head = u_evq.u_fifo.head_valid_q;
  assign stored = u_evq.u_fifo.stored_q;

  sme_formal_ram_rows #(
      .Depth(Depth)
  ) u_rows (
      .read_ptr_i   (u_evq.u_fifo.read_ptr_q),
      .stored_i     (stored),
      .head_valid_i (fifo_head),
      .ahead_i      (ahead),
      .tracked_row_o(tracked_row),
      .write_row_o  (write_row)
  );

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (CountWidth'(u_evq.stage_count_q) == staged);
      assert (!settled_q || u_evq.room_alone_q == (32'(held_q) < EvqDatapathLimit));
      assert (!settled_q || u_evq.room_with_cpl_q == (32'(held_q) + 1 < EvqDatapathLimit &&
                                                      staged < CountWidth'(2)));
      assert (u_evq.u_fifo.count_q == stored + CountWidth'(fifo_head));
      assert (u_evq.u_fifo.full_q == (32'(count) == Depth));
      assert (u_evq.u_fifo.write_ptr_q == write_row);
      assert (!(tracking && in_stage) || CountWidth'(stage_slot_q) < staged);
      assert (!(tracking && in_stage) || u_evq.stage_q[stage_slot_q] == tracked_q);
      assert (!(tracking && !in_stage && ahead == '0 && fifo_head) ||
              u_evq.u_fifo.u_ram.g_array.rdata_q == tracked_word);
      assert (!(tracking && !in_stage) || (ahead == '0 && fifo_head) ||
              u_evq.u_fifo.u_ram.g_array.mem_q[tracked_row] == tracked_word);
    end
  end

endmodule
