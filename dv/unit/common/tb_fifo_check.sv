// Random and directed check of one sme_fifo or sme_fifo_ram configuration against a queue model
module tb_fifo_check #(
    parameter string       TestName = "tb_sme_fifo",
    parameter int unsigned Seed     = 1,
    parameter int unsigned Width    = 8,
    parameter int unsigned Depth    = 4,
    parameter bit          Ram      = 1'b0,
    parameter int unsigned Cycles   = 6000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done_o
);

  `include "tb_report.svh"

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  // Cycles from the edge that takes a push until the entry must be at pop
  localparam int unsigned Latency = Ram ? 2 : 1;

  logic                  push_valid;
  logic                  push_ready;
  logic [     Width-1:0] push_data;
  logic                  pop_valid;
  logic                  pop_ready;
  logic [     Width-1:0] pop_data;
  logic [CountWidth-1:0] count;

  if (Ram) begin : g_ram
    sme_fifo_ram #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .push_valid_i(push_valid),
        .push_ready_o(push_ready),
        .push_data_i (push_data),
        .pop_valid_o (pop_valid),
        .pop_ready_i (pop_ready),
        .pop_data_o  (pop_data),
        .count_o     (count)
    );
  end else begin : g_flop
    sme_fifo #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .push_valid_i(push_valid),
        .push_ready_o(push_ready),
        .push_data_i (push_data),
        .pop_valid_o (pop_valid),
        .pop_ready_i (pop_ready),
        .pop_data_o  (pop_data),
        .count_o     (count)
    );
  end

  typedef struct {
    logic [Width-1:0] data;
    int unsigned      cycle;
  } entry_t;

  entry_t      model       [$];
  int unsigned cycle;
  int unsigned pushes;
  int unsigned pops;
  int unsigned full_cycles;
  int unsigned refused;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    logic [31:0] chunk = '0;
    for (int unsigned i = 0; i < Width; i++) begin
      if (i % 32 == 0) chunk = $urandom;
      word[i] = chunk[i%32];
    end
    return word;
  endfunction

  function automatic string name();
    return $sformatf("%s %0dx%0d", Ram ? "sme_fifo_ram" : "sme_fifo", Width, Depth);
  endfunction

  // Registered outputs against the model, checked before the inputs change
  task automatic check_outputs();
    check(32'(count) == model.size(), $sformatf(
          "%s: count %0d, model holds %0d", name(), count, model.size()));
    check(push_ready == (model.size() < Depth), $sformatf(
          "%s: push_ready %0b with %0d entries", name(), push_ready, model.size()));
    if (pop_valid) begin
      check(model.size() > 0, $sformatf("%s: pop_valid while empty", name()));
      check(pop_data === model[0].data, $sformatf(
            "%s: pop_data %h, expected %h", name(), pop_data, model[0].data));
    end else if (model.size() > 0) begin
      check(cycle < model[0].cycle + Latency, $sformatf(
            "%s: entry pushed in cycle %0d not at pop by cycle %0d", name(), model[0].cycle, cycle
            ));
    end
  endtask

  // One cycle with the given request rates; a refused push keeps its data
  task automatic step(input int unsigned push_percent, input int unsigned pop_percent);
    bit push;
    bit pop;
    if (!push_valid || push_ready) begin
      push_valid = $urandom_range(99) < push_percent;
      push_data  = random_word();
    end
    pop_ready = $urandom_range(99) < pop_percent;
    #1;
    push = push_valid && push_ready;
    pop  = pop_valid && pop_ready;
    if (push_valid && !push_ready) refused++;
    if (model.size() == Depth) full_cycles++;
    if (pop) begin
      void'(model.pop_front());
      pops++;
    end
    if (push) begin
      model.push_back('{data: push_data, cycle: cycle + 1});
      pushes++;
    end
    @(negedge clk);
    cycle++;
    if (push) push_valid = $urandom_range(99) < push_percent;
    check_outputs();
  endtask

  initial begin
    void'($urandom(Seed));
    done_o = 1'b0;
    push_valid = 1'b0;
    push_data = '0;
    pop_ready = 1'b0;
    pushes = 0;
    pops = 0;
    full_cycles = 0;
    refused = 0;
    wait (rst_n === 1'b1);
    @(negedge clk);
    cycle = 0;
    check_outputs();

    // Fill, push against full, drain
    for (int unsigned i = 0; i < Depth + 4; i++) step(100, 0);
    check(model.size() == Depth, $sformatf("%s: not full after filling", name()));
    for (int unsigned i = 0; i < Depth + 4; i++) step(0, 100);
    check(model.size() == 0, $sformatf("%s: not empty after draining", name()));

    // Full with push and pop in the same cycle takes only the pop
    for (int unsigned i = 0; i < Depth + 4; i++) step(100, 0);
    for (int unsigned i = 0; i < 3 * Depth + 8; i++) step(100, 100);

    // Streaming: one pop every cycle once the first entry arrives, if there are enough entries
    // to cover the round trip, and otherwise Depth pops in every Latency + 1 cycles
    for (int unsigned i = 0; i < Depth + 4; i++) step(0, 100);
    begin
      automatic int unsigned start = pops;
      automatic
      int unsigned
      minimum = Depth > Latency ? 100 - Latency : 100 * Depth / (Latency + 1) - Latency - 1;
      for (int unsigned i = 0; i < 100; i++) step(100, 100);
      check(pops - start >= minimum, $sformatf(
            "%s: %0d pops in 100 streaming cycles, expected %0d", name(), pops - start, minimum));
    end

    // Random backpressure at several balances
    for (int unsigned i = 0; i < Cycles / 3; i++) step(30, 70);
    for (int unsigned i = 0; i < Cycles / 3; i++) step(60, 60);
    for (int unsigned i = 0; i < Cycles / 3; i++) step(80, 30);
    for (int unsigned i = 0; i < Depth + 4; i++) step(0, 100);

    check(full_cycles > 0 && refused > 0, $sformatf("%s: never full under random traffic", name()));
    $display("INFO %s: %0d pushes, %0d pops, %0d full cycles, %0d refused pushes", name(), pushes,
             pops, full_cycles, refused);
    done_o = 1'b1;
  end

endmodule
