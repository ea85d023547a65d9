// Register map, commands, lookups and stimulus shared by the classifier tests

// -----------------------------------------------------------------------------
// Randomness
// -----------------------------------------------------------------------------

static function automatic bit chance(input int unsigned percent);
  return random_below(100) < percent;
endfunction

// a value in [low, high], often one of the bounds
static function automatic logic [63:0] random_between(input logic [63:0] low, input logic [63:0] high);
  logic [63:0] span = high - low;
  case (random_below(
      6
  ))
    0: return low;
    1: return high;
    default:
    return span == '1 ? {random_word(), random_word()} :
        low + ({random_word(), random_word()} % (span + 1));
  endcase
endfunction

// a value of an address field in [low, high], often one of the bounds
static function automatic logic [AddrWidth-1:0] wide_between(input logic [AddrWidth-1:0] low,
                                                           input logic [AddrWidth-1:0] high);
  logic [AddrWidth-1:0] span = high - low;
  logic [AddrWidth-1:0] draw = '0;
  if (AddrWidth <= 64) return AddrWidth'(random_between(64'(low), 64'(high)));
  case (random_below(
      6
  ))
    0: return low;
    1: return high;
    default: begin
      for (int unsigned word = 0; word < (AddrWidth + 31) / 32; word++) begin
        draw = (draw << 32) | AddrWidth'(random_word());
      end
      return span == '1 ? draw : low + draw % (span + 1);
    end
  endcase
endfunction

// -----------------------------------------------------------------------------
// Addresses
// -----------------------------------------------------------------------------

static function automatic logic [AddrWidth-1:0] v4(input logic [31:0] address);
  return AddrWidth'(address) << Ipv4Pad;
endfunction

static function automatic logic [AddrWidth-1:0] v4_top(input logic [31:0] address);
  return v4(address) | ~(AddrWidth'('1) << Ipv4Pad);
endfunction

static function automatic logic [31:0] v4_of(input logic [AddrWidth-1:0] address);
  return 32'(address >> Ipv4Pad);
endfunction

// random bits below an IPv4 address, none in gw4
static function automatic logic [AddrWidth-1:0] v4_noise();
  logic [AddrWidth-1:0] noise = '0;
  for (int unsigned word = 0; word < Ipv4Pad / 32; word++) noise[32*word+:32] = random_word();
  return noise;
endfunction

static function automatic int unsigned family_width(input family_e family);
  return family == FAMILY_IPV6 ? AddrWidth : Ipv4Width;
endfunction

