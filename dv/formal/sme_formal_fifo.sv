// Order and conservation of one FIFO, for the proof flow
module sme_formal_fifo #(
    parameter bit          RamBody = 1'b0,
    parameter int unsigned Width = 4,
    parameter int unsigned Depth = 4
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             push_valid_i,
    input logic [Width-1:0] push_data_i,
    input logic             pop_ready_i,
    input logic             pick_i
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic                  push_ready;
  logic                  pop_valid;
  logic [     Width-1:0] pop_data;
  logic [CountWidth-1:0] count;
  logic                  push;
  logic                  pop;

  if (RamBody) begin : g_ram
    sme_fifo_ram #(
        .Width(Width),
        .Depth(Depth)
    ) u_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(push_valid_i),
        .push_ready_o(push_ready),
        .push_data_i (push_data_i),
        .pop_valid_o (pop_valid),
        .pop_ready_i (pop_ready_i),
        .pop_data_o  (pop_data),
        .count_o     (count)
    );
  end else begin : g_flop
    sme_fifo #(
        .Width(Width),
        .Depth(Depth)
    ) u_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(push_valid_i),
        .push_ready_o(push_ready),
        .push_data_i (push_data_i),
        .pop_valid_o (pop_valid),
        .pop_ready_i (pop_ready_i),
        .pop_data_o  (pop_data),
        .count_o     (count)
    );
  end

  assign push = push_valid_i && push_ready;
  assign pop  = pop_valid && pop_ready_i;

  // Reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // Shadow occupancy
  logic [CountWidth:0] held_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_q <= '0;
    else held_q <= held_q + (CountWidth + 1)'(push) - (CountWidth + 1)'(pop);
  end

  // One entry picked at random is followed from push to pop. Because the pick is free, the
  // proof holds for every entry, which gives order, and no loss or duplicate.
  logic                  tracking_q;
  logic [     Width-1:0] tracked_data_q;
  logic [CountWidth-1:0] ahead_q;
  logic                  tracked_pop;

  assign tracked_pop = tracking_q && pop && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q     <= 1'b0;
      tracked_data_q <= '0;
      ahead_q        <= '0;
    end else if (!tracking_q) begin
      if (push && pick_i) begin
        tracking_q     <= 1'b1;
        tracked_data_q <= push_data_i;
        ahead_q        <= CountWidth'(held_q) - CountWidth'(pop);
      end
    end else if (tracked_pop) begin
      tracking_q <= 1'b0;
    end else if (pop) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

  // An entry waits at most one cycle for the head, the read register of the RAM body
  logic stalled_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stalled_q <= 1'b0;
    else stalled_q <= held_q != '0 && !pop_valid;
  end

  // Properties
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (32'(held_q) <= Depth);
      assert (CountWidth'(held_q) == count);
      assert (!stalled_q || pop_valid);
      assert (!tracking_q || ahead_q < CountWidth'(held_q));
      assert (!tracked_pop || pop_data == tracked_data_q);
      assert (!pop_valid || held_q != '0);
    end
  end

endmodule
