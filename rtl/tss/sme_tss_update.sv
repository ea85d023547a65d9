// Write-back words of a maintenance write, retire or scrub, for the entries of one bank row or
// of the stash
//
// A bank operation rewrites whole rows, because the RAM has no write mask, while the stash is
// written per entry. Every word that the operation does not change is written back corrected
// when it is correctable and bit for bit as read when it is not, so an uncorrectable word never
// gets a valid code. A scrub writes only the rows and stash entries that hold an error, with
// the corrected word or the poison pattern.
`include "sme_assert.svh"

module sme_tss_update
  import sme_pkg::*;
  import sme_tss_pkg::*;
#(
    parameter int unsigned Entries = BucketSlots
) (
    input logic clk_i,
    input logic rst_ni,

    // the row and the target's place are the owner's business
    /* verilator lint_off UNUSEDSIGNAL */
    input mnt_req_t               op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   scrub_i,
    input logic     [Entries-1:0] target_i,
    input word_t    [Entries-1:0] word_i,

    output logic                refused_o,
    output code_t [Entries-1:0] word_o,
    output logic                row_write_o,
    output logic  [Entries-1:0] entry_write_o
);

  logic               write_op;
  logic               retire_op;
  logic               target_uncorrectable;
  logic               overwrite;
  logic               new_epoch;
  logic               old_epoch;
  logic [Entries-1:0] scrub_fix;

  assign write_op  = op_i.op == MNT_WRITE;
  // a scrub travels as a retire of its row, which addresses the same banks
  assign retire_op = op_i.op == MNT_RETIRE && !scrub_i;
  assign new_epoch = op_i.epoch;
  assign old_epoch = !op_i.epoch;

  // target slot
  always_comb begin
    target_uncorrectable = 1'b0;
    for (int unsigned index = 0; index < Entries; index++) begin
      target_uncorrectable |= target_i[index] && word_i[index].uncorrectable;
    end
  end

  assign refused_o = write_op && target_uncorrectable &&
                     (op_i.write_mode == WRITE_FULL || op_i.write_mode == WRITE_EPOCH);
  assign overwrite = write_op && op_i.write_mode != WRITE_EPOCH;

  // new words
  for (genvar index = 0; index < Entries; index++) begin : g_word
    word_t  source;
    entry_t entry;
    code_t  code;
    logic   is_target;

    assign source    = word_i[index];
    assign is_target = write_op && target_i[index];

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

    assign entry_write_o[index] = (retire_op && !source.uncorrectable) ||
                                  (is_target && !refused_o) || scrub_fix[index];
  end

  // whole row
  assign row_write_o = retire_op || (write_op && |target_i && !refused_o) || |scrub_fix;

  `SME_ASSERT(OneTarget, $onehot0(target_i))
  `SME_ASSERT_KNOWN(ScrubKnown, scrub_i)

endmodule
