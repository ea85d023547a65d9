// Declarations and processes of the SA tests

localparam logic [11:0] AddrStatus = 12'h008;
localparam logic [11:0] AddrIrqStatus = 12'h010;
localparam logic [11:0] AddrIrqEnable = 12'h014;
localparam logic [11:0] AddrEvqLevel = 12'h01c;
localparam logic [11:0] AddrEventDrops = 12'h020;
localparam logic [11:0] AddrCmdArg0 = 12'h040;
localparam logic [11:0] AddrCmdPush = 12'h0a0;
localparam logic [11:0] AddrEvqHead0 = 12'h0c0;
localparam logic [11:0] AddrEvqPop = 12'h0e0;

localparam int unsigned StatusInitDone = 0;

localparam int unsigned SweepLimit = NumSas + 1024;
localparam int unsigned CommandTimeout = SweepLimit + 4096;
localparam int unsigned ResultTimeout = 4000;

// One pass of the SA scrubber takes its slot in every 16 cycles over every row. The
// margin covers a pass that has just started when the test begins to wait.
localparam int unsigned ScrubPass = 2 * UpdateSlots * NumSas + 20000;

typedef logic [CmdArgWords-1:0][31:0] args_t;

// outer family IPv6, ARG2 bit 16
localparam args_t FamilyIpv6 = args_t'(1) << (2 * 32 + 16);

// directed and key tests
localparam policy_ref_t Owner = '{id: 12'd44, gen: 8'd2};
localparam logic [31:0] DualAddress = 32'hc633_6401;
localparam int unsigned DualKeys = 6;

// address words are drawn from a small pool half of the time, so keys share words
localparam logic [31:0] KeyWords[4] = '{32'hc633_6401, 32'h2001_0db8, 32'h0000_ffff, 32'h0};

// The check feeder of sa_keys stops when this clears. It sits at area scope because a
// loop forked with join_none in Verilator 5.052 never sees a later write of the parent
// to a local variable.
bit keys_checking = 1'b0;

// traffic tests
bit feed_stop = 1'b0;
logic [63:0] stream_next[int unsigned];

// sa_result_stall: the checks taken and not yet answered, as the channel shows them
bit stall_feeding = 1'b0;
int unsigned stall_outstanding = 0;
logic [TagWidth-1:0] stall_tags[$];
longint unsigned stall_sent = 0;
longint unsigned stall_accepted = 0;
longint unsigned stall_taken = 0;
int unsigned stall_rule_errors = 0;

// sa_commit_stall: the tags of the commits taken and not yet answered, as the channel shows them
bit commit_stall_feeding = 1'b0;
logic [TagWidth-1:0] commit_stall_tags[$];
longint unsigned commit_stall_sent = 0;
longint unsigned commit_stall_taken = 0;
longint unsigned commit_stall_answered = 0;
longint unsigned commit_stall_full_releases = 0;
int unsigned commit_stall_rule_errors = 0;

// -----------------------------------------------------------------------------
// Selector lookups
// -----------------------------------------------------------------------------

// The selector scoreboard of tb_top checks and follows the lookups of the SA tests. The
// results are also counted here by reason.
longint unsigned reason_counts[8] = '{default: 0};
logic [TagWidth-1:0] next_lookup_tag[2] = '{16'h0000, 16'h8000};
bit sa_area_active = 1'b0;

// acceptance of the classifier, for the throughput figure
logic [3:0] lookup_history = '0;
bit measure_lookups = 1'b0;
int unsigned lookup_window_min = 4;
longint unsigned measured_cycles = 0;
longint unsigned measured_lookups = 0;
longint unsigned measured_checks = 0;
longint unsigned measured_commits = 0;
longint unsigned measured_allocations = 0;

