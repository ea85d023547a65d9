// Selector result sink with random backpressure
module sme_sel_sink
  import sme_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic     valid_i,
    output logic     ready_o,
    input  sel_res_t res_i
);

  typedef struct packed {
    sel_res_t        res;
    longint unsigned cycle;
  } result_t;

  // chance of ready being high in a cycle
  int unsigned ready_percent = 100;

  // taken results with their cycles, drained by the testbench
  longint unsigned cycle = 0;
  longint unsigned received = 0;
  result_t results[$];

  // handshake rule violations seen on the channel
  int unsigned errors = 0;
  string first_error = "";

  logic [31:0] random_state = 32'h1;
  logic held = 1'b0;
  sel_res_t held_res;

  initial ready_o = 1'b0;

  function automatic void set_seed(input int unsigned seed);
    random_state = seed ^ 32'h85eb_ca6b;
    if (random_state == 0) random_state = 32'h1;
  endfunction

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic void note_error(input string message);
    if (errors == 0) first_error = message;
    errors++;
    $display("[%0t] %m: %s", $time, message);
  endfunction

  always @(posedge clk_i) cycle <= cycle + 1;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ready_o <= 1'b0;
    else ready_o <= next_random() % 100 < ready_percent;
  end

  // A result offered and not taken must stay, unchanged, until it is taken.
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      held <= 1'b0;
    end else begin
      if (held && valid_i !== 1'b1) note_error("result valid dropped before its handshake");
      else if (held && res_i !== held_res) note_error("result changed before its handshake");
      if (valid_i === 1'b1 && ready_o) begin
        received++;
        results.push_back('{res: res_i, cycle: cycle});
      end
      held <= valid_i === 1'b1 && !ready_o;
      held_res <= res_i;
    end
  end

endmodule
