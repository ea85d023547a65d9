// Repairs of uncorrectable action and counter rows by command, under lookups

localparam int unsigned RepairVictim = 20;
localparam int unsigned RepairCounterVictim = 21;
localparam int unsigned RepairSa = 5;

// ARG0 of POLICY_MODIFY: bit 28 action, bit 29 SA handle, bit 30 priority
static function automatic err_args_t repair_modify_args(input int unsigned id, input action_e action,
                                                        input sa_handle_t handle,
                                                        input logic [7:0] gen,
                                                        input logic [2:0] change);
  err_args_t args = '0;
  args[0] = {1'b0, change, 10'h0, 2'(action), 4'h0, 12'(id)};
  args[2] = 32'(gen);
  args[3] = 32'(handle);
  return args;
endfunction

static function automatic err_args_t repair_delete_args(input int unsigned id, input logic [7:0] gen);
  err_args_t args = err_id_args(id);
  args[2] = 32'(gen);
  return args;
endfunction

// SLOT_CLEAR of a row: table 1 action, 2 counter
static function automatic err_args_t row_clear_args(input int unsigned table_field, input int unsigned id,
                                                    input logic [7:0] gen);
  err_args_t args = '0;
  args[0] = 32'(table_field) << 1;
  args[1] = 32'(id);
  args[2] = 32'(gen);
  return args;
endfunction

static function automatic err_args_t counter_read_args(input int unsigned id, input bit clear);
  err_args_t args = err_id_args(id);
  args[0][31] = clear;
  return args;
endfunction

// The victims are host policies at priority 0 on addresses no other policy covers.
static function automatic ref_policy_t victim_policy(input int unsigned id, input action_e action,
                                                     input sa_handle_t handle);
  ref_policy_t policy = host_policy(id, DIR_OUT, 32'hac10_0000 + id, 32'hc0a8_0000 + id, 16'd500,
                                    16'd4500, 0, action);
  policy.sa = handle;
  return policy;
endfunction

// -----------------------------------------------------------------------------
// Setup, traffic and checks
// -----------------------------------------------------------------------------

static task automatic repair_setup(output sa_handle_t handle);
  err_start();
  expect_command(OP_ENGINE_SYNC, '0, CODE_OK, "ENGINE_SYNC");
  add_sa_handle(outbound_args(RepairSa), handle, "outbound SA");
  add_policies(0, 16);
  expect_command(OP_POLICY_ADD, policy_args(victim_policy(RepairVictim, ACTION_BYPASS, '0)), CODE_OK,
                 "victim policy");
  expect_command(OP_POLICY_ADD, policy_args(victim_policy(RepairCounterVictim, ACTION_BYPASS, '0)),
                 CODE_OK, "counter victim policy");
  expect_command(OP_COMMIT, '0, CODE_OK, "commit of the victims");
  wait_idle();
endtask

static task automatic repair_traffic_start();
  ob_driver.valid_percent = 60;
  ib_driver.valid_percent = 60;
  load_feed_stop = 1'b0;
  load_feed_pause = 1'b0;
  fork
    load_feed(ChannelOut);
    load_feed(ChannelIn);
  join_none
endtask

static task automatic repair_traffic_quiet();
  load_feed_pause = 1'b1;
  err_drain("before a counter read");
endtask

static task automatic repair_traffic_stop();
  load_feed_stop = 1'b1;
  err_drain("end of the traffic");
endtask

// a lookup of a victim that must match it with the given action and generation
static task automatic expect_victim(input int unsigned id, input action_e action, input logic [7:0] gen,
                                    input sa_handle_t handle, input string what);
  sel_res_t res;
  ref_policy_t policy = victim_policy(id, action, handle);
  err_lookup(ChannelOut, request_in(policy), res);
  check(res.matched && res.reason == REASON_MATCH && res.action == action && res.policy.id == id &&
        res.policy.gen == gen && (action != ACTION_PROTECT || res.sa == handle),
        $sformatf("%s: %s, expected a match of policy %0d/%0d with action %0d", what,
                  result_text(res), id, gen, action));
endtask

static task automatic expect_victim_ecc(input int unsigned id, input int unsigned count, input string what);
  ref_policy_t policy = victim_policy(id, ACTION_BYPASS, '0);
  for (int unsigned k = 0; k < count; k++) expect_ecc(ChannelOut, request_in(policy), 1'b1, what);
endtask

// repeat count of a logged word, or -1 when it is not in the log
static task automatic log_count(input table_e table_id, input int unsigned address, output int count);
  int unsigned level;
  logic [31:0] info[16];
  logic [31:0] addresses[16];
  read_log(level, info, addresses);
  count = -1;
  for (int unsigned entry = 0; entry < level && entry < 16; entry++) begin
    if (info[entry][19:16] == table_id && addresses[entry] == address) count = int'(info[entry][15:0]);
  end
endtask

// The action row of the victim turns uncorrectable under lookups. Its lookups fail
// closed and report it, and the log holds it with one event.
static task automatic poison_victim_row();
  inject_action(RepairVictim, 1'b1);
  ref_model::ref_poison_action(RepairVictim);
  ref_model::ref_log_report(TABLE_ACTION, RepairVictim);
  $display("cycle %0d: double error in the action row of policy %0d", cycle, RepairVictim);
  expect_victim_ecc(RepairVictim, 4, "lookup of the poisoned action row");
  expect_log("after the action row error");
endtask

// -----------------------------------------------------------------------------
// Completion codes and outcomes of every repair command
// -----------------------------------------------------------------------------

localparam int unsigned RepairDeleteVictim = 22;
localparam int unsigned RepairClearVictim = 23;
localparam int unsigned RepairInboundSa = 6;

// lookups of a victim that must match, with the bytes they add to its counters
static task automatic match_victim(input int unsigned id, input action_e action, input logic [7:0] gen,
                                   input sa_handle_t handle, input int unsigned count, input string what,
                                   output longint unsigned bytes);
  sel_req_t req;
  sel_res_t res;
  bytes = 0;
  for (int unsigned k = 0; k < count; k++) begin
    req = request_in(victim_policy(id, action, handle));
    bytes += req.length;
    err_lookup(ChannelOut, req, res);
    check(res.matched && res.reason == REASON_MATCH && res.action == action && res.policy.id == id &&
          res.policy.gen == gen && (action != ACTION_PROTECT || res.sa == handle),
          $sformatf("%s: %s, expected a match of policy %0d/%0d with action %0d", what,
                    result_text(res), id, gen, action));
  end
endtask

static task automatic expect_counts(input int unsigned id, input longint unsigned packets,
                                    input longint unsigned bytes, input string what);
  cpl_t cpl;
  err_command(OP_COUNTER_READ, counter_read_args(id, 1'b0), 1'b1, CODE_OK, what, cpl);
  check({cpl.data[1], cpl.data[0]} == packets && {cpl.data[3], cpl.data[2]} == bytes, $sformatf(
        "%s: %0d packets %0d bytes, expected %0d and %0d", what, {cpl.data[1], cpl.data[0]},
        {cpl.data[3], cpl.data[2]}, packets, bytes));
endtask

// POLICY_READ gives epoch e's copy in data 2e and its SA handle in data 2e + 1. An absent
// copy is checked for its present bit and generation only.
static task automatic expect_copies(input int unsigned id, input bit committed_present,
                                    input bit staged_present, input action_e action,
                                    input logic [7:0] gen, input sa_handle_t handle, input string what);
  cpl_t cpl;
  bit committed = ref_model::ref_epoch();
  bit present;
  err_command(OP_POLICY_READ, err_id_args(id), 1'b1, CODE_OK, what, cpl);
  for (int unsigned copy = 0; copy < 2; copy++) begin
    present = copy == committed ? committed_present : staged_present;
    check(cpl.data[2*copy][31] == present && cpl.data[2*copy][7:0] == gen &&
          (!present || (cpl.data[2*copy][25:24] == 2'(action) && cpl.data[2*copy+1] == 32'(handle))),
          $sformatf("%s: epoch %0d copy 0x%08x 0x%08x, expected present %0d generation %0d%s", what,
                    copy, cpl.data[2*copy], cpl.data[2*copy+1], present, gen,
                    present ? $sformatf(" action %0d SA handle 0x%06x", action, handle) : ""));
  end
endtask

// The row must not report again: its repeat count stays put over further lookups.
static task automatic expect_silent_ecc(input int unsigned id, input string what);
  int count_before;
  int count_after;
  log_count(TABLE_ACTION, id, count_before);
  expect_victim_ecc(id, 4, what);
  repeat (64) @(posedge clk);
  log_count(TABLE_ACTION, id, count_after);
  check(count_before >= 0 && count_after == count_before, $sformatf(
        "%s: repeat count of action row %0d went from %0d to %0d", what, id, count_before, count_after));
endtask

static task automatic expect_reporting_ecc(input int unsigned id, input string what);
  int count_before;
  int count_after;
  log_count(TABLE_ACTION, id, count_before);
  expect_victim_ecc(id, 2, what);
  repeat (64) @(posedge clk);
  log_count(TABLE_ACTION, id, count_after);
  check(count_before >= 0 && count_after > count_before, $sformatf(
        "%s: repeat count of action row %0d went from %0d to %0d, expected it to rise", what, id,
        count_before, count_after));
endtask

static task automatic test_repair_codes();
  sa_handle_t handle;
  sa_handle_t stale;
  sa_handle_t inbound;
  int unsigned action_victims[3] = '{RepairVictim, RepairDeleteVictim, RepairClearVictim};
  logic [7:0] gen[int unsigned];
  longint unsigned bytes;
  err_args_t args;
  cpl_t cpl;
  sel_res_t res;
  int count;
  int count_after;

  // The action row victims are added a second time, so that a generation of 0 read
  // back from a repaired row shows up as wrong.
  repair_setup(handle);
  add_sa_handle(inbound_args(RepairInboundSa, key_of(6, 32'hc633_6401, 32'h0006_1000)), inbound,
                "inbound SA");
  stale = handle;
  stale.gen = handle.gen + 8'd1;
  expect_command(OP_POLICY_ADD, policy_args(victim_policy(RepairDeleteVictim, ACTION_BYPASS, '0)),
                 CODE_OK, "delete victim");
  expect_command(OP_POLICY_ADD, policy_args(victim_policy(RepairClearVictim, ACTION_BYPASS, '0)),
                 CODE_OK, "clear victim");
  expect_command(OP_COMMIT, '0, CODE_OK, "commit of the victims");
  foreach (action_victims[k]) begin
    int unsigned id = action_victims[k];
    expect_command(OP_POLICY_DELETE, err_id_args(id), CODE_OK, "delete of a victim");
  end
  expect_command(OP_COMMIT, '0, CODE_OK, "commit of the deletes");
  wait_idle();
  foreach (action_victims[k]) begin
    int unsigned id = action_victims[k];
    err_command(OP_POLICY_ADD, policy_args(victim_policy(id, ACTION_BYPASS, '0)), 1'b1, CODE_OK,
                "second add of a victim", cpl);
    gen[id] = cpl.data[0][7:0];
    check(gen[id] != 0, $sformatf("policy %0d added again with generation 0", id));
  end
  expect_command(OP_COMMIT, '0, CODE_OK, "commit of the second adds");
  wait_idle();

  // SLOT_CLEAR checks on good rows
  expect_command(OP_SLOT_CLEAR, row_clear_args(3, RepairVictim, 0), CODE_BAD_FIELD, "SLOT_CLEAR table 3");
  if (NumPolicies < 4096) begin
    expect_command(OP_SLOT_CLEAR, row_clear_args(1, NumPolicies, 0), CODE_BAD_FIELD,
                   "SLOT_CLEAR of an action row beyond the policies");
    expect_command(OP_SLOT_CLEAR, row_clear_args(2, NumPolicies, 0), CODE_BAD_FIELD,
                   "SLOT_CLEAR of a counter row beyond the policies");
  end
  expect_command(OP_SLOT_CLEAR, row_clear_args(1, RepairVictim, gen[RepairVictim]), CODE_NOT_POISONED,
                 "SLOT_CLEAR of a good action row");
  expect_command(OP_SLOT_CLEAR, row_clear_args(2, RepairCounterVictim, 0), CODE_NOT_POISONED,
                 "SLOT_CLEAR of a good counter row");

  // three poisoned action rows, counted from zero with the traffic paused
  repair_traffic_start();
  repeat (200) @(posedge clk);
  repair_traffic_quiet();
  err_command(OP_COUNTER_READ, counter_read_args(RepairVictim, 1'b1), 1'b1, CODE_OK, "clearing read",
              cpl);
  foreach (action_victims[k]) begin
    int unsigned id = action_victims[k];
    inject_action(id, 1'b1);
    ref_model::ref_poison_action(id);
    ref_model::ref_log_report(TABLE_ACTION, id);
    $display("cycle %0d: double error in the action row of policy %0d", cycle, id);
    expect_victim_ecc(id, 4, "lookup of a poisoned action row");
  end
  expect_log("after the action row errors");
  // The first report makes the entry and each later one adds to its count.
  foreach (action_victims[k]) begin
    int unsigned id = action_victims[k];
    log_count(TABLE_ACTION, id, count);
    check(count >= 3, $sformatf("action row %0d has repeat count %0d after 4 lookups", id, count));
  end
  expect_counts(RepairVictim, 0, 0, "COUNTER_READ after lookups of the poisoned action row");
  load_feed_pause = 1'b0;

  // what stays refused while the row is poisoned
  expect_command(OP_POLICY_READ, err_id_args(RepairVictim), CODE_ECC_ERROR, "POLICY_READ of the poisoned row");
  expect_command(OP_POLICY_ADD, policy_args(victim_policy(RepairVictim, ACTION_DISCARD, '0)),
                 CODE_ECC_ERROR, "POLICY_ADD of the id of the poisoned row");
  expect_command(OP_POLICY_MODIFY, repair_modify_args(RepairVictim, ACTION_PROTECT, handle,
                                                      gen[RepairVictim], 3'b001),
                 CODE_ECC_ERROR, "POLICY_MODIFY of the action alone");
  expect_command(OP_POLICY_MODIFY, repair_modify_args(RepairVictim, ACTION_PROTECT, handle,
                                                      gen[RepairVictim], 3'b010),
                 CODE_ECC_ERROR, "POLICY_MODIFY of the SA handle alone");
  args = repair_modify_args(RepairVictim, ACTION_BYPASS, '0, gen[RepairVictim], 3'b100);
  args[1] = 32'd7;
  expect_command(OP_POLICY_MODIFY, args, CODE_ECC_ERROR, "POLICY_MODIFY of the priority alone");
  args = repair_modify_args(RepairVictim, ACTION_DISCARD, '0, gen[RepairVictim], 3'b101);
  args[1] = 32'd7;
  expect_command(OP_POLICY_MODIFY, args, CODE_ECC_ERROR, "POLICY_MODIFY of the action and priority");
  args = repair_modify_args(RepairVictim, ACTION_PROTECT, handle, gen[RepairVictim], 3'b011);
  args[0][17:16] = 2'd3;
  expect_command(OP_POLICY_MODIFY, args, CODE_BAD_FIELD, "POLICY_MODIFY with action 3");
  expect_command(OP_POLICY_MODIFY, repair_modify_args(RepairVictim, ACTION_PROTECT, handle,
                                                      gen[RepairVictim], 3'b000),
                 CODE_BAD_FIELD, "POLICY_MODIFY without a change bit");
  expect_command(OP_POLICY_MODIFY, repair_modify_args(RepairVictim, ACTION_PROTECT, stale,
                                                      gen[RepairVictim], 3'b011),
                 CODE_STALE_HANDLE, "POLICY_MODIFY to protect with a stale SA handle");
  expect_command(OP_POLICY_MODIFY, repair_modify_args(RepairVictim, ACTION_PROTECT, inbound,
                                                      gen[RepairVictim], 3'b011),
                 CODE_WRONG_DIRECTION, "POLICY_MODIFY to protect with an inbound SA");
  if (NumPolicies < 4096) begin
    expect_command(OP_POLICY_MODIFY, repair_modify_args(NumPolicies, ACTION_PROTECT, handle,
                                                        gen[RepairVictim], 3'b011),
                   CODE_BAD_ID, "POLICY_MODIFY beyond the policies");
    expect_command(OP_POLICY_DELETE, repair_delete_args(NumPolicies, gen[RepairVictim]), CODE_BAD_ID,
                   "POLICY_DELETE beyond the policies");
  end
  expect_command(OP_COMMIT, '0, CODE_BATCH_FAILED, "COMMIT after the refused repairs");
  expect_command(OP_ABORT, '0, CODE_OK, "ABORT");
  expect_reporting_ecc(RepairVictim, "lookup after the refused repairs");
  expect_command(OP_POLICY_READ, err_id_args(RepairVictim), CODE_ECC_ERROR,
                 "POLICY_READ after the refused repairs");

  // POLICY_MODIFY with the action and the SA handle
  expect_command(OP_POLICY_MODIFY, repair_modify_args(RepairVictim, ACTION_PROTECT, handle,
                                                      gen[RepairVictim], 3'b011),
                 CODE_OK, "POLICY_MODIFY repair");
  expect_copies(RepairVictim, 1'b0, 1'b1, ACTION_PROTECT, gen[RepairVictim], handle,
                "POLICY_READ after the POLICY_MODIFY repair");
  expect_silent_ecc(RepairVictim, "lookup between the POLICY_MODIFY repair and its COMMIT");
  repair_traffic_quiet();
  expect_counts(RepairVictim, 0, 0, "COUNTER_READ before the COMMIT of the POLICY_MODIFY repair");
  expect_command(OP_COMMIT, '0, CODE_OK, "COMMIT of the POLICY_MODIFY repair");
  match_victim(RepairVictim, ACTION_PROTECT, gen[RepairVictim], handle, 5,
               "lookup after the COMMIT of the POLICY_MODIFY repair", bytes);
  expect_counts(RepairVictim, 5, bytes, "COUNTER_READ after the POLICY_MODIFY repair");
  load_feed_pause = 1'b0;
  wait_idle();
  expect_copies(RepairVictim, 1'b1, 1'b1, ACTION_PROTECT, gen[RepairVictim], handle,
                "POLICY_READ after the retire of the POLICY_MODIFY repair");

  // POLICY_DELETE, then POLICY_ADD of the same id over a poisoned counter row
  expect_command(OP_POLICY_DELETE, repair_delete_args(RepairDeleteVictim, gen[RepairDeleteVictim]),
                 CODE_OK, "POLICY_DELETE repair");
  expect_copies(RepairDeleteVictim, 1'b0, 1'b0, ACTION_BYPASS, gen[RepairDeleteVictim], '0,
                "POLICY_READ after the POLICY_DELETE repair");
  expect_silent_ecc(RepairDeleteVictim, "lookup between the POLICY_DELETE repair and its COMMIT");
  expect_command(OP_COMMIT, '0, CODE_OK, "COMMIT of the POLICY_DELETE repair");
  wait_idle();
  for (int unsigned k = 0; k < 4; k++) begin
    err_lookup(ChannelOut, request_in(victim_policy(RepairDeleteVictim, ACTION_BYPASS, '0)), res);
    check(!res.matched && res.reason == REASON_NO_MATCH && res.action == ACTION_DISCARD, $sformatf(
          "lookup after the COMMIT of the POLICY_DELETE repair: %s, expected no match", result_text(res)));
  end
  expect_command(OP_POLICY_DELETE, repair_delete_args(RepairDeleteVictim, gen[RepairDeleteVictim]),
                 CODE_NO_POLICY, "second POLICY_DELETE of the repaired id");
  expect_command(OP_ABORT, '0, CODE_OK, "ABORT");
  inject_table(TABLE_COUNTER, RepairDeleteVictim, 1'b1);
  ref_model::ref_poison_counter(RepairDeleteVictim);
  ref_model::ref_log_report(TABLE_COUNTER, RepairDeleteVictim, 1'b1);
  err_command(OP_POLICY_ADD, policy_args(victim_policy(RepairDeleteVictim, ACTION_DISCARD, '0)), 1'b1,
              CODE_OK, "POLICY_ADD of the repaired id over a poisoned counter row", cpl);
  check(cpl.data[0][7:0] == gen[RepairDeleteVictim] + 8'd1, $sformatf(
        "POLICY_ADD after the POLICY_DELETE repair returned generation %0d, expected %0d",
        cpl.data[0][7:0], gen[RepairDeleteVictim] + 8'd1));
  repair_traffic_quiet();
  expect_command(OP_COMMIT, '0, CODE_OK, "COMMIT of the add");
  match_victim(RepairDeleteVictim, ACTION_DISCARD, gen[RepairDeleteVictim] + 8'd1, '0, 3,
               "lookup after the add of the repaired id", bytes);
  expect_counts(RepairDeleteVictim, 3, bytes, "COUNTER_READ after the add of the repaired id");
  load_feed_pause = 1'b0;

  // SLOT_CLEAR of the action row of a present policy
  expect_command(OP_SLOT_CLEAR, row_clear_args(1, RepairClearVictim, gen[RepairClearVictim]), CODE_OK,
                 "SLOT_CLEAR of a poisoned action row");
  expect_copies(RepairClearVictim, 1'b0, 1'b0, ACTION_BYPASS, gen[RepairClearVictim], '0,
                "POLICY_READ after SLOT_CLEAR of the action row");
  expect_silent_ecc(RepairClearVictim, "lookup after SLOT_CLEAR of the action row");
  expect_command(OP_SLOT_CLEAR, row_clear_args(1, RepairClearVictim, gen[RepairClearVictim]),
                 CODE_NOT_POISONED, "second SLOT_CLEAR of the action row");
  expect_command(OP_POLICY_MODIFY, repair_modify_args(RepairClearVictim, ACTION_DISCARD, '0,
                                                      gen[RepairClearVictim], 3'b011),
                 CODE_NO_POLICY, "POLICY_MODIFY after SLOT_CLEAR of the action row");
  expect_command(OP_ABORT, '0, CODE_OK, "ABORT");

  // a poisoned counter row: lookups match and report it, SLOT_CLEAR zeroes it
  inject_table(TABLE_COUNTER, RepairCounterVictim, 1'b1);
  ref_model::ref_poison_counter(RepairCounterVictim);
  ref_model::ref_log_report(TABLE_COUNTER, RepairCounterVictim);
  $display("cycle %0d: double error in the counter row of policy %0d", cycle, RepairCounterVictim);
  match_victim(RepairCounterVictim, ACTION_BYPASS, ref_model::ref_current(RepairCounterVictim).gen, '0,
               4, "lookup with a poisoned counter row", bytes);
  expect_command(OP_COUNTER_READ, counter_read_args(RepairCounterVictim, 1'b0), CODE_ECC_ERROR,
                 "COUNTER_READ of the poisoned counter row");
  match_victim(RepairCounterVictim, ACTION_BYPASS, ref_model::ref_current(RepairCounterVictim).gen, '0,
               2, "lookup after the refused COUNTER_READ", bytes);
  expect_command(OP_COUNTER_READ, counter_read_args(RepairCounterVictim, 1'b0), CODE_ECC_ERROR,
                 "COUNTER_READ after more increments of the poisoned row");
  repair_traffic_quiet();
  expect_command(OP_SLOT_CLEAR, row_clear_args(2, RepairCounterVictim, 0), CODE_OK,
                 "SLOT_CLEAR of the poisoned counter row");
  log_count(TABLE_COUNTER, RepairCounterVictim, count);
  check(count >= 0, "the counter row is not in the log after lookups that counted into it");
  match_victim(RepairCounterVictim, ACTION_BYPASS, ref_model::ref_current(RepairCounterVictim).gen, '0,
               3, "lookup after SLOT_CLEAR of the counter row", bytes);
  expect_counts(RepairCounterVictim, 3, bytes, "COUNTER_READ after SLOT_CLEAR of the counter row");
  log_count(TABLE_COUNTER, RepairCounterVictim, count_after);
  check(count_after == count, $sformatf("repeat count of the cleared counter row went from %0d to %0d",
                                        count, count_after));
  expect_command(OP_SLOT_CLEAR, row_clear_args(2, RepairCounterVictim, 0), CODE_NOT_POISONED,
                 "second SLOT_CLEAR of the counter row");
  load_feed_pause = 1'b0;
  repeat (500) @(posedge clk);
  repair_traffic_stop();
  expect_log("at the end");
  report_events();
endtask

// -----------------------------------------------------------------------------
// Counter rows written whole by COUNTER_READ with the clear flag and by POLICY_ADD
// -----------------------------------------------------------------------------

static task automatic test_repair_counter();
  sa_handle_t handle;
  logic [7:0] gen;
  cpl_t cpl;

  repair_setup(handle);
  repair_traffic_start();
  repeat (200) @(posedge clk);

  inject_table(TABLE_COUNTER, RepairCounterVictim, 1'b1);
  ref_model::ref_poison_counter(RepairCounterVictim);
  ref_model::ref_log_report(TABLE_COUNTER, RepairCounterVictim);
  gen = ref_model::ref_current(RepairCounterVictim).gen;
  for (int unsigned k = 0; k < 4; k++) begin
    expect_victim(RepairCounterVictim, ACTION_BYPASS, gen, '0, "lookup with a poisoned counter row");
  end
  expect_command(OP_COUNTER_READ, counter_read_args(RepairCounterVictim, 1'b0), CODE_ECC_ERROR,
                 "COUNTER_READ of the poisoned counter row");

  // The model takes either code for the clearing read and then expects zero counts.
  repair_traffic_quiet();
  err_command(OP_COUNTER_READ, counter_read_args(RepairCounterVictim, 1'b1), 1'b0, CODE_OK,
              "COUNTER_READ with the clear flag", cpl);
  $display("COUNTER_READ with the clear flag of the poisoned row completed %s",
           ref_model::code_text(cpl.code));
  for (int unsigned k = 0; k < 3; k++) begin
    expect_victim(RepairCounterVictim, ACTION_BYPASS, gen, '0, "lookup after the clearing read");
  end
  err_drain("after the clearing read");
  expect_command(OP_COUNTER_READ, counter_read_args(RepairCounterVictim, 1'b0), CODE_OK,
                 "COUNTER_READ after the clearing read");

  // the counter row of a free id, written whole by the add
  expect_command(OP_POLICY_DELETE, err_id_args(RepairCounterVictim), CODE_OK, "delete");
  expect_command(OP_COMMIT, '0, CODE_OK, "commit of the delete");
  wait_idle();
  inject_table(TABLE_COUNTER, RepairCounterVictim, 1'b1);
  ref_model::ref_poison_counter(RepairCounterVictim);
  ref_model::ref_log_report(TABLE_COUNTER, RepairCounterVictim, 1'b1);
  expect_command(OP_POLICY_ADD, policy_args(victim_policy(RepairCounterVictim, ACTION_DISCARD, '0)),
                 CODE_OK, "POLICY_ADD over the poisoned counter row");
  expect_command(OP_COMMIT, '0, CODE_OK, "commit of the add");
  gen = ref_model::ref_current(RepairCounterVictim).gen;
  for (int unsigned k = 0; k < 5; k++) begin
    expect_victim(RepairCounterVictim, ACTION_DISCARD, gen, '0, "lookup after the add");
  end
  err_drain("after the add");
  expect_command(OP_COUNTER_READ, counter_read_args(RepairCounterVictim, 1'b0), CODE_OK,
                 "COUNTER_READ after the add");
  load_feed_pause = 1'b0;
  repeat (500) @(posedge clk);
  repair_traffic_stop();
  expect_log("at the end");
  report_events();
endtask

// -----------------------------------------------------------------------------
// The full repairs of an action row
// -----------------------------------------------------------------------------

static task automatic test_repair_modify();
  sa_handle_t handle;
  logic [7:0] gen;
  int count_before;
  int count_after;

  ref_repair_built = 1'b1;
  repair_setup(handle);
  gen = ref_model::ref_current(RepairVictim).gen;
  repair_traffic_start();
  repeat (200) @(posedge clk);
  poison_victim_row();

  expect_command(OP_POLICY_MODIFY, repair_modify_args(RepairVictim, ACTION_DISCARD, '0, gen, 3'b001),
                 CODE_ECC_ERROR, "POLICY_MODIFY of the poisoned row without the SA handle");
  expect_command(OP_ABORT, '0, CODE_OK, "ABORT");
  expect_command(OP_POLICY_MODIFY, repair_modify_args(RepairVictim, ACTION_PROTECT, handle, gen, 3'b011),
                 CODE_OK, "POLICY_MODIFY of the poisoned row");

  // The committed copy is absent, so lookups still fail closed, but the word is correct
  // and no longer reports.
  log_count(TABLE_ACTION, RepairVictim, count_before);
  expect_victim_ecc(RepairVictim, 6, "lookup between the repair and its COMMIT");
  log_count(TABLE_ACTION, RepairVictim, count_after);
  check(count_before >= 0 && count_after == count_before, $sformatf(
        "repeat count of the repaired row went from %0d to %0d over lookups after the repair",
        count_before, count_after));

  expect_command(OP_COMMIT, '0, CODE_OK, "COMMIT of the repair");
  for (int unsigned k = 0; k < 6; k++) begin
    expect_victim(RepairVictim, ACTION_PROTECT, gen, handle, "lookup after the COMMIT of the repair");
  end
  expect_command(OP_POLICY_READ, err_id_args(RepairVictim), CODE_OK, "POLICY_READ of the repaired row");
  repeat (500) @(posedge clk);
  repair_traffic_stop();
  expect_log("at the end");
  report_events();
endtask

static task automatic test_repair_delete();
  sa_handle_t handle;
  logic [7:0] gen;
  cpl_t cpl;
  sel_res_t res;

  ref_repair_built = 1'b1;
  repair_setup(handle);
  gen = ref_model::ref_current(RepairVictim).gen;
  repair_traffic_start();
  repeat (200) @(posedge clk);
  poison_victim_row();

  expect_command(OP_POLICY_DELETE, repair_delete_args(RepairVictim, gen), CODE_OK,
                 "POLICY_DELETE of the poisoned row");
  expect_victim_ecc(RepairVictim, 2, "lookup between the delete and its COMMIT");
  expect_command(OP_COMMIT, '0, CODE_OK, "COMMIT of the delete");
  for (int unsigned k = 0; k < 4; k++) begin
    err_lookup(ChannelOut, request_in(victim_policy(RepairVictim, ACTION_BYPASS, '0)), res);
    check(!res.matched && res.reason == REASON_NO_MATCH, $sformatf(
          "lookup after the COMMIT of the delete: %s, expected no match", result_text(res)));
  end

  err_command(OP_POLICY_ADD, policy_args(victim_policy(RepairVictim, ACTION_PROTECT, handle)), 1'b1,
              CODE_OK, "POLICY_ADD of the same id", cpl);
  check(cpl.data[0][7:0] == gen + 8'd1, $sformatf(
        "POLICY_ADD after the repair returned generation %0d, expected %0d", cpl.data[0][7:0], gen + 8'd1));
  expect_command(OP_COMMIT, '0, CODE_OK, "COMMIT of the add");
  for (int unsigned k = 0; k < 6; k++) begin
    expect_victim(RepairVictim, ACTION_PROTECT, gen + 8'd1, handle, "lookup after the add");
  end
  repeat (500) @(posedge clk);
  repair_traffic_stop();
  expect_log("at the end");
  report_events();
endtask

// SLOT_CLEAR of the action row of a policy already gone, then of a counter row
static task automatic test_repair_clear();
  sa_handle_t handle;
  logic [7:0] gen;

  ref_repair_built = 1'b1;
  repair_setup(handle);
  repair_traffic_start();
  repeat (200) @(posedge clk);

  // the delete's COMMIT gives the free id its next generation
  gen = ref_model::ref_current(RepairVictim).gen + 8'd1;
  expect_command(OP_POLICY_DELETE, err_id_args(RepairVictim), CODE_OK, "delete of the victim");
  expect_command(OP_COMMIT, '0, CODE_OK, "COMMIT of the delete");
  wait_idle();
  inject_action(RepairVictim, 1'b1);
  ref_model::ref_poison_action(RepairVictim);
  ref_model::ref_log_report(TABLE_ACTION, RepairVictim, 1'b1);
  $display("cycle %0d: double error in the action row of free id %0d", cycle, RepairVictim);
  wait_event(TABLE_ACTION, 45000, "scrub of the poisoned action row");
  ref_model::ref_log_require(TABLE_ACTION);

  expect_command(OP_POLICY_ADD, policy_args(victim_policy(RepairVictim, ACTION_DISCARD, '0)),
                 CODE_ECC_ERROR, "POLICY_ADD over the poisoned action row");
  expect_command(OP_ABORT, '0, CODE_OK, "ABORT");
  expect_command(OP_SLOT_CLEAR, row_clear_args(1, RepairVictim, gen), CODE_OK,
                 "SLOT_CLEAR of the poisoned action row");
  expect_command(OP_SLOT_CLEAR, row_clear_args(1, RepairVictim, gen), CODE_NOT_POISONED,
                 "second SLOT_CLEAR of the action row");
  expect_command(OP_POLICY_ADD, policy_args(victim_policy(RepairVictim, ACTION_DISCARD, '0)), CODE_OK,
                 "POLICY_ADD after the clear");
  expect_command(OP_COMMIT, '0, CODE_OK, "COMMIT of the add");
  for (int unsigned k = 0; k < 6; k++) begin
    expect_victim(RepairVictim, ACTION_DISCARD, gen, '0, "lookup after the add");
  end

  inject_table(TABLE_COUNTER, RepairCounterVictim, 1'b1);
  ref_model::ref_poison_counter(RepairCounterVictim);
  ref_model::ref_log_report(TABLE_COUNTER, RepairCounterVictim);
  for (int unsigned k = 0; k < 4; k++) begin
    expect_victim(RepairCounterVictim, ACTION_BYPASS, ref_model::ref_current(RepairCounterVictim).gen,
                  '0, "lookup with a poisoned counter row");
  end
  repair_traffic_quiet();
  expect_command(OP_SLOT_CLEAR, row_clear_args(2, RepairCounterVictim, 0), CODE_OK,
                 "SLOT_CLEAR of the poisoned counter row");
  for (int unsigned k = 0; k < 3; k++) begin
    expect_victim(RepairCounterVictim, ACTION_BYPASS, ref_model::ref_current(RepairCounterVictim).gen,
                  '0, "lookup after the clear");
  end
  err_drain("after the counter clear");
  expect_command(OP_COUNTER_READ, counter_read_args(RepairCounterVictim, 1'b0), CODE_OK,
                 "COUNTER_READ after the clear");
  load_feed_pause = 1'b0;
  repeat (500) @(posedge clk);
  repair_traffic_stop();
  expect_log("at the end");
  report_events();
endtask

// -----------------------------------------------------------------------------
// Aborted repairs, without the model
// -----------------------------------------------------------------------------

// one lookup of the victim, its result taken straight from the port
static task automatic lost_row_lookup(input int unsigned id, output sel_res_t res);
  logic [TagWidth-1:0] tag = err_next_lookup_tag[ChannelOut];
  longint unsigned deadline = cycle + ErrLookupTimeout;
  send_request(ChannelOut, request_in(victim_policy(id, ACTION_BYPASS, '0)));
  while (!sa_test_results.exists(tag)) begin
    @(posedge clk);
    if (cycle > deadline) fail_now($sformatf("lookup tag 0x%04x: no result", tag));
  end
  res = sa_test_results[tag];
  sa_test_results.delete(tag);
endtask

static task automatic expect_lost_row_match(input int unsigned id, input action_e action,
                                            input logic [7:0] gen, input string what);
  sel_res_t res;
  for (int unsigned k = 0; k < 4; k++) begin
    lost_row_lookup(id, res);
    check(res.matched && res.reason == REASON_MATCH && res.action == action && res.policy.id == id &&
          res.policy.gen == gen, $sformatf("%s: %s, expected a match of policy %0d/%0d with action %0d",
                                           what, result_text(res), id, gen, action));
  end
endtask

// Lookups fail closed, and the repeat count of the row's log entry stays put
static task automatic expect_lost_row_ecc(input int unsigned id, input string what);
  sel_res_t res;
  int count_before;
  int count_after;
  log_count(TABLE_ACTION, id, count_before);
  for (int unsigned k = 0; k < 4; k++) begin
    lost_row_lookup(id, res);
    check(!res.matched && res.reason == REASON_ECC && res.action == ACTION_DISCARD,
          $sformatf("%s: %s, expected ECC", what, result_text(res)));
  end
  repeat (64) @(posedge clk);
  log_count(TABLE_ACTION, id, count_after);
  check(count_before >= 0 && count_after == count_before, $sformatf(
        "%s: repeat count of action row %0d went from %0d to %0d", what, id, count_before, count_after));
endtask

static task automatic expect_lost_row_copies(input int unsigned id, input logic [7:0] gen,
                                             input string what);
  cpl_t cpl;
  err_command(OP_POLICY_READ, err_id_args(id), 1'b1, CODE_OK, what, cpl);
  check(!cpl.data[0][31] && !cpl.data[2][31] && cpl.data[0][7:0] == gen && cpl.data[2][7:0] == gen,
        $sformatf("%s: copies 0x%08x and 0x%08x, expected both absent with generation %0d", what,
                  cpl.data[0], cpl.data[2], gen));
endtask

// A repair whose batch is aborted leaves the row correct with both copies absent. The
// policy keeps its entries and counts as present, and the next repair of it commits.
static task automatic test_repair_lost_row();
  err_args_t tuple_args = '0;
  logic [7:0] gen;
  cpl_t cpl;
  sel_res_t res;

  err_model_off = 1'b1;
  err_start();
  tuple_args[0] = 32'd7;
  tuple_args[2] = 32'h1234_5678;
  tuple_args[4] = 32'h9abc_def0;
  expect_command(OP_POLICY_ADD, policy_args(victim_policy(RepairVictim, ACTION_BYPASS, '0)), CODE_OK,
                 "victim policy");
  expect_command(OP_COMMIT, '0, CODE_OK, "commit of the victim");
  expect_command(OP_POLICY_DELETE, err_id_args(RepairVictim), CODE_OK, "delete of the victim");
  expect_command(OP_COMMIT, '0, CODE_OK, "commit of the delete");
  wait_idle();
  err_command(OP_POLICY_ADD, policy_args(victim_policy(RepairVictim, ACTION_BYPASS, '0)), 1'b1, CODE_OK,
              "second add of the victim", cpl);
  gen = cpl.data[0][7:0];
  check(gen == 8'd1, $sformatf("second add of the victim returned generation %0d", gen));
  expect_command(OP_COMMIT, '0, CODE_OK, "commit of the second add");
  wait_idle();
  expect_lost_row_match(RepairVictim, ACTION_BYPASS, gen, "lookup before the error");

  // POLICY_MODIFY repair, then ABORT
  inject_action(RepairVictim, 1'b1);
  lost_row_lookup(RepairVictim, res);
  check(res.reason == REASON_ECC, $sformatf("lookup of the poisoned row: %s", result_text(res)));
  expect_command(OP_POLICY_MODIFY, repair_modify_args(RepairVictim, ACTION_DISCARD, '0, gen, 3'b011),
                 CODE_OK, "POLICY_MODIFY repair");
  expect_command(OP_ABORT, '0, CODE_OK, "ABORT of the POLICY_MODIFY repair");
  expect_lost_row_copies(RepairVictim, gen, "POLICY_READ after the aborted POLICY_MODIFY repair");
  expect_lost_row_ecc(RepairVictim, "lookup after the aborted POLICY_MODIFY repair");
  expect_command(OP_POLICY_ADD, policy_args(victim_policy(RepairVictim, ACTION_DISCARD, '0)),
                 CODE_ID_IN_USE, "POLICY_ADD of the lost row's id");
  expect_command(OP_ABORT, '0, CODE_OK, "ABORT after the refused add");
  expect_command(OP_TUPLE_SET, tuple_args, CODE_TABLES_NOT_EMPTY, "TUPLE_SET with the lost row's policy");
  expect_command(OP_POLICY_MODIFY, repair_modify_args(RepairVictim, ACTION_DISCARD, '0, gen, 3'b001),
                 CODE_ECC_ERROR, "POLICY_MODIFY of the lost row without the SA handle");
  expect_command(OP_ABORT, '0, CODE_OK, "ABORT after the refused modify");

  // POLICY_DELETE repair, ABORT, then POLICY_MODIFY repair and COMMIT
  expect_command(OP_POLICY_DELETE, repair_delete_args(RepairVictim, gen), CODE_OK,
                 "POLICY_DELETE of the lost row");
  expect_command(OP_ABORT, '0, CODE_OK, "ABORT of the POLICY_DELETE repair");
  expect_lost_row_ecc(RepairVictim, "lookup after the aborted POLICY_DELETE repair");
  expect_command(OP_POLICY_MODIFY, repair_modify_args(RepairVictim, ACTION_DISCARD, '0, gen, 3'b011),
                 CODE_OK, "POLICY_MODIFY of the lost row");
  expect_command(OP_COMMIT, '0, CODE_OK, "COMMIT of the POLICY_MODIFY repair");
  expect_lost_row_match(RepairVictim, ACTION_DISCARD, gen, "lookup after the POLICY_MODIFY repair");
  wait_idle();

  // once more lost, then POLICY_DELETE and COMMIT free the id with the next generation
  inject_action(RepairVictim, 1'b1);
  expect_command(OP_POLICY_DELETE, repair_delete_args(RepairVictim, gen), CODE_OK,
                 "POLICY_DELETE repair");
  expect_command(OP_ABORT, '0, CODE_OK, "ABORT of the POLICY_DELETE repair");
  expect_lost_row_ecc(RepairVictim, "lookup of the lost row");
  expect_command(OP_POLICY_DELETE, repair_delete_args(RepairVictim, gen), CODE_OK,
                 "POLICY_DELETE of the lost row");
  expect_command(OP_COMMIT, '0, CODE_OK, "COMMIT of the POLICY_DELETE repair");
  wait_idle();
  for (int unsigned k = 0; k < 4; k++) begin
    lost_row_lookup(RepairVictim, res);
    check(!res.matched && res.reason == REASON_NO_MATCH, $sformatf(
          "lookup after the COMMIT of the delete: %s, expected no match", result_text(res)));
  end
  expect_command(OP_TUPLE_SET, tuple_args, CODE_OK, "TUPLE_SET with no policy present");
  err_command(OP_POLICY_ADD, policy_args(victim_policy(RepairVictim, ACTION_DISCARD, '0)), 1'b1,
              CODE_OK, "POLICY_ADD of the freed id", cpl);
  check(cpl.data[0][7:0] == gen + 8'd1, $sformatf(
        "POLICY_ADD of the freed id returned generation %0d, expected %0d", cpl.data[0][7:0], gen + 8'd1));
  expect_command(OP_POLICY_MODIFY, repair_modify_args(RepairVictim, ACTION_BYPASS, '0, gen, 3'b001),
                 CODE_OK, "POLICY_MODIFY of the new policy");
  expect_command(OP_COMMIT, '0, CODE_OK, "COMMIT of the add");
  expect_lost_row_match(RepairVictim, ACTION_BYPASS, gen + 8'd1, "lookup after the add");
  wait_idle();
endtask