always @(negedge clk) begin
  if (sa_area_active) begin
    if (rst_n) begin
      if (ob_res_valid === 1'b1 && ob_res_ready) begin
        reason_counts[ob_res.reason[2:0]]++;
        if (measure_lookups && ob_res.action == ACTION_PROTECT) measured_allocations++;
      end
      if (ib_res_valid === 1'b1 && ib_res_ready) reason_counts[ib_res.reason[2:0]]++;
      if (measure_lookups) begin
        lookup_history = {lookup_history[2:0], (ob_req_valid && ob_req_ready === 1'b1) ||
                                                   (ib_req_valid && ib_req_ready === 1'b1)};
        measured_cycles++;
        if (lookup_history[0]) measured_lookups++;
        if (measured_cycles >= 4 && $countones(lookup_history) < lookup_window_min) begin
          lookup_window_min = $countones(lookup_history);
        end
        if (sa_req_valid && sa_req_ready === 1'b1) measured_checks++;
        if (commit_req_valid && commit_req_ready === 1'b1) measured_commits++;
      end
    end
  end
end

// -----------------------------------------------------------------------------
// Bus server
// -----------------------------------------------------------------------------

// Every register access and command goes through one process, so the host model's
// tasks have one call site each (Verilator inlines a task into every caller).
typedef enum int {
  BusRead,
  BusWrite,
  BusPush,
  BusCollect,
  BusRun,
  BusEvents
} bus_op_e;

typedef struct {
  bus_op_e     op;
  int unsigned ticket;
  logic [11:0] addr;
  logic [31:0] data;
  logic [7:0]  opcode;
  args_t       args;
  bit          check_code;
  code_e       code;
  string       what;
} bus_request_t;

typedef struct packed {
  cmd_t               cmd;
  ref_counter_bound_t bound;
} issued_t;

bus_request_t bus_requests[$];
int unsigned bus_tickets = 0;
int unsigned bus_served = 0;
logic [31:0] bus_read_data[int unsigned];
cpl_t bus_completions[int unsigned];

issued_t commands[$];
logic [CmdArgWords-1:0][31:0] staged_words = '0;
logic [15:0] next_command_tag = 16'h2000;
bit trace_commands = 1'b0;

// event entries read, for tests that look for one
evt_t events_read[$];
longint unsigned event_entries = 0;

initial begin : bus_server
  bus_request_t request;
  logic [31:0] data;
  cpl_t cpl;
  forever begin
    wait (bus_requests.size() != 0);
    request = bus_requests.pop_front();
    case (request.op)
      BusRead: begin
        sa_tests::serve_read(request.addr, data);
        bus_read_data[request.ticket] = data;
      end
      BusWrite: sa_tests::serve_write(request.addr, request.data);
      BusPush: sa_tests::serve_push(request.opcode, request.args);
      BusCollect: begin
        sa_tests::serve_collect(cpl);
        bus_completions[request.ticket] = cpl;
      end
      BusEvents: sa_tests::serve_events();
      default: begin
        sa_tests::serve_push(request.opcode, request.args);
        sa_tests::serve_collect(cpl);
        if (request.check_code && cpl.code !== request.code) begin
          note_error($sformatf("%s: completion %s, expected %s", request.what, ref_model::code_text(cpl.code),
                               ref_model::code_text(request.code)));
        end
        bus_completions[request.ticket] = cpl;
      end
    endcase
    bus_served = request.ticket;
  end
end

// -----------------------------------------------------------------------------
// SA checks and commits
// -----------------------------------------------------------------------------

logic [TagWidth-1:0] next_check_tag = 16'h0000;
logic [TagWidth-1:0] next_commit_tag = 16'hc000;

// -----------------------------------------------------------------------------
// Reset
// -----------------------------------------------------------------------------

int unsigned reset_cycles = 8;
int unsigned resets_requested = 0;
int unsigned resets_done = 0;

// The reset is asserted between clock edges, because it is asynchronous, and clears
// what the testbench keeps about the block. The crypto engine keeps its backlog.
initial begin : reset_server
  forever begin
    wait (resets_done != resets_requested);
    @(posedge clk);
    #0.4 rst_n = 1'b0;
    scoreboard_reset();
    sa_harness::sa_scoreboard_reset();
    commands.delete();
    ref_model::ref_reset();
    staged_words = '0;
    repeat (reset_cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    resets_done = resets_requested;
  end
end
