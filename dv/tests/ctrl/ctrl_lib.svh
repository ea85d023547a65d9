// Checks and command helpers shared by the control tests

// -----------------------------------------------------------------------------
// Bus access
// -----------------------------------------------------------------------------

// These return at the same edge the host model does.
static task automatic bus_write(input logic [11:0] addr, input logic [31:0] data,
                                input logic [3:0] strb, output logic [1:0] resp);
  wait (writes_issued == writes_done);
  write_op   = WritePlain;
  write_addr = addr;
  write_data = data;
  write_strb = strb;
  writes_issued++;
  wait (writes_issued == writes_done);
  resp = write_resp;
endtask

static task automatic bus_push(input logic [7:0] opcode, input logic [15:0] tag,
                               output logic [1:0] resp);
  wait (writes_issued == writes_done);
  write_op = WritePush;
  write_opcode = opcode;
  write_tag = tag;
  writes_issued++;
  wait (writes_issued == writes_done);
  resp = write_resp;
endtask

static task automatic bus_push_command(input logic [7:0] opcode, input logic [15:0] tag,
                                       input cmd_args_t args, output logic [1:0] resp);
  wait (writes_issued == writes_done);
  write_op = WritePushCommand;
  write_opcode = opcode;
  write_tag = tag;
  write_args = args;
  writes_issued++;
  wait (writes_issued == writes_done);
  resp = write_resp;
endtask

static task automatic bus_pop();
  wait (writes_issued == writes_done);
  write_op = WritePop;
  writes_issued++;
  wait (writes_issued == writes_done);
endtask

static task automatic bus_read(input logic [11:0] addr, output logic [31:0] data,
                               output logic [1:0] resp);
  wait (reads_issued == reads_done);
  read_for_completion = 1'b0;
  read_addr = addr;
  reads_issued++;
  wait (reads_issued == reads_done);
  data = read_words[0];
  resp = read_resp;
endtask

static task automatic bus_wait_completion(output evq_words_t entry, input int unsigned timeout);
  wait (reads_issued == reads_done);
  read_for_completion = 1'b1;
  read_timeout = timeout;
  reads_issued++;
  wait (reads_issued == reads_done);
  entry = read_words;
endtask

// -----------------------------------------------------------------------------
// Reset and initialization
// -----------------------------------------------------------------------------

// holds the reset for some cycles and returns at the edge that releases it
static task automatic reset_dut(input int unsigned cycles = 8);
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  rst_n <= 1'b1;
endtask

static task automatic wait_init_done(output longint unsigned done_cycle);
  logic [31:0] status;
  longint unsigned deadline = cycle + SweepLimit;
  forever begin
    reg_read(AddrStatus, status);
    if (status[StatusInitDone]) break;
    if (cycle > deadline) fail_now($sformatf("INIT_DONE not set within %0d cycles", SweepLimit));
  end
  done_cycle = cycle;
endtask

static task automatic start_dut();
  longint unsigned done_cycle;
  reset_dut();
  wait_init_done(done_cycle);
endtask

// -----------------------------------------------------------------------------
// Register access
// -----------------------------------------------------------------------------

static task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
  logic [1:0] resp;
  bus_read(addr, data, resp);
  if (resp !== RespOkay) note_error($sformatf("read of 0x%03x answered %b", addr, resp));
endtask

static task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                                input logic [3:0] strb = 4'hf);
  logic [1:0] resp;
  bus_write(addr, data, strb, resp);
  if (resp !== RespOkay) note_error($sformatf("write of 0x%03x answered %b", addr, resp));
endtask

