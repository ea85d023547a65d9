// Declarations of the stash and epoch tests of the classifier area

// Every policy of these tests has wildcard addresses and protocol. Tuple 0 masks
// everything but direction, VRF and family, so all entries with a wildcard destination
// port form one group per direction there. Tuples 1 to 3 take destination ports of 8, 12
// and 16 bits, and the other tuples are exact 5-tuples that none of these entries fits.
localparam int unsigned StashVrf = 7;
localparam int unsigned StashInboundOffset = 100;
localparam int unsigned StashFillers = 7;
localparam int unsigned StashFillerId = 20;
localparam logic [15:0] StashFillerPorts = 16'h8000;

// candidates of one lookup, with the priority they hold in the committed list
typedef struct packed {
  logic [PolicyIdWidth-1:0] id;
  logic [PrioWidth-1:0]     prio;
  logic [15:0]              src_port_lo;
  logic [15:0]              src_port_hi;
  logic [15:0]              dst_port_lo;
  logic [15:0]              dst_port_hi;
  logic                     stash;
} stash_cand_t;

stash_cand_t stash_cands[$];
int unsigned stash_inbound_vrf = StashVrf;

// Occupied slots of the tuple 0 group, counting entries whose delete is staged, the
// deletes, which free their slots at the retire, and the adds, which an ABORT undoes.
int unsigned stash_group_used = 0;
int unsigned stash_group_freed = 0;
int unsigned stash_group_added = 0;

// lookups sent across a COMMIT, with the cycle each was accepted in
bit stash_feed_stop = 1'b0;
bit stash_watch_accepts = 1'b0;
logic [TagWidth-1:0] stash_tags[2][$];
longint unsigned stash_accept_cycle[2][int unsigned];

always @(negedge clk) begin
  if (stash_watch_accepts && rst_n) begin
    if (ob_req_valid && ob_req_ready === 1'b1) stash_accept_cycle[ChannelOut][ob_req.tag] = cycle;
    if (ib_req_valid && ib_req_ready === 1'b1) stash_accept_cycle[ChannelIn][ib_req.tag] = cycle;
  end
end

// Candidates of cls_stash_priority: A in bank 0 or 1, B in 2 or 3, C in 4 or 5, D in 6
// or 7, S1 (one entry) and S2 (28 entries) in the stash. S1 has the smallest id and S2
// the largest, so ties between the stash and the banks go both ways.
localparam int unsigned CandS1 = 5;
localparam int unsigned CandA = 10;
localparam int unsigned CandB = 11;
localparam int unsigned CandC = 12;
localparam int unsigned CandD = 13;
localparam int unsigned CandS2 = 40;

// K of cls_stash_epoch. Z in tuple 3 matches it behind every other policy, so it
// never misses.
localparam logic [15:0] EpochSrcPort = 16'h1000;
localparam logic [15:0] EpochDstPort = 16'd2000;
localparam int unsigned EpochZ = 30;

// cls_stash_slots: 128 copies of one policy on the tuples of SlotTupleLens, the first 64
// added in the banks and the rest in the stash, ids of the stash copies below the banks'
localparam int unsigned SlotVrf = 9;
localparam logic [15:0] SlotDstPort = 16'd4500;
localparam int unsigned SlotCopies = 128;
localparam int unsigned SlotBankIdBase = 64;
localparam int unsigned SlotPrioBase = 1000;
int unsigned slot_prio[SlotCopies];
localparam int unsigned SlotFullAddTimeout = 1000000;

// cls_stash_fields: policies that fit no tuple, on VRFs of their own per direction
localparam int unsigned FieldVrfOut = 11;
localparam int unsigned FieldVrfIn = 12;
int unsigned field_matches[int unsigned];
int unsigned field_misses = 0;
