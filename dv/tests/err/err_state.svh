// Declarations and processes of the err tests

typedef class err_tests;

bit trace_commands = 1'b0;

localparam logic [11:0] ErrAddrStatus = 12'h008;
localparam logic [11:0] ErrAddrCmdArg0 = 12'h040;
localparam logic [11:0] ErrAddrCmdPush = 12'h0a0;
localparam logic [11:0] ErrAddrEvqHead0 = 12'h0c0;
localparam logic [11:0] ErrAddrEvqPop = 12'h0e0;

localparam int unsigned ErrSweepLimit = NumSas + 1024;
localparam int unsigned ErrCommandTimeout = ErrSweepLimit + 8192;
localparam int unsigned ErrLookupTimeout = 4000;

typedef logic [CmdArgWords-1:0][31:0] err_args_t;

// -----------------------------------------------------------------------------
// Code words
// -----------------------------------------------------------------------------

localparam int unsigned EntryParity = sme_ecc_pkg::secded_parity_width(EntryWidth);
localparam int unsigned SlotWidth = EntryWidth + EntryParity;
localparam int unsigned BankWordWidth = BucketSlots * SlotWidth;
localparam int unsigned ActionDataWidth = $bits(action_row_t);
localparam int unsigned ActionWidth = ActionDataWidth + sme_ecc_pkg::secded_parity_width(
    ActionDataWidth
);

typedef enum int {
  WordClean,
  WordSingle,
  WordDouble
} word_state_e;

// Check columns per data width, built once, because building them is slow.
sme_ecc_pkg::secded_columns_t code_columns[int unsigned];

// The class methods hand the stash to this process, which forces the flops to the new
// value and releases them at once, so they keep it until the RTL next writes them. A
// plain write would make the testbench a second writer of flops that an always_ff owns.
logic [StashSlots*SlotWidth-1:0] stash_write_value;
int unsigned stash_writes_requested = 0;
int unsigned stash_writes_done = 0;

initial begin : err_stash_writer
  forever begin
    wait (stash_writes_done != stash_writes_requested);
    force dut.u_tss.u_stash.stash_q = stash_write_value;
    release dut.u_tss.u_stash.stash_q;
    stash_writes_done = stash_writes_requested;
  end
end

typedef struct packed {
  logic                       stash;
  logic [BankWidth-1:0]       bank;
  logic [BankRowWidth-1:0]    row;
  logic [StashSlotWidth-1:0]  slot;
  entry_t                     entry;
} err_place_t;

// -----------------------------------------------------------------------------
// Bus server
// -----------------------------------------------------------------------------

// Every register access and command goes through one process, so that the host's
// tasks have one call site in the testbench image.
typedef enum int {
  ErrBusRead,
  ErrBusWrite,
  ErrBusRun
} err_bus_op_e;

typedef struct {
  err_bus_op_e op;
  int unsigned ticket;
  logic [11:0] addr;
  logic [31:0] data;
  logic [7:0]  opcode;
  err_args_t   args;
  bit          check_code;
  code_e       code;
  string       what;
} err_bus_t;

err_bus_t err_bus_requests[$];
int unsigned err_bus_tickets = 0;
int unsigned err_bus_served = 0;
logic [31:0] err_read_data[int unsigned];
cpl_t err_completions[int unsigned];
logic [CmdArgWords-1:0][31:0] err_staged = '0;
logic [15:0] err_next_tag = 16'h2000;
bit err_allow_table_full = 1'b0;

// The SA side of the model does not know injected errors, so the SA tests leave the
// model off and state every outcome themselves, from the specification.
bit err_model_off = 1'b0;

// ECC_UNCORRECTABLE events by table, and any other event
int unsigned ecc_events[int unsigned];
int unsigned other_events = 0;

typedef struct packed {
  logic [31:0] table_id;
  logic [31:0] address;
} err_event_t;

err_event_t ecc_event_words[$];

// Commands whose completion the model cannot judge, such as an SA command on a row
// that the test made uncorrectable. The test states their code itself.
bit err_skip_model = 1'b0;

initial begin : err_bus_server
  err_bus_t request;
  logic [31:0] data;
  cpl_t cpl;
  forever begin
    wait (err_bus_requests.size() != 0);
    request = err_bus_requests.pop_front();
    case (request.op)
      ErrBusRead: begin
        err_tests::bus_read(request.addr, data);
        err_read_data[request.ticket] = data;
      end
      ErrBusWrite: err_tests::bus_write(request.addr, request.data);
      default: begin
        err_tests::serve_command(request, cpl);
        err_completions[request.ticket] = cpl;
      end
    endcase
    err_bus_served = request.ticket;
  end
