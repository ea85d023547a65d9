// Types and constants shared by the sme_tss submodules
package sme_tss_pkg;

  import sme_pkg::*;
  import sme_ecc_pkg::*;

  // one SECDED word per entry
  localparam int unsigned CheckWidth = secded_parity_width(EntryWidth);
  localparam int unsigned CodeWidth = EntryWidth + CheckWidth;
  localparam int unsigned RowWidth = BucketSlots * CodeWidth;
  localparam int unsigned BankEntries = NumBanks * BucketSlots;

  typedef logic [CodeWidth-1:0] code_t;

  // The code is linear, so the all-zero empty entry encodes to the all-zero word
  localparam code_t EmptyWord = '0;
  localparam code_t PoisonWord = CodeWidth'(secded_poison(EntryWidth));

  // pipeline stages after the accepting cycle
  localparam int unsigned AddressStage = 3;
  localparam int unsigned MatchStage = TssLatency - 1;

  // one entry after the ECC stage: corrected data, or the raw data when uncorrectable
  typedef struct packed {
    logic                  uncorrectable;
    logic [CheckWidth-1:0] check;
    entry_t                entry;
  } word_t;

  // one pipeline slot: a lookup, or the maintenance operation in a phase-3 slot
  typedef struct packed {
    logic        valid;
    logic        maint;
    lookup_ctx_t ctx;
    key_t        key;
  } slot_t;

endpackage
