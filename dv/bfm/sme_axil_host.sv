// AXI4-Lite host model for the sme_top control port.
//
// Call the tasks just after a rising edge of clk_i; they return just after one.
// At most one write and one read may be open at a time (fork one of each).
//   write(addr, data, strb, resp)          AW and W in random order
//   read(addr, data, resp)
//   push_command(opcode, tag, args, resp)  CMD_ARG0..23 from args[0..23], then CMD_PUSH
//   push(opcode, tag, resp)                CMD_PUSH only, staging words unchanged
//   wait_completion(entry, timeout)        polls EVQ_HEAD0, then reads EVQ_HEAD0..5 into
//                                          entry[0..5] without popping; entry[0][31] is 0
//                                          when timeout cycles passed first
//   pop()                                  writes EVQ_POP
// set_seed() and max_delay set the random delays, prot drives awprot and arprot. A transfer cut off by a reset, or
// whose handshake times out, returns RespLost (2'b11), which the slave never sends.
// Timeouts and responses nobody asked for count in errors.
module sme_axil_host #(
    parameter int unsigned AddrWidth = 12,
    parameter int unsigned HandshakeTimeout = 2000
) (
    input logic clk_i,
    input logic rst_ni,

    output logic                 awvalid_o,
    input  logic                 awready_i,
    output logic [AddrWidth-1:0] awaddr_o,
    output logic [          2:0] awprot_o,
    output logic                 wvalid_o,
    input  logic                 wready_i,
    output logic [         31:0] wdata_o,
    output logic [          3:0] wstrb_o,
    input  logic                 bvalid_i,
    output logic                 bready_o,
    input  logic [          1:0] bresp_i,
    output logic                 arvalid_o,
    input  logic                 arready_i,
    output logic [AddrWidth-1:0] araddr_o,
    output logic [          2:0] arprot_o,
    input  logic                 rvalid_i,
    output logic                 rready_o,
    input  logic [         31:0] rdata_i,
    input  logic [          1:0] rresp_i
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespLost = 2'b11;

  localparam logic [AddrWidth-1:0] CmdArg0Addr = AddrWidth'('h040);
  localparam logic [AddrWidth-1:0] CmdPushAddr = AddrWidth'('h0a0);
  localparam logic [AddrWidth-1:0] EvqHead0Addr = AddrWidth'('h0c0);
  localparam logic [AddrWidth-1:0] EvqPopAddr = AddrWidth'('h0e0);

  int unsigned max_delay = 0;
  logic [2:0] prot = 3'b000;
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  logic [31:0] random_state = 32'h1;
  int unsigned reset_count = 0;
  int unsigned writes_open = 0;
  int unsigned reads_open = 0;

  // Responses are taken at the falling edge before their handshake, because the
  // slave may change them right after it.
  logic [31:0] rdata_q;
  logic [1:0] rresp_q;
  logic [1:0] bresp_q;
  always @(negedge clk_i) begin
    rdata_q <= rdata_i;
    rresp_q <= rresp_i;
    bresp_q <= bresp_i;
  end

  initial begin
    awvalid_o = 1'b0;
    awaddr_o  = '0;
    awprot_o  = '0;
    wvalid_o  = 1'b0;
    wdata_o   = '0;
    wstrb_o   = '0;
    bready_o  = 1'b0;
    arvalid_o = 1'b0;
    araddr_o  = '0;
    arprot_o  = '0;
    rready_o  = 1'b0;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  // Transfers open at a reset are lost, and the counters of open transfers restart.
  always @(negedge rst_ni) begin
    reset_count++;
    writes_open = 0;
    reads_open  = 0;
    awvalid_o <= 1'b0;
    wvalid_o  <= 1'b0;
    bready_o  <= 1'b0;
    arvalid_o <= 1'b0;
    rready_o  <= 1'b0;
  end

  // responses nobody asked for
  always @(negedge clk_i) begin
    if (rst_ni) begin
      if (bvalid_i !== 1'b0 && writes_open == 0) begin
        errors++;
        $display("[%0t] %m: write response %b without an open write", $time, bvalid_i);
      end
      if (rvalid_i !== 1'b0 && reads_open == 0) begin
        errors++;
        $display("[%0t] %m: read response %b without an open read", $time, rvalid_i);
      end
    end
  end

  // xorshift32, so both simulators draw the same delays for a seed
  function automatic void set_seed(input int unsigned seed);
    random_state = seed ^ 32'h6d2b_79f5;
    if (random_state == 0) random_state = 32'h1;
  endfunction

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  // half of the transfers go without delay
  function automatic int unsigned random_delay();
    if (max_delay == 0 || next_random() % 2 == 0) return 0;
    return 1 + next_random() % max_delay;
  endfunction

  function automatic bit cut_off(input int unsigned reset_seen);
    return !rst_ni || reset_count != reset_seen;
  endfunction

  task automatic idle_cycles(input int unsigned count, input int unsigned reset_seen,
                             output bit lost);
    lost = 1'b0;
    repeat (count) begin
      @(posedge clk_i);
      if (cut_off(reset_seen)) begin
        lost = 1'b1;
        return;
      end
    end
  endtask

  typedef enum int {
    ChannelAw,
    ChannelW,
    ChannelB,
    ChannelAr,
    ChannelR
  } channel_e;

  function automatic logic channel_ready(input channel_e channel);
    case (channel)
      ChannelAw: return awready_i;
      ChannelW:  return wready_i;
      ChannelB:  return bvalid_i;
      ChannelAr: return arready_i;
      default:   return rvalid_i;
    endcase
  endfunction

  // Ready is sampled at the falling edge, where every input has settled for the
  // coming rising edge, so the host does not race the design at the clock edge.
  task automatic wait_ready(input channel_e channel, input int unsigned reset_seen,
                            output bit lost);
    int unsigned waited = 0;
    lost = 1'b0;
    forever begin
      @(negedge clk_i);
      if (cut_off(reset_seen)) begin
        lost = 1'b1;
        @(posedge clk_i);
        return;
      end
      if (channel_ready(channel) === 1'b1) break;
      if (++waited > HandshakeTimeout) begin
        errors++;
        $display("[%0t] %m: no %s handshake in %0d cycles", $time, channel.name(),
                 HandshakeTimeout);
        lost = 1'b1;
        @(posedge clk_i);
        return;
      end
    end
    @(posedge clk_i);
  endtask

  task automatic write(input logic [AddrWidth-1:0] addr, input logic [31:0] data,
                       input logic [3:0] strb, output logic [1:0] resp);
    int unsigned reset_seen = reset_count;
    int unsigned address_delay = random_delay();
    int unsigned data_delay = random_delay();
    int unsigned response_delay = random_delay();
    bit address_lost;
    bit data_lost;
    bit lost;

    fork
      begin
        idle_cycles(address_delay, reset_seen, address_lost);
        if (!address_lost) begin
          awaddr_o  <= addr;
          awprot_o  <= prot;
          awvalid_o <= 1'b1;
          wait_ready(ChannelAw, reset_seen, address_lost);
        end
        awvalid_o <= 1'b0;
      end
      begin
        idle_cycles(data_delay, reset_seen, data_lost);
        if (!data_lost) begin
          wdata_o  <= data;
          wstrb_o  <= strb;
          wvalid_o <= 1'b1;
          wait_ready(ChannelW, reset_seen, data_lost);
        end
        wvalid_o <= 1'b0;
      end
    join

    resp = RespLost;
    if (address_lost || data_lost) return;
    writes_open++;

    idle_cycles(response_delay, reset_seen, lost);
    if (!lost) begin
      bready_o <= 1'b1;
      wait_ready(ChannelB, reset_seen, lost);
      if (!lost) resp = bresp_q;
    end
    bready_o <= 1'b0;
    if (!cut_off(reset_seen) && writes_open > 0) writes_open--;
  endtask

  task automatic read(input logic [AddrWidth-1:0] addr, output logic [31:0] data,
                      output logic [1:0] resp);
    int unsigned reset_seen = reset_count;
    int unsigned address_delay = random_delay();
    int unsigned response_delay = random_delay();
    bit lost;

    data = '0;
    resp = RespLost;
    idle_cycles(address_delay, reset_seen, lost);
    if (!lost) begin
      araddr_o  <= addr;
      arprot_o  <= prot;
      arvalid_o <= 1'b1;
      wait_ready(ChannelAr, reset_seen, lost);
    end
    arvalid_o <= 1'b0;
    if (lost) return;
    reads_open++;

    idle_cycles(response_delay, reset_seen, lost);
    if (!lost) begin
      rready_o <= 1'b1;
      wait_ready(ChannelR, reset_seen, lost);
      if (!lost) begin
        data = rdata_q;
        resp = rresp_q;
      end
    end
    rready_o <= 1'b0;
    if (!cut_off(reset_seen) && reads_open > 0) reads_open--;
  endtask

  task automatic push_command(input logic [7:0] opcode, input logic [15:0] tag,
                              input logic [23:0][31:0] args, output logic [1:0] resp);
    logic [1:0] word_resp;
    for (int unsigned word = 0; word < 24; word++) begin
      write(CmdArg0Addr + AddrWidth'(4 * word), args[word], 4'hf, word_resp);
      if (word_resp != RespOkay) begin
        resp = word_resp;
        return;
      end
    end
    push(opcode, tag, resp);
  endtask

  task automatic push(input logic [7:0] opcode, input logic [15:0] tag, output logic [1:0] resp);
    write(CmdPushAddr, {tag, 8'h00, opcode}, 4'hf, resp);
  endtask

  task automatic wait_completion(output logic [5:0][31:0] entry, input int unsigned timeout);
    longint unsigned deadline = cycle + 64'(timeout);
    logic [1:0] resp;
    entry = '0;
    forever begin
      read(EvqHead0Addr, entry[0], resp);
      if (resp != RespOkay) begin
        entry = '0;
        return;
      end
      if (entry[0][31]) break;
      if (cycle > deadline) return;
    end
    for (int unsigned word = 1; word < 6; word++) begin
      read(EvqHead0Addr + AddrWidth'(4 * word), entry[word], resp);
    end
  endtask

  task automatic pop();
    logic [1:0] resp;
    write(EvqPopAddr, 32'h0, 4'hf, resp);
  endtask

endmodule
