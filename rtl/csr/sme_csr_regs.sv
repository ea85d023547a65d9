// Control and status registers, command staging words and the queue windows
`include "sme_assert.svh"

module sme_csr_regs
  import sme_pkg::*;
  import sme_cfg_pkg::*;
#(
    parameter  int unsigned WordAddrWidth = 10,
    parameter  int unsigned LogEntries    = 16,
    localparam int unsigned CmdCountWidth = $clog2(CmdFifoDepth + 1),
    localparam int unsigned EvqCountWidth = $clog2(EvqDepth + 1),
    localparam int unsigned LogIndexWidth = $clog2(LogEntries),
    localparam int unsigned LogLevelWidth = $clog2(LogEntries + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // register access
    input  logic                     reg_write_i,
    input  logic [WordAddrWidth-1:0] reg_write_addr_i,
    input  logic [             31:0] reg_write_data_i,
    input  logic [              3:0] reg_write_strb_i,
    output logic                     reg_write_error_o,
    input  logic [WordAddrWidth-1:0] reg_read_addr_i,
    output logic [             31:0] reg_read_data_o,

    // command queue
    output logic                     cmdq_push_valid_o,
    input  logic                     cmdq_push_ready_i,
    output cmd_t                     cmdq_push_o,
    input  logic [CmdCountWidth-1:0] cmdq_count_i,

    // completion and event queue
    input  logic                           evq_head_valid_i,
    input  evq_entry_t                     evq_head_i,
    output logic                           evq_pop_o,
    input  logic       [EvqCountWidth-1:0] evq_count_i,
    input  logic                           evt_dropped_i,

    // error log
    output logic                       log_clear_o,
    output logic   [LogIndexWidth-1:0] log_read_index_o,
    input  logic                       log_read_valid_i,
    input  table_e                     log_read_table_i,
    input  logic   [             31:0] log_read_address_i,
    input  logic   [             15:0] log_read_count_i,
    input  logic   [LogLevelWidth-1:0] log_level_i,
    input  logic   [             31:0] log_full_i,

    // reports dropped this cycle by each unit's report queues
    input logic [ReportingUnits-1:0][ReportDropWidth-1:0] report_drops_i,

    // status
    input logic init_done_i,
    input logic busy_i,
    input logic epoch_i,
    input logic batch_failed_i,

    output logic irq_o
);

  // Register map, word addresses
  localparam logic [WordAddrWidth-1:0] AddrId = WordAddrWidth'('h000 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrConfig = WordAddrWidth'('h004 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrStatus = WordAddrWidth'('h008 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrIrqStatus = WordAddrWidth'('h010 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrIrqEnable = WordAddrWidth'('h014 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrCmdqLevel = WordAddrWidth'('h018 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrEvqLevel = WordAddrWidth'('h01C >> 2);
  localparam logic [WordAddrWidth-1:0] AddrEventDrops = WordAddrWidth'('h020 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrScratch = WordAddrWidth'('h024 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrCmdArg0 = WordAddrWidth'('h040 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrCmdPush = WordAddrWidth'('h0A0 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrEvqHead0 = WordAddrWidth'('h0C0 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrEvqPop = WordAddrWidth'('h0E0 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrLogLevel = WordAddrWidth'('h100 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrLogFull = WordAddrWidth'('h104 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrLogClear = WordAddrWidth'('h108 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrReportDrops = WordAddrWidth'('h10C >> 2);
  localparam logic [WordAddrWidth-1:0] AddrLogInfo0 = WordAddrWidth'('h180 >> 2);

  localparam int unsigned EvqHeadWords = 6;

  // The log window holds two words per entry, info at 0x180 + 8n and address at 0x184 + 8n.
  localparam int unsigned LogWindowEntries = 16;
  localparam int unsigned LogWindowWords = 2 * LogWindowEntries;

  if (LogEntries < 2 || LogEntries > LogWindowEntries) begin : g_log_check
    $error("sme_csr_regs: the error log window holds 2 to 16 entries");
  end

  // Fixed values
  localparam logic [7:0] IdVersion = 8'h01;
  localparam logic [31:0] IdValue = {16'h5350, IdVersion, 7'd0, DualStack};
  localparam logic [31:0] ConfigValue = {
    15'd0, DualStack, 4'd0, 4'($clog2(NumSas)), 4'($clog2(NumPolicies)), 4'($clog2(BankRows))
  };

  // Register bits
  localparam int unsigned StatusInitDone = 0;
  localparam int unsigned StatusBusy = 1;
  localparam int unsigned StatusCmdOverflow = 2;
  localparam int unsigned StatusEpoch = 3;
  localparam int unsigned StatusBatchFailed = 4;
  localparam int unsigned IrqEvqNonempty = 0;
  localparam int unsigned IrqCmdOverflow = 1;
  localparam int unsigned IrqEventDropped = 2;
  localparam int unsigned IrqBits = 3;

  logic [             31:0]       write_mask;
  logic                           write_irq_status;
  logic                           write_irq_enable;
  logic                           write_status;
  logic                           write_event_drops;
  logic                           write_scratch;
  logic                           push_request;
  logic                           cmd_overflow;
  logic [  CmdArgWords-1:0]       write_arg;
  logic [             31:0]       event_drops_kept;
  logic [             31:0]       event_drops_d;
  logic [      IrqBits-1:0]       irq_status;
  logic [             31:0]       read_data;
  logic [ EvqHeadWords-1:0][31:0] head_words;
  logic                           write_log_clear;
  logic                           log_window;
  logic [WordAddrWidth-1:0]       log_offset;
  logic                           log_entry_mapped;
  logic [             31:0]       log_info_word;
  logic [             31:0]       log_address_word;
  logic                           log_clear_q;
  logic [             31:0]       report_drops_q;
  logic [             31:0]       report_drops_kept;
  logic [             32:0]       report_drops_sum;

  logic [  CmdArgWords-1:0][31:0] arg_q;
  logic [             31:0]       scratch_q;
  logic [             31:0]       event_drops_q;
  logic [      IrqBits-1:0]       irq_enable_q;
  logic                           status_overflow_q;
  logic                           irq_overflow_q;
  logic                           irq_dropped_q;
  logic                           irq_q;

  // Write decode
  always_comb begin
    for (int unsigned byte_index = 0; byte_index < 4; byte_index++) begin
      write_mask[byte_index*8+:8] = {8{reg_write_strb_i[byte_index]}};
    end
  end

  assign write_status = reg_write_i && reg_write_addr_i == AddrStatus;
  assign write_irq_status = reg_write_i && reg_write_addr_i == AddrIrqStatus;
  assign write_irq_enable = reg_write_i && reg_write_addr_i == AddrIrqEnable;
  assign write_event_drops = reg_write_i && reg_write_addr_i == AddrEventDrops;
  assign write_scratch = reg_write_i && reg_write_addr_i == AddrScratch;
  assign push_request = reg_write_i && reg_write_addr_i == AddrCmdPush;
  assign evq_pop_o = reg_write_i && reg_write_addr_i == AddrEvqPop;
  assign write_log_clear = reg_write_i && reg_write_addr_i == AddrLogClear;

  for (genvar a = 0; a < CmdArgWords; a++) begin : g_arg_write
    assign write_arg[a] = reg_write_i && reg_write_addr_i == AddrCmdArg0 + WordAddrWidth'(a);
  end

  // Command push
  // Bytes of the push word that are not strobed count as zero in the opcode and tag.
  assign cmdq_push_valid_o = push_request && cmdq_push_ready_i;
  assign cmd_overflow = push_request && !cmdq_push_ready_i;
  assign reg_write_error_o = cmd_overflow;

  always_comb begin
    cmdq_push_o        = '0;
    cmdq_push_o.opcode = opcode_e'(reg_write_data_i[7:0] & write_mask[7:0]);
    cmdq_push_o.tag    = reg_write_data_i[31:16] & write_mask[31:16];
    cmdq_push_o.args   = arg_q;
  end

  // Staging words and plain registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arg_q        <= '0;
      scratch_q    <= '0;
      irq_enable_q <= '0;
    end else begin
      for (int unsigned a = 0; a < CmdArgWords; a++) begin
        if (write_arg[a]) begin
          arg_q[a] <= (arg_q[a] & ~write_mask) | (reg_write_data_i & write_mask);
        end
      end
      if (write_scratch) begin
        scratch_q <= (scratch_q & ~write_mask) | (reg_write_data_i & write_mask);
      end
      if (write_irq_enable && reg_write_strb_i[0]) begin
        irq_enable_q <= reg_write_data_i[IrqBits-1:0];
      end
    end
  end

  // Drop counter
  // A write clears the strobed bytes, and a drop in the same cycle still counts on top, so
  // none is lost. The count saturates.
  assign event_drops_kept = write_event_drops ? event_drops_q & ~write_mask : event_drops_q;
  assign event_drops_d = evt_dropped_i && event_drops_kept != '1 ? event_drops_kept + 1'b1
                                                                   : event_drops_kept;

  // Sticky bits
  // Setting wins over a write-one-to-clear in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_drops_q     <= '0;
      status_overflow_q <= 1'b0;
      irq_overflow_q    <= 1'b0;
      irq_dropped_q     <= 1'b0;
    end else begin
      event_drops_q <= event_drops_d;

      if (cmd_overflow) begin
        status_overflow_q <= 1'b1;
      end else if (write_status && write_mask[StatusCmdOverflow] &&
                   reg_write_data_i[StatusCmdOverflow]) begin
        status_overflow_q <= 1'b0;
      end

      if (cmd_overflow) begin
        irq_overflow_q <= 1'b1;
      end else if (write_irq_status && write_mask[IrqCmdOverflow] &&
                   reg_write_data_i[IrqCmdOverflow]) begin
        irq_overflow_q <= 1'b0;
      end

      if (evt_dropped_i) begin
        irq_dropped_q <= 1'b1;
      end else if (write_irq_status && write_mask[IrqEventDropped] &&
                   reg_write_data_i[IrqEventDropped]) begin
        irq_dropped_q <= 1'b0;
      end
    end
  end

  // Interrupt
  always_comb begin
    irq_status                  = '0;
    irq_status[IrqEvqNonempty]  = evq_count_i != '0;
    irq_status[IrqCmdOverflow]  = irq_overflow_q;
    irq_status[IrqEventDropped] = irq_dropped_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // Error log clear
  // Any write clears, whatever its strobes, as for EVQ_POP.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_clear_q <= 1'b0;
    end else begin
      log_clear_q <= write_log_clear;
    end
  end

  assign log_clear_o = log_clear_q;

  // Report drop counter
  // It is zeroed with the log, and drops in the cycle of the clear count on top of the zero.
  assign report_drops_kept = log_clear_q ? '0 : report_drops_q;

  always_comb begin
    report_drops_sum = 33'(report_drops_kept);
    for (int unsigned unit = 0; unit < ReportingUnits; unit++) begin
      report_drops_sum = report_drops_sum + 33'(report_drops_i[unit]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_drops_q <= '0;
    end else begin
      report_drops_q <= report_drops_sum[32] ? '1 : report_drops_sum[31:0];
    end
  end

  // Error log entry words
  // Bit 0 of the word address picks the info or the address word, the bits above it the entry.
  assign log_offset = reg_read_addr_i - AddrLogInfo0;
  assign log_window = reg_read_addr_i >= AddrLogInfo0 &&
                      reg_read_addr_i < AddrLogInfo0 + WordAddrWidth'(LogWindowWords);
  assign log_read_index_o = LogIndexWidth'(log_offset >> 1);
  assign log_entry_mapped = 32'(log_offset >> 1) < LogEntries && log_read_valid_i;

  always_comb begin
    log_info_word    = '0;
    log_address_word = '0;
    if (log_entry_mapped) begin
      log_info_word[31]    = 1'b1;
      log_info_word[19:16] = log_read_table_i;
      log_info_word[15:0]  = log_read_count_i;
      log_address_word     = log_read_address_i;
    end
  end

  // Queue head words
  always_comb begin
    head_words = '0;
    if (evq_head_valid_i) begin
      head_words[0][31]    = 1'b1;
      head_words[0][30]    = evq_head_i.is_event;
      head_words[0][23:16] = evq_head_i.code;
      head_words[0][7:0]   = evq_head_i.kind;
      head_words[1][15:0]  = evq_head_i.tag;
      for (int unsigned w = 0; w < CplDataWords; w++) begin
        head_words[2+w] = evq_head_i.data[w];
      end
    end
  end

  // Read mux
  always_comb begin
    read_data = '0;
    for (int unsigned a = 0; a < CmdArgWords; a++) begin
      if (reg_read_addr_i == AddrCmdArg0 + WordAddrWidth'(a)) begin
        read_data = arg_q[a];
      end
    end
    for (int unsigned w = 0; w < EvqHeadWords; w++) begin
      if (reg_read_addr_i == AddrEvqHead0 + WordAddrWidth'(w)) begin
        read_data = head_words[w];
      end
    end
    if (log_window) begin
      read_data = log_offset[0] ? log_address_word : log_info_word;
    end
    unique case (reg_read_addr_i)
      AddrId:          read_data = IdValue;
      AddrConfig:      read_data = ConfigValue;
      AddrStatus: begin
        read_data[StatusInitDone]    = init_done_i;
        read_data[StatusBusy]        = busy_i;
        read_data[StatusCmdOverflow] = status_overflow_q;
        read_data[StatusEpoch]       = epoch_i;
        read_data[StatusBatchFailed] = batch_failed_i;
      end
      AddrIrqStatus:   read_data[IrqBits-1:0] = irq_status;
      AddrIrqEnable:   read_data[IrqBits-1:0] = irq_enable_q;
      AddrCmdqLevel:   read_data[CmdCountWidth-1:0] = cmdq_count_i;
      AddrEvqLevel:    read_data[EvqCountWidth-1:0] = evq_count_i;
      AddrEventDrops:  read_data = event_drops_q;
      AddrScratch:     read_data = scratch_q;
      AddrLogLevel:    read_data[LogLevelWidth-1:0] = log_level_i;
      AddrLogFull:     read_data = log_full_i;
      AddrReportDrops: read_data = report_drops_q;
      default:         ;
    endcase
  end

  assign reg_read_data_o = read_data;

  // Assertions
  `SME_ASSERT_KNOWN(WriteKnown, reg_write_i)
  `SME_ASSERT_KNOWN(IrqKnown, irq_o)
  `SME_ASSERT(PushOnlyWithRoom, cmdq_push_valid_o |-> cmdq_push_ready_i)
  `SME_ASSERT(OverflowSticky, cmd_overflow |=> status_overflow_q && irq_overflow_q)
  `SME_ASSERT(DropsSaturate, $past(event_drops_q) == '1 && !$past(write_event_drops)
                             |-> event_drops_q == '1)
  `SME_ASSERT_KNOWN(ReportDropsKnown, report_drops_i)
  `SME_ASSERT(ReportDropsOnlyCountUp, !$past(log_clear_q) |-> report_drops_q >= $past
                                      (report_drops_q))
  `SME_ASSERT(ReportDropsSaturate, $past(report_drops_q) == '1 && !$past(log_clear_q)
                                   |-> report_drops_q == '1)

endmodule
