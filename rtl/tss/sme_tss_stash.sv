// Stash: 64 SECDED-coded entries in flops, with their decoders, match and write-back
//
// Every entry is decoded in every cycle into a word register that plays the part of a bank's
// ECC stage register, so lookups and maintenance reads see the stash one cycle after the flops.
// The match stage makes a candidate and probe flags per entry, and a write, retire or scrub
// writes its entries at the end of that stage. Like a bank, the stash takes the slot and the
// operation a cycle early into registers of its own, and every output leaves from a register.
`include "sme_assert.svh"

module sme_tss_stash
  import sme_pkg::*;
  import sme_tss_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // the stage before the match stage
    input slot_t    slot_i,
    input mnt_req_t op_i,
    input logic     scrub_i,

    // words in the match stage
    output logic [StashSlots-1:0] bad_o,

    // one cycle after the match stage
    output cand_t [StashSlots-1:0] cand_o,
    output logic  [StashSlots-1:0] probe_occupied_o,
    output logic  [StashSlots-1:0] probe_uncorrectable_o,
    output logic  [StashSlots-1:0] probe_exact_o,

    // maintenance read and refusal in the match stage
    output entry_t read_entry_o,
    output logic   read_uncorrectable_o,
    output logic   refused_o
);

  code_t       [StashSlots-1:0] stash_q;
  word_t       [StashSlots-1:0] word_q;
  entry_t      [StashSlots-1:0] data;
  logic        [StashSlots-1:0] double;

  // own copies of the shared inputs
  logic                         slot_valid_q;
  logic                         slot_maint_q;
  lookup_ctx_t                  slot_ctx_q;
  key_t                         slot_key_q;
  slot_t                        match_slot;
  mnt_req_t                     op_q;
  logic                         scrub_q;

  // match stage
  logic                         match_stage;
  logic        [StashSlots-1:0] key_match;
  logic        [StashSlots-1:0] target;
  code_t       [StashSlots-1:0] new_word;
  logic                         row_write;
  logic        [StashSlots-1:0] entry_write;
  logic        [StashSlots-1:0] write;
  logic        [StashSlots-1:0] unused_group;
  logic        [StashSlots-1:0] read_select_q;
  logic        [StashSlots-1:0] refuse_select_q;
  entry_t                       read_entry;
  logic                         read_uncorrectable;
  logic                         update_refused;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 1'b0;
      slot_maint_q <= 1'b0;
      scrub_q      <= 1'b0;
    end else begin
      slot_valid_q <= slot_i.valid;
      slot_maint_q <= slot_i.maint;
      scrub_q      <= scrub_i;
    end
  end

  always_ff @(posedge clk_i) begin
    op_q <= op_i;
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

  // Stash writes land at the end of the match stage, so lookups see them two slots before they
  // would see a bank write of the same operation. Operations enter in order and none enters in
  // the slot after a write, so writes land in order, and a lookup that sees one operation's
  // write still sees every earlier one.
  for (genvar slot = 0; slot < StashSlots; slot++) begin : g_slot
    logic single;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stash_q[slot] <= EmptyWord;
      end else if (write[slot]) begin
        stash_q[slot] <= new_word[slot];
      end
    end

    sme_secded_dec #(
        .DataWidth(EntryWidth)
    ) u_dec (
        .code_i  (stash_q[slot]),
        .data_o  (data[slot]),
        .single_o(single),
        .double_o(double[slot])
    );

    always_ff @(posedge clk_i) begin
      word_q[slot].corrected     <= single;
      word_q[slot].uncorrectable <= double[slot];
      word_q[slot].check         <= stash_q[slot][CodeWidth-1:EntryWidth];
      word_q[slot].entry         <= data[slot];
    end

    assign bad_o[slot] = word_q[slot].uncorrectable;
  end

  // match
  sme_tss_match #(
      .Entries(StashSlots)
  ) u_match (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .slot_i     (match_slot),
      .word_i     (word_q),
      .key_match_o(key_match),
      .cand_o     (cand_o)
  );

  // write-back
  assign match_stage = slot_valid_q && slot_maint_q;

  for (genvar index = 0; index < StashSlots; index++) begin : g_target
    assign target[index] = match_stage && op_q.op == MNT_WRITE && op_q.stash &&
                           op_q.slot == StashSlotWidth'(index);
  end

  sme_tss_update #(
      .Entries(StashSlots)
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

  assign write = (match_stage && op_q.stash) ? entry_write : '0;

  // Stash entries are written one by one, so the row enable serves the banks only.
  logic unused_row_write;
  assign unused_row_write = row_write;

  // probe flags
  sme_tss_probe #(
      .Entries(StashSlots),
      .Groups (1'b0)
  ) u_probe (
      .clk_i          (clk_i),
      .load_i         (match_stage && !scrub_q),
      .op_i           (op_q),
      .tuple_lens_i   ('0),
      .word_i         (word_q),
      .key_match_i    (key_match),
      .occupied_o     (probe_occupied_o),
      .uncorrectable_o(probe_uncorrectable_o),
      .exact_o        (probe_exact_o),
      .group_o        (unused_group)
  );

  // maintenance read and refusal
  // The operation stays from its address stage to its match stage. We decode its slot two
  // cycles ahead and take the read word and the refusal from the decoders a cycle ahead, so
  // that the 64-way selects sit between registers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_select_q   <= '0;
      refuse_select_q <= '0;
    end else begin
      read_select_q   <= '0;
      refuse_select_q <= '0;
      if (op_q.op == MNT_READ && op_q.stash) begin
        read_select_q <= StashSlots'(1) << op_q.slot;
      end
      if (op_q.op == MNT_WRITE && op_q.stash &&
          (op_q.write_mode == WRITE_FULL || op_q.write_mode == WRITE_EPOCH)) begin
        refuse_select_q <= StashSlots'(1) << op_q.slot;
      end
    end
  end

  always_comb begin
    read_entry         = '0;
    read_uncorrectable = 1'b0;
    for (int unsigned index = 0; index < StashSlots; index++) begin
      if (read_select_q[index]) begin
        read_entry |= data[index];
        read_uncorrectable |= double[index];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    read_entry_o         <= read_entry;
    read_uncorrectable_o <= read_uncorrectable;
    refused_o            <= |(refuse_select_q & double);
  end

  `SME_ASSERT(RefusalKept, match_stage |-> refused_o == update_refused)
  `SME_ASSERT(
      ReadKept,
      match_stage && op_q.op == MNT_READ && op_q.stash |-> read_entry_o == word_q[op_q.slot].entry && read_uncorrectable_o == word_q[op_q.slot].uncorrectable)

  for (genvar index = 0; index < StashSlots; index++) begin : g_check
    `SME_ASSERT_KNOWN(WriteKnown, write[index])
    `SME_ASSERT_KNOWN(WordKnown, write[index] ? new_word[index] : '0)
  end

endmodule
