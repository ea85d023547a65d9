// Random register accesses and simple commands against a register model

static function automatic logic [11:0] random_rw_addr();
  case (random_below(
      4
  ))
    0: return AddrScratch;
    1: return AddrIrqEnable;
    default: return arg_addr(random_below(NumArgs));
  endcase
endfunction

static function automatic logic [31:0] model_value(input logic [11:0] addr);
  if (addr == AddrScratch) return model_scratch;
  if (addr == AddrIrqEnable) return 32'(model_irq_enable);
  return model_args[(addr-AddrCmdArg0)/4];
endfunction

static function automatic void model_write(input logic [11:0] addr, input logic [31:0] data,
                                           input logic [3:0] strb);
  logic [31:0] merged = (data & strobe_mask(strb)) | (model_value(addr) & ~strobe_mask(strb));
  if (addr == AddrScratch) model_scratch = merged;
  else if (addr == AddrIrqEnable) model_irq_enable = merged[2:0];
  else model_args[(addr-AddrCmdArg0)/4] = merged;
endfunction

static function automatic logic [11:0] random_unmapped_addr();
  logic [11:0] addr;
  do addr = 12'(random_below(1024) * 4); while (is_mapped(addr));
  return addr;
endfunction

static function automatic logic [3:0] random_strobe();
  return random_below(2) == 0 ? 4'hf : 4'(random_word());
endfunction

static task automatic random_rw_write();
  logic [11:0] addr = random_rw_addr();
  logic [31:0] data = random_word();
  logic [ 3:0] strb = random_strobe();
  reg_write(addr, data, strb);
  model_write(addr, data, strb);
endtask

static task automatic random_rw_read();
  logic [11:0] addr = random_rw_addr();
  expect_reg(addr, model_value(addr), "random read of a read-write register");
endtask

// a write and a read on different registers at once
static task automatic random_concurrent();
  logic [11:0] target = random_rw_addr();
  logic [11:0] source;
  logic [31:0] value = random_word();
  logic [ 3:0] strb = random_strobe();
  logic [31:0] source_data;
  logic [ 1:0] target_resp;
  logic [ 1:0] source_resp;
  do source = random_rw_addr(); while (source == target);
  fork
    bus_write(target, value, strb, target_resp);
    bus_read(source, source_data, source_resp);
  join
  check(target_resp === RespOkay && source_resp === RespOkay, $sformatf(
        "concurrent write and read answered %b and %b", target_resp, source_resp));
  check(source_data === model_value(source), $sformatf(
        "concurrent read of 0x%03x gave 0x%08x, expected 0x%08x",
        source,
        source_data,
        model_value(
            source
        )
        ));
  model_write(target, value, strb);
endtask

