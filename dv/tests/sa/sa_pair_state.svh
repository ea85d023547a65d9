// Operations on one SA close together, for the sa_pair tests

localparam int unsigned PairDistances = 12;

// op classes at the compute stage of the update pipeline
localparam int unsigned PairAlloc = 0;
localparam int unsigned PairCommit = 1;
localparam int unsigned PairCommand = 2;
localparam int unsigned PairScrub = 3;
localparam int unsigned PairClasses = 4;

bit pair_watch = 1'b0;

// The probe reads the compute stage through the sequence checker bound into the update
// pipeline, which sees every op with its row. The ports cannot show where the scrubber is
// or when a command reaches the row, so those distances are counted here.
longint unsigned pair_last[int unsigned][PairClasses];
longint unsigned pair_hits[PairClasses][PairClasses][PairDistances+1];
int unsigned pair_scrub_row = 0;
longint unsigned pair_scrub_cycle = 0;
longint unsigned pair_scrubs = 0;
int unsigned pair_other_kinds[string];

function automatic void pair_reset();
  pair_last.delete();
  foreach (pair_hits[older, younger, distance]) pair_hits[older][younger][distance] = 0;
  pair_other_kinds.delete();
endfunction

function automatic int pair_class(input string name);
  case (name)
    "UPD_ALLOC": return PairAlloc;
    "UPD_COMMIT": return PairCommit;
    "UPD_COMMAND": return PairCommand;
    "UPD_SCRUB": return PairScrub;
    default: return -1;
  endcase
endfunction

// The watcher reaches into the RTL, so the gate-level build stands in for it
`include "sa/sa_pair_probe.svh"

// accept cycles on the commit channel, by tag
longint unsigned pair_commit_accepts[logic [TagWidth-1:0]];

always @(negedge clk) begin
  if (rst_n && commit_req_valid && commit_req_ready === 1'b1) pair_commit_accepts[commit_req.tag] = cycle;
end

// next number of the commit feeder, at area scope for the forked loop
logic [63:0] pair_commit_next = 1;
