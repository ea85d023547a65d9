// Write-back row of one bucket with some slots replaced, combinational

`include "sme_assert.svh"

// Replaced slots take new_slot_i. Every other correctable slot is encoded again from its
// corrected data, which also removes a single-bit error. An uncorrectable slot keeps its raw code,
// so it stays detected and is never given a fresh code.
module sme_sad_merge
  import sme_pkg::*;
  import sme_sad_pkg::*;
(
    input  bucket_t      bucket_i,
    input  slot_mask_t   replace_i,
    input  sad_slot_t    new_slot_i,
    output bucket_code_t code_o
);

  for (genvar slot = 0; slot < SadSlots; slot++) begin : g_slot
    sad_slot_t  data;
    slot_code_t fresh;

    assign data = replace_i[slot] ? new_slot_i : bucket_i.slot[slot];

    sme_secded_enc #(
        .DataWidth(SlotWidth)
    ) u_enc (
        .data_i(data),
        .code_o(fresh)
    );

    assign code_o[slot*SlotCodeWidth+:SlotCodeWidth] =
        bucket_i.bad[slot] && !replace_i[slot] ? bucket_i.code[slot] : fresh;
  end

endmodule