static task automatic random_push();
  logic [ 7:0] opcode = random_simple_opcode();
  logic [15:0] tag = 16'(random_word());
  if (model_expected.size() >= EvqDepth - 4) return;
  if (random_below(2) == 0) begin
    logic [11:0] addr = arg_addr(random_below(NumArgs));
    logic [31:0] data = random_word();
    reg_write(addr, data);
    model_write(addr, data, 4'hf);
  end
  push_expect(opcode, tag);
  model_expected.push_back({opcode, simple_code(opcode, model_args), tag});
endtask

static task automatic random_levels();
  logic [31:0] evq_level;
  logic [31:0] cmdq_level;
  int unsigned open = model_expected.size();
  reg_read(AddrEvqLevel, evq_level);
  check(
      evq_level >= model_known_present && evq_level <= open, $sformatf(
      "EVQ_LEVEL %0d, %0d entries seen and %0d commands open", evq_level, model_known_present, open
      ));
  if (evq_level <= open && evq_level > model_known_present) model_known_present = evq_level;
  reg_read(AddrCmdqLevel, cmdq_level);
  check(cmdq_level <= open - model_known_present, $sformatf(
        "CMDQ_LEVEL %0d with %0d commands open and %0d completions queued",
        cmdq_level,
        open,
        model_known_present
        ));
endtask

static task automatic random_status();
  logic [31:0] status;
  logic [31:0] irq_status;
  reg_read(AddrStatus, status);
  check((status & ~(32'h1 << StatusBusy)) === (32'h1 << StatusInitDone), $sformatf(
        "STATUS 0x%08x", status));
  reg_read(AddrIrqStatus, irq_status);
  check(irq_status[31:1] === 0, $sformatf("IRQ_STATUS 0x%08x", irq_status));
  if (model_known_present > 0)
    check(irq_status[0] === 1'b1, "EVQ_NONEMPTY clear with entries seen");
  if (model_expected.size() == 0) check(irq_status[0] === 1'b0, "EVQ_NONEMPTY set with no command");
  if (model_expected.size() == 0 || !model_irq_enable[IrqEvqNonempty]) begin
    expect_irq(1'b0, "random, nothing enabled pending");
  end else if (model_known_present > 0) begin
    expect_irq(1'b1, "random, EVQ_NONEMPTY enabled and pending");
  end
endtask

// Looks at the head and sometimes pops it. A pop is only sent for an entry seen at
// the head, or on a queue that no command can fill, so the model never races it.
static task automatic random_head();
  logic [31:0] head;
  logic [31:0] tag_word;
  logic [31:0] next;
  reg_read(AddrEvqHead0, head);
  if (!head[31]) begin
    check(head === 0, $sformatf("EVQ_HEAD0 0x%08x without the valid bit", head));
    check(model_known_present == 0, $sformatf(
          "empty head with %0d entries seen", model_known_present));
    if (model_expected.size() == 0 && random_below(4) == 0) reg_write(AddrEvqPop, random_word());
    return;
  end
  if (model_expected.size() == 0) begin
    note_error($sformatf("EVQ_HEAD0 0x%08x with no command open", head));
    return;
  end
  next = model_expected[0];
  reg_read(head_addr(1), tag_word);
  check(head === completion_head(next[31:24], next[23:16]) && tag_word === {16'h0, next[15:0]},
        $sformatf(
        "head 0x%08x 0x%08x, expected opcode 0x%02x code %s tag 0x%04x",
        head,
        tag_word,
        next[31:24],
        code_name(
            next[23:16]
        ),
        next[15:0]
        ));
  if (model_known_present == 0) model_known_present = 1;
  if (random_below(2) == 0) begin
    bus_pop();
    void'(model_expected.pop_front());
    model_known_present--;
  end
endtask

static task automatic test_random();
  localparam int unsigned Operations = 3000;
  logic [31:0] data;
  evq_words_t entry;

  model_scratch = '0;
  model_irq_enable = '0;
  model_args = '0;
  model_expected.delete();
  model_known_present = 0;

  start_dut();
  host.max_delay = 1 + random_below(6);
  $display("random: AXI delays up to %0d cycles", host.max_delay);

  repeat (Operations) begin
    host.prot = 3'(random_word());
    case (random_below(
        16
    ))
      0, 1: random_rw_write();
      2, 3: random_rw_read();
      4: begin
        if (random_below(2) == 0) expect_reg(AddrId, ExpectedId, "random read of ID");
        else expect_reg(AddrConfig, ExpectedConfig, "random read of CONFIG");
      end
      5: begin
        logic [11:0] addr = random_unmapped_addr();
        if (random_below(2) == 0) reg_write(addr, random_word(), random_strobe());
        else expect_reg(addr, 0, "random read of an unmapped address");
      end
      6: begin
        logic [11:0] read_only[5] = '{
            AddrId,
            AddrConfig,
            AddrCmdqLevel,
            AddrEvqLevel,
            head_addr(random_below(NumHeadWords))
        };
        reg_write(read_only[random_below(5)], random_word(), random_strobe());
      end
      7: begin
        reg_write(random_below(2) == 0 ? AddrStatus : AddrIrqStatus, random_word(),
                  random_strobe());
        if (random_below(2) == 0) begin
          reg_write(AddrEventDrops, random_word());
          expect_reg(AddrEventDrops, 0, "EVENT_DROPS");
        end
      end
      8: random_status();
      9: random_concurrent();
      10: random_levels();
      11, 12, 13: random_push();
      default: random_head();
    endcase
  end

  while (model_expected.size() > 0) begin
    logic [31:0] next = model_expected.pop_front();
    expect_completion(next[31:24], next[15:0], next[23:16], "draining the random mix", entry);
  end
  expect_evq_empty("after the random mix");
  expect_reg(AddrCmdqLevel, 0, "CMDQ_LEVEL after the random mix");
  expect_reg(AddrScratch, model_scratch, "SCRATCH after the random mix");
  expect_reg(AddrIrqEnable, 32'(model_irq_enable), "IRQ_ENABLE after the random mix");
  for (int unsigned word = 0; word < NumArgs; word++) begin
    reg_read(arg_addr(word), data);
    check(data === model_args[word], $sformatf(
          "CMD_ARG%0d reads 0x%08x, model 0x%08x", word, data, model_args[word]));
  end
endtask
