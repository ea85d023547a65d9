// Register reset values, access types, strobes and unmapped addresses

static function automatic bit is_mapped(input logic [11:0] addr);
  if (addr inside {AddrId, AddrConfig, AddrStatus, AddrIrqStatus, AddrIrqEnable, AddrCmdqLevel,
                   AddrEvqLevel, AddrEventDrops, AddrScratch, AddrCmdPush, AddrEvqPop}) begin
    return 1'b1;
  end
  if (addr >= AddrCmdArg0 && addr <= arg_addr(NumArgs - 1)) return 1'b1;
  if (addr >= AddrEvqHead0 && addr <= head_addr(NumHeadWords - 1)) return 1'b1;
  return 1'b0;
endfunction

// every register but STATUS at its reset value
static task automatic check_reset_values(input string what);
  logic [31:0] data;
  expect_reg(AddrId, ExpectedId, {what, ", ID"});
  expect_reg(AddrConfig, ExpectedConfig, {what, ", CONFIG"});
  expect_reg(AddrIrqStatus, 0, {what, ", IRQ_STATUS"});
  expect_reg(AddrIrqEnable, 0, {what, ", IRQ_ENABLE"});
  expect_reg(AddrCmdqLevel, 0, {what, ", CMDQ_LEVEL"});
  expect_reg(AddrEventDrops, 0, {what, ", EVENT_DROPS"});
  expect_reg(AddrScratch, 0, {what, ", SCRATCH"});
  for (int unsigned word = 0; word < NumArgs; word++) begin
    expect_reg(arg_addr(word), 0, $sformatf("%s, CMD_ARG%0d", what, word));
  end
  expect_evq_empty(what);

  // write-only registers only have to answer
  reg_read(AddrCmdPush, data);
  reg_read(AddrEvqPop, data);
  check(irq === 1'b0, {what, ", irq_o set"});
endtask

static task automatic test_reg_reset();
  longint unsigned release_cycle;
  longint unsigned done_cycle;

  reset_dut();
  release_cycle = cycle;
  expect_reg(AddrStatus, 0, "STATUS at the start of the sweep");
  check_reset_values("after reset");

  wait_init_done(done_cycle);
  $display("INIT_DONE seen %0d cycles after the reset", done_cycle - release_cycle);
  check(done_cycle - release_cycle >= 64'(BankRows), $sformatf(
        "INIT_DONE after %0d cycles, shorter than the %0d bank rows",
        done_cycle - release_cycle,
        BankRows
        ));
  expect_status(32'h1 << StatusInitDone, "STATUS after the sweep");
  check_reset_values("after the sweep");
endtask

// The values are also compared with the variant table of the specification, so that a
// configuration package with the wrong sizes cannot pass on its own.
static task automatic test_id_config();
  logic [31:0] table_id;
  logic [31:0] table_config;

  case (AddrWidth)
    32: begin
      table_id = 32'h5350_0100;
      table_config = 32'h0000_0ec8;
    end
    128: begin
      table_id = 32'h5350_0101;
      table_config = 32'h0001_0ec7;
    end
    default: fail_now($sformatf("no variant has %0d-bit addresses", AddrWidth));
  endcase
  check(ExpectedId == table_id && ExpectedConfig == table_config, $sformatf(
        "the configuration gives ID 0x%08x and CONFIG 0x%08x, the variant table 0x%08x and 0x%08x",
        ExpectedId, ExpectedConfig, table_id, table_config));

  start_dut();
  expect_reg(AddrId, table_id, "ID");
  expect_reg(AddrConfig, table_config, "CONFIG");
endtask

static task automatic test_reg_access();
  logic [31:0] patterns[5];
  evq_words_t entry;
  logic [31:0] data;

  start_dut();

  // read-write
  patterns = '{32'hffff_ffff, 32'h0000_0000, 32'h5555_5555, 32'haaaa_aaaa, random_word()};
  foreach (patterns[index]) begin
    reg_write(AddrScratch, patterns[index]);
    expect_reg(AddrScratch, patterns[index], "SCRATCH read back");
  end
  reg_write(AddrIrqEnable, 32'hffff_ffff);
  expect_reg(AddrIrqEnable, 32'h0000_0007, "IRQ_ENABLE, reserved bits");
  reg_write(AddrIrqEnable, 32'h0000_0005);
  expect_reg(AddrIrqEnable, 32'h0000_0005, "IRQ_ENABLE read back");
  reg_write(AddrIrqEnable, 32'h0000_0000);
  expect_reg(AddrIrqEnable, 32'h0000_0000, "IRQ_ENABLE cleared");

  // Distinct words in every staging register catch aliased addresses.
  for (int unsigned word = 0; word < NumArgs; word++) begin
    reg_write(arg_addr(word), {8'ha5, 8'(word), 8'h5a, ~8'(word)});
  end
  for (int unsigned word = 0; word < NumArgs; word++) begin
    expect_reg(arg_addr(word), {8'ha5, 8'(word), 8'h5a, ~8'(word)}, $sformatf(
               "CMD_ARG%0d read back", word));
  end

  // read-only
  reg_write(AddrId, 32'hffff_ffff);
  reg_write(AddrConfig, 32'hffff_ffff);
  reg_write(AddrCmdqLevel, 32'hffff_ffff);
  reg_write(AddrEvqLevel, 32'hffff_ffff);
  for (int unsigned word = 0; word < NumHeadWords; word++) begin
    reg_write(head_addr(word), 32'hffff_ffff);
  end
  expect_reg(AddrId, ExpectedId, "ID after a write");
  expect_reg(AddrConfig, ExpectedConfig, "CONFIG after a write");
  expect_reg(AddrCmdqLevel, 0, "CMDQ_LEVEL after a write");
  expect_evq_empty("EVQ registers after writes");

  // STATUS and IRQ_STATUS are read-only apart from their sticky bits, clear here
  reg_write(AddrStatus, 32'hffff_ffff);
  expect_status(32'h1 << StatusInitDone, "STATUS after writing ones");
  reg_write(AddrIrqStatus, 32'hffff_ffff);
  expect_reg(AddrIrqStatus, 0, "IRQ_STATUS after writing ones");

  // write clears, from zero only because the control path cannot drop an event
  reg_write(AddrEventDrops, 32'hffff_ffff);
  expect_reg(AddrEventDrops, 0, "EVENT_DROPS after a write");

  // write-only, and the staging words survive the push
  reg_write(AddrCmdPush, {16'h1234, 8'h00, OP_NOP});
  expect_completion(OP_NOP, 16'h1234, CODE_OK, "NOP pushed by a plain write", entry);
  for (int unsigned word = 0; word < NumArgs; word++) begin
    expect_reg(arg_addr(word), {8'ha5, 8'(word), 8'h5a, ~8'(word)}, $sformatf(
               "CMD_ARG%0d after a push", word));
  end
  reg_read(AddrCmdPush, data);
  reg_read(AddrEvqPop, data);
  expect_evq_empty("after the pop");
  expect_reg(AddrCmdqLevel, 0, "CMDQ_LEVEL at the end");
endtask

static task automatic test_reg_strobe();
  logic [11:0] targets[4];
  logic [31:0] widths [4];

  start_dut();
  targets = '{AddrScratch, AddrIrqEnable, arg_addr(0), arg_addr(NumArgs - 1)};
  widths  = '{32'hffff_ffff, 32'h0000_0007, 32'hffff_ffff, 32'hffff_ffff};

  foreach (targets[index]) begin
    for (int strb = 0; strb < 16; strb++) begin
      logic [31:0] previous;
      logic [31:0] update;
      logic [31:0] expected;
      previous = random_word();
      update = random_word();
      expected = ((update & strobe_mask(4'(strb))) | (previous & ~strobe_mask(4'(strb)))) &
          widths[index];
      reg_write(targets[index], previous);
      reg_write(targets[index], update, 4'(strb));
      expect_reg(targets[index], expected, $sformatf(
                 "0x%03x written 0x%08x then 0x%08x with strobe %04b",
                 targets[index],
                 previous,
                 update,
                 4'(strb)
                 ));
    end
  end
  reg_write(AddrIrqEnable, 0);
endtask

static task automatic test_reg_unmapped();
  logic [31:0] data;
  int unsigned unmapped = 0;

  start_dut();
  reg_write(AddrScratch, 32'h1357_9bdf);
  for (int unsigned word = 0; word < NumArgs; word++) begin
    reg_write(arg_addr(word), 32'ha000_0000 | word);
  end

  for (int unsigned addr = 0; addr < 4096; addr += 4) begin
    if (is_mapped(12'(addr))) continue;
    unmapped++;
    reg_read(12'(addr), data);
    check(data === 0, $sformatf("unmapped 0x%03x reads 0x%08x", addr, data));
    reg_write(12'(addr), 32'hffff_ffff);
  end
  $display("%0d unmapped words read and written", unmapped);

  // nothing mapped moved, and no write landed on CMD_PUSH or EVQ_POP
  for (int unsigned addr = 0; addr < 4096; addr += 4) begin
    if (is_mapped(12'(addr))) continue;
    reg_read(12'(addr), data);
    check(data === 0, $sformatf("unmapped 0x%03x reads 0x%08x after a write", addr, data));
  end
  expect_reg(AddrScratch, 32'h1357_9bdf, "SCRATCH after unmapped writes");
  for (int unsigned word = 0; word < NumArgs; word++) begin
    expect_reg(arg_addr(word), 32'ha000_0000 | word, $sformatf(
               "CMD_ARG%0d after unmapped writes", word));
  end
  expect_reg(AddrIrqEnable, 0, "IRQ_ENABLE after unmapped writes");
  expect_reg(AddrIrqStatus, 0, "IRQ_STATUS after unmapped writes");
  expect_reg(AddrCmdqLevel, 0, "CMDQ_LEVEL after unmapped writes");
  expect_reg(AddrEventDrops, 0, "EVENT_DROPS after unmapped writes");
  expect_status(32'h1 << StatusInitDone, "STATUS after unmapped writes");
  expect_evq_empty("after unmapped writes");
endtask
