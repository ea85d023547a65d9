// Write-back words of a maintenance write, retire or scrub
//
// A bank operation rewrites whole rows, because the RAM has no write mask, while the stash is
// written per entry. Every word that the operation does not change is written back corrected
// when it is correctable and bit for bit as read when it is not, so an uncorrectable word never
// gets a valid code. A scrub writes only the rows and stash entries that hold an error, with
// the corrected word or the poison pattern. The 64 encoders serve the 16 bank rows (4 entries
// each) or the 64 stash entries, whichever the operation addresses.
`include "sme_assert.svh"

module sme_tss_update
  import sme_pkg::*;
  import sme_tss_pkg::*;
(
    // the row is the caller's business
    /* verilator lint_off UNUSEDSIGNAL */
    input mnt_req_t                   op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       scrub_i,
    input word_t    [BankEntries-1:0] bank_word_i,
    input word_t    [ StashSlots-1:0] stash_word_i,

    output logic                    refused_o,
    output code_t [BankEntries-1:0] word_o,
    output logic  [   NumBanks-1:0] bank_write_o,
    output logic  [ StashSlots-1:0] stash_write_o
);

  if (BankEntries != StashSlots) begin : g_size_check
    $error(
        "sme_tss_update: the encoders are shared, so the stash must have one entry per bank entry"
    );
  end

  localparam int unsigned TargetWidth = $clog2(BankEntries);

  logic                   write_op;
  logic                   retire_op;
  logic [TargetWidth-1:0] target;
  logic                   target_uncorrectable;
  logic                   overwrite;
  logic                   new_epoch;
  logic                   old_epoch;
  logic [BankEntries-1:0] scrub_fix;

  assign write_op = op_i.op == MNT_WRITE;
  // a scrub travels as a retire of its row, which addresses the same banks
  assign retire_op = op_i.op == MNT_RETIRE && !scrub_i;
  assign new_epoch = op_i.epoch;
  assign old_epoch = !op_i.epoch;

  // target slot
  assign target = op_i.stash ? TargetWidth'(op_i.slot) :
                               TargetWidth'({op_i.bank, op_i.slot[BucketSlotWidth-1:0]});
  assign target_uncorrectable = op_i.stash ? stash_word_i[target].uncorrectable :
                                              bank_word_i[target].uncorrectable;

  assign refused_o = write_op && target_uncorrectable &&
                     (op_i.write_mode == WRITE_FULL || op_i.write_mode == WRITE_EPOCH);
  assign overwrite = write_op && op_i.write_mode != WRITE_EPOCH;

  // new words
  for (genvar index = 0; index < BankEntries; index++) begin : g_word
    word_t  source;
    entry_t entry;
    code_t  code;
    logic   is_target;

    assign source    = op_i.stash ? stash_word_i[index] : bank_word_i[index];
    assign is_target = write_op && target == TargetWidth'(index);

    always_comb begin
      entry = source.entry;
      if (retire_op && !op_i.revert) begin
        entry.valid[old_epoch] = source.entry.valid[new_epoch];
        entry.prio[old_epoch]  = source.entry.prio[new_epoch];
      end else if (retire_op) begin
        entry.valid[new_epoch] = source.entry.valid[old_epoch];
        entry.prio[new_epoch]  = source.entry.prio[old_epoch];
      end else if (is_target) begin
        unique case (op_i.write_mode)
          WRITE_FULL: entry = op_i.entry;
          WRITE_EPOCH: begin
            entry.valid[op_i.epoch] = op_i.epoch_valid;
            entry.prio[op_i.epoch]  = op_i.epoch_prio;
          end
          default: entry = '0;
        endcase
      end
    end

    sme_secded_enc #(
        .DataWidth(EntryWidth)
    ) u_enc (
        .data_i(entry),
        .code_o(code)
    );

    assign scrub_fix[index] = scrub_i && (source.corrected || source.uncorrectable);

    always_comb begin
      if (scrub_i && source.uncorrectable) begin
        word_o[index] = PoisonWord;
      end else if (is_target && op_i.write_mode == WRITE_POISON) begin
        word_o[index] = PoisonWord;
      end else if (source.uncorrectable && !(is_target && overwrite)) begin
        word_o[index] = {source.check, source.entry};
      end else begin
        word_o[index] = code;
      end
    end

    assign stash_write_o[index] = op_i.stash &&
                                  ((retire_op && !source.uncorrectable) ||
                                   (is_target && !refused_o) || scrub_fix[index]);
  end

  // whole rows
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    assign bank_write_o[bank] = !op_i.stash &&
                                (retire_op ||
                                 (write_op && op_i.bank == BankWidth'(bank) && !refused_o) ||
                                 |scrub_fix[bank*BucketSlots+:BucketSlots]);
  end

endmodule
