// Declarations of the classifier area, ahead of its class cls_tests

// -----------------------------------------------------------------------------
// Register map and limits
// -----------------------------------------------------------------------------

localparam logic [11:0] AddrStatus = 12'h008;
localparam logic [11:0] AddrEvqLevel = 12'h01c;
localparam logic [11:0] AddrCmdArg0 = 12'h040;
localparam logic [11:0] AddrCmdPush = 12'h0a0;
localparam logic [11:0] AddrEvqHead0 = 12'h0c0;
localparam logic [11:0] AddrEvqPop = 12'h0e0;

localparam int unsigned StatusInitDone = 0;
localparam int unsigned StatusBusy = 1;
localparam int unsigned StatusEpoch = 3;
localparam int unsigned StatusBatchFailed = 4;

// Commands wait for the sweep and for a retire, and the sweep is at most as long as
// the SA table, so allow for that plus a margin.
localparam int unsigned SweepLimit = NumSas + 1024;
int unsigned command_timeout = SweepLimit + 4096;
localparam int unsigned LookupTimeout = 4000;

typedef logic [CmdArgWords-1:0][31:0] args_t;

// IPv4 addresses sit in the top 32 bits of the field. A low bound carries zeros below
// them and a high bound ones, so an IPv4 range expands to the same prefixes in every
// build and matches whatever a lookup carries below the 32 bits.
localparam int unsigned Ipv4Width = 32;
localparam int unsigned Ipv4Pad = AddrWidth - Ipv4Width;

// -----------------------------------------------------------------------------
// Command bookkeeping
// -----------------------------------------------------------------------------

logic [CmdArgWords-1:0][31:0] staged_words = '0;

typedef struct packed {
  cmd_t               cmd;
  ref_counter_bound_t bound;
} issued_t;

issued_t commands[$];
logic [15:0] next_command_tag = 16'h1000;
bit allow_table_full = 1'b0;
bit trace_commands = 1'b0;

// -----------------------------------------------------------------------------
// Bus, reset and lookup servers
// -----------------------------------------------------------------------------

typedef enum int {
  BusRead,
  BusWrite,
  BusPush,
  BusCollect,
  BusRun
} bus_op_e;

// A run pushes and collects one command. It encodes policy first when encode is set,
// after drawing it with random_policy when random is set, and checks the completion
// code when check_code is set.
typedef struct {
  bus_op_e     op;
  int unsigned ticket;
  logic [11:0] addr;
  logic [31:0] data;
  logic [7:0]  opcode;
  args_t       args;
  bit          encode;
  bit          random;
  int unsigned budget;
  bit          spread;
  ref_policy_t policy;
  bit          check_code;
  code_e       code;
  string       what;
} bus_request_t;

bus_request_t bus_requests[$];
int unsigned bus_tickets = 0;
int unsigned bus_served = 0;
logic [31:0] bus_read_data[int unsigned];
cpl_t bus_completions[int unsigned];

int unsigned reset_cycles = 8;
int unsigned resets_requested = 0;
int unsigned resets_done = 0;

typedef struct {
  int unsigned channel;
  int unsigned ticket;
  sel_req_t    req;
  bit          check_outcome;
  reason_e     reason;
  int unsigned id;
  string       what;
} lookup_request_t;

lookup_request_t lookup_requests[$];
int unsigned lookup_tickets = 0;
int unsigned lookup_served = 0;
sel_res_t lookup_results[int unsigned];

// -----------------------------------------------------------------------------
// Outbound SAs and lookups
// -----------------------------------------------------------------------------

// Outbound protect policies name one of these SAs, so their results carry numbers.
// The SAs have no limits and are added again after every reset.
localparam int unsigned OutboundSas = 32;
localparam int unsigned FirstOutboundSa = 1;

logic [TagWidth-1:0] next_lookup_tag[2] = '{16'h0000, 16'h8000};

// background lookups and commands, each stopped by its flag
bit feed_stop = 1'b0;
bit commands_stop = 1'b0;

// -----------------------------------------------------------------------------
// Random commands and fill
// -----------------------------------------------------------------------------

// Ids added in the open batch. Random commands never delete them before the commit,
// because the generation such an id then gets is not defined.
bit added_in_batch[int unsigned];

localparam int unsigned ExpandedEntries = NumBanks * BankRows * BucketSlots;

// -----------------------------------------------------------------------------
// Bucket hash
// -----------------------------------------------------------------------------

