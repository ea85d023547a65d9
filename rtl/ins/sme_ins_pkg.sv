// Types and helpers shared by the inserter's submodules
package sme_ins_pkg;

  import sme_cfg_pkg::*;
  import sme_pkg::*;

  // bank slots flattened as bank * BucketSlots + slot
  localparam int unsigned BankSlots = NumBanks * BucketSlots;
  localparam int unsigned BankSlotWidth = $clog2(BankSlots);
  localparam int unsigned JournalDepth = 64;
  localparam int unsigned JournalCountWidth = $clog2(JournalDepth + 1);
  localparam int unsigned JournalIndexWidth = $clog2(JournalDepth);
  localparam int unsigned PolicyCountWidth = $clog2(NumPolicies + 1);

  // command argument words that any inserter command reads
  localparam int unsigned ArgWordsUsed = 22;

  // placement attempts per entry; the last one may only take a free slot or the stash
  localparam int unsigned PlaceAttempts = 4;
  localparam int unsigned AttemptWidth = $clog2(PlaceAttempts + 1);

  // move searches per entry, over all its attempts
  localparam int unsigned PlaceSearches = 2;
  localparam int unsigned SearchCountWidth = $clog2(PlaceSearches + 1);

  // breadth-first move search: victims examined per search and moves per path
  localparam int unsigned SearchNodes = 384;
  localparam int unsigned SearchDepth = 8;
  localparam int unsigned NodeIndexWidth = $clog2(SearchNodes);
  localparam int unsigned NodeCountWidth = $clog2(SearchNodes + 1);
  localparam int unsigned NodeDepthWidth = $clog2(SearchDepth + 1);

  // maintenance operations of one search in flight at once, and probe results waiting for the
  // tree
  localparam int unsigned SearchInFlight = 4;
  localparam int unsigned InFlightWidth = $clog2(SearchInFlight + 1);

  typedef struct packed {
    logic [BankWidth-1:0]       bank;
    logic [BankRowWidth-1:0]    row;
    logic [BucketSlotWidth-1:0] slot;
  } slot_loc_t;

  // what the entry walk does with each exact match
  typedef enum logic [1:0] {
    WALK_CHECK   = 2'd0,
    WALK_CLEAR   = 2'd1,
    WALK_EPOCH   = 2'd2,
    WALK_RESTORE = 2'd3
  } walk_mode_e;

  typedef logic [NumTuples-1:0][TupleWidth-1:0] tuple_order_t;

  // tuples an entry may live in
  function automatic logic [NumTuples-1:0] compat_tuples(lens_t lens,
                                                         tuple_t [NumTuples-1:0] tuples);
    logic [NumTuples-1:0] compat;
    for (int unsigned t = 0; t < NumTuples; t++) begin
      compat[t] = lens_cover(lens, tuples[t].lens);
    end
    return compat;
  endfunction

  // both banks of every tuple in the mask
  function automatic logic [NumBanks-1:0] tuple_banks(logic [NumTuples-1:0] tuple_mask);
    logic [NumBanks-1:0] banks;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      banks[b] = tuple_mask[b/2];
    end
    return banks;
  endfunction

  function automatic logic [BankSlots-1:0] bank_slots(logic [NumBanks-1:0] banks);
    logic [BankSlots-1:0] slots;
    for (int unsigned i = 0; i < BankSlots; i++) begin
      slots[i] = banks[i/BucketSlots];
    end
    return slots;
  endfunction

  function automatic slot_loc_t slot_at(logic [BankSlotWidth-1:0] index,
                                        logic [NumBanks-1:0][BankRowWidth-1:0] rows);
    slot_loc_t loc;
    loc.bank = index[BankSlotWidth-1:BucketSlotWidth];
    loc.row  = rows[loc.bank];
    loc.slot = index[BucketSlotWidth-1:0];
    return loc;
  endfunction

endpackage
