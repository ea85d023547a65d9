// Backdoor rows of every table, the error log registers, and SA traffic for the table tests

// -----------------------------------------------------------------------------
// Rows
// -----------------------------------------------------------------------------

`define ERR_ACTION dut.u_act.u_action_ram.g_array.mem_q
`define ERR_COUNTER dut.u_act.u_counter.u_ram.g_array.mem_q
`define ERR_DESC dut.u_act.u_maint.u_desc_ram.g_array.mem_q
`define ERR_MASTER dut.u_seq.u_update.u_master.g_array.mem_q
`define ERR_REPLICA dut.u_seq.u_check.u_replica.g_array.mem_q
`define ERR_LIMITS0 dut.u_seq.u_life.g_bank[0].u_table.g_array.mem_q
`define ERR_LIMITS1 dut.u_seq.u_life.g_bank[1].u_table.g_array.mem_q
`define ERR_SAD0 dut.u_sad.g_way[0].u_ram.u_copy0.g_array.mem_q
`define ERR_SAD1 dut.u_sad.g_way[1].u_ram.u_copy0.g_array.mem_q

// SA hash rows are numbered way 0 first. SA limits rows alternate between two banks.
static function automatic int unsigned table_rows(input table_e table_id);
  case (table_id)
    TABLE_ACTION: return $size(`ERR_ACTION);
    TABLE_COUNTER: return $size(`ERR_COUNTER);
    TABLE_DESCRIPTOR: return $size(`ERR_DESC);
    TABLE_SAD: return 2 * $size(`ERR_SAD0);
    TABLE_SA_MASTER: return $size(`ERR_MASTER);
    TABLE_SA_REPLICA: return $size(`ERR_REPLICA);
    TABLE_SA_LIMIT: return $size(`ERR_LIMITS0) + $size(`ERR_LIMITS1);
    default: return 0;
  endcase
endfunction

static function automatic int unsigned table_width(input table_e table_id);
  case (table_id)
    TABLE_ACTION: return $bits(`ERR_ACTION[0]);
    TABLE_COUNTER: return $bits(`ERR_COUNTER[0]);
    TABLE_DESCRIPTOR: return $bits(`ERR_DESC[0]);
    TABLE_SAD: return $bits(`ERR_SAD0[0]);
    TABLE_SA_MASTER: return $bits(`ERR_MASTER[0]);
    TABLE_SA_REPLICA: return $bits(`ERR_REPLICA[0]);
    TABLE_SA_LIMIT: return $bits(`ERR_LIMITS0[0]);
    default: return 0;
  endcase
endfunction

static function automatic err_row_t table_row(input table_e table_id, input int unsigned row);
  case (table_id)
    TABLE_ACTION: return err_row_t'(`ERR_ACTION[row]);
    TABLE_COUNTER: return err_row_t'(`ERR_COUNTER[row]);
    TABLE_DESCRIPTOR: return err_row_t'(`ERR_DESC[row]);
    TABLE_SAD: begin
      if (row < SadRows) return err_row_t'(`ERR_SAD0[row]);
      return err_row_t'(`ERR_SAD1[row-SadRows]);
    end
    TABLE_SA_MASTER: return err_row_t'(`ERR_MASTER[row]);
    TABLE_SA_REPLICA: return err_row_t'(`ERR_REPLICA[row]);
    TABLE_SA_LIMIT: begin
      if (row % 2 == 0) return err_row_t'(`ERR_LIMITS0[row/2]);
      return err_row_t'(`ERR_LIMITS1[row/2]);
    end
    default: return '0;
  endcase
endfunction

