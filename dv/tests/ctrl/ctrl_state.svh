// Declarations and processes of the control tests

// register map
localparam logic [11:0] AddrId = 12'h000;
localparam logic [11:0] AddrConfig = 12'h004;
localparam logic [11:0] AddrStatus = 12'h008;
localparam logic [11:0] AddrIrqStatus = 12'h010;
localparam logic [11:0] AddrIrqEnable = 12'h014;
localparam logic [11:0] AddrCmdqLevel = 12'h018;
localparam logic [11:0] AddrEvqLevel = 12'h01c;
localparam logic [11:0] AddrEventDrops = 12'h020;
localparam logic [11:0] AddrScratch = 12'h024;
localparam logic [11:0] AddrCmdArg0 = 12'h040;
localparam logic [11:0] AddrCmdPush = 12'h0a0;
localparam logic [11:0] AddrEvqHead0 = 12'h0c0;
localparam logic [11:0] AddrEvqPop = 12'h0e0;

localparam int unsigned NumArgs = 24;
localparam int unsigned NumHeadWords = 6;

// STATUS and IRQ_STATUS bits
localparam int unsigned StatusInitDone = 0;
localparam int unsigned StatusBusy = 1;
localparam int unsigned StatusCmdOverflow = 2;
localparam int unsigned StatusEpoch = 3;
localparam int unsigned StatusBatchFailed = 4;
localparam int unsigned IrqEvqNonempty = 0;
localparam int unsigned IrqCmdOverflow = 1;
localparam int unsigned IrqEventDropped = 2;

localparam logic [31:0] ExpectedId = {16'h5350, 8'h01, 7'h00, DualStack};
localparam logic [31:0] ExpectedConfig = {
  15'h0, DualStack, 4'h0, 4'($clog2(NumSas)), 4'($clog2(NumPolicies)), 4'($clog2(BankRows))
};

// Commands wait for the sweep and for a retire, and the sweep is at most as long as
// the SA table, so allow for that plus a margin.
localparam longint unsigned SweepLimit = 64'(NumSas) + 1024;
localparam longint unsigned CommandTimeout = SweepLimit + 4096;

typedef logic [NumArgs-1:0][31:0] cmd_args_t;
typedef logic [NumHeadWords-1:0][31:0] evq_words_t;

// Outbound protect policies name this SA, added by add_policy_sa. Generations
// restart at 0 with the sweep, so the handle is the same after every reset.
localparam logic [SaIndexWidth-1:0] PolicySaIndex = SaIndexWidth'(12'h123);
localparam sa_handle_t PolicySa = '{index: PolicySaIndex, gen: '0};

// STATUS values and POLICY_MODIFY change bits
localparam logic [31:0] StatusIdle = 32'h1 << StatusInitDone;
localparam logic [31:0] StatusFailed = (32'h1 << StatusInitDone) | (32'h1 << StatusBatchFailed);

localparam logic [2:0] ChangeAction = 3'b001;
localparam logic [2:0] ChangeSa = 3'b010;
localparam logic [2:0] ChangePriority = 3'b100;

// Commands run on their own, so the model only knows bounds on the queue levels.
// model_known_present entries are surely in the completion queue (seen and not
// popped), and model_expected holds every pushed command not yet popped.
logic [31:0] model_scratch;
logic [2:0] model_irq_enable;
logic [NumArgs-1:0][31:0] model_args;
logic [31:0] model_expected[$];  // opcode, code, tag
int unsigned model_known_present;

// -----------------------------------------------------------------------------
// Bus servers
// -----------------------------------------------------------------------------

// The Verilator build inlines the host model's tasks wherever they are called, so
// they are called in two server processes, one for writes and one for reads, and the
// tests hand their requests to these.
typedef enum {
  WritePlain,
  WritePush,
  WritePushCommand,
  WritePop
} write_op_e;

write_op_e write_op;
logic [11:0] write_addr;
logic [31:0] write_data;
logic [3:0] write_strb;
logic [7:0] write_opcode;
logic [15:0] write_tag;
cmd_args_t write_args;
logic [1:0] write_resp;
int unsigned writes_issued = 0;
int unsigned writes_done = 0;

bit read_for_completion;
logic [11:0] read_addr;
int unsigned read_timeout;
evq_words_t read_words;
logic [1:0] read_resp;
int unsigned reads_issued = 0;
int unsigned reads_done = 0;

initial begin
  forever begin
    wait (writes_issued != writes_done);
    case (write_op)
      WritePlain: host.write(write_addr, write_data, write_strb, write_resp);
      WritePush: host.push(write_opcode, write_tag, write_resp);
      WritePushCommand: host.push_command(write_opcode, write_tag, write_args, write_resp);
      default: begin
        host.pop();
        write_resp = RespOkay;
      end
    endcase
    writes_done++;
  end
end

initial begin
  forever begin
    wait (reads_issued != reads_done);
    if (read_for_completion) begin
      host.wait_completion(read_words, read_timeout);
      read_resp = RespOkay;
    end else begin
      host.read(read_addr, read_words[0], read_resp);
    end
    reads_done++;
  end
end

// -----------------------------------------------------------------------------
// Channel readiness monitor
// -----------------------------------------------------------------------------

bit ready_test_on = 1'b0;
bit ob_accepted = 1'b0;
bit ib_accepted = 1'b0;
longint unsigned ob_accept_cycle = 0;
longint unsigned ib_accept_cycle = 0;

always @(negedge clk) begin
  if (ready_test_on) begin
    if (!rst_n && (ob_req_ready !== 1'b0 || ib_req_ready !== 1'b0)) begin
      note_error("selector ready not low during reset");
    end
    if (rst_n && ob_req_valid && ob_req_ready === 1'b1 && !ob_accepted) begin
      ob_accepted = 1'b1;
      ob_accept_cycle = cycle;
    end
    if (rst_n && ib_req_valid && ib_req_ready === 1'b1 && !ib_accepted) begin
      ib_accepted = 1'b1;
      ib_accept_cycle = cycle;
    end
  end
end

// one lookup per channel, dropped after its transfer
always @(posedge clk) begin
  if (ob_accepted) ob_direct_valid <= 1'b0;
  if (ib_accepted) ib_direct_valid <= 1'b0;
end

// -----------------------------------------------------------------------------
// Event stream into the completion and event queue
// -----------------------------------------------------------------------------

// evq_event_stream stands in for the error log's event output. Like the log, it lets an
// event go once the merge grants it, queued or dropped, and offers the next one at once.
localparam logic [31:0] StreamTable = 32'h0000_005a;

bit stream_force = 1'b0;
bit stream_on = 1'b0;
logic [31:0] stream_ordinal = '0;
evt_t stream_event;

always_comb begin
  stream_event         = '0;
  stream_event.kind    = EVENT_ECC_UNCORRECTABLE;
  stream_event.data[0] = StreamTable;
  stream_event.data[1] = stream_ordinal;
end

always @(posedge clk) begin
  if (stream_on) stream_ordinal <= stream_ordinal + 1'b1;
end

bit stream_watch = 1'b0;
int unsigned stream_held = 0;
int unsigned stream_offered = 0;
int unsigned stream_dropped = 0;
int unsigned stream_drops_with_room = 0;
int unsigned stream_meetings = 0;
int unsigned stream_wait = 0;
int unsigned stream_wait_max = 0;
logic [32:0] stream_taken[$];

// The force and the watcher reach into the RTL, so the gate-level build stands in for them
`include "ctrl/ctrl_stream_probe.svh"

