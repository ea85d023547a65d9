// One bucket bank with the match and write-back of its four entries
//
// The bank registers its address, reads its single-port RAM, registers the row and decodes it,
// so the words of a row read in the address stage are ready four cycles later in the match
// stage. There the entries make their candidates and probe flags, and a write, retire or scrub
// builds the new row and writes it back through the bank's own address register. We take every
// shared input a cycle early into registers of our own, so that no register outside drives all
// the banks, and every output leaves from a register.
`include "sme_assert.svh"

module sme_tss_bank
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_tss_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // The bank's own number comes as a port, so that every bank is the same module.
    input logic [BankWidth-1:0] bank_i,

    // init sweep and the slot before the address stage
    input logic                        init_done_i,
    input logic     [BankRowWidth-1:0] sweep_row_i,
    input logic                        address_valid_i,
    input logic                        address_maint_i,
    // only the fields that address the banks are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input mnt_req_t                    address_op_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // hash row in the address stage
    input logic [BankRowWidth-1:0] hash_row_i,

    // the stage before the match stage
    input slot_t    slot_i,
    input mnt_req_t op_i,
    input logic     scrub_i,
    input lens_t    tuple_lens_i,

    // words in the match stage
    output logic [ BucketSlots-1:0] bad_o,
    output logic [BankRowWidth-1:0] row_o,

    // one cycle after the match stage
    output cand_t [BucketSlots-1:0] cand_o,
    output logic  [BucketSlots-1:0] probe_occupied_o,
    output logic  [BucketSlots-1:0] probe_uncorrectable_o,
    output logic  [BucketSlots-1:0] probe_exact_o,
    output logic  [BucketSlots-1:0] probe_group_o,

    // maintenance read and refusal in the match stage
    output entry_t [BucketSlots-1:0] read_entry_o,
    output logic   [BucketSlots-1:0] read_uncorrectable_o,
    output logic                     refused_o
);

  // address stage
  logic                           sweep_q;
  logic        [BankRowWidth-1:0] sweep_row_q;
  logic                           address_valid_q;
  logic                           address_maint_q;
  mnt_op_e                        address_op_q;
  logic                           address_stash_q;
  logic        [   BankWidth-1:0] address_bank_q;
  logic        [BankRowWidth-1:0] address_row_q;
  logic                           request;
  logic                           req;
  logic                           we;
  logic        [BankRowWidth-1:0] addr;

  // RAM and ECC stages
  logic                           req_q;
  logic                           we_q;
  logic        [BankRowWidth-1:0] addr_q;
  logic        [    RowWidth-1:0] wdata_q;
  logic        [    RowWidth-1:0] rdata;
  logic                           read_q;
  logic                           loaded_q;
  logic        [    RowWidth-1:0] rdata_q;
  logic        [BankRowWidth-1:0] read_row_q;
  logic        [BankRowWidth-1:0] loaded_row_q;
  code_t                          empty_code;
  word_t       [ BucketSlots-1:0] word_q;
  entry_t      [ BucketSlots-1:0] data;
  logic        [ BucketSlots-1:0] double;

  // match stage
  logic                           slot_valid_q;
  logic                           slot_maint_q;
  lookup_ctx_t                    slot_ctx_q;
  key_t                           slot_key_q;
  slot_t                          match_slot;
  mnt_req_t                       op_q;
  logic                           scrub_q;
  lens_t                          tuple_lens_q;
  logic                           match_stage;
  logic                           read_selected;
  logic        [ BucketSlots-1:0] refuse_select;
  logic        [ BucketSlots-1:0] key_match;
  logic        [ BucketSlots-1:0] target;
  code_t       [ BucketSlots-1:0] new_word;
  logic                           row_write;
  logic        [ BucketSlots-1:0] entry_write;
  logic                           update_refused;
  logic                           write;

  // own copies of the shared inputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q         <= 1'b0;
      address_valid_q <= 1'b0;
      address_maint_q <= 1'b0;
      slot_valid_q    <= 1'b0;
      slot_maint_q    <= 1'b0;
      scrub_q         <= 1'b0;
    end else begin
      sweep_q         <= !init_done_i;
      address_valid_q <= address_valid_i;
      address_maint_q <= address_maint_i;
      slot_valid_q    <= slot_i.valid;
      slot_maint_q    <= slot_i.maint;
      scrub_q         <= scrub_i;
    end
  end

  always_ff @(posedge clk_i) begin
    sweep_row_q     <= sweep_row_i;
    address_op_q    <= address_op_i.op;
    address_stash_q <= address_op_i.stash;
    address_bank_q  <= address_op_i.bank;
    address_row_q   <= address_op_i.row;
    op_q            <= op_i;
    tuple_lens_q    <= tuple_lens_i;
    if (slot_i.valid) begin
      slot_ctx_q <= slot_i.ctx;
      slot_key_q <= slot_i.key;
    end
  end

  assign match_slot = '{
          valid: slot_valid_q,
          maint: slot_maint_q,
          ctx: slot_ctx_q,
          key: slot_key_q
      };

  // The init sweep writes empty rows in place of the maintenance words.
  sme_secded_enc #(
      .DataWidth(EntryWidth)
  ) u_empty_enc (
      .data_i('0),
      .code_o(empty_code)
  );

  // address stage
  // The write-back of a maintenance operation takes the address stage of the slot after it,
  // which control leaves empty, so it needs no priority over the slot's own request.
  always_comb begin
    request = 1'b0;
    we      = 1'b0;
    addr    = hash_row_i;
    if (sweep_q) begin
      request = 1'b1;
      we      = 1'b1;
      addr    = sweep_row_q;
    end else if (address_valid_q && address_maint_q) begin
      if (address_op_q == MNT_PROBE) begin
        request = 1'b1;
      end else begin
        request = !address_stash_q && (address_op_q == MNT_RETIRE || address_bank_q == bank_i);
        addr = address_row_q;
      end
    end else if (address_valid_q) begin
      request = 1'b1;
    end
    req = request;
    if (write) begin
      req  = 1'b1;
      we   = 1'b1;
      addr = op_q.row;
    end
  end

  // address register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q    <= 1'b0;
      we_q     <= 1'b0;
      read_q   <= 1'b0;
      loaded_q <= 1'b0;
    end else begin
      req_q    <= req;
      we_q     <= we;
      read_q   <= req_q && !we_q;
      loaded_q <= read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req) begin
      addr_q <= addr;
    end
    if (req && we) begin
      wdata_q <= sweep_q ? {BucketSlots{empty_code}} : new_word;
    end
  end

  // RAM
  sme_ram_1rw #(
      .Width(RowWidth),
      .Depth(BankRows)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (req_q),
      .we_i   (we_q),
      .addr_i (addr_q),
      .wdata_i(wdata_q),
      .rdata_o(rdata)
  );

  // RAM output register
  always_ff @(posedge clk_i) begin
    if (req_q && !we_q) begin
      read_row_q <= addr_q;
    end
    if (read_q) begin
      rdata_q      <= rdata;
      loaded_row_q <= read_row_q;
    end
    if (loaded_q) begin
      row_o <= loaded_row_q;
    end
  end

  // ECC stage
  for (genvar slot = 0; slot < BucketSlots; slot++) begin : g_slot
    code_t code;
    logic  single;

    assign code = rdata_q[slot*CodeWidth+:CodeWidth];

    sme_secded_dec #(
        .DataWidth(EntryWidth)
    ) u_dec (
        .code_i  (code),
        .data_o  (data[slot]),
        .single_o(single),
        .double_o(double[slot])
    );

    always_ff @(posedge clk_i) begin
      if (loaded_q) begin
        word_q[slot].corrected     <= single;
        word_q[slot].uncorrectable <= double[slot];
        word_q[slot].check         <= code[CodeWidth-1:EntryWidth];
        word_q[slot].entry         <= data[slot];
      end
    end

    assign bad_o[slot] = word_q[slot].uncorrectable;

    // Write-back of an uncorrectable word rebuilds it from these fields, so the decoder
    // must leave the data of such a word as it was read.
    `SME_ASSERT(UncorrectableDataRaw,
                loaded_q && double[slot] |-> data[slot] == code[EntryWidth-1:0])
  end

  // maintenance read and refusal
  // The operation is known from its address stage on, so we select the read words and the
  // refused slot from the decoders and register them beside the words.
  assign read_selected = op_q.op == MNT_READ && !op_q.stash && op_q.bank == bank_i;

  for (genvar slot = 0; slot < BucketSlots; slot++) begin : g_refuse
    assign refuse_select[slot] = op_q.op == MNT_WRITE && !op_q.stash && op_q.bank == bank_i &&
                                 op_q.slot[BucketSlotWidth-1:0] == BucketSlotWidth'(slot) &&
                                 (op_q.write_mode == WRITE_FULL ||
                                  op_q.write_mode == WRITE_EPOCH);
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < BucketSlots; slot++) begin
      read_entry_o[slot]         <= read_selected ? data[slot] : '0;
      read_uncorrectable_o[slot] <= read_selected && double[slot];
    end
    refused_o <= |(refuse_select & double);
  end

  // match
  assign match_stage = slot_valid_q && slot_maint_q;

  for (genvar index = 0; index < BucketSlots; index++) begin : g_read
    `SME_ASSERT(ReadKept,
                match_stage && read_selected |-> read_entry_o[index] == word_q[index].entry &&
                read_uncorrectable_o[index] == word_q[index].uncorrectable)
  end

  sme_tss_match #(
      .Entries(BucketSlots)
  ) u_match (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .slot_i     (match_slot),
      .word_i     (word_q),
      .key_match_o(key_match),
      .cand_o     (cand_o)
  );

  // write-back
  for (genvar slot = 0; slot < BucketSlots; slot++) begin : g_target
    assign target[slot] = match_stage && op_q.op == MNT_WRITE && !op_q.stash &&
                          op_q.bank == bank_i &&
                          op_q.slot[BucketSlotWidth-1:0] == BucketSlotWidth'(slot);
  end

  sme_tss_update #(
      .Entries(BucketSlots)
  ) u_update (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .op_i         (op_q),
      .scrub_i      (scrub_q),
      .target_i     (target),
      .word_i       (word_q),
      .refused_o    (update_refused),
      .word_o       (new_word),
      .row_write_o  (row_write),
      .entry_write_o(entry_write)
  );

  assign write = match_stage && !op_q.stash && row_write;

  // Entries are written per row here, so the per-entry enables serve the stash only.
  logic unused_entry_write;
  assign unused_entry_write = ^entry_write;

  // probe flags
  sme_tss_probe #(
      .Entries(BucketSlots),
      .Groups (1'b1)
  ) u_probe (
      .clk_i          (clk_i),
      .load_i         (match_stage && !scrub_q),
      .op_i           (op_q),
      .tuple_lens_i   (tuple_lens_q),
      .word_i         (word_q),
      .key_match_i    (key_match),
      .occupied_o     (probe_occupied_o),
      .uncorrectable_o(probe_uncorrectable_o),
      .exact_o        (probe_exact_o),
      .group_o        (probe_group_o)
  );

  `SME_ASSERT(EmptyWordEncoded, empty_code == EmptyWord)
  `SME_ASSERT(BankFixed, $stable(bank_i))
  `SME_ASSERT(RefusalKept, match_stage && op_q.op == MNT_WRITE |-> refused_o == update_refused)
  `SME_ASSERT_KNOWN(ReqKnown, req)
  `SME_ASSERT_KNOWN(AddrKnown, req ? {we, addr} : '0)
  `SME_ASSERT_KNOWN(WriteKnown, write)
  `SME_ASSERT(WriteInFreeSlot, write |-> !request)
  `SME_ASSERT_KNOWN(WdataKnown, write ? new_word : '0)
  `SME_ASSERT_KNOWN(RdataKnown, loaded_q ? rdata_q : '0)

endmodule
