// Probe flags of the entries of one bank row or of the stash
//
// A probe reports, for every entry it reads, whether the entry is occupied, uncorrectable, an
// exact copy of the probed entry, and in the probed key's masked-key group under the bank's
// tuple. The flags load at the end of the match stage of every operation but a scrub, and any
// operation other than a probe clears them.
module sme_tss_probe
  import sme_pkg::*;
  import sme_tss_pkg::*;
#(
    parameter int unsigned Entries = BucketSlots,
    // the stash belongs to no tuple and has no group flags
    parameter bit          Groups  = 1'b1
) (
    input logic clk_i,

    input logic                   load_i,
    // only the probed entry's key, lengths and policy are read
    /* verilator lint_off UNUSEDSIGNAL */
    input mnt_req_t               op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input lens_t                  tuple_lens_i,
    input word_t    [Entries-1:0] word_i,
    input logic     [Entries-1:0] key_match_i,

    output logic [Entries-1:0] occupied_o,
    output logic [Entries-1:0] uncorrectable_o,
    output logic [Entries-1:0] exact_o,
    output logic [Entries-1:0] group_o
);

  logic               probe;
  logic [Entries-1:0] live;
  logic [Entries-1:0] occupied;
  logic [Entries-1:0] uncorrectable;
  logic [Entries-1:0] exact;
  logic [Entries-1:0] group;

  assign probe = op_i.op == MNT_PROBE;

  // flags
  for (genvar index = 0; index < Entries; index++) begin : g_entry
    assign uncorrectable[index] = word_i[index].uncorrectable;
    assign live[index] = !word_i[index].uncorrectable && |word_i[index].entry.valid;
    assign occupied[index] = live[index] || word_i[index].uncorrectable;
    assign exact[index] = live[index] && key_match_i[index] &&
                          word_i[index].entry.lens == op_i.entry.lens &&
                          word_i[index].entry.policy_id == op_i.entry.policy_id;
  end

  if (Groups) begin : g_group
    for (genvar index = 0; index < Entries; index++) begin : g_entry
      assign group[index] = live[index] && mask_key(
          word_i[index].entry.key, tuple_lens_i
      ) == mask_key(
          op_i.entry.key, tuple_lens_i
      );
    end
  end else begin : g_no_group
    assign group = '0;

    logic unused_lens;
    assign unused_lens = ^tuple_lens_i;
  end

  // probe register
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      occupied_o      <= probe ? occupied : '0;
      uncorrectable_o <= probe ? uncorrectable : '0;
      exact_o         <= probe ? exact : '0;
      group_o         <= probe ? group : '0;
    end
  end

endmodule