// Both copies of an SA hash way hold every row, so both are written.
static function automatic void table_store(input table_e table_id, input int unsigned row,
                                           input err_row_t value);
  case (table_id)
    TABLE_ACTION: `ERR_ACTION[row] = value;
    TABLE_COUNTER: `ERR_COUNTER[row] = value;
    TABLE_DESCRIPTOR: `ERR_DESC[row] = value;
    TABLE_SAD: begin
      if (row < SadRows) begin
        dut.u_sad.g_way[0].u_ram.u_copy0.g_array.mem_q[row] = value[SadWordWidth-1:0];
        dut.u_sad.g_way[0].u_ram.u_copy1.g_array.mem_q[row] = value[SadWordWidth-1:0];
      end else begin
        dut.u_sad.g_way[1].u_ram.u_copy0.g_array.mem_q[row-SadRows] = value[SadWordWidth-1:0];
        dut.u_sad.g_way[1].u_ram.u_copy1.g_array.mem_q[row-SadRows] = value[SadWordWidth-1:0];
      end
    end
    TABLE_SA_MASTER: `ERR_MASTER[row] = value;
    TABLE_SA_REPLICA: `ERR_REPLICA[row] = value;
    TABLE_SA_LIMIT: begin
      if (row % 2 == 0) `ERR_LIMITS0[row/2] = value;
      else `ERR_LIMITS1[row/2] = value;
    end
    default: ;
  endcase
endfunction

// A scrub write-back of an SA hash row has landed once both copies hold it.
static function automatic bit table_row_is(input table_e table_id, input int unsigned row,
                                           input err_row_t value);
  if (table_id != TABLE_SAD) return table_row(table_id, row) == value;
  if (row < SadRows) begin
    return `ERR_SAD0[row] == value[SadWordWidth-1:0] &&
        dut.u_sad.g_way[0].u_ram.u_copy1.g_array.mem_q[row] == value[SadWordWidth-1:0];
  end
  return `ERR_SAD1[row-SadRows] == value[SadWordWidth-1:0] &&
      dut.u_sad.g_way[1].u_ram.u_copy1.g_array.mem_q[row-SadRows] == value[SadWordWidth-1:0];
endfunction

`undef ERR_ACTION
`undef ERR_COUNTER
`undef ERR_DESC
`undef ERR_MASTER
`undef ERR_REPLICA
`undef ERR_LIMITS0
`undef ERR_LIMITS1
`undef ERR_SAD0
`undef ERR_SAD1

// log address of a row
static function automatic logic [31:0] table_address(input table_e table_id, input int unsigned row,
                                                     input int unsigned sad_slot = 0,
                                                     input int unsigned sad_copy = 0);
  logic [31:0] address = '0;
  case (table_id)
    TABLE_ACTION, TABLE_COUNTER, TABLE_DESCRIPTOR: address[11:0] = row[11:0];
    TABLE_SAD: begin
      address[20] = row >= SadRows;
      address[16] = sad_copy[0];
      address[4+:SadRowWidth] = SadRowWidth'(row % SadRows);
      address[2:0] = sad_slot[2:0];
    end
    default: address[13:0] = row[13:0];
  endcase
  return address;
endfunction

// The flips use bits 15:0 of a row, or of an SA hash slot. Every table keeps its lowest
// code word at bit 0 with more than 16 data bits, so two of them make one word
// uncorrectable whatever the row's layout, and one stays correctable.
static task automatic inject_table(input table_e table_id, input int unsigned row, input bit double,
                                   input int unsigned sad_slot = 0);
  err_row_t value;
  int unsigned base = table_id == TABLE_SAD ? sad_slot * SadSlotWidth : 0;
  int unsigned first;
  int unsigned second;
  pick_bits(table_width(table_id), base, 16, first, second);
  @(negedge clk);
  value = table_row(table_id, row);
  value[first] = !value[first];
  if (double) value[second] = !value[second];
  table_store(table_id, row, value);
  @(posedge clk);
endtask

// -----------------------------------------------------------------------------
// Error log and events
// -----------------------------------------------------------------------------