end

// -----------------------------------------------------------------------------
// Reset
// -----------------------------------------------------------------------------

int unsigned err_resets_requested = 0;
int unsigned err_resets_done = 0;

initial begin : err_reset_server
  forever begin
    wait (err_resets_done != err_resets_requested);
    @(posedge clk);
    #0.4 rst_n = 1'b0;
    scoreboard_reset();
    ref_model::ref_reset();
    err_staged = '0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    err_resets_done = err_resets_requested;
  end
end

// -----------------------------------------------------------------------------
// Lookups
// -----------------------------------------------------------------------------

typedef struct {
  int unsigned channel;
  int unsigned ticket;
  sel_req_t    req;
} err_lookup_t;

err_lookup_t err_lookup_requests[$];
int unsigned err_lookup_tickets = 0;
int unsigned err_lookup_served = 0;
sel_res_t err_lookup_results[int unsigned];
logic [TagWidth-1:0] err_next_lookup_tag[2] = '{16'h0000, 16'h8000};

initial begin : err_lookup_server
  err_lookup_t request;
  logic [TagWidth-1:0] tag;
  longint unsigned deadline;
  forever begin
    wait (err_lookup_requests.size() != 0);
    request = err_lookup_requests.pop_front();
    tag = err_next_lookup_tag[request.channel];
    watched[request.channel][tag] = 1'b1;
    err_tests::send_request(request.channel, request.req);
    deadline = cycle + ErrLookupTimeout;
    while (!verified[request.channel].exists(tag)) begin
      @(posedge clk);
      if (cycle > deadline) fail_now($sformatf("lookup tag 0x%04x: no checked result", tag));
    end
    err_lookup_results[request.ticket] = verified[request.channel][tag];
    verified[request.channel].delete(tag);
    err_lookup_served = request.ticket;
  end
end

// bits below an IPv4 address
localparam int unsigned Ipv4Pad = AddrWidth - 32;

// -----------------------------------------------------------------------------
// Cuckoo moves
// -----------------------------------------------------------------------------

// writes to banks 0 and 1 seen at the RAM ports, by cycle
typedef struct packed {
  longint unsigned cycle;
  logic            bank;
  logic [BankRowWidth-1:0] row;
} bank_write_t;

bank_write_t bank_writes[$];
bit watch_writes = 1'b0;

always @(posedge clk) begin
  if (watch_writes) begin
    if (dut.u_tss.g_bank[0].u_bank.u_ram.req_i && dut.u_tss.g_bank[0].u_bank.u_ram.we_i) begin
      bank_writes.push_back('{cycle: cycle, bank: 1'b0, row: dut.u_tss.g_bank[0].u_bank.u_ram.addr_i});
    end
    if (dut.u_tss.g_bank[1].u_bank.u_ram.req_i && dut.u_tss.g_bank[1].u_bank.u_ram.we_i) begin
      bank_writes.push_back('{cycle: cycle, bank: 1'b1, row: dut.u_tss.g_bank[1].u_bank.u_ram.addr_i});
    end
  end
end

// -----------------------------------------------------------------------------
// Load
// -----------------------------------------------------------------------------

bit load_feed_stop = 1'b0;
bit load_feed_pause = 1'b0;
bit load_churn_stop = 1'b0;
bit load_churn_pause = 1'b0;
bit load_churn_idle = 1'b0;
longint unsigned load_ecc_results = 0;
int unsigned load_ids = 48;

