// SA lookup request driver with random valid gaps
module sme_sa_driver
  import sme_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output logic    valid_o,
    input  logic    ready_i,
    output sa_req_t req_o
);

  typedef struct packed {
    sa_req_t         req;
    longint unsigned cycle;
  } accept_t;

  // chance of raising valid in a cycle with a request queued
  int unsigned valid_percent = 100;

  // With keep_on_reset the queue survives a reset, and the next request is raised in
  // the first cycle after it, so a test can meet the block as it leaves reset.
  bit keep_on_reset = 1'b0;

  longint unsigned cycle = 0;
  longint unsigned accepted = 0;
  longint unsigned valid_cycles = 0;
  accept_t accepts[$];
  sa_req_t queued[$];

  logic [31:0] random_state = 32'h1;
  logic fired = 1'b0;

  initial begin
    valid_o = 1'b0;
    req_o   = '0;
  end

  // xorshift32, the same draws in both simulators
  function automatic void set_seed(input int unsigned seed);
    random_state = seed ^ 32'h27d4_eb2f;
    if (random_state == 0) random_state = 32'h1;
  endfunction

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic void send(input sa_req_t req);
    queued.push_back(req);
  endfunction

  function automatic int unsigned backlog();
    return queued.size() + int'(valid_o);
  endfunction

  function automatic void flush();
    queued.delete();
  endfunction

  // The handshake is sampled at the falling edge, where ready has settled.
  always @(negedge clk_i) begin
    fired <= 1'b0;
    if (rst_ni && valid_o && ready_i === 1'b1) begin
      fired <= 1'b1;
      accepted++;
      accepts.push_back('{req: req_o, cycle: cycle});
    end
    if (rst_ni && valid_o) valid_cycles++;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (keep_on_reset && valid_o && !fired) queued.push_front(req_o);
      valid_o <= 1'b0;
      if (!keep_on_reset) queued.delete();
    end else begin
      if (!valid_o || fired) begin
        if (queued.size() != 0 && next_random() % 100 < valid_percent) begin
          valid_o <= 1'b1;
          req_o   <= queued.pop_front();
        end else begin
          valid_o <= 1'b0;
        end
      end
    end
  end

endmodule
