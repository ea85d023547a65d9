// Opcode decoding, field checks and the batch-failed rule

static function automatic cmd_args_t modify_args(input logic [11:0] id, input logic [1:0] action,
                                                 input logic [2:0] change);
  cmd_args_t args = '0;
  args[0] = 32'(id) | (32'(action) << 16) | (32'(change) << 28);
  args[1] = 32'h0000_0040;
  args[3] = {10'h0, 14'h0042, 8'h03};
  return args;
endfunction

static function automatic cmd_args_t tuple_args(
    input logic [2:0] tuple, input int unsigned src_len, input int unsigned dst_len,
    input int unsigned src_port_len, input int unsigned dst_port_len, input bit proto_exact);
  cmd_args_t args = '0;
  args[0] = 32'(tuple);
  args[1] = {
    proto_exact, 2'b00, 5'(dst_port_len), 3'b000, 5'(src_port_len), 8'(dst_len), 8'(src_len)
  };
  for (int unsigned word = 2; word <= 5; word++) args[word] = random_word();
  return args;
endfunction

static function automatic cmd_args_t slot_args(input bit stash, input logic [31:0] bank,
                                               input logic [31:0] row, input logic [31:0] slot);
  cmd_args_t args = '0;
  args[0] = 32'(stash);
  args[1] = bank;
  args[2] = row;
  args[3] = slot;
  return args;
endfunction

static task automatic test_bad_opcode();
  logic [7:0] opcodes[$];
  evq_words_t entry;

  start_dut();
  for (int opcode = 0; opcode < 256; opcode++) begin
    if (!opcode_defined(8'(opcode))) opcodes.push_back(8'(opcode));
  end

  // in bursts that fit the completion queue
  while (opcodes.size() > 0) begin
    logic [7:0] burst[$];
    while (opcodes.size() > 0 && burst.size() < 32) burst.push_back(opcodes.pop_front());
    foreach (burst[index]) push_expect(burst[index], {8'hb0, burst[index]});
    foreach (burst[index]) begin
      expect_completion(burst[index], {8'hb0, burst[index]}, CODE_BAD_OPCODE, $sformatf(
                        "opcode 0x%02x", burst[index]), entry);
    end
  end
  expect_status(StatusIdle, "STATUS after the undefined opcodes");
endtask

// The SA opcodes are built, so they are refused by their own field checks. An SA
// index has 14 bits and both gw4 and gw46 have 16,384 SAs, so BAD_ID cannot be reached.
static task automatic test_not_built();
  logic [7:0] sa_opcodes[4] = '{OP_SA_ADD, OP_SA_DELETE, OP_SA_READ, OP_SA_MODIFY};
  cmd_args_t  args;
  evq_words_t entry;

  start_dut();

  // every SA command refused before ENGINE_SYNC
  for (int round = 0; round < 3; round++) begin
    foreach (args[word])
    args[word] = round == 0 ? 32'h0 : round == 1 ? 32'hffff_ffff : random_word();
    foreach (sa_opcodes[k]) begin
      run_command(sa_opcodes[k], 16'('h5a00 + 16 * round + sa_opcodes[k]), args,
                  sa_code_unused(sa_opcodes[k], args), $sformatf(
                  "opcode 0x%02x, argument set %0d", sa_opcodes[k], round), entry);
    end
  end
  if (NumSas < 2 ** SaIndexWidth) begin
    run_command(OP_SA_ADD, 16'h5a40, sa_add_args(SaIndexWidth'(NumSas), 1'b0), CODE_BAD_ID,
                "SA_ADD index past the table", entry);
    args = '0;
    args[0] = 32'(NumSas) << 8;
    run_command(OP_SA_READ, 16'h5a41, args, CODE_BAD_ID, "SA_READ index past the table", entry);
  end
  args = sa_add_args(14'd6, 1'b1);
  args[2][16] = 1'b1;
  run_command(OP_SA_ADD, 16'h5a42, args, DualStack ? CODE_ENGINE_NOT_SYNCED : CODE_BAD_FIELD,
              "SA_ADD inbound IPv6 before ENGINE_SYNC", entry);
  expect_status(StatusIdle, "STATUS after the refused SA commands");

  // ENGINE_SYNC takes no arguments, then one SA through its life
  foreach (args[word]) args[word] = 32'hffff_ffff;
  run_command(OP_ENGINE_SYNC, 16'h5a50, args, CODE_OK, "ENGINE_SYNC, argument words all ones", entry);
  args = sa_add_args(14'd6, 1'b1);
  args[2][16] = 1'b1;
  run_command(OP_SA_ADD, 16'h5a51, args, DualStack ? CODE_OK : CODE_BAD_FIELD,
              "SA_ADD inbound IPv6 after ENGINE_SYNC", entry);

  // the family is part of the key
  if (DualStack) begin
    run_command(OP_SA_ADD, 16'h5a5a, sa_add_args(14'd7, 1'b1), CODE_OK,
                "SA_ADD inbound IPv4 with the words of the IPv6 key", entry);
    args[0][13:0] = 14'd8;
    run_command(OP_SA_ADD, 16'h5a5b, args, CODE_KEY_IN_USE, "SA_ADD of the IPv6 key again",
                entry);
  end
  run_command(OP_SA_ADD, 16'h5a52, sa_add_args(14'd5, 1'b0), CODE_OK, "SA_ADD outbound 5", entry);
  check(entry[2][21:0] == {14'd5, 8'd0}, $sformatf(
        "SA_ADD returned handle 0x%06x, expected index 5 generation 0", entry[2][21:0]));
  run_command(OP_SA_ADD, 16'h5a53, sa_add_args(14'd5, 1'b0), CODE_ID_IN_USE, "SA_ADD of an index in use",
              entry);
  args = '0;
  args[0] = {10'h0, 14'd5, 8'd1};
  run_command(OP_SA_READ, 16'h5a54, args, CODE_STALE_HANDLE, "SA_READ of a stale generation", entry);
  run_command(OP_SA_MODIFY, 16'h5a55, args, CODE_STALE_HANDLE, "SA_MODIFY of a stale generation",
              entry);
  run_command(OP_SA_DELETE, 16'h5a56, args, CODE_STALE_HANDLE, "SA_DELETE of a stale generation",
              entry);
  args[0] = {10'h0, 14'd5, 8'd0};
  run_command(OP_SA_READ, 16'h5a57, args, CODE_OK, "SA_READ page 0", entry);
  check(entry[2][31:28] == 4'b1000 && entry[2][7:0] == 0 && entry[4] == 0 && entry[5] == 0,
        $sformatf("SA_READ page 0 of a new outbound SA: 0x%08x, numbers 0x%08x 0x%08x", entry[2],
                  entry[4], entry[5]));
  run_command(OP_SA_DELETE, 16'h5a58, args, CODE_OK, "SA_DELETE", entry);
  run_command(OP_SA_READ, 16'h5a59, args, CODE_STALE_HANDLE, "SA_READ after SA_DELETE", entry);
  expect_status(StatusIdle, "STATUS after the SA opcodes");
endtask

// The policy id field is 12 bits and gw4 has 4,096 policies, so BAD_ID cannot be
// reached there. The bits above the id are set in some cases to show they are ignored.
static task automatic test_check_policy_add();
  localparam logic [11:0] Id = 12'd7;
  cmd_args_t  base;
  cmd_args_t  args;
  evq_words_t entry;

  start_dut();
  add_policy_sa(16'h0a00);
  base = policy_args(Id, ACTION_PROTECT);

  args = base;
  args[0][17:16] = 2'd3;
  run_command(OP_POLICY_ADD, 16'h0a01, args, CODE_BAD_FIELD, "POLICY_ADD action 3", entry);

  if (!DualStack) begin
    args = base;
    args[0][21] = 1'b1;
    run_command(OP_POLICY_ADD, 16'h0a02, args, CODE_BAD_FIELD, "POLICY_ADD IPv6 in gw4", entry);
  end

  args = base;
  args[6] = 32'h0a00_0002;
  args[10] = 32'h0a00_0001;
  run_command(OP_POLICY_ADD, 16'h0a03, args, CODE_BAD_FIELD,
              "POLICY_ADD source address low above high", entry);

  args = base;
  args[14] = 32'h0b00_0002;
  args[18] = 32'h0b00_0001;
  run_command(OP_POLICY_ADD, 16'h0a04, args, CODE_BAD_FIELD,
              "POLICY_ADD destination address low above high", entry);

  args = base;
  args[4] = {16'd10, 16'd11};
  run_command(OP_POLICY_ADD, 16'h0a05, args, CODE_BAD_FIELD,
              "POLICY_ADD source port low above high", entry);

  args = base;
  args[5] = {16'd0, 16'd1};
  run_command(OP_POLICY_ADD, 16'h0a06, args, CODE_BAD_FIELD,
              "POLICY_ADD destination port low above high", entry);

  // With 128-bit addresses the last word of each field takes part in the comparison. The
  // policies are IPv6, because the specification does not say what the low 96 bits of an
  // IPv4 bound may hold.
  if (AddrWidth == 128) begin
    args = base;
    args[9] = 32'h0000_0001;
    args[0][21] = 1'b1;
    run_command(OP_POLICY_ADD, 16'h0a0a, args, CODE_BAD_FIELD,
                "POLICY_ADD IPv6 source low above high in the last word", entry);
    args = base;
    args[17] = 32'h0000_0001;
    args[0][21] = 1'b1;
    run_command(OP_POLICY_ADD, 16'h0a0b, args, CODE_BAD_FIELD,
                "POLICY_ADD IPv6 destination low above high in the last word", entry);
  end

  args = base;
  args[0][15:12] = 4'hf;
  args[0][17:16] = 2'd3;
  run_command(OP_POLICY_ADD, 16'h0a07, args, CODE_BAD_FIELD,
              "POLICY_ADD action 3 with bits 15:12 set", entry);

  args = base;
  args[0][17:16] = 2'd3;
  args[0][21] = 1'b1;
  args[4] = {16'd0, 16'hffff};
  args[6] = 32'hffff_ffff;
  run_command(OP_POLICY_ADD, 16'h0a08, args, CODE_BAD_FIELD, "POLICY_ADD every field bad", entry);

  expect_policy_absent(Id, "after the refused adds");
  expect_status(StatusFailed, "STATUS after the refused adds");

  // Equal bounds are in range. In gw4 the second address words are ignored here.
  run_command(OP_POLICY_ADD, 16'h0a10, base, CODE_OK, "POLICY_ADD equal bounds", entry);

  // order of the checks, field before id in use
  args = base;
  args[0][17:16] = 2'd3;
  run_command(OP_POLICY_ADD, 16'h0a11, args, CODE_BAD_FIELD, "POLICY_ADD bad field, id in use",
              entry);
  run_command(OP_POLICY_ADD, 16'h0a12, base, CODE_ID_IN_USE, "POLICY_ADD id in use", entry);
  args = base;
  args[0][15:12] = 4'ha;
  run_command(OP_POLICY_ADD, 16'h0a13, args, CODE_ID_IN_USE, "POLICY_ADD id in use, bits 15:12 set",
              entry);

  // SA handle of an outbound protect policy, checked after the id
  run_command(OP_SA_ADD, 16'h0a20, sa_add_args(PolicySaIndex + 1, 1'b1), CODE_OK, "SA_ADD inbound",
              entry);
  args = base;
  args[3] = 32'(sa_handle_t'{index: PolicySaIndex, gen: 8'd1});
  run_command(OP_POLICY_ADD, 16'h0a21, args, CODE_ID_IN_USE, "POLICY_ADD id in use, stale SA handle",
              entry);
  args[0][11:0] = Id + 1;
  run_command(OP_POLICY_ADD, 16'h0a22, args, CODE_STALE_HANDLE, "POLICY_ADD stale SA generation",
              entry);
  args[3] = 32'(sa_handle_t'{index: PolicySaIndex + 2, gen: 8'd0});
  run_command(OP_POLICY_ADD, 16'h0a23, args, CODE_STALE_HANDLE, "POLICY_ADD SA index not in use",
              entry);
  args[3] = 32'(sa_handle_t'{index: PolicySaIndex + 1, gen: 8'd0});
  run_command(OP_POLICY_ADD, 16'h0a24, args, CODE_WRONG_DIRECTION, "POLICY_ADD naming an inbound SA",
              entry);
  args[0][17:16] = 2'd3;
  run_command(OP_POLICY_ADD, 16'h0a25, args, CODE_BAD_FIELD,
              "POLICY_ADD action 3 naming an inbound SA", entry);
  expect_policy_absent(Id + 1, "after the refused SA handles");

  // the handle of any other policy is stored as given
  args[0][17:16] = ACTION_BYPASS;
  run_command(OP_POLICY_ADD, 16'h0a26, args, CODE_OK, "POLICY_ADD outbound bypass naming an inbound SA",
              entry);
  args = base;
  args[0][11:0] = Id + 2;
  args[0][20] = 1'b1;
  args[3] = 32'(sa_handle_t'{index: PolicySaIndex + 2, gen: 8'd7});
  run_command(OP_POLICY_ADD, 16'h0a27, args, CODE_OK, "POLICY_ADD inbound protect, SA not in use",
              entry);

  // an IPv6 policy is taken in gw46
  if (DualStack) begin
    args = base;
    args[0][11:0] = Id + 3;
    args[0][21] = 1'b1;
    args[8] = 32'h0000_0010;
    args[12] = 32'h0000_0010;
    run_command(OP_POLICY_ADD, 16'h0a28, args, CODE_OK, "POLICY_ADD IPv6", entry);
    check(entry[3] == 1, $sformatf("POLICY_ADD of one IPv6 host pair reports %0d entries",
                                   entry[3]));
  end

  run_command(OP_ABORT, 16'h0a1f, '0, CODE_OK, "ABORT", entry);
  expect_policy_absent(Id, "after ABORT");
  expect_policy_absent(Id + 1, "after ABORT");
  expect_policy_absent(Id + 2, "after ABORT");
  expect_policy_absent(Id + 3, "after ABORT");
  expect_status(StatusIdle, "STATUS after ABORT");
endtask

static task automatic test_check_policy_modify();
  localparam logic [11:0] Id = 12'd9;
  cmd_args_t  args;
  evq_words_t entry;

  start_dut();
  run_command(OP_POLICY_MODIFY, 16'h0b01, modify_args(Id, 2'd3, ChangeAction), CODE_BAD_FIELD,
              "POLICY_MODIFY action 3", entry);
  run_command(OP_POLICY_MODIFY, 16'h0b02, modify_args(Id, 2'd3, ChangePriority), CODE_BAD_FIELD,
              "POLICY_MODIFY action 3 without the action change bit", entry);
  run_command(OP_POLICY_MODIFY, 16'h0b03, modify_args(Id, 2'd1, 3'b000), CODE_BAD_FIELD,
              "POLICY_MODIFY without a change bit", entry);
  args = modify_args(Id, 2'd1, 3'b000);
  args[0][15:12] = 4'hf;
  run_command(OP_POLICY_MODIFY, 16'h0b04, args, CODE_BAD_FIELD,
              "POLICY_MODIFY without a change bit, bits 15:12 set", entry);

  // fields before presence
  run_command(OP_POLICY_MODIFY, 16'h0b05, modify_args(Id, 2'd1, ChangeAction), CODE_NO_POLICY,
              "POLICY_MODIFY of an absent id", entry);
  run_command(OP_POLICY_MODIFY, 16'h0b06, modify_args(Id, 2'd0, ChangeSa | ChangePriority),
              CODE_NO_POLICY, "POLICY_MODIFY SA and priority of an absent id", entry);
  run_command(OP_POLICY_DELETE, 16'h0b07, id_args(Id), CODE_NO_POLICY,
              "POLICY_DELETE of an absent id", entry);
  expect_policy_absent(Id, "after the refused modifies");

  add_policy_sa(16'h0b0e);
  run_command(OP_POLICY_ADD, 16'h0b10, policy_args(Id, ACTION_PROTECT), CODE_OK, "POLICY_ADD",
              entry);
  run_command(OP_POLICY_MODIFY, 16'h0b11, modify_args(Id, 2'd3, ChangeAction), CODE_BAD_FIELD,
              "POLICY_MODIFY action 3 of a staged policy", entry);
  run_command(OP_POLICY_MODIFY, 16'h0b12, modify_args(Id, ACTION_DISCARD, ChangeAction), CODE_OK,
              "POLICY_MODIFY action of a staged policy", entry);

  // epoch 0 is committed after reset, so the staged copy is epoch 1
  run_command(OP_POLICY_READ, 16'h0b13, id_args(Id), CODE_OK, "POLICY_READ", entry);
  check(!entry[2][31], $sformatf("staged policy present in the committed epoch: 0x%08x", entry[2]));
  check(entry[4][31] && entry[4][25:24] == ACTION_DISCARD, $sformatf(
        "staged copy 0x%08x, expected present with action discard", entry[4]));

  // SA handle checks, only where the policy ends up outbound protect and the command
  // sets its action or handle; modify_args names an SA not in use
  run_command(OP_POLICY_MODIFY, 16'h0b20, modify_args(Id, ACTION_PROTECT, ChangeSa), CODE_OK,
              "POLICY_MODIFY SA handle of a discard policy", entry);
  run_command(OP_POLICY_MODIFY, 16'h0b21, modify_args(Id, ACTION_PROTECT, ChangeAction),
              CODE_STALE_HANDLE, "POLICY_MODIFY to protect with a stale SA handle", entry);
  run_command(OP_POLICY_MODIFY, 16'h0b22, modify_args(Id, ACTION_PROTECT, ChangePriority), CODE_OK,
              "POLICY_MODIFY priority of a discard policy", entry);
  run_command(OP_SA_ADD, 16'h0b23, sa_add_args(PolicySaIndex + 1, 1'b1), CODE_OK, "SA_ADD inbound",
              entry);
  args = modify_args(Id, ACTION_PROTECT, ChangeAction | ChangeSa);
  args[3] = 32'(sa_handle_t'{index: PolicySaIndex + 1, gen: 8'd0});
  run_command(OP_POLICY_MODIFY, 16'h0b24, args, CODE_WRONG_DIRECTION,
              "POLICY_MODIFY to protect naming an inbound SA", entry);
  args[3] = 32'(PolicySa);
  run_command(OP_POLICY_MODIFY, 16'h0b25, args, CODE_OK, "POLICY_MODIFY to protect naming its SA",
              entry);
  run_command(OP_POLICY_MODIFY, 16'h0b26, modify_args(Id, ACTION_PROTECT, ChangePriority), CODE_OK,
              "POLICY_MODIFY priority of a protect policy, SA handle word not taken", entry);
  run_command(OP_POLICY_MODIFY, 16'h0b27, modify_args(Id, ACTION_PROTECT, ChangeSa),
              CODE_STALE_HANDLE, "POLICY_MODIFY of a protect policy to a stale SA handle", entry);
  run_command(OP_POLICY_READ, 16'h0b28, id_args(Id), CODE_OK, "POLICY_READ after the SA changes",
              entry);
  check(entry[4][31] && entry[4][25:24] == ACTION_PROTECT && entry[5][21:0] == 22'(PolicySa),
        $sformatf("staged copy 0x%08x 0x%08x, expected protect naming SA 0x%06x", entry[4],
                  entry[5], 22'(PolicySa)));

  run_command(OP_ABORT, 16'h0b1f, '0, CODE_OK, "ABORT", entry);
  expect_policy_absent(Id, "after ABORT");
  expect_status(StatusIdle, "STATUS after ABORT");
endtask

static task automatic test_check_tuple_set();
  cmd_args_t  args;
  evq_words_t entry;

  start_dut();
  run_command(OP_TUPLE_SET, 16'h0c01, tuple_args(3'(random_below(8)), AddrWidth + 1, AddrWidth,
                                                  16, 16, 1), CODE_BAD_FIELD, $sformatf(
              "TUPLE_SET source length %0d", AddrWidth + 1), entry);
  run_command(OP_TUPLE_SET, 16'h0c02, tuple_args(3'(random_below(8)), 255, 0, 0, 0, 0),
              CODE_BAD_FIELD, "TUPLE_SET source length 255", entry);
  run_command(OP_TUPLE_SET, 16'h0c03, tuple_args(3'(random_below(8)), AddrWidth, AddrWidth + 1,
                                                  16, 16, 1), CODE_BAD_FIELD, $sformatf(
              "TUPLE_SET destination length %0d", AddrWidth + 1), entry);
  run_command(OP_TUPLE_SET, 16'h0c04, tuple_args(3'(random_below(8)), 0, 200, 0, 0, 0),
              CODE_BAD_FIELD, "TUPLE_SET destination length 200", entry);
  run_command(OP_TUPLE_SET, 16'h0c05, tuple_args(3'(random_below(8)), AddrWidth, AddrWidth, 17,
                                                  16, 1),
              CODE_BAD_FIELD, "TUPLE_SET source port length 17", entry);
  run_command(OP_TUPLE_SET, 16'h0c06, tuple_args(3'(random_below(8)), AddrWidth, AddrWidth, 16,
                                                  17, 1),
              CODE_BAD_FIELD, "TUPLE_SET destination port length 17", entry);
  run_command(OP_TUPLE_SET, 16'h0c07, tuple_args(3'(random_below(8)), 0, 0, 31, 31, 0),
              CODE_BAD_FIELD, "TUPLE_SET port lengths 31", entry);
  expect_status(StatusIdle, "STATUS after refused TUPLE_SETs");

  // widest lengths, and the reset lengths of tuples 0 and 7 with new seeds
  run_command(OP_TUPLE_SET, 16'h0c10, tuple_args(3'd0, AddrWidth, AddrWidth, 16, 16, 1), CODE_OK,
              "TUPLE_SET tuple 0 at full length", entry);
  if (AddrWidth > 32) begin
    run_command(OP_TUPLE_SET, 16'h0c13, tuple_args(3'd4, 33, 64, 0, 16, 1), CODE_OK,
                "TUPLE_SET address lengths past 32", entry);
  end
  args = tuple_args(3'd7, 0, 0, 0, 0, 0);
  args[0] = 32'hffff_fff8 | 32'd7;
  run_command(OP_TUPLE_SET, 16'h0c11, args, CODE_OK, "TUPLE_SET tuple 7, bits above 2:0 set",
              entry);
  args = tuple_args(3'd3, 16, 16, 0, 0, 0);
  args[1] |= 32'h60e0_0000;
  run_command(OP_TUPLE_SET, 16'h0c12, args, CODE_OK, "TUPLE_SET with the unused bits of ARG1 set",
              entry);

  // while a policy is staged, fields are still checked first
  run_command(OP_POLICY_ADD, 16'h0c20, policy_args(12'd3, ACTION_BYPASS), CODE_OK, "POLICY_ADD",
              entry);
  run_command(OP_TUPLE_SET, 16'h0c21, tuple_args(3'd1, 32, 32, 0, 0, 1), CODE_TABLES_NOT_EMPTY,
              "TUPLE_SET with a staged policy", entry);
  run_command(OP_TUPLE_SET, 16'h0c22, tuple_args(3'd1, AddrWidth + 8, 32, 0, 0, 1), CODE_BAD_FIELD,
              "TUPLE_SET bad length with a staged policy", entry);
  run_command(OP_ABORT, 16'h0c23, '0, CODE_OK, "ABORT", entry);
  run_command(OP_TUPLE_SET, 16'h0c24, tuple_args(3'd1, 32, 32, 0, 0, 1), CODE_OK,
              "TUPLE_SET after ABORT", entry);
  expect_status(StatusIdle, "STATUS at the end");
endtask

// the tables are empty after the sweep, so every in-range slot holds a good word
static task automatic test_check_slot_clear();
  evq_words_t entry;
  cmd_args_t  args;

  start_dut();
  run_command(OP_SLOT_CLEAR, 16'h0d01, slot_args(0, 0, BankRows, 0), CODE_BAD_FIELD, $sformatf(
              "SLOT_CLEAR row %0d", BankRows), entry);
  run_command(OP_SLOT_CLEAR, 16'h0d02, slot_args(0, 3, 32'hffff_ffff, 1), CODE_BAD_FIELD,
              "SLOT_CLEAR row 0xffffffff", entry);
  run_command(OP_SLOT_CLEAR, 16'h0d03, slot_args(0, 5, 10, BucketSlots), CODE_BAD_FIELD,
              "SLOT_CLEAR bucket slot 4", entry);
  run_command(OP_SLOT_CLEAR, 16'h0d04, slot_args(0, 5, 10, 32'h0001_0000), CODE_BAD_FIELD,
              "SLOT_CLEAR bucket slot 0x10000", entry);
  run_command(OP_SLOT_CLEAR, 16'h0d05, slot_args(1, 0, 0, StashSlots), CODE_BAD_FIELD,
              "SLOT_CLEAR stash slot 64", entry);
  run_command(OP_SLOT_CLEAR, 16'h0d06, slot_args(1, 0, 0, 32'h8000_0000), CODE_BAD_FIELD,
              "SLOT_CLEAR stash slot 0x80000000", entry);

  run_command(OP_SLOT_CLEAR, 16'h0d10, slot_args(0, NumBanks - 1, BankRows - 1, BucketSlots - 1),
              CODE_NOT_POISONED, "SLOT_CLEAR last bucket slot", entry);
  run_command(OP_SLOT_CLEAR, 16'h0d11, slot_args(0, 0, 0, 0), CODE_NOT_POISONED,
              "SLOT_CLEAR first bucket slot", entry);
  run_command(OP_SLOT_CLEAR, 16'h0d12, slot_args(0, 32'hffff_fff2, 17, 1), CODE_NOT_POISONED,
              "SLOT_CLEAR bank with bits above 3:0 set", entry);
  run_command(OP_SLOT_CLEAR, 16'h0d13, slot_args(1, 0, 0, StashSlots - 1), CODE_NOT_POISONED,
              "SLOT_CLEAR last stash slot", entry);
  run_command(OP_SLOT_CLEAR, 16'h0d14, slot_args(1, 0, 0, 0), CODE_NOT_POISONED,
              "SLOT_CLEAR first stash slot", entry);
  // ARG0 bits 2:1 select the table, and the bits above them are ignored
  args = slot_args(0, 2, 1, 2);
  args[0] = 32'hffff_fff8;
  run_command(OP_SLOT_CLEAR, 16'h0d15, args, CODE_NOT_POISONED,
              "SLOT_CLEAR with ARG0 bits above the table field set", entry);
  args[0] = 32'h0000_0006;
  run_command(OP_SLOT_CLEAR, 16'h0d16, args, CODE_BAD_FIELD, "SLOT_CLEAR of table 3", entry);
  expect_status(StatusIdle, "STATUS after SLOT_CLEAR");
endtask

static task automatic test_batch_failed();
  cmd_args_t  args;
  evq_words_t entry;

  start_dut();

  // a refused add fails the batch until ABORT
  args = policy_args(12'd11, ACTION_BYPASS);
  args[0][17:16] = 2'd3;
  run_command(OP_POLICY_ADD, 16'h0e01, args, CODE_BAD_FIELD, "POLICY_ADD action 3", entry);
  expect_status(StatusFailed, "STATUS after the refused add");
  run_command(OP_COMMIT, 16'h0e02, '0, CODE_BATCH_FAILED, "COMMIT of the failed batch", entry);
  expect_status(StatusFailed, "STATUS after the refused COMMIT");
  run_command(OP_COMMIT, 16'h0e03, '0, CODE_BATCH_FAILED, "second COMMIT of the failed batch",
              entry);
  run_command(OP_ABORT, 16'h0e04, '0, CODE_OK, "ABORT", entry);
  expect_status(StatusIdle, "STATUS after ABORT");
  run_command(OP_COMMIT, 16'h0e05, '0, CODE_OK, "empty COMMIT", entry);
  expect_status(StatusIdle, "STATUS after the empty COMMIT, epoch unchanged");

  // a refused delete or modify fails it too
  run_command(OP_POLICY_DELETE, 16'h0e10, id_args(12'd12), CODE_NO_POLICY,
              "POLICY_DELETE of an absent id", entry);
  expect_status(StatusFailed, "STATUS after the refused delete");
  run_command(OP_COMMIT, 16'h0e11, '0, CODE_BATCH_FAILED, "COMMIT after the refused delete", entry);
  run_command(OP_ABORT, 16'h0e12, '0, CODE_OK, "ABORT after the refused delete", entry);
  run_command(OP_POLICY_MODIFY, 16'h0e13, modify_args(12'd13, 2'd0, ChangeAction), CODE_NO_POLICY,
              "POLICY_MODIFY of an absent id", entry);
  expect_status(StatusFailed, "STATUS after the refused modify");
  run_command(OP_COMMIT, 16'h0e14, '0, CODE_BATCH_FAILED, "COMMIT after the refused modify", entry);
  run_command(OP_ABORT, 16'h0e15, '0, CODE_OK, "ABORT after the refused modify", entry);
  expect_status(StatusIdle, "STATUS after the second ABORT");

  // refusals of commands that stage nothing leave the batch alone
  push_expect(8'h0a, 16'h0e20);
  expect_completion(8'h0a, 16'h0e20, CODE_BAD_OPCODE, "undefined opcode", entry);
  run_command(OP_SA_ADD, 16'h0e21, sa_add_args(14'd13, 1'b0), CODE_ENGINE_NOT_SYNCED,
              "SA_ADD before ENGINE_SYNC", entry);
  run_command(OP_SA_READ, 16'h0e26, id_args(12'd0), CODE_STALE_HANDLE, "SA_READ of an unused SA",
              entry);
  run_command(OP_TUPLE_SET, 16'h0e22, tuple_args(3'd2, AddrWidth + 1, 0, 0, 0, 0), CODE_BAD_FIELD,
              "TUPLE_SET length past the address", entry);
  run_command(OP_SLOT_CLEAR, 16'h0e23, slot_args(0, 0, BankRows, 0), CODE_BAD_FIELD,
              "SLOT_CLEAR row past the bank", entry);
  run_command(OP_SLOT_CLEAR, 16'h0e24, slot_args(0, 0, 0, 0), CODE_NOT_POISONED,
              "SLOT_CLEAR of a good slot", entry);
  expect_status(StatusIdle, "STATUS after refused non-staging commands");
  run_command(OP_COMMIT, 16'h0e25, '0, CODE_OK, "COMMIT after refused non-staging commands", entry);
  expect_status(StatusIdle, "STATUS after the empty COMMIT");

  // a real batch flips the epoch and reports it
  run_command(OP_POLICY_ADD, 16'h0e30, policy_args(12'd14, ACTION_BYPASS), CODE_OK, "POLICY_ADD",
              entry);
  run_command(OP_COMMIT, 16'h0e31, '0, CODE_OK, "COMMIT of one add", entry);
  check(entry[2][0] === 1'b1, $sformatf("COMMIT reports epoch %0d, expected 1", entry[2][0]));
  expect_status(StatusIdle | (32'h1 << StatusEpoch), "STATUS after the first flip");
  run_command(OP_POLICY_DELETE, 16'h0e32, id_args(12'd14), CODE_OK, "POLICY_DELETE", entry);
  run_command(OP_COMMIT, 16'h0e33, '0, CODE_OK, "COMMIT of the delete", entry);
  check(entry[2][0] === 1'b0, $sformatf("COMMIT reports epoch %0d, expected 0", entry[2][0]));
  expect_status(StatusIdle, "STATUS after the second flip");
endtask
