// bank_slots of sme_ins_pkg on its own, the top of the m058 proof
module m058_bank_slots
  import sme_pkg::*;
  import sme_ins_pkg::*;
(
    input  logic [ NumBanks-1:0] banks_i,
    output logic [BankSlots-1:0] slots_o
);

  assign slots_o = bank_slots(banks_i);

endmodule