always @(negedge clk) begin
  if (rst_n && ob_res_valid === 1'b1 && ob_res_ready && ob_res.reason == REASON_ECC) load_ecc_results++;
  if (rst_n && ib_res_valid === 1'b1 && ib_res_ready && ib_res.reason == REASON_ECC) load_ecc_results++;
end

// -----------------------------------------------------------------------------
// SA hash and SA state
// -----------------------------------------------------------------------------

localparam int unsigned SadSlotData = $bits(sa_key_t) + SaRowWidth + 1;
localparam int unsigned SadSlotWidth = SadSlotData + sme_ecc_pkg::secded_parity_width(SadSlotData);
localparam int unsigned SadWordWidth = SadSlots * SadSlotWidth;
localparam int unsigned SadHashWidth = (($bits(sa_key_t) + 3) / 4) * 4;
localparam logic [63:0] SadSeeds[SadWays] = '{64'h6a09e667f3bcc908, 64'hbb67ae8584caa73b};

// A row of the SA state and check replica tables holds several code words. The lowest
// one starts at bit 0, with 230 data bits in the state row and 95 in the replica row,
// as decoding rows that the block wrote shows. The flips go into its data bits.
localparam int unsigned MasterWidth = 513;
localparam int unsigned MasterLowData = 230;
localparam int unsigned ReplicaWidth = 377;
localparam int unsigned ReplicaLowData = 95;

sel_res_t sa_test_results[logic [TagWidth-1:0]];
logic [TagWidth-1:0] err_next_check_tag = 16'h0100;
logic [TagWidth-1:0] err_next_commit_tag = 16'hd000;

always @(negedge clk) begin
  if (err_model_off && rst_n && ob_res_valid === 1'b1 && ob_res_ready) sa_test_results[ob_res.tag] = ob_res;
end

// -----------------------------------------------------------------------------
// Table rows and the error log
// -----------------------------------------------------------------------------

localparam logic [11:0] ErrAddrEvqLevel = 12'h01c;
localparam logic [11:0] ErrAddrEventDrops = 12'h020;
localparam logic [11:0] ErrAddrLogLevel = 12'h100;
localparam logic [11:0] ErrAddrLogFull = 12'h104;
localparam logic [11:0] ErrAddrLogClear = 12'h108;
localparam logic [11:0] ErrAddrLogInfo0 = 12'h180;

// Each new entry can cost two more reads of the log before two reads agree, one that
// tears across it and one that holds it whole.
localparam int unsigned ErrLogReads = 2 * 16 + 8;

// one scrub pass of the largest table at one row in 16 cycles, with margin
localparam int unsigned ErrScrubPass = NumSas * UpdateSlots;
localparam int unsigned ErrScrubWait = ErrScrubPass + ErrScrubPass / 4;

typedef logic [1023:0] err_row_t;

// -----------------------------------------------------------------------------
// SA traffic
// -----------------------------------------------------------------------------

localparam int unsigned TrafficSas = 8;
localparam logic [TagWidth-1:0] TrafficTagBase = 16'h8000;

// Checks pause while this many commits wait in the crypto engine model. The block takes
// commits a little slower than one a cycle next to its scrubber, so an unbounded feed
// builds a backlog that takes longer to drain than a run lasts.
localparam int unsigned TrafficCommitBacklog = 64;

bit sa_feed_stop = 1'b0;
bit sa_feed_pause = 1'b0;
logic [31:0] traffic_next[TrafficSas];
logic [TagWidth-1:0] traffic_tag = TrafficTagBase;
longint unsigned traffic_checks = 0;
longint unsigned traffic_passes = 0;
longint unsigned traffic_bad_verdicts = 0;
longint unsigned traffic_commits = 0;
longint unsigned traffic_bad_commits = 0;
bit commit_of_traffic[logic [TagWidth-1:0]];

// The traffic SAs' own verdicts must be PASS, their commits OK. Directed checks and
// commits use tags below the traffic's.
always @(negedge clk) begin
  if (rst_n && sa_res_valid === 1'b1 && sa_res_ready && sa_res.tag >= TrafficTagBase) begin
    traffic_checks++;
    if (sa_res.verdict == VERDICT_PASS) traffic_passes++;
    else begin
      traffic_bad_verdicts++;
      if (traffic_bad_verdicts <= 5) $display("cycle %0d: traffic check %s", cycle, sa_result_text(sa_res));
    end
  end
  if (rst_n && commit_req_valid && commit_req_ready === 1'b1) begin
    commit_of_traffic[commit_req.tag] = commit_req.sa.index >= 200 &&
        commit_req.sa.index < 200 + TrafficSas;
  end
  if (rst_n && commit_rsp_valid === 1'b1 && commit_rsp_ready &&
      commit_of_traffic.exists(commit_rsp.tag) && commit_of_traffic[commit_rsp.tag]) begin
    traffic_commits++;
    if (commit_rsp.status != COMMIT_OK) begin
      traffic_bad_commits++;
      if (traffic_bad_commits <= 5) $display("cycle %0d: traffic commit %s", cycle, commit_rsp.status.name());
    end
  end
end

// -----------------------------------------------------------------------------
// Table tests
// -----------------------------------------------------------------------------

localparam int unsigned StablePolicy = 60;
localparam int unsigned TargetSa = 100;

sa_key_t target_key;
sa_handle_t target_sa;
int unsigned target_sad_row = 0;
int unsigned target_sad_slot = 0;
logic [31:0] target_next = 1;

bit hot_pause = 1'b0;