static task automatic expect_reg(input logic [11:0] addr, input logic [31:0] expected,
                                 input string what, input logic [31:0] mask = '1);
  logic [31:0] data;
  reg_read(addr, data);
  if ((data & mask) !== (expected & mask)) begin
    note_error(
        $sformatf(
        "%s: 0x%03x reads 0x%08x, expected 0x%08x (mask 0x%08x)", what, addr, data, expected, mask
        ));
  end
endtask

// waits until a register reads the expected value, for settling after a command
static task automatic await_reg(input logic [11:0] addr, input logic [31:0] expected,
                                input logic [31:0] mask, input longint unsigned timeout,
                                input string what);
  logic [31:0] data;
  longint unsigned deadline = cycle + timeout;
  forever begin
    reg_read(addr, data);
    if ((data & mask) === (expected & mask)) return;
    if (cycle > deadline) begin
      note_error($sformatf(
                 "%s: 0x%03x still reads 0x%08x after %0d cycles, expected 0x%08x",
                 what,
                 addr,
                 data,
                 timeout,
                 expected
                 ));
      return;
    end
  end
endtask

// STATUS once BUSY has dropped
static task automatic idle_status(output logic [31:0] status);
  longint unsigned deadline = cycle + CommandTimeout;
  forever begin
    reg_read(AddrStatus, status);
    if (!status[StatusBusy]) return;
    if (cycle > deadline) fail_now("STATUS.BUSY never dropped");
  end
endtask

static task automatic expect_status(input logic [31:0] expected, input string what);
  logic [31:0] status;
  idle_status(status);
  if (status !== expected) begin
    note_error($sformatf("%s: STATUS 0x%08x, expected 0x%08x", what, status, expected));
  end
endtask

static function automatic logic [11:0] arg_addr(input int unsigned word);
  return AddrCmdArg0 + 12'(4 * word);
endfunction

static function automatic logic [11:0] head_addr(input int unsigned word);
  return AddrEvqHead0 + 12'(4 * word);
endfunction

static function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
  return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
endfunction

// irq_o is sampled a few cycles after the register change that sets it
static task automatic expect_irq(input logic expected, input string what);
  repeat (3) @(posedge clk);
  @(negedge clk);
  if (irq !== expected) note_error($sformatf("%s: irq_o is %b, expected %b", what, irq, expected));
  @(posedge clk);
endtask

// -----------------------------------------------------------------------------
// Commands and completions
// -----------------------------------------------------------------------------

static function automatic logic [31:0] completion_head(input logic [7:0] opcode,
                                                       input logic [7:0] code);
  return {1'b1, 1'b0, 6'h00, code, 8'h00, opcode};
endfunction

static function automatic string code_name(input logic [7:0] code);
  code_e named;
  named = code_e'(code);
  return named.name() == "" ? $sformatf("0x%02x", code) : named.name();
endfunction

static task automatic push_expect(input logic [7:0] opcode, input logic [15:0] tag,
                                  input logic [1:0] expected_resp = RespOkay);
  logic [1:0] resp;
  bus_push(opcode, tag, resp);
  if (resp !== expected_resp) begin
    note_error($sformatf(
               "push of opcode 0x%02x tag 0x%04x answered %b, expected %b",
               opcode,
               tag,
               resp,
               expected_resp
               ));
  end
endtask

static task automatic push_args(input logic [7:0] opcode, input logic [15:0] tag,
                                input cmd_args_t args);
  logic [1:0] resp;
  bus_push_command(opcode, tag, args, resp);
  if (resp !== RespOkay) begin
    note_error($sformatf("push of opcode 0x%02x tag 0x%04x answered %b", opcode, tag, resp));
  end
endtask

// Waits for the head entry, checks it against a completion and pops it.
static task automatic expect_completion(input logic [7:0] opcode, input logic [15:0] tag,
                                        input logic [7:0] code, input string what,
                                        output evq_words_t entry);
  bus_wait_completion(entry, 32'(CommandTimeout));
  if (!entry[0][31]) fail_now($sformatf("%s: no completion in %0d cycles", what, CommandTimeout));
  if (entry[0] !== completion_head(opcode, code) || entry[1] !== {16'h0, tag}) begin
    note_error($sformatf(
               "%s: head 0x%08x 0x%08x, expected opcode 0x%02x code %s tag 0x%04x (0x%08x 0x%08x)",
               what,
               entry[0],
               entry[1],
               opcode,
               code_name(
                   code
               ),
               tag,
               completion_head(
                   opcode, code
               ),
               {
                 16'h0, tag
               }
               ));
  end
  bus_pop();
endtask

static task automatic run_command(input logic [7:0] opcode, input logic [15:0] tag,
                                  input cmd_args_t args, input logic [7:0] code, input string what,
                                  output evq_words_t entry);
  push_args(opcode, tag, args);
  expect_completion(opcode, tag, code, what, entry);
endtask

static task automatic expect_evq_empty(input string what);
  expect_reg(AddrEvqLevel, 0, {what, ", EVQ_LEVEL"});
  for (int unsigned word = 0; word < NumHeadWords; word++) begin
    expect_reg(head_addr(word), 0, $sformatf("%s, EVQ_HEAD%0d", what, word));
  end
endtask

// -----------------------------------------------------------------------------
// Command arguments
// -----------------------------------------------------------------------------

// SA_ADD of an SA with no limits; an inbound one gets a fixed key
static function automatic cmd_args_t sa_add_args(input logic [SaIndexWidth-1:0] index,
                                                 input bit inbound);
  cmd_args_t args = '0;
  args[0] = 32'(index) | (32'(inbound) << 16);
  if (inbound) begin
    args[1] = 32'h0000_1001;
    args[2] = 32'h0000_0005;
    args[4] = 32'h0a00_0001;
  end
  return args;
endfunction

// Completion of an SA command while no SA is in use, in the order of its checks.
// SA_ADD reaches the SA hash only once ENGINE_SYNC ran, which these tests never do.
static function automatic logic [7:0] sa_code_unused(input logic [7:0] opcode,
                                                     input cmd_args_t args);
  case (opcode)
    OP_SA_ADD: begin
      if (args[0][13:0] >= NumSas) return CODE_BAD_ID;
      if (args[0][16] && args[2][16] && !DualStack) return CODE_BAD_FIELD;
      return CODE_ENGINE_NOT_SYNCED;
    end
    OP_ENGINE_SYNC: return CODE_OK;
    default: return args[0][21:8] >= NumSas ? CODE_BAD_ID : CODE_STALE_HANDLE;
  endcase
endfunction

// ENGINE_SYNC and the SA of policy_args, from tag onwards
static task automatic add_policy_sa(input logic [15:0] tag);
  evq_words_t entry;
  run_command(OP_ENGINE_SYNC, tag, '0, CODE_OK, "ENGINE_SYNC", entry);
  run_command(OP_SA_ADD, tag + 1, sa_add_args(PolicySaIndex, 1'b0), CODE_OK, "SA_ADD of the policies' SA",
              entry);
  check(entry[2][21:0] == 22'(PolicySa), $sformatf(
        "SA_ADD returned handle 0x%06x, expected 0x%06x", entry[2][21:0], 22'(PolicySa)));
endtask

// An IPv4 address sits in the top 32 bits of the address field.
static function automatic logic [AddrWidth-1:0] ipv4_address(input logic [31:0] address);
  return AddrWidth'(address) << (AddrWidth - 32);
endfunction

// A protect policy matching one IPv4 host pair and one port pair. In gw4 the second
// word of each address field is filled with a value that would put low above high,
// because gw4 must ignore it. In gw46 it is part of the address and stays 0.
static function automatic cmd_args_t policy_args(input logic [11:0] id, input logic [1:0] action);
  cmd_args_t args = '0;
  args[0]  = 32'(id) | (32'(action) << 16);
  args[1]  = 32'h0000_0100;
  args[2]  = {8'h0, 8'd17, 4'h0, 12'h005};
  args[3]  = 32'(PolicySa);
  args[4]  = {16'd5000, 16'd5000};
  args[5]  = {16'd500, 16'd500};
  args[6]  = 32'h0a00_0001;
  args[10] = 32'h0a00_0001;
  args[14] = 32'h0b00_0001;
  args[18] = 32'h0b00_0001;
  if (AddrWidth == 32) begin
    args[7]  = 32'hffff_ffff;
    args[15] = 32'hffff_ffff;
  end
  return args;
endfunction

static function automatic cmd_args_t id_args(input logic [11:0] id);
  cmd_args_t args = '0;
  args[0] = {20'h0, id};
  return args;
endfunction

// policy present in neither epoch, read with POLICY_READ
static task automatic expect_policy_absent(input logic [11:0] id, input string what);
  evq_words_t entry;
  run_command(OP_POLICY_READ, 16'h7e00 | 16'(id), id_args(id), CODE_OK, {what, ", POLICY_READ"},
              entry);
  check(!entry[2][31] && !entry[4][31], $sformatf(
        "%s: policy %0d present after a refused command (epoch words 0x%08x 0x%08x)",
        what,
        id,
        entry[2],
        entry[4]
        ));
endtask
