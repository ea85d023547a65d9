// Command and completion queues, their limits and the interrupt

// expected completion of an opcode that leaves every table alone, with the
// argument words it was pushed with
static function automatic logic [7:0] simple_code(input logic [7:0] opcode, input cmd_args_t args);
  if (opcode == OP_NOP) return CODE_OK;
  if (opcode inside {[OP_SA_ADD : OP_SA_MODIFY]}) return sa_code_unused(opcode, args);
  return CODE_BAD_OPCODE;
endfunction

static function automatic bit opcode_defined(input logic [7:0] opcode);
  return opcode <= OP_SLOT_CLEAR || opcode inside {[OP_SA_ADD : OP_SA_MODIFY]};
endfunction

// NOP, an SA opcode other than ENGINE_SYNC or an undefined one. Without ENGINE_SYNC
// no SA is ever added, so every SA command is refused and changes nothing.
static function automatic logic [7:0] random_simple_opcode();
  logic [7:0] opcode;
  logic [7:0] sa_opcodes[4] = '{OP_SA_ADD, OP_SA_DELETE, OP_SA_READ, OP_SA_MODIFY};
  case (random_below(
      3
  ))
    0: return OP_NOP;
    1: return sa_opcodes[random_below(4)];
    default: begin
      do opcode = 8'(random_word()); while (opcode_defined(opcode));
      return opcode;
    end
  endcase
endfunction