localparam int unsigned HashWidth = (($bits(key_t) + 3) / 4) * 4;
typedef logic [HashWidth-1:0] hash_state_t;

// PRESENT S-box, entry x in bits 4x+3:4x
localparam logic [63:0] HashSbox = 64'h2174_8fe3_da09_b65c;

typedef struct packed {
  hash_state_t first;
  hash_state_t second;
} round_keys_t;

// -----------------------------------------------------------------------------
// model_path_revisit
// -----------------------------------------------------------------------------

// Tuple 0 holds a /16 source, tuple 1 a /8 source with a /16 destination, and the
// others exact 5-tuples. An entry with a /16 source and any destination then fits
// tuple 0 only, one with a /16 destination as well fits tuples 0 and 1, and one with
// a shorter source fits none and can only go to the stash.
localparam lens_t RevisitT0 = '{
    src_len: 16, dst_len: 0, proto_exact: 0, src_port_len: 0, dst_port_len: 0
};
localparam lens_t RevisitT1 = '{
    src_len: 8, dst_len: 16, proto_exact: 0, src_port_len: 0, dst_port_len: 0
};
localparam lens_t RevisitExact = '{
    src_len: 32, dst_len: 32, proto_exact: 1, src_port_len: 16, dst_port_len: 16
};

localparam logic [31:0] RevisitDst = 32'h0b01_0000;
localparam int unsigned RevisitFillerId = 16;
localparam int unsigned RevisitStashId = 64;
localparam int unsigned RevisitStashVrf = 3000;

// The keys of the case: k0 and k1 share both tuple 0 buckets, k2 shares the bank 0
// bucket with them. Each key is a VRF and a /16 source prefix, whose next /16 must
// hold B (k2) or the stash-only /15 of E and G.
typedef struct packed {
  logic [VrfWidth-1:0] vrf;
  logic [15:0]         prefix;
} revisit_key_t;

revisit_key_t revisit_k0;
revisit_key_t revisit_k1;
revisit_key_t revisit_k2;

// -----------------------------------------------------------------------------
// Renumbering
// -----------------------------------------------------------------------------

// Priorities before and after the renumbering. Each renumbered policy has a twin
// with the same fields but a /24 source, whose priority lies between the policy's
// old and new ones, so lookups on the policy match it in the old list and the twin
// in the new one.
localparam logic [PrioWidth-1:0] RenumberOldBase = PrioWidth'(24'h10_0000);
localparam logic [PrioWidth-1:0] RenumberFillBase = PrioWidth'(24'h20_0000);
localparam logic [PrioWidth-1:0] RenumberTwinBase = PrioWidth'(24'h40_0000);
localparam logic [PrioWidth-1:0] RenumberNewBase = PrioWidth'(24'h80_0000);
localparam int unsigned RenumberGap = 16;
localparam int unsigned RenumberTwinId = 1024;
localparam int unsigned RenumberFillId = 2048;

// -----------------------------------------------------------------------------
// Rule-set families
// -----------------------------------------------------------------------------

typedef enum int {
  FamilyHost,
  FamilySubnet,
  FamilyRange
} rule_family_e;

localparam int unsigned FamilySites = 256;
localparam int unsigned RuleSetEntries = (ExpandedEntries * 110) / 100;

logic [AddrWidth-1:0] family_sites[FamilySites];

// stash use by cause
typedef enum int {
  StashNoTuple,
  StashGroupFull,
  StashBuckets
} stash_cause_e;

int unsigned shadow_groups[cls_tuple_pkg::group_t];
cls_tuple_pkg::group_t batch_groups[$];
int unsigned stash_committed[3] = '{0, 0, 0};
int unsigned stash_batch[3] = '{0, 0, 0};

// -----------------------------------------------------------------------------
// cls_result_stall
// -----------------------------------------------------------------------------

// Lookups taken and not yet answered per channel, as the channels show them. The wheel's
// maintenance cycle is a value of cycle % 4 once learned, and NoPhase until then.
localparam int unsigned NoPhase = 4;
int unsigned stall_outstanding[2] = '{0, 0};
longint unsigned stall_taken[2] = '{0, 0};
longint unsigned stall_answered[2] = '{0, 0};
longint unsigned stall_full_releases[2] = '{0, 0};
int unsigned maintenance_phase = NoPhase;
int unsigned stall_last_channel = 2;
int unsigned stall_rule_errors = 0;
