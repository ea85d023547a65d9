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
    logic                  corrected;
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

  // error report addresses: bank in bits 19:16, row in 15:8, slot in 5:0
  localparam int unsigned ErrorAddressWidth = 32;
  localparam int unsigned AddressBankLsb = 16;
  localparam int unsigned AddressRowLsb = 8;

  typedef logic [ErrorAddressWidth-1:0] error_address_t;

  function automatic error_address_t bank_address(
      logic [BankWidth-1:0] bank, logic [BankRowWidth-1:0] row, logic [BucketSlotWidth-1:0] slot);
    error_address_t address;
    address = '0;
    address[AddressBankLsb+:BankWidth] = bank;
    address[AddressRowLsb+:BankRowWidth] = row;
    address[BucketSlotWidth-1:0] = slot;
    return address;
  endfunction

  function automatic error_address_t stash_address(logic [StashSlotWidth-1:0] slot);
    return ErrorAddressWidth'(slot);
  endfunction

  // lowest set bit of a word flag vector
  function automatic logic [$clog2(BankEntries)-1:0] first_set(logic [BankEntries-1:0] flags);
    logic [$clog2(BankEntries)-1:0] index;
    index = '0;
    for (int position = BankEntries - 1; position >= 0; position--) begin
      if (flags[position]) index = $clog2(BankEntries)'(position);
    end
    return index;
  endfunction

endpackage
