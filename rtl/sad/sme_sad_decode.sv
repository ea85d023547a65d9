// ECC check of the five slots of one bucket, combinational

`include "sme_assert.svh"

module sme_sad_decode
  import sme_pkg::*;
  import sme_sad_pkg::*;
(
    input  bucket_code_t code_i,
    output bucket_t      bucket_o
);

  for (genvar slot = 0; slot < SadSlots; slot++) begin : g_slot
    slot_code_t                 code;
    logic       [SlotWidth-1:0] data;
    logic                       single;
    logic                       double;

    assign code = code_i[slot*SlotCodeWidth+:SlotCodeWidth];

    sme_secded_dec #(
        .DataWidth(SlotWidth)
    ) u_dec (
        .code_i  (code),
        .data_o  (data),
        .single_o(single),
        .double_o(double)
    );

    assign bucket_o.slot[slot] = sad_slot_t'(data);
    assign bucket_o.bad[slot]  = double;
    assign bucket_o.code[slot] = code;

    logic unused_single;
    assign unused_single = single;
  end

endmodule