static task automatic test_nop_order();
  logic [15:0] tags[$];
  evq_words_t entry;
  cmd_args_t args;

  start_dut();
  tags = '{16'h0000, 16'hffff, 16'h8001, 16'h7ffe};
  repeat (12) tags.push_back(16'(random_word()));

  foreach (tags[index]) push_expect(OP_NOP, tags[index]);

  // bits 15:8 of CMD_PUSH are not part of the opcode
  reg_write(AddrCmdPush, {16'h3c3c, 8'hff, OP_NOP});
  tags.push_back(16'h3c3c);

  // argument words are ignored by NOP
  foreach (args[word]) args[word] = random_word();
  push_args(OP_NOP, 16'h5a5a, args);
  tags.push_back(16'h5a5a);

  foreach (tags[index]) begin
    expect_completion(OP_NOP, tags[index], CODE_OK, $sformatf("NOP %0d", index), entry);
  end
  expect_evq_empty("after the NOPs");
  expect_reg(AddrCmdqLevel, 0, "CMDQ_LEVEL after the NOPs");
endtask

static task automatic test_cmdq_overflow();
  int unsigned accepted = 0;
  logic [31:0] cmdq_level;
  logic [31:0] evq_level;
  longint unsigned push_cycle;
  evq_words_t entry;
  bit full = 1'b0;
  longint unsigned deadline;

  start_dut();
  reg_write(AddrIrqEnable, 32'h1 << IrqCmdOverflow);

  // Fill both queues without popping: 64 completions, at most one command blocked
  // on them, and 64 commands waiting.
  while (!full) begin
    if (accepted > 2 * CmdFifoDepth + 1) fail_now("command queue never reached 64 entries");
    push_expect(OP_NOP, 16'(accepted));
    accepted++;
    reg_read(AddrCmdqLevel, cmdq_level);
    check(cmdq_level <= CmdFifoDepth, $sformatf("CMDQ_LEVEL reads %0d", cmdq_level));
    deadline = cycle + CommandTimeout;
    while (cmdq_level == CmdFifoDepth) begin
      if (cycle > deadline) fail_now("CMDQ_LEVEL at 64 but EVQ_LEVEL never reached 64");
      reg_read(AddrEvqLevel, evq_level);
      if (evq_level == EvqDepth) begin
        full = 1'b1;
        break;
      end
      reg_read(AddrCmdqLevel, cmdq_level);
    end
  end
  $display("%0d commands accepted before the queues were full", accepted);
  check(accepted inside {2 * CmdFifoDepth, 2 * CmdFifoDepth + 1}, $sformatf(
        "%0d commands accepted with 64 waiting and 64 completions queued", accepted));
  expect_reg(AddrStatus, 0, "STATUS.CMD_OVERFLOW before the lost push", 32'h1 << StatusCmdOverflow);
  expect_reg(AddrIrqStatus, 32'h1 << IrqEvqNonempty, "IRQ_STATUS before the lost push");
  expect_irq(1'b0, "before the lost push");

  // the lost push, answered at once
  push_cycle = cycle;
  push_expect(OP_NOP, 16'hdead, RespSlvErr);
  check(cycle - push_cycle <= 64, $sformatf(
        "push into the full queue took %0d cycles", cycle - push_cycle));
  expect_reg(AddrCmdqLevel, CmdFifoDepth, "CMDQ_LEVEL after the lost push");
  expect_reg(AddrStatus, 32'h1 << StatusCmdOverflow, "STATUS.CMD_OVERFLOW after the lost push",
             32'h1 << StatusCmdOverflow);
  expect_reg(AddrIrqStatus, (32'h1 << IrqEvqNonempty) | (32'h1 << IrqCmdOverflow),
             "IRQ_STATUS after the lost push");
  expect_irq(1'b1, "after the lost push");
  push_expect(OP_SA_ADD, 16'hdeaf, RespSlvErr);

  // a strobe without byte 0 does not clear the sticky bits
  reg_write(AddrStatus, 32'h1 << StatusCmdOverflow, 4'b1110);
  expect_reg(AddrStatus, 32'h1 << StatusCmdOverflow, "CMD_OVERFLOW after a strobe-less clear",
             32'h1 << StatusCmdOverflow);
  reg_write(AddrIrqStatus, 32'h1 << IrqCmdOverflow, 4'b1110);
  expect_reg(AddrIrqStatus, 32'h1 << IrqCmdOverflow,
             "IRQ_STATUS.CMD_OVERFLOW after a strobe-less clear", 32'h1 << IrqCmdOverflow);

  // everything accepted completes in order, the lost ones never
  for (int unsigned index = 0; index < accepted; index++) begin
    expect_completion(OP_NOP, 16'(index), CODE_OK, $sformatf("NOP %0d of the full queue", index),
                      entry);
  end
  repeat (500) @(posedge clk);
  expect_evq_empty("after draining the full queues");
  expect_reg(AddrCmdqLevel, 0, "CMDQ_LEVEL after draining");
  expect_reg(AddrStatus, 32'h1 << StatusCmdOverflow, "CMD_OVERFLOW is sticky",
             32'h1 << StatusCmdOverflow);
  expect_reg(AddrIrqStatus, 32'h1 << IrqCmdOverflow, "IRQ_STATUS.CMD_OVERFLOW is sticky");
  expect_irq(1'b1, "sticky overflow");

  // clear both sticky bits
  reg_write(AddrStatus, 32'h1 << StatusCmdOverflow, 4'b0001);
  expect_status(32'h1 << StatusInitDone, "STATUS after clearing CMD_OVERFLOW");
  reg_write(AddrIrqStatus, 32'h1 << IrqCmdOverflow);
  expect_reg(AddrIrqStatus, 0, "IRQ_STATUS after clearing CMD_OVERFLOW");
  expect_irq(1'b0, "after clearing the overflow");

  push_expect(OP_NOP, 16'h0bad);
  expect_completion(OP_NOP, 16'h0bad, CODE_OK, "NOP after the overflow", entry);
endtask

static task automatic test_evq_order();
  localparam int unsigned Total = 300;
  logic [31:0] expected[$];  // opcode, code, tag
  int unsigned pushed = 0;
  evq_words_t entry;

  start_dut();
  while (pushed < Total || expected.size() > 0) begin
    int unsigned room = EvqDepth - expected.size();
    int unsigned burst = 0;
    int unsigned pops;

    if (pushed < Total && room > 0) begin
      burst = 1 + random_below(room < 40 ? room : 40);
      if (burst > Total - pushed) burst = Total - pushed;
    end
    repeat (burst) begin
      logic [ 7:0] opcode = random_simple_opcode();
      logic [15:0] tag = 16'(random_word());
      push_expect(opcode, tag);
      expected.push_back({opcode, simple_code(opcode, '0), tag});
      pushed++;
    end

    await_reg(AddrEvqLevel, expected.size(), 32'hffff_ffff, CommandTimeout,
              "EVQ_LEVEL once the burst completed");
    expect_reg(AddrCmdqLevel, 0, "CMDQ_LEVEL once the burst completed");
    expect_reg(AddrIrqStatus, 32'(expected.size() != 0), "IRQ_STATUS.EVQ_NONEMPTY");

    pops = pushed == Total ? expected.size() : 1 + random_below(expected.size());
    repeat (pops) begin
      logic [31:0] next = expected.pop_front();
      expect_completion(next[31:24], next[15:0], next[23:16], $sformatf(
                        "completion %0d", pushed - expected.size() - 1), entry);
      expect_reg(AddrEvqLevel, expected.size(), "EVQ_LEVEL after a pop");
    end
  end
  expect_evq_empty("after all completions");
endtask

static task automatic test_evq_full();
  localparam int unsigned Total = 100;
  logic [31:0] cmdq_level;
  logic [31:0] status;
  evq_words_t entry;

  start_dut();
  for (int unsigned index = 0; index < Total; index++) push_expect(OP_NOP, 16'(16'h100 + index));

  await_reg(AddrEvqLevel, EvqDepth, 32'hffff_ffff, CommandTimeout, "EVQ_LEVEL filling up");
  repeat (200) @(posedge clk);
  expect_reg(AddrEvqLevel, EvqDepth, "EVQ_LEVEL stays at 64");
  reg_read(AddrCmdqLevel, cmdq_level);
  reg_read(AddrStatus, status);
  $display("full: CMDQ_LEVEL %0d, STATUS.BUSY %0d", cmdq_level, status[StatusBusy]);
  check(cmdq_level + EvqDepth + 32'(status[StatusBusy]) == Total, $sformatf(
        "CMDQ_LEVEL %0d + EVQ_LEVEL 64 + BUSY %0d does not account for %0d commands",
        cmdq_level,
        status[StatusBusy],
        Total
        ));

  // every pop lets one blocked command complete
  for (int unsigned index = 0; index < Total; index++) begin
    int unsigned remaining = Total - index - 1;
    expect_completion(OP_NOP, 16'(16'h100 + index), CODE_OK, $sformatf("NOP %0d", index), entry);
    await_reg(AddrEvqLevel, remaining < EvqDepth ? remaining : EvqDepth, 32'hffff_ffff, 2000,
              $sformatf("EVQ_LEVEL after pop %0d", index));
  end
  expect_reg(AddrCmdqLevel, 0, "CMDQ_LEVEL at the end");
  expect_evq_empty("after the full queue drained");
endtask

static task automatic test_evq_empty();
  cmd_args_t  args;
  evq_words_t entry;

  start_dut();
  expect_evq_empty("after the sweep");

  foreach (args[word]) args[word] = 32'hffff_ffff;
  run_command(OP_SA_MODIFY, 16'hffff, args, sa_code_unused(OP_SA_MODIFY, args), "SA_MODIFY", entry);
  expect_evq_empty("after popping a completion with many bits set");

  // a completion with result data
  run_command(OP_POLICY_ADD, 16'h0001, policy_args(12'd1, ACTION_BYPASS), CODE_OK, "POLICY_ADD",
              entry);
  check(entry[3] == 1, $sformatf("POLICY_ADD of one host pair reports %0d entries", entry[3]));
  expect_evq_empty("after popping a completion with data");
  run_command(OP_ABORT, 16'h0002, '0, CODE_OK, "ABORT", entry);
  expect_evq_empty("after ABORT");
endtask

static task automatic test_evq_pop_empty();
  evq_words_t entry;

  start_dut();
  reg_write(AddrEvqPop, 32'h0);
  reg_write(AddrEvqPop, 32'hffff_ffff);
  reg_write(AddrEvqPop, 32'h0000_0001, 4'b0001);
  expect_evq_empty("after pops of the empty queue");
  expect_reg(AddrIrqStatus, 0, "IRQ_STATUS after pops of the empty queue");

  push_expect(OP_NOP, 16'h00a1);
  push_expect(OP_NOP, 16'h00a2);
  await_reg(AddrEvqLevel, 2, 32'hffff_ffff, CommandTimeout, "EVQ_LEVEL after two NOPs");
  expect_completion(OP_NOP, 16'h00a1, CODE_OK, "first NOP", entry);
  expect_reg(AddrEvqLevel, 1, "EVQ_LEVEL after one pop");
  expect_completion(OP_NOP, 16'h00a2, CODE_OK, "second NOP", entry);
  expect_evq_empty("after both pops");

  reg_write(AddrEvqPop, 32'h0);
  expect_evq_empty("after another pop of the empty queue");
  push_expect(OP_NOP, 16'h00a3);
  await_reg(AddrEvqLevel, 1, 32'hffff_ffff, CommandTimeout, "EVQ_LEVEL after the third NOP");
  expect_completion(OP_NOP, 16'h00a3, CODE_OK, "third NOP", entry);
  expect_evq_empty("after the third NOP");

  // any write pops, also one with no byte enabled
  push_expect(OP_NOP, 16'h00a4);
  push_expect(OP_NOP, 16'h00a5);
  await_reg(AddrEvqLevel, 2, 32'hffff_ffff, CommandTimeout, "EVQ_LEVEL after two more NOPs");
  reg_write(AddrEvqPop, 32'hffff_ffff, 4'b0000);
  expect_reg(AddrEvqLevel, 1, "EVQ_LEVEL after a pop without strobes");
  expect_completion(OP_NOP, 16'h00a5, CODE_OK, "NOP after a pop without strobes", entry);
  expect_evq_empty("at the end");
endtask

static task automatic test_irq();
  evq_words_t entry;
  longint unsigned deadline;

  start_dut();
  expect_irq(1'b0, "after the sweep");

  // EVQ_NONEMPTY is a level and ignores writes
  push_expect(OP_NOP, 16'h0101);
  await_reg(AddrEvqLevel, 1, 32'hffff_ffff, CommandTimeout, "EVQ_LEVEL after a NOP");
  expect_reg(AddrIrqStatus, 32'h1 << IrqEvqNonempty, "IRQ_STATUS with a completion queued");
  expect_irq(1'b0, "completion queued, nothing enabled");
  reg_write(AddrIrqEnable, 32'h1 << IrqEvqNonempty);
  expect_irq(1'b1, "completion queued, EVQ_NONEMPTY enabled");
  reg_write(AddrIrqStatus, 32'h1 << IrqEvqNonempty);
  expect_reg(AddrIrqStatus, 32'h1 << IrqEvqNonempty, "EVQ_NONEMPTY after a write of one");
  expect_irq(1'b1, "after a write of one to EVQ_NONEMPTY");
  reg_write(AddrIrqEnable, (32'h1 << IrqCmdOverflow) | (32'h1 << IrqEventDropped));
  expect_irq(1'b0, "completion queued, only the sticky bits enabled");
  reg_write(AddrIrqEnable, 32'h1 << IrqEvqNonempty);
  expect_irq(1'b1, "EVQ_NONEMPTY enabled again");
  bus_pop();
  expect_reg(AddrIrqStatus, 0, "IRQ_STATUS after the pop");
  expect_irq(1'b0, "after the pop");

  // rises with the completion, no register access needed
  push_expect(OP_NOP, 16'h0102);
  deadline = cycle + CommandTimeout;
  while (irq !== 1'b1 && cycle < deadline) @(posedge clk);
  check(irq === 1'b1, "irq_o did not rise with the completion");
  expect_completion(OP_NOP, 16'h0102, CODE_OK, "NOP under an enabled interrupt", entry);
  expect_irq(1'b0, "after the second pop");

  // EVENT_DROPPED cannot be raised from the control path, so only its clear state is seen
  reg_write(AddrIrqEnable, 32'h7);
  reg_write(AddrIrqStatus, 32'h1 << IrqEventDropped);
  expect_reg(AddrIrqStatus, 0, "IRQ_STATUS after writing EVENT_DROPPED");
  expect_irq(1'b0, "all enabled, nothing pending");
endtask

// -----------------------------------------------------------------------------
// Completions against an event in every cycle
// -----------------------------------------------------------------------------

// Each round offers an event in every cycle for a random stretch and pushes NOPs into it,
// so completions meet events with the stage full, and most rounds also fill the queue with
// events. The queue is then read out and checked against the handshakes.
localparam int unsigned StreamRounds = 12;

static task automatic stream_read_entry(output evq_words_t entry);
  for (int unsigned word = 0; word < NumHeadWords; word++) reg_read(head_addr(word), entry[word]);
endtask

static task automatic test_evq_event_stream();
  int unsigned completions = 0;
  int unsigned events_read = 0;
  int unsigned offered_before = 0;
  int unsigned dropped_before = 0;
  logic [31:0] last_ordinal = '0;
  bit any_event = 1'b0;

  start_dut();
  stream_force = 1'b1;
  stream_watch = 1'b1;
  expect_reg(AddrEventDrops, 0, "EVENT_DROPS after the sweep");

  for (int unsigned round = 0; round < StreamRounds; round++) begin
    int unsigned length = 10 + random_below(120);
    int unsigned commands = 2 + random_below(10);
    int unsigned lead = random_below(8);
    int unsigned round_events = 0;
    int unsigned round_completions = 0;
    logic [15:0] first_tag = 16'(16'h5000 + 16 * round);
    logic [31:0] drops;
    logic [31:0] irq_status;
    longint unsigned deadline;

    fork
      begin
        @(posedge clk);
        stream_on <= 1'b1;
        repeat (length) @(posedge clk);
        stream_on <= 1'b0;
      end
      begin
        repeat (lead) @(posedge clk);
        for (int unsigned index = 0; index < commands; index++) begin
          push_expect(OP_NOP, first_tag + 16'(index));
        end
      end
    join

    // read out until every NOP has completed and the queue is empty
    deadline = cycle + CommandTimeout;
    while (round_completions < commands || stream_held != 0) begin
      evq_words_t entry;
      logic [32:0] expected;

      if (cycle > deadline) fail_now($sformatf("round %0d: queue not drained", round));
      stream_read_entry(entry);
      if (!entry[0][31]) continue;
      reg_write(AddrEvqPop, 32'h0);
      if (stream_taken.size() == 0) fail_now($sformatf("round %0d: entry 0x%08x never taken", round, entry[0]));
      expected = stream_taken.pop_front();

      if (expected[32]) begin
        check(entry[0] == 32'hc000_0001 && entry[1] == 0 && entry[2] == StreamTable &&
              entry[3] == expected[31:0] && entry[4] == 0 && entry[5] == 0, $sformatf(
              "round %0d: head %08x %08x %08x %08x, expected the event of ordinal %0d", round,
              entry[0], entry[1], entry[2], entry[3], expected[31:0]));
        check(!any_event || entry[3] > last_ordinal, $sformatf(
              "round %0d: event %0d read after event %0d", round, entry[3], last_ordinal));
        last_ordinal = entry[3];
        any_event = 1'b1;
        round_events++;
      end else begin
        check(entry[0] == completion_head(OP_NOP, CODE_OK) &&
              entry[1] == {16'h0, first_tag + 16'(round_completions)} &&
              expected[15:0] == first_tag + 16'(round_completions), $sformatf(
              "round %0d: head %08x %08x, expected the completion of NOP %04x", round, entry[0],
              entry[1], first_tag + 16'(round_completions)));
        round_completions++;
      end
    end
    check(stream_taken.size() == 0, $sformatf("round %0d: %0d entries taken and not read", round,
                                              stream_taken.size()));

    // every offered event is either read or counted
    reg_read(AddrEventDrops, drops);
    check(drops == stream_dropped - dropped_before, $sformatf(
          "round %0d: EVENT_DROPS %0d, the queue refused %0d events", round, drops,
          stream_dropped - dropped_before));
    check(round_events + drops == stream_offered - offered_before, $sformatf(
          "round %0d: %0d events read and %0d dropped of %0d offered", round, round_events, drops,
          stream_offered - offered_before));
    reg_read(AddrIrqStatus, irq_status);
    check(irq_status[IrqEventDropped] == (drops != 0), $sformatf(
          "round %0d: IRQ_STATUS.EVENT_DROPPED %0d with %0d drops", round,
          irq_status[IrqEventDropped], drops));
    reg_write(AddrEventDrops, 32'h0);
    reg_write(AddrIrqStatus, 32'h1 << IrqEventDropped);
    expect_reg(AddrEventDrops, 0, $sformatf("round %0d: EVENT_DROPS after the clear", round));

    $display("round %0d: %0d cycles of events, %0d NOPs, %0d events read, %0d dropped", round,
             length, commands, round_events, drops);
    completions += round_completions;
    events_read += round_events;
    offered_before = stream_offered;
    dropped_before = stream_dropped;
  end

  $display("evq_event_stream: %0d completions, %0d events offered, %0d read, %0d dropped",
           completions, stream_offered, events_read, stream_dropped);
  $display("evq_event_stream: %0d completions met an event, %0d drops with room, longest wait with room %0d cycles",
           stream_meetings, stream_drops_with_room, stream_wait_max);
  check(stream_wait_max == 0, $sformatf(
        "a completion waited %0d cycles while the queue had room", stream_wait_max));
  check(stream_meetings != 0, "no completion was offered against an event with room");
  check(stream_drops_with_room != 0, "no event was dropped for a full stage");
  stream_watch = 1'b0;
endtask
