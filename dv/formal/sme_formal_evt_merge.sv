// Turns and answers of the event merge, for the proof flow
module sme_formal_evt_merge
  import sme_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic limit_valid_i,
    input evt_t limit_evt_i,
    input logic log_valid_i,
    input evt_t log_evt_i,
    input logic room_i
);

  logic limit_ready;
  logic log_turn;
  logic evt_valid;
  evt_t evt;

  sme_ecc_evt_merge u_merge (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .limit_valid_i(limit_valid_i),
      .limit_evt_i  (limit_evt_i),
      .limit_ready_o(limit_ready),
      .log_valid_i  (log_valid_i),
      .log_evt_i    (log_evt_i),
      .log_turn_o   (log_turn),
      .evt_valid_o  (evt_valid),
      .evt_o        (evt),
      .room_i       (room_i)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // The log's own view of whether its event goes, as sme_ecc_log works it out. The log holds
  // its offer until then.
  logic log_goes;
  assign log_goes = log_valid_i && (log_turn || !limit_valid_i);

  logic log_held_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) log_held_q <= 1'b0;
    else log_held_q <= log_valid_i && !log_goes;
  end
  always_comb assume (!log_held_q || log_valid_i);

  // Cycles the log's event has waited
  logic [1:0] log_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) log_wait_q <= '0;
    else log_wait_q <= log_valid_i && !log_goes ? log_wait_q + 2'd1 : 2'd0;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // answers come from the turn and the room alone
      assert (limit_ready == (room_i && !log_turn));
      assert (!log_turn || log_valid_i);
      // the event passed on is the one that goes
      assert (evt_valid == (limit_valid_i || log_valid_i));
      assert (!log_goes || evt == log_evt_i);
      assert (log_goes || !limit_valid_i || evt == limit_evt_i);
      // a limit event gives way only to the log's event that goes in the same cycle, so each
      // log event makes at most one give way
      assert (!(limit_valid_i && log_turn) || log_goes);
      // the log's event waits at most one cycle
      assert (log_wait_q <= 2'd1);
      // state that makes the proof inductive
      assert (log_turn == (log_wait_q == 2'd1));
    end
  end

endmodule