// A NOP collects every event queued before its completion.
static task automatic collect_events();
  expect_command(OP_NOP, '0, CODE_OK, "NOP to collect events");
endtask

static task automatic read_log(output int unsigned level, output logic [31:0] info[16],
                               output logic [31:0] address[16]);
  logic [31:0] data;
  err_read(ErrAddrLogLevel, data);
  level = data[4:0];
  for (int unsigned entry = 0; entry < 16; entry++) begin
    err_read(ErrAddrLogInfo0 + 12'(8 * entry), info[entry]);
    err_read(ErrAddrLogInfo0 + 12'(8 * entry + 4), address[entry]);
  end
endtask

// Two reads of the log agree when they hold the same entries in the same places.
// Repeat counts may differ, because lookups and scrub passes go on counting.
static function automatic bit same_log(input int unsigned level, input logic [31:0] info[16],
                                       input logic [31:0] address[16], input int unsigned level_again,
                                       input logic [31:0] info_again[16],
                                       input logic [31:0] address_again[16]);
  if (level != level_again) return 1'b0;
  for (int unsigned entry = 0; entry < 16; entry++) begin
    if (info[entry][31] != info_again[entry][31] || info[entry][19:16] != info_again[entry][19:16] ||
        address[entry] != address_again[entry]) begin
      return 1'b0;
    end
  end
  return 1'b1;
endfunction

// The log must hold what the model expects, and every entry exactly one event with
// its table and address. Events of earlier log contents are forgotten by a clear.
//
// The scrubber can log a word at any time, so one read may hold an entry whose event
// has not been collected yet, or an entry made between the read of ECC_LOG_LEVEL and
// the read of the entry itself. We therefore read again after the next NOP until two
// reads agree, and compare only that read. Its entries were all there a full read
// earlier, so their events are in, and any event collected belongs to one of them.
static task automatic check_error_log(input string what, output int unsigned level,
                                      output logic [31:0] info[16], output logic [31:0] address[16]);
  string message;
  int unsigned events;
  int unsigned reads = 1;
  int unsigned level_before;
  logic [31:0] info_before[16];
  logic [31:0] address_before[16];

  repeat (64) @(posedge clk);
  collect_events();
  read_log(level_before, info_before, address_before);
  forever begin
    repeat (64) @(posedge clk);
    collect_events();
    read_log(level, info, address);
    reads++;
    if (same_log(level_before, info_before, address_before, level, info, address)) break;
    if (reads >= ErrLogReads) begin
      note_error($sformatf("%s: the error log still changed between reads %0d and %0d", what,
                           reads - 1, reads));
      break;
    end
    level_before = level;
    info_before = info;
    address_before = address;
  end
  if (reads > 2) $display("%s: error log read %0d times before two reads agreed", what, reads);

  for (int unsigned entry = 0; entry < level && entry < 16; entry++) begin
    $display("%s: log entry %0d table %0d address 0x%08x count %0d", what, entry,
             info[entry][19:16], address[entry], info[entry][15:0]);
  end
  message = ref_model::ref_log_compare(level, info, address);
  if (message != "") note_error({what, ": ", message});
  for (int unsigned entry = 0; entry < level && entry < 16; entry++) begin
    events = 0;
    foreach (ecc_event_words[k]) begin
      if (ecc_event_words[k].table_id == 32'(info[entry][19:16]) &&
          ecc_event_words[k].address == address[entry]) begin
        events++;
      end
    end
    check(events == 1, $sformatf("%s: log entry %0d (table %0d address 0x%08x) has %0d events",
                                 what, entry, info[entry][19:16], address[entry], events));
  end
  foreach (ecc_event_words[k]) begin
    bit logged = 1'b0;
    for (int unsigned entry = 0; entry < level && entry < 16; entry++) begin
      if (ecc_event_words[k].table_id == 32'(info[entry][19:16]) &&
          ecc_event_words[k].address == address[entry]) begin
        logged = 1'b1;
      end
    end
    check(logged, $sformatf("%s: event for table %0d address 0x%08x has no log entry", what,
                            ecc_event_words[k].table_id, ecc_event_words[k].address));
  end
endtask

static task automatic expect_log(input string what);
  int unsigned level;
  logic [31:0] info[16];
  logic [31:0] address[16];
  check_error_log(what, level, info, address);
endtask

static task automatic clear_log();
  err_bus_t request;
  int unsigned ticket;
  request.op = ErrBusWrite;
  request.addr = ErrAddrLogClear;
  request.data = 0;
  err_bus_call(request, ticket);
  ref_model::ref_log_clear();
  ecc_event_words.delete();
endtask

// Waits, collecting events, until the table has posted the given number. The scrubber
// finds a word that no lookup reads within one pass.
static task automatic wait_event(input table_e table_id, input int unsigned timeout, input string what,
                                 input int unsigned count = 1);
  longint unsigned deadline = cycle + timeout;
  int unsigned seen;
  forever begin
    seen = 0;
    foreach (ecc_event_words[k]) if (ecc_event_words[k].table_id == 32'(table_id)) seen++;
    if (seen >= count) return;
    if (cycle > deadline) begin
      note_error($sformatf("%s: %0d ECC_UNCORRECTABLE events for table %0d in %0d cycles, expected %0d",
                           what, seen, table_id, timeout, count));
      return;
    end
    repeat (2048) @(posedge clk);
    collect_events();
  end
endtask

// -----------------------------------------------------------------------------
// SA traffic: checks on a few inbound SAs at one a cycle, their commits from the
// crypto engine model. The model's SA side is off, so the results are watched here.
// -----------------------------------------------------------------------------

static function automatic sa_key_t traffic_key(input int unsigned stream);
  return key_of(4, 32'hc000_0200 + stream, 32'h0005_0000 + stream);
endfunction

static task automatic add_traffic_sas();
  sa_handle_t handle;
  for (int unsigned stream = 0; stream < TrafficSas; stream++) begin
    add_sa_handle(inbound_args(200 + stream, traffic_key(stream)), handle, "traffic SA");
    traffic_next[stream] = 1;
  end
endtask

static task automatic sa_feed();
  sa_req_t req;
  sa_key_t key;
  int unsigned stream;
  sa_driver.valid_percent = 100;
  while (!sa_feed_stop) begin
    if (!sa_feed_pause && sa_driver.backlog() < 4 && crypto.backlog() < TrafficCommitBacklog) begin
      stream = random_below(TrafficSas);
      key = traffic_key(stream);
      req = '0;
      req.tag = traffic_tag;
      traffic_tag = traffic_tag == 16'hffff ? TrafficTagBase : traffic_tag + 1;
      req.vrf = key.vrf;
      req.family = key.family;
      req.dst_addr = key.dst_addr;
      req.spi = key.spi;
      req.seq_low = traffic_next[stream]++;
      sa_driver.send(req);
    end else begin
      @(posedge clk);
    end
  end
endtask

// checks and commits of the traffic settle
static task automatic sa_quiet();
  longint unsigned deadline = cycle + 20000;
  sa_feed_pause = 1'b1;
  while (sa_driver.backlog() != 0 || sa_in_flight.size() != 0 || crypto.backlog() != 0) begin
    @(posedge clk);
    if (cycle > deadline) begin
      fail_now($sformatf("SA traffic not drained: %0d checks to send, %0d in flight, %0d commits waiting",
                         sa_driver.backlog(), sa_in_flight.size(), crypto.backlog()));
    end
  end
endtask

static task automatic check_traffic(input string what);
  $display("%s: %0d traffic checks (%0d PASS), %0d traffic commits", what, traffic_checks,
           traffic_passes, traffic_commits);
  check(traffic_bad_verdicts == 0, $sformatf("%s: %0d traffic checks not PASS", what,
                                             traffic_bad_verdicts));
  check(traffic_bad_commits == 0, $sformatf("%s: %0d traffic commits not OK", what,
                                            traffic_bad_commits));
  check(traffic_passes != 0 && traffic_commits != 0, $sformatf("%s: no SA traffic", what));
endtask

// an SA command whose outcome the model cannot know, with the code stated here
static task automatic sa_command_unmodelled(input logic [7:0] opcode, input err_args_t args,
                                            input code_e code, input string what, output cpl_t cpl);
  err_skip_model = 1'b1;
  err_command(opcode, args, 1'b1, code, what, cpl);
  err_skip_model = 1'b0;
endtask
