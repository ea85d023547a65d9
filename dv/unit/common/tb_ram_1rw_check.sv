// Random and directed check of one sme_ram_1rw configuration against an array model
module tb_ram_1rw_check #(
    parameter string       TestName  = "tb_sme_ram",
    parameter int unsigned Seed      = 1,
    parameter int unsigned Width     = 16,
    parameter int unsigned Depth     = 24,
    parameter int unsigned Cycles    = 4000,
    parameter bit          WantMacro = 1'b0
) (
    input  logic clk,
    output logic done_o
);

  `include "tb_report.svh"

  localparam int unsigned AddrWidth = $clog2(Depth);

  logic                 req;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [    Width-1:0] wdata;
  logic [    Width-1:0] rdata;

  sme_ram_1rw #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i  (clk),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  logic [Width-1:0] model     [Depth];
  logic [Width-1:0] expected;
  bit               have_read;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    logic [   31:0] chunk = '0;
    for (int unsigned i = 0; i < Width; i++) begin
      if (i % 32 == 0) chunk = $urandom;
      word[i] = chunk[i%32];
    end
    return word;
  endfunction

  // Apply one operation at the next rising edge and check rdata after it
  task automatic operate(input bit op_req, input bit op_we, input int unsigned op_addr);
    check(op_addr < Depth, $sformatf("testbench address %0d out of range", op_addr));
    req   = op_req;
    we    = op_we;
    addr  = AddrWidth'(op_addr);
    wdata = random_word();
    if (op_req && op_we) begin
      model[op_addr] = wdata;
    end else if (op_req) begin
      expected  = model[op_addr];
      have_read = 1'b1;
    end
    @(negedge clk);
    if (have_read) begin
      check(rdata === expected, $sformatf(
            "%0dx%0d: rdata %h, expected %h (addr %0d)", Width, Depth, rdata, expected, addr));
    end
  endtask

  initial begin
    void'($urandom(Seed));
    done_o = 1'b0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    have_read = 1'b0;
    expected = '0;
    @(negedge clk);

    if (u_dut.UseMacro != WantMacro) begin
      fail($sformatf(
           "%0dx%0d: macro mapping %0d, expected %0d", Width, Depth, u_dut.UseMacro, WantMacro));
    end
    $display("INFO %0dx%0d: %s", Width, Depth, u_dut.UseMacro ? "macro tiles" : "flop array");

    // Fill, then read back in order
    for (int unsigned a = 0; a < Depth; a++) operate(1'b1, 1'b1, a);
    for (int unsigned a = 0; a < Depth; a++) operate(1'b1, 1'b0, a);

    // Read data holds across idle cycles and writes
    operate(1'b1, 1'b0, Depth - 1);
    for (int unsigned i = 0; i < 8; i++) operate(1'b0, 1'b0, 0);
    for (int unsigned i = 0; i < 8; i++) operate(1'b1, 1'b1, $urandom_range(Depth - 1));

    // Write then read the same address back to back
    for (int unsigned i = 0; i < 64; i++) begin
      automatic int unsigned a = $urandom_range(Depth - 1);
      operate(1'b1, 1'b1, a);
      operate(1'b1, 1'b0, a);
    end

    // Random mix
    for (int unsigned i = 0; i < Cycles; i++) begin
      operate($urandom_range(3) != 0, $urandom_range(1) == 1, $urandom_range(Depth - 1));
    end

    req = 1'b0;
    done_o = 1'b1;
  end

endmodule
