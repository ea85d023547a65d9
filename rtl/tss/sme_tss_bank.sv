// One bucket bank with the match and write-back of its four entries
//
// The bank registers its address, reads its single-port RAM, registers the row and decodes it,
// so the words of a row read in the address stage are ready four cycles later in the match
// stage. There the entries make their candidates and probe flags, and a write, retire or scrub
// builds the new row and writes it back through the bank's own address register. Every output
// except the read words and the refusal comes from a register.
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

    // address stage
    input logic                    req_i,
    input logic                    we_i,
    input logic                    clear_i,
    input logic [BankRowWidth-1:0] addr_i,

    // match stage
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

  logic                     req;
  logic                     we;
  logic  [BankRowWidth-1:0] addr;
  logic                     req_q;
  logic                     we_q;
  logic  [BankRowWidth-1:0] addr_q;
  logic  [    RowWidth-1:0] wdata_q;
  logic  [    RowWidth-1:0] rdata;
  logic                     read_q;
  logic                     loaded_q;
  logic  [    RowWidth-1:0] rdata_q;
  logic  [BankRowWidth-1:0] read_row_q;
  logic  [BankRowWidth-1:0] loaded_row_q;
  code_t                    empty_code;
  word_t [ BucketSlots-1:0] word_q;

  // match stage
  logic                     match_stage;
  logic  [ BucketSlots-1:0] key_match;
  logic  [ BucketSlots-1:0] target;
  code_t [ BucketSlots-1:0] new_word;
  logic                     row_write;
  logic  [ BucketSlots-1:0] entry_write;
  logic                     write;

  // The init sweep writes empty rows in place of the maintenance words.
  sme_secded_enc #(
      .DataWidth(EntryWidth)
  ) u_empty_enc (
      .data_i('0),
      .code_o(empty_code)
  );

  // The write-back of a maintenance operation takes the address stage of the slot after it,
  // which control leaves empty, so it needs no priority over the control's requests.
  assign req  = req_i || write;
  assign we   = we_i || write;
  assign addr = write ? op_i.row : addr_i;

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
      wdata_q <= clear_i ? {BucketSlots{empty_code}} : new_word;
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
    code_t  code;
    entry_t data;
    logic   single;
    logic   double;

    assign code = rdata_q[slot*CodeWidth+:CodeWidth];

    sme_secded_dec #(
        .DataWidth(EntryWidth)
    ) u_dec (
        .code_i  (code),
        .data_o  (data),
        .single_o(single),
        .double_o(double)
    );

    always_ff @(posedge clk_i) begin
      if (loaded_q) begin
        word_q[slot].corrected     <= single;
        word_q[slot].uncorrectable <= double;
        word_q[slot].check         <= code[CodeWidth-1:EntryWidth];
        word_q[slot].entry         <= data;
      end
    end

    assign bad_o[slot] = word_q[slot].uncorrectable;

    // Write-back of an uncorrectable word rebuilds it from these fields, so the decoder
    // must leave the data of such a word as it was read.
    `SME_ASSERT(UncorrectableDataRaw, loaded_q && double |-> data == code[EntryWidth-1:0])
  end

  // match
  sme_tss_match #(
      .Entries(BucketSlots)
  ) u_match (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .slot_i     (slot_i),
      .word_i     (word_q),
      .key_match_o(key_match),
      .cand_o     (cand_o)
  );

  // write-back
  assign match_stage = slot_i.valid && slot_i.maint;

  for (genvar slot = 0; slot < BucketSlots; slot++) begin : g_target
    assign target[slot] = match_stage && op_i.op == MNT_WRITE && !op_i.stash &&
                          op_i.bank == bank_i &&
                          op_i.slot[BucketSlotWidth-1:0] == BucketSlotWidth'(slot);
  end

  sme_tss_update #(
      .Entries(BucketSlots)
  ) u_update (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .op_i         (op_i),
      .scrub_i      (scrub_i),
      .target_i     (target),
      .word_i       (word_q),
      .refused_o    (refused_o),
      .word_o       (new_word),
      .row_write_o  (row_write),
      .entry_write_o(entry_write)
  );

  assign write = match_stage && !op_i.stash && row_write;

  // Entries are written per row here, so the per-entry enables serve the stash only.
  logic unused_entry_write;
  assign unused_entry_write = ^entry_write;

  // probe flags
  sme_tss_probe #(
      .Entries(BucketSlots),
      .Groups (1'b1)
  ) u_probe (
      .clk_i          (clk_i),
      .load_i         (match_stage && !scrub_i),
      .op_i           (op_i),
      .tuple_lens_i   (tuple_lens_i),
      .word_i         (word_q),
      .key_match_i    (key_match),
      .occupied_o     (probe_occupied_o),
      .uncorrectable_o(probe_uncorrectable_o),
      .exact_o        (probe_exact_o),
      .group_o        (probe_group_o)
  );

  // maintenance read
  for (genvar slot = 0; slot < BucketSlots; slot++) begin : g_read
    logic selected;

    assign selected = op_i.op == MNT_READ && !op_i.stash && op_i.bank == bank_i;
    assign read_entry_o[slot] = selected ? word_q[slot].entry : '0;
    assign read_uncorrectable_o[slot] = selected && word_q[slot].uncorrectable;
  end

  `SME_ASSERT(EmptyWordEncoded, empty_code == EmptyWord)
  `SME_ASSERT(BankFixed, $stable(bank_i))
  `SME_ASSERT_KNOWN(ReqKnown, req_i)
  `SME_ASSERT_KNOWN(AddrKnown, req_i ? {we_i, clear_i, addr_i} : '0)
  `SME_ASSERT_KNOWN(WriteKnown, write)
  `SME_ASSERT(WriteInFreeSlot, write |-> !req_i)
  `SME_ASSERT_KNOWN(WdataKnown, write ? new_word : '0)
  `SME_ASSERT_KNOWN(RdataKnown, loaded_q ? rdata_q : '0)

endmodule
