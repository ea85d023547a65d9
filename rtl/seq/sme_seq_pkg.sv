// SA state rows, update ops and window helpers of sme_seq and sme_life
package sme_seq_pkg;

  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_ram_pkg::*;

  localparam int unsigned CountWidth = 64;
  localparam int unsigned WindowPosWidth = $clog2(WindowSize);

  // SA state master, in groups of eight tile rows. Its read latency is the same in every build,
  // so the stage plan below holds for all of them.
  localparam int unsigned MasterGroupRows = 8;
  localparam int unsigned MasterReadLatency = 3;
  localparam int unsigned MasterWriteLatency = ram_1r1w_write_latency(NumSas, MasterGroupRows);

  // check replica, written from the same write stage
  localparam int unsigned ReplicaGroupRows = 8;
  localparam int unsigned ReplicaWriteLatency = ram_1r1w_write_latency(NumSas, ReplicaGroupRows);

  // cycles from the write stage until both SA state writes are in their tiles
  localparam int unsigned LandDelay = MasterWriteLatency > ReplicaWriteLatency ?
      MasterWriteLatency : ReplicaWriteLatency;

  // The sweep ends in the cycle after its last row, and an op taken then reads its row two
  // cycles later, so the sweep's writes may land up to two cycles late.
  localparam int unsigned SweepLandSlack = 2;

  // The update pipeline: tile read, tile output, group register, ECC, compute and write after
  // the issue cycle. An op's tile read sees a write only once that write is in the tile.
  localparam int unsigned ReadStage = 1;
  localparam int unsigned RamStage = ReadStage + MasterReadLatency - 1;
  localparam int unsigned DecodeStage = RamStage + 1;
  localparam int unsigned ComputeStage = DecodeStage + 1;
  localparam int unsigned WriteStage = ComputeStage + 1;
  localparam int unsigned LandStage = WriteStage + MasterWriteLatency;

  // older ops whose write lands after a read, counted back from the op before
  localparam int unsigned ForwardSources = LandStage - ReadStage;

  // The compute stage chooses among the four nearest of them. The farther ones are compared a
  // stage ahead and folded into the RAM word in the ECC stage.
  localparam int unsigned NearSources = 4;
  localparam int unsigned FarSources = ForwardSources - NearSources;

  // 16-slot schedule. Allocations are issued a cycle ahead of AllocStage and never in the
  // phase-3 slots 3, 7, 11 and 15, so slot 7 goes to the SA command and slot 15 to the
  // scrubber, and commits take 3, 11 and any slot left.
  localparam int unsigned SlotWidth = $clog2(UpdateSlots);
  localparam logic [SlotWidth-1:0] CommandSlot = SlotWidth'(7);
  localparam logic [SlotWidth-1:0] ScrubSlot = SlotWidth'(15);
  localparam logic [1:0] FreePhase = 2'd3;

  // The limits table is one row group in every build, so its reads keep the one-cycle latency
  // that the stage plan needs.
  localparam int unsigned LimitsGroupRows = 8;

  // limit events, one flag pair each
  localparam int unsigned NumLimitEvents = 3;
  localparam int unsigned EventSoft = 0;
  localparam int unsigned EventHard = 1;
  localparam int unsigned EventExhausted = 2;

  typedef logic [NumLimitEvents-1:0] event_set_t;

  // Master row, first SECDED segment. The window is the second.
  typedef struct packed {
    logic                  valid;
    dir_e                  dir;
    logic                  esn;
    logic                  stopped;
    logic [SaGenWidth-1:0] gen;
    policy_ref_t           owner;
    logic [SeqWidth-1:0]   seq;
    logic [CountWidth-1:0] packets;
    logic [CountWidth-1:0] bytes;
    event_set_t            crossed;
    event_set_t            reported;
  } sa_state_t;

  // Bit p holds the number congruent to p modulo WindowSize among T-255 to T, so a commit never
  // shifts the map, it only clears the positions that T passes over.
  typedef logic [WindowSize-1:0] sa_window_t;

  // the window is coded in two halves, which keeps every SECDED segment near 128 to 230 bits
  localparam int unsigned WindowSegments = 2;
  localparam int unsigned WindowSegmentWidth = WindowSize / WindowSegments;

  typedef struct packed {
    sa_state_t  state;
    sa_window_t window;
  } sa_row_t;

  // check replica row; valid means an inbound SA in use
  typedef struct packed {
    logic                  valid;
    logic                  stopped;
    logic                  esn;
    logic [SaGenWidth-1:0] gen;
    policy_ref_t           owner;
    logic [SeqWidth-1:0]   top;
  } sa_replica_head_t;

  typedef struct packed {
    sa_replica_head_t head;
    sa_window_t       window;
  } sa_replica_t;

  localparam int unsigned StateWidth = $bits(sa_state_t);
  localparam int unsigned ReplicaHeadWidth = $bits(sa_replica_head_t);
  localparam int unsigned LimitsWidth = $bits(sa_limits_t);

  // UPD_EVENT only raises the events its row still owes, in a cycle that no other op wants
  typedef enum logic [2:0] {
    UPD_ALLOC   = 3'd0,
    UPD_COMMIT  = 3'd1,
    UPD_COMMAND = 3'd2,
    UPD_SCRUB   = 3'd3,
    UPD_EVENT   = 3'd4
  } upd_kind_e;

  typedef struct packed {
    logic                   valid;
    upd_kind_e              kind;
    logic [SaRowWidth-1:0]  index;
    logic                   index_ok;
    logic [SaGenWidth-1:0]  gen;
    logic [LengthWidth-1:0] length;
    logic [SeqWidth-1:0]    seq;
    logic                   icv_ok;
    logic                   synced;
    logic [TagWidth-1:0]    tag;
  } upd_op_t;

  // commit queue entry: the request and whether ENGINE_SYNC had been seen when it was taken
  typedef struct packed {
    commit_req_t req;
    logic        synced;
  } commit_entry_t;

  // commit helpers, worked out from the number alone ahead of the compute stage
  typedef struct packed {
    logic [SeqWidth:0] plus;
    logic [SeqWidth:0] minus;
    sa_window_t        position;
    sa_window_t        below;
  } commit_aux_t;

  function automatic sa_window_t window_onehot(logic [WindowPosWidth-1:0] position);
    sa_window_t result;
    for (int unsigned bit_index = 0; bit_index < WindowSize; bit_index++) begin
      result[bit_index] = position == WindowPosWidth'(bit_index);
    end
    return result;
  endfunction

  // positions strictly below the given one
  function automatic sa_window_t window_below(logic [WindowPosWidth-1:0] position);
    sa_window_t result;
    for (int unsigned bit_index = 0; bit_index < WindowSize; bit_index++) begin
      result[bit_index] = WindowPosWidth'(bit_index) < position;
    end
    return result;
  endfunction

  function automatic commit_aux_t commit_aux(logic [SeqWidth-1:0] seq);
    commit_aux_t aux;
    aux.plus     = {1'b0, seq} + (SeqWidth + 1)'(WindowSize - 1);
    aux.minus    = {1'b0, seq} - (SeqWidth + 1)'(WindowSize - 1);
    aux.position = window_onehot(seq[WindowPosWidth-1:0]);
    aux.below    = window_below(seq[WindowPosWidth-1:0]);
    return aux;
  endfunction

  // Limits as the compute stage compares them. A count reaches its limit when it is at or above
  // the bound, which is the limit less the op's step, and never when the limit is 0.
  typedef struct packed {
    logic        on;
    logic [63:0] value;
  } limit_bound_t;

  typedef struct packed {
    limit_bound_t packets;
    limit_bound_t bytes;
    limit_bound_t seq;
  } limit_bounds_t;

  typedef struct packed {
    limit_bounds_t soft_bounds;
    limit_bounds_t hard_bounds;
  } sa_bounds_t;

  // count + step reaches limit when count >= limit - step, and always when step >= limit
  function automatic limit_bound_t bound_of(logic [63:0] limit, logic [LengthWidth-1:0] step);
    limit_bound_t bound;
    bound.on    = limit != '0;
    bound.value = limit > 64'(step) ? limit - 64'(step) : '0;
    return bound;
  endfunction

  // An allocation issues the number after the row's, and a commit leaves the top at the higher
  // of the two, so only an allocation steps the number.
  function automatic sa_bounds_t bounds_of(sa_limits_t limits, logic alloc,
                                           logic [LengthWidth-1:0] length);
    sa_bounds_t                   bounds;
    logic       [LengthWidth-1:0] seq_step;
    seq_step                   = alloc ? LengthWidth'(1) : '0;
    bounds.soft_bounds.packets = bound_of(limits.soft_packets, LengthWidth'(1));
    bounds.soft_bounds.bytes   = bound_of(limits.soft_bytes, length);
    bounds.soft_bounds.seq     = bound_of(limits.soft_seq, seq_step);
    bounds.hard_bounds.packets = bound_of(limits.hard_packets, LengthWidth'(1));
    bounds.hard_bounds.bytes   = bound_of(limits.hard_bytes, length);
    bounds.hard_bounds.seq     = bound_of(limits.hard_seq, seq_step);
    return bounds;
  endfunction

  function automatic sa_replica_t replica_of(sa_row_t row);
    sa_replica_t replica;
    replica.head.valid   = row.state.valid && row.state.dir == DIR_IN;
    replica.head.stopped = row.state.stopped;
    replica.head.esn     = row.state.esn;
    replica.head.gen     = row.state.gen;
    replica.head.owner   = row.state.owner;
    replica.head.top     = row.state.seq;
    replica.window       = row.window;
    return replica;
  endfunction

endpackage