// an address of the family in [low, high], IPv4 ones with zeros below
static function automatic logic [AddrWidth-1:0] address_between(
    input family_e family, input logic [AddrWidth-1:0] low, input logic [AddrWidth-1:0] high);
  if (family == FAMILY_IPV6) return wide_between(low, high);
  return v4(32'(random_between(64'(v4_of(low)), 64'(v4_of(high)))));
endfunction

// the address one step past an address of the family
static function automatic logic [AddrWidth-1:0] address_step(input family_e family,
                                                             input logic [AddrWidth-1:0] address,
                                                             input int step);
  if (family == FAMILY_IPV6) return address + AddrWidth'(step);
  return v4(v4_of(address) + 32'(step));
endfunction

// A test that needs IPv6 policies fails outright on a single-stack build.
static task automatic require_dual_stack();
  if (!DualStack) fail_now("needs a dual-stack build, this one takes IPv4 only");
endtask

// -----------------------------------------------------------------------------
// Bus server
// -----------------------------------------------------------------------------

// Every register access and command goes through one server process, so the host
// model's tasks have a single call site. Verilator inlines a task into every caller,
// and with the calls spread over the tests the testbench grew past 100 MB of C++.
static task automatic bus_call(input bus_request_t request, output int unsigned ticket);
  ticket = ++bus_tickets;
  request.ticket = ticket;
  bus_requests.push_back(request);
  wait (bus_served >= ticket);
endtask

static task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
  bus_request_t request;
  int unsigned  ticket;
  request.op   = BusRead;
  request.addr = addr;
  bus_call(request, ticket);
  data = bus_read_data[ticket];
  bus_read_data.delete(ticket);
endtask

static task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
  bus_request_t request;
  int unsigned  ticket;
  request.op   = BusWrite;
  request.addr = addr;
  request.data = data;
  bus_call(request, ticket);
endtask

static task automatic cmd_push(input logic [7:0] opcode, input args_t args);
  bus_request_t request;
  int unsigned  ticket;
  request.op = BusPush;
  request.opcode = opcode;
  request.args = args;
  bus_call(request, ticket);
endtask

// takes the oldest completion, checked against the model and popped
static task automatic cmd_collect(output cpl_t cpl);
  bus_request_t request;
  int unsigned  ticket;
  request.op = BusCollect;
  bus_call(request, ticket);
  cpl = bus_completions[ticket];
  bus_completions.delete(ticket);
endtask

static task automatic bus_run(input bus_request_t request, output cpl_t cpl);
  int unsigned ticket;
  request.op = BusRun;
  bus_call(request, ticket);
  cpl = bus_completions[ticket];
  bus_completions.delete(ticket);
endtask

static task automatic serve_read(input logic [11:0] addr, output logic [31:0] data);
  logic [1:0] resp;
  host.read(addr, data, resp);
  if (resp !== RespOkay) note_error($sformatf("read of 0x%03x answered %b", addr, resp));
endtask

static task automatic serve_write(input logic [11:0] addr, input logic [31:0] data);
  logic [1:0] resp;
  host.write(addr, data, 4'hf, resp);
  if (resp !== RespOkay) note_error($sformatf("write of 0x%03x answered %b", addr, resp));
endtask

// -----------------------------------------------------------------------------
// Commands
// -----------------------------------------------------------------------------

// Only the words that differ from the last ones written go over the bus, because
// the staging words keep their values after a push.
static task automatic stage_args(input args_t args);
  for (int unsigned word = 0; word < CmdArgWords; word++) begin
    if (args[word] !== staged_words[word]) begin
      serve_write(AddrCmdArg0 + 12'(4 * word), args[word]);
      staged_words[word] = args[word];
    end
  end
endtask

static task automatic serve_push(input logic [7:0] opcode, input args_t args);
  issued_t issued;

  stage_args(args);
  issued.cmd.opcode = opcode_e'(opcode);
  issued.cmd.tag = next_command_tag++;
  issued.cmd.args = args;
  issued.bound = ref_model::ref_counter_floor(args[0][PolicyIdWidth-1:0]);
  if (opcode == OP_COMMIT) ref_model::ref_note_commit_push();
  ref_model::ref_sa_note_push(issued.cmd);
  commands.push_back(issued);
  if (trace_commands) $display("cycle %0d: push %s, arguments %h", cycle, ref_model::op_text(issued.cmd), args);
  serve_write(AddrCmdPush, {issued.cmd.tag, 8'h00, opcode});
endtask

// Lookups accepted after the completion was read must have used the new list.
static function automatic void tighten_versions(input longint unsigned seen_cycle);
  for (int unsigned channel = 0; channel < 2; channel++) begin
    for (int unsigned k = 0; k < in_flight[channel].size(); k++) begin
      if (in_flight[channel][k].accept_cycle > seen_cycle)
        in_flight[channel][k].oldest = ref_version;
    end
    for (int unsigned k = 0; k < unverified[channel].size(); k++) begin
      if (unverified[channel][k].accept_cycle > seen_cycle) begin
        unverified[channel][k].oldest = ref_version;
      end
    end
  end
endfunction

static task automatic serve_collect(output cpl_t cpl);
  logic [5:0][31:0] entry;
  longint unsigned deadline = cycle + command_timeout;
  longint unsigned seen_cycle;
  issued_t issued;
  string message;

  if (commands.size() == 0) fail_now("collect without a command pushed");
  forever begin
    serve_read(AddrEvqHead0, entry[0]);
    seen_cycle = cycle;
    if (entry[0][31] && entry[0][30]) begin
      note_error($sformatf("unexpected event 0x%08x", entry[0]));
      serve_write(AddrEvqPop, 0);
      continue;
    end
    if (entry[0][31]) break;
    if (cycle > deadline) begin
      fail_now($sformatf("no completion in %0d cycles for %s, arguments %h", command_timeout,
                         ref_model::op_text(commands[0].cmd), commands[0].cmd.args));
    end
  end
  for (int unsigned word = 1; word < 6; word++)
    serve_read(AddrEvqHead0 + 12'(4 * word), entry[word]);
  serve_write(AddrEvqPop, 0);

  issued   = commands.pop_front();
  cpl.code = code_e'(entry[0][23:16]);
  for (int unsigned word = 0; word < CplDataWords; word++) cpl.data[word] = entry[2+word];
  if (entry[0][7:0] !== issued.cmd.opcode || entry[1] !== {16'h0, issued.cmd.tag} ||
      entry[0][30:24] !== 0 || entry[0][15:8] !== 0) begin
    note_error($sformatf(
               "completion head 0x%08x 0x%08x for %s", entry[0], entry[1], ref_model::op_text(issued.cmd)));
  end

  // lookups still in flight may add to any counter
  for (int unsigned channel = 0; channel < 2; channel++) begin
    for (int unsigned k = 0; k < in_flight[channel].size(); k++) begin
      issued.bound.packets_slack += 1;
      issued.bound.bytes_slack += 64'(in_flight[channel][k].req.length);
    end
  end
  if (trace_commands) begin
    $display("cycle %0d: %s completed %s (head read in cycle %0d)", cycle, ref_model::op_text(issued.cmd),
             ref_model::code_text(cpl.code), seen_cycle);
  end
  if (!ref_model::ref_complete(issued.cmd, cpl, issued.bound, message)) note_error(message);
  if (issued.cmd.opcode == OP_COMMIT) tighten_versions(seen_cycle);
  if (cpl.code == CODE_TABLE_FULL) begin
    if (!allow_table_full) begin
      note_error($sformatf(
                 "TABLE_FULL far below capacity, %0d entries held: %s",
                 ref_model::ref_entries_held(),
                 ref_model::op_text(
                     issued.cmd
                 )
                 ));
    end
  end
endtask

static task automatic bus_serve();
  bus_request_t request;
  logic [31:0] data;
  cpl_t cpl;
  forever begin
    wait (bus_requests.size() != 0);
    request = bus_requests.pop_front();
    if (request.random)
      request.policy = random_policy(request.policy.id, request.budget, request.spread);
    if (request.encode) request.args = ref_model::ref_encode_add(request.policy);
    case (request.op)
      BusRead: begin
        serve_read(request.addr, data);
        bus_read_data[request.ticket] = data;
      end
      BusWrite: serve_write(request.addr, request.data);
      BusPush:  serve_push(request.opcode, request.args);
      BusCollect: begin
        serve_collect(cpl);
        bus_completions[request.ticket] = cpl;
      end
      default: begin
        serve_push(request.opcode, request.args);
        serve_collect(cpl);
        if (request.check_code && cpl.code !== request.code) begin
          note_error($sformatf(
                     "%s: completion %s, expected %s",
                     request.what,
                     ref_model::code_text(
                         cpl.code
                     ),
                     ref_model::code_text(
                         request.code
                     )
                     ));
        end
        bus_completions[request.ticket] = cpl;
      end
    endcase
    bus_served = request.ticket;
  end
endtask

// -----------------------------------------------------------------------------
// Reset and command helpers
// -----------------------------------------------------------------------------

static task automatic wait_init_done();
  logic [31:0] status;
  longint unsigned deadline = cycle + SweepLimit;
  longint unsigned started;
  forever begin
    started = cycle;
    reg_read(AddrStatus, status);
    if (status[StatusInitDone]) break;
    sweep_running_until = started;
    if (cycle > deadline) fail_now($sformatf("INIT_DONE not set within %0d cycles", SweepLimit));
  end
endtask

// The reset is applied by one process, like the bus, so its bookkeeping is not
// repeated in every test.
static task automatic reset_dut(input int unsigned cycles = 8);
  reset_cycles = cycles;
  resets_requested++;
  wait (resets_done == resets_requested);
endtask

// Asserts the reset between clock edges, because it is asynchronous, and clears
// everything the testbench keeps about the block.
static task automatic reset_serve();
  forever begin
    wait (resets_done != resets_requested);
    @(posedge clk);
    #0.4 rst_n = 1'b0;
    scoreboard_reset();
    commands.delete();
    ref_model::ref_reset();
    staged_words = '0;
    repeat (reset_cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    resets_done = resets_requested;
  end
endtask

static task automatic start_dut();
  reset_dut();
  wait_init_done();
  add_outbound_sas();
endtask

static task automatic read_status(output logic [31:0] status);
  reg_read(AddrStatus, status);
endtask

static task automatic cmd_run(input logic [7:0] opcode, input args_t args, output cpl_t cpl);
  bus_request_t request;
  request.opcode = opcode;
  request.args   = args;
  bus_run(request, cpl);
endtask

// the model checks everything, the test states the code it means to reach
static task automatic cmd_expect_data(input logic [7:0] opcode, input args_t args, input code_e code,
                                      input string what, output cpl_t cpl);
  bus_request_t request;
  request.opcode = opcode;
  request.args = args;
  request.check_code = 1'b1;
  request.code = code;
  request.what = what;
  bus_run(request, cpl);
endtask

static task automatic cmd_expect(input logic [7:0] opcode, input args_t args, input code_e code,
                                 input string what);
  cpl_t cpl;
  cmd_expect_data(opcode, args, code, what, cpl);
endtask

// POLICY_ADD of a policy, encoded by the server
static task automatic add_expect(input ref_policy_t policy, input code_e code, input string what,
                                 output cpl_t cpl);
  bus_request_t request;
  request.opcode = OP_POLICY_ADD;
  request.encode = 1'b1;
  request.policy = policy;
  request.check_code = 1'b1;
  request.code = code;
  request.what = what;
  bus_run(request, cpl);
endtask

static function automatic args_t id_args(input int unsigned id, input logic [31:0] upper = 0);
  args_t args = '0;
  args[0] = upper | 32'(id);
  return args;
endfunction

static function automatic args_t modify_args(input int unsigned id, input bit set_action,
                                             input action_e action, input bit set_sa, input sa_handle_t sa,
                                             input bit set_prio, input int unsigned prio);
  args_t args = '0;
  args[0] = {1'b0, set_prio, set_sa, set_action, 10'h0, action, 4'h0, 12'(id)};
  args[1] = 32'(prio);
  args[3] = 32'(sa);
  return args;
endfunction

static task automatic add_run(input ref_policy_t policy, output cpl_t cpl);
  bus_request_t request;
  request.opcode = OP_POLICY_ADD;
  request.encode = 1'b1;
  request.policy = policy;
  bus_run(request, cpl);
endtask

// POLICY_ADD of a random policy, drawn by the server
static task automatic add_random(input int unsigned id, input int unsigned budget, input bit spread,
                                 output cpl_t cpl, input bit expect_ok = 1'b1);
  bus_request_t request;
  request.opcode = OP_POLICY_ADD;
  request.encode = 1'b1;
  request.random = 1'b1;
  request.policy.id = PolicyIdWidth'(id);
  request.budget = budget;
  request.spread = spread;
  request.check_code = expect_ok;
  request.code = CODE_OK;
  request.what = "random policy";
  bus_run(request, cpl);
endtask

static task automatic push_random(input int unsigned id, input int unsigned budget);
  bus_request_t request;
  int unsigned  ticket;
  request.op = BusPush;
  request.opcode = OP_POLICY_ADD;
  request.encode = 1'b1;
  request.random = 1'b1;
  request.policy.id = PolicyIdWidth'(id);
  request.budget = budget;
  request.spread = 1'b1;
  bus_call(request, ticket);
endtask

// ids 0 to count-1, each expected to be added
static task automatic add_random_policies(input int unsigned count, input int unsigned budget);
  cpl_t cpl;
  for (int unsigned id = 0; id < count; id++) add_random(id, budget, 1'b1, cpl);
endtask

static task automatic add_policy(input ref_policy_t policy, input string what);
  cpl_t cpl;
  add_expect(policy, CODE_OK, what, cpl);
endtask

static task automatic commit(input string what);
  cmd_expect(OP_COMMIT, '0, CODE_OK, what);
endtask

static task automatic abort(input string what);
  cmd_expect(OP_ABORT, '0, CODE_OK, what);
endtask

// -----------------------------------------------------------------------------
// Outbound SAs
// -----------------------------------------------------------------------------

// the handle the model holds for SA number pick of the set
static function automatic sa_handle_t outbound_sa(input int unsigned pick);
  sa_handle_t handle = '0;
  handle.index = SaIndexWidth'(FirstOutboundSa + pick % OutboundSas);
  handle.gen = ref_model::ref_sa_state(handle).gen;
  return handle;
endfunction

static task automatic add_outbound_sas();
  args_t args = '0;
  cmd_expect(OP_ENGINE_SYNC, '0, CODE_OK, "ENGINE_SYNC");
  for (int unsigned k = 0; k < OutboundSas; k++) begin
    args[0] = 32'(FirstOutboundSa + k);
    cmd_expect(OP_SA_ADD, args, CODE_OK, $sformatf("SA_ADD outbound %0d", FirstOutboundSa + k));
  end
endtask

// -----------------------------------------------------------------------------
// Policies
// -----------------------------------------------------------------------------

// a policy that matches every IPv4 packet of its direction and VRF
static function automatic ref_policy_t wide_policy(input int unsigned id, input dir_e dir,
                                                   input int unsigned vrf, input action_e action,
                                                   input int unsigned prio);
  ref_policy_t policy = '0;
  policy.present = 1'b1;
  policy.id = PolicyIdWidth'(id);
  policy.action = action;
  policy.prio = PrioWidth'(prio);
  policy.sa = outbound_sa(id);
  policy.selector.dir = dir;
  policy.selector.vrf = VrfWidth'(vrf);
  policy.selector.proto_any = 1'b1;
  policy.selector.src_hi = '1;
  policy.selector.dst_hi = '1;
  policy.selector.src_port_hi = '1;
  policy.selector.dst_port_hi = '1;
  return policy;
endfunction

// A range of exactly count prefixes, [2^(w-1) - x, 2^(w-1) + y] with popcount(x) and
// popcount(y + 1) adding up to count, or one value for a count of 1.
static function automatic void range_of(input int unsigned width, input int unsigned count,
                                        output logic [63:0] low, output logic [63:0] high);
  logic [63:0] middle = 64'(1) << (width - 1);
  int unsigned below;
  if (count <= 1) begin
    low  = middle;
    high = middle;
    return;
  end
  below = (count + 1) / 2;
  if (below > width - 1) below = width - 1;
  low  = middle - ((64'(1) << below) - 1);
  high = middle + ((64'(1) << (count - below)) - 2);
endfunction

// A random policy that expands to at most budget entries. Small VRF, protocol and
// address pools make policies overlap so that order matters.
//
// With spread set, every entry has a tuple of the reset set whose key tells policies
// apart: either both addresses stay inside a /16 from a pool of 8 (tuple 3 and up)
// or the protocol is exact and the destination port a single value (tuple 4), and a
// policy has at most 8 entries. Without it, wildcards and short prefixes are common,
// and such entries of one VRF and direction share a key in every tuple that can hold
// them.
static function automatic logic [15:0] popular_port();
  case (random_below(
      5
  ))
    0: return 16'd22;
    1: return 16'd53;
    2: return 16'd80;
    3: return 16'd443;
    default: return 16'd8080;
  endcase
endfunction

// A base address of the family from a pool below a top byte (10 for sources and 11
// for destinations), in a /16 of its own for each pool value. IPv6 bases add 0x20 to
// the top byte and draw every bit below the pool byte.
static function automatic logic [AddrWidth-1:0] pool_address(input family_e family,
                                                             input logic [7:0] top,
                                                             input int unsigned pool);
  logic [AddrWidth-1:0] address;
  if (family == FAMILY_IPV4) return v4({top, 8'(random_below(pool)), 16'(random_word())});
  for (int unsigned word = 0; word < AddrWidth / 32; word++) address[32*word+:32] = random_word();
  address[AddrWidth-1-:16] = {8'h20 + top, 8'(random_below(pool))};
  return address;
endfunction

// the high bound of a range of span addresses from low, kept inside the /16 of low
// (the last 16 bits for IPv6) when keep_block is set
static function automatic logic [AddrWidth-1:0] range_top(input family_e family,
                                                          input logic [AddrWidth-1:0] low,
                                                          input int unsigned span,
                                                          input bit keep_block);
  logic [31:0] low_v4 = v4_of(low);
  logic [31:0] high_v4;
  logic [AddrWidth-1:0] high;
  if (family == FAMILY_IPV4) begin
    high_v4 = low_v4 + span;
    if (keep_block && high_v4[31:16] != low_v4[31:16]) high_v4 = low_v4 | 32'h0000_ffff;
    return v4_top(high_v4);
  end
  high = low + AddrWidth'(span);
  if (keep_block && high[AddrWidth-1:16] != low[AddrWidth-1:16]) high = low | AddrWidth'(16'hffff);
  return high;
endfunction

static function automatic ref_policy_t random_policy(input int unsigned id, input int unsigned budget,
                                                     input bit spread = 1'b1);
  ref_policy_t policy = '0;
  logic [63:0] low;
  logic [63:0] high;
  int unsigned length;
  int unsigned width;
  logic [AddrWidth-1:0] base;
  family_e family = FAMILY_IPV4;

  policy.present = 1'b1;
  policy.id = PolicyIdWidth'(id);
  policy.action = action_e'(random_below(3));
  policy.prio = PrioWidth'(random_below(4) == 0 ? random_word() : random_below(16));
  policy.sa = outbound_sa(random_word() + random_word());
  policy.selector.dir = dir_e'(random_below(2));
  policy.selector.vrf = VrfWidth'(random_below(3));
  policy.selector.proto_any = chance(40);
  policy.selector.proto = chance(50) ? 8'd6 : (chance(50) ? 8'd17 : 8'(random_word()));
  if (DualStack && chance(50)) family = FAMILY_IPV6;
  policy.selector.family = family;
  width = family_width(family);
  if (spread && budget > 8) budget = 8;

  for (int attempt = 0; attempt < 16; attempt++) begin
    if (spread && chance(30)) begin
      // any source to a server port
      policy.selector.proto_any = 1'b0;
      policy.selector.src_lo = '0;
      policy.selector.src_hi = '1;
      if (chance(50)) begin
        policy.selector.dst_lo = '0;
        policy.selector.dst_hi = '1;
      end else begin
        length = 8 + random_below(width - 7);
        base = pool_address(family, 8'd11, 4);
        policy.selector.dst_lo = base & addr_mask(AddrLenWidth'(length));
        policy.selector.dst_hi = policy.selector.dst_lo | ~addr_mask(AddrLenWidth'(length));
      end
      policy.selector.src_port_lo = 0;
      policy.selector.src_port_hi = '1;
      policy.selector.dst_port_lo = chance(70) ? popular_port() : 16'(random_word());
      policy.selector.dst_port_hi = policy.selector.dst_port_lo;
    end else begin
      base = pool_address(family, 8'd10, spread ? 8 : 4);
      case (random_below(
          spread ? 3 : 4
      ))
        0: begin
          length = spread ? (chance(30) ? 16 : 16 + random_below(width - 15)) :
              random_below(width + 1);
          policy.selector.src_lo = base & addr_mask(AddrLenWidth'(length));
          policy.selector.src_hi = policy.selector.src_lo | ~addr_mask(AddrLenWidth'(length));
        end
        1: begin
          policy.selector.src_lo = base;
          policy.selector.src_hi = range_top(family, base, random_below(1000), spread);
        end
        2: begin
          policy.selector.src_lo = base;
          policy.selector.src_hi = range_top(family, base, 0, spread);
        end
        default: begin
          policy.selector.src_lo = '0;
          policy.selector.src_hi = '1;
        end
      endcase
      base = pool_address(family, 8'd11, spread ? 8 : 4);
      case (random_below(
          spread ? 3 : 4
      ))
        0: begin
          length = spread ? (chance(30) ? 16 : 16 + random_below(width - 15)) :
              8 + random_below(width - 7);
          policy.selector.dst_lo = base & addr_mask(AddrLenWidth'(length));
          policy.selector.dst_hi = policy.selector.dst_lo | ~addr_mask(AddrLenWidth'(length));
        end
        1: begin
          policy.selector.dst_lo = base;
          policy.selector.dst_hi = range_top(family, base, random_below(spread ? 5000 : 100000),
                                             spread);
        end
        2: begin
          policy.selector.dst_lo = base;
          policy.selector.dst_hi = range_top(family, base, 0, spread);
        end
        default: begin
          policy.selector.dst_lo = '0;
          policy.selector.dst_hi = '1;
        end
      endcase
      case (random_below(
          4
      ))
        0: begin
          policy.selector.src_port_lo = 0;
          policy.selector.src_port_hi = '1;
        end
        1: begin
          policy.selector.src_port_lo = 16'(random_word());
          policy.selector.src_port_hi = policy.selector.src_port_lo;
        end
        default: begin
          low = 64'(random_below(2000));
          policy.selector.src_port_lo = 16'(low);
          policy.selector.src_port_hi = 16'(low + random_below(3000));
        end
      endcase
      case (random_below(
          4
      ))
        0: begin
          policy.selector.dst_port_lo = 0;
          policy.selector.dst_port_hi = '1;
        end
        1: begin
          policy.selector.dst_port_lo = spread && chance(50) ? popular_port() :
              16'(random_below(1024));
          policy.selector.dst_port_hi = policy.selector.dst_port_lo;
        end
        default: begin
          range_of(PortWidth, 1 + random_below(8), low, high);
          policy.selector.dst_port_lo = 16'(low);
          policy.selector.dst_port_hi = 16'(high);
        end
      endcase
    end
    if (ref_model::ref_entry_count(policy.selector) <= budget) break;
  end
  // Too many entries after every attempt: keep the top address of each range.
  if (ref_model::ref_entry_count(policy.selector) > budget) begin
    policy.selector.src_lo = family == FAMILY_IPV4 ? v4(v4_of(policy.selector.src_hi)) :
        policy.selector.src_hi;
    policy.selector.dst_lo = family == FAMILY_IPV4 ? v4(v4_of(policy.selector.dst_hi)) :
        policy.selector.dst_hi;
    policy.selector.src_port_lo = policy.selector.src_port_hi;
    policy.selector.dst_port_lo = policy.selector.dst_port_hi;
  end
  return policy;
endfunction

// a free id, or NumPolicies when none was found quickly
static function automatic int unsigned random_free_id(input int unsigned limit = NumPolicies);
  int unsigned id;
  for (int attempt = 0; attempt < 64; attempt++) begin
    id = random_below(limit);
    if (ref_model::ref_is_free(id)) return id;
  end
  return NumPolicies;
endfunction

// -----------------------------------------------------------------------------
// Lookups
// -----------------------------------------------------------------------------

static function automatic sel_req_t base_request(input int unsigned vrf, input logic [31:0] src,
                                                 input logic [31:0] dst, input int unsigned proto,
                                                 input int unsigned src_port, input int unsigned dst_port);
  sel_req_t req = '0;
  req.vrf = VrfWidth'(vrf);
  req.family = FAMILY_IPV4;
  req.src_addr = v4(src);
  req.dst_addr = v4(dst);
  req.proto = 8'(proto);
  req.src_port = 16'(src_port);
  req.dst_port = 16'(dst_port);
  req.length = 16'd64;
  return req;
endfunction

// A lookup aimed at a live policy, often on its bounds and sometimes just outside,
// or a random one.
static function automatic sel_req_t random_request(input int unsigned channel);
  sel_req_t req = '0;
  ref_policy_t policy;
  selector_t sel;
  int unsigned id;
  bit other_family;

  req.length = 16'(random_word());
  other_family = chance(3);
  req.family = other_family ? FAMILY_IPV6 : FAMILY_IPV4;
  if (ref_live_ids.size() == 0 || chance(10)) begin
    if (DualStack) req.family = family_e'(random_below(2));
    req.vrf = VrfWidth'(random_below(4));
    req.src_addr = pool_address(req.family, 8'd10, 8);
    req.dst_addr = pool_address(req.family, 8'd11, 8);
    req.proto = chance(50) ? 8'd6 : 8'(random_word());
    req.src_port = 16'(random_word());
    req.dst_port = chance(50) ? popular_port() : 16'(random_below(2048));
    return req;
  end
  id = ref_live_ids[random_below(ref_live_ids.size())];
  policy = ref_model::ref_current(id);
  sel = policy.selector;
  // A lookup of the other family carries the policy's address bits, which must
  // not match it.
  req.family = other_family ? family_e'(!sel.family) : sel.family;
  req.vrf = chance(95) ? sel.vrf : VrfWidth'(random_below(4));
  req.src_addr = address_between(sel.family, sel.src_lo, sel.src_hi);
  req.dst_addr = address_between(sel.family, sel.dst_lo, sel.dst_hi);
  req.proto = sel.proto_any || chance(5) ? 8'(random_word()) : sel.proto;
  req.src_port = 16'(random_between(64'(sel.src_port_lo), 64'(sel.src_port_hi)));
  req.dst_port = 16'(random_between(64'(sel.dst_port_lo), 64'(sel.dst_port_hi)));
  if (chance(20)) req.dst_port = popular_port();
  case (random_below(
      12
  ))
    0: req.src_addr = address_step(sel.family, sel.src_lo, -1);
    1: req.src_addr = address_step(sel.family, sel.src_hi, 1);
    2: req.dst_port = sel.dst_port_hi + 1;
    3: req.src_port = sel.src_port_lo - 1;
    default: ;
  endcase
  if (DualStack && req.family == FAMILY_IPV4 && chance(30)) begin
    req.src_addr |= v4_noise();
    req.dst_addr |= v4_noise();
  end
  if (channel == ChannelIn || chance(20)) begin
    req.owner_valid = chance(60);
    req.owner = '{id: policy.id, gen: policy.gen};
    if (chance(25)) req.owner.gen = req.owner.gen + PolicyGenWidth'(1 + random_below(2));
    if (chance(15)) req.owner.id = PolicyIdWidth'(random_word());
  end
  return req;
endfunction

static task automatic send_lookup(input int unsigned channel, input sel_req_t req,
                                  output logic [TagWidth-1:0] tag);
  tag = next_lookup_tag[channel]++;
  req.tag = tag;
  if (channel == ChannelOut) ob_driver.send(req);
  else ib_driver.send(req);
endtask

static function automatic int unsigned backlog(input int unsigned channel);
  return channel == ChannelOut ? ob_driver.backlog() : ib_driver.backlog();
endfunction

// Directed lookups are served by one process, like the bus, to keep the checking
// code in one place.
static task automatic lookup_call(input lookup_request_t request, output sel_res_t res);
  int unsigned ticket = ++lookup_tickets;
  request.ticket = ticket;
  lookup_requests.push_back(request);
  wait (lookup_served >= ticket);
  res = lookup_results[ticket];
  lookup_results.delete(ticket);
endtask

// one lookup and its checked result
static task automatic lookup(input int unsigned channel, input sel_req_t req, output sel_res_t res);
  lookup_request_t request;
  request.channel = channel;
  request.req = req;
  lookup_call(request, res);
endtask

// a lookup whose outcome the test states itself, on top of the model's check
static task automatic expect_lookup(input int unsigned channel, input sel_req_t req, input reason_e reason,
                                    input int unsigned id, input string what);
  lookup_request_t request;
  sel_res_t res;
  request.channel = channel;
  request.req = req;
  request.check_outcome = 1'b1;
  request.reason = reason;
  request.id = id;
  request.what = what;
  lookup_call(request, res);
endtask

static task automatic serve_lookup(input lookup_request_t request, output sel_res_t res);
  logic [TagWidth-1:0] tag;
  longint unsigned deadline = cycle + LookupTimeout;
  int unsigned channel = request.channel;

  tag = next_lookup_tag[channel];
  watched[channel][tag] = 1'b1;
  send_lookup(channel, request.req, tag);
  while (!verified[channel].exists(
      tag
  )) begin
    @(posedge clk);
    if (cycle > deadline) begin
      fail_now($sformatf(
               "%s lookup tag 0x%04x: no checked result in %0d cycles",
               channel == ChannelOut ? "outbound" : "inbound",
               tag,
               LookupTimeout
               ));
    end
  end
  res = verified[channel][tag];
  verified[channel].delete(tag);
  if (!request.check_outcome) return;
  if (request.reason == REASON_NO_MATCH) begin
    check(!res.matched && res.reason == REASON_NO_MATCH && res.action == ACTION_DISCARD, $sformatf(
          "%s: %s, expected NO_MATCH", request.what, result_text(res)));
  end else begin
    check(res.matched && res.reason == request.reason && res.policy.id == request.id, $sformatf(
          "%s: %s, expected %s with policy %0d",
          request.what,
          result_text(
              res
          ),
          request.reason.name(),
          request.id
          ));
  end
endtask

static task automatic lookup_serve();
  lookup_request_t request;
  sel_res_t res;
  forever begin
    wait (lookup_requests.size() != 0);
    request = lookup_requests.pop_front();
    serve_lookup(request, res);
    lookup_results[request.ticket] = res;
    lookup_served = request.ticket;
  end
endtask

// keeps a channel fed with random lookups until feed_stop is set
static task automatic feed(input int unsigned channel, input int unsigned depth = 4);
  logic [TagWidth-1:0] tag;
  while (!feed_stop) begin
    if (backlog(channel) < depth) send_lookup(channel, random_request(channel), tag);
    else @(posedge clk);
  end
endtask

static task automatic send_random_lookups(input int unsigned channel, input int unsigned count);
  logic [TagWidth-1:0] tag;
  for (int unsigned index = 0; index < count; index++) begin
    while (backlog(channel) >= 4) @(posedge clk);
    send_lookup(channel, random_request(channel), tag);
  end
endtask

// waits until every lookup sent has a checked result
static task automatic drain(input string what);
  longint unsigned deadline = cycle + 20000;
  while (backlog(
      ChannelOut
  ) != 0 || backlog(
      ChannelIn
  ) != 0 || in_flight[0].size() != 0 || in_flight[1].size() != 0 || unverified[0].size() != 0 ||
      unverified[1].size() != 0) begin
    @(posedge clk);
    if (cycle > deadline) begin
      fail_now($sformatf(
               "%s: lookups not drained, backlog %0d %0d, in flight %0d %0d, unchecked %0d %0d",
               what,
               backlog(
                   ChannelOut
               ),
               backlog(
                   ChannelIn
               ),
               in_flight[0].size(),
               in_flight[1].size(),
               unverified[0].size(),
               unverified[1].size()
               ));
    end
  end
endtask

static function automatic void set_traffic(input int unsigned valid_percent,
                                           input int unsigned ready_percent);
  ob_driver.valid_percent = valid_percent;
  ib_driver.valid_percent = valid_percent;
  ob_sink.ready_percent   = ready_percent;
  ib_sink.ready_percent   = ready_percent;
endfunction

// POLICY_READ of every id that was used, checked by the model
static task automatic read_back_policies(input int unsigned limit);
  cpl_t cpl;
  for (int unsigned id = 0; id < limit; id++) cmd_run(OP_POLICY_READ, id_args(id), cpl);
endtask

// counters of every id once traffic stopped, so the model must match exactly
static task automatic read_back_counters(input int unsigned limit, input bit clear = 1'b0);
  cpl_t cpl;
  for (int unsigned id = 0; id < limit; id++) begin
    cmd_run(OP_COUNTER_READ, id_args(id, clear ? 32'h8000_0000 : 0), cpl);
  end
endtask
