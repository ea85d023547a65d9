// Maintenance port: probes, reads, writes and retires in phase-3 slots, several in flight
//
// An accepted operation waits in a request register for the next phase-3 slot and travels down
// the lookup pipeline in it, so it reads the banks and the stash as a lookup would. Up to two
// operations are in the pipeline and one is waiting, and each is answered 8 cycles after it
// enters, in order. The banks and the stash build a write or retire's write-back in the match
// stage from the operation that we hand them there, and no operation enters in the slot after
// it, which leaves that slot to the write-back. The probe flags of a response come from the
// banks and the stash, and the rest of it from here.
`include "sme_assert.svh"

module sme_tss_mnt
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_tss_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    input  logic     mnt_req_valid_i,
    output logic     mnt_req_ready_o,
    input  mnt_req_t mnt_req_i,
    input  logic     mnt_scrub_i,
    output logic     mnt_rsp_valid_o,

    // pipeline slot
    input  logic     [         1:0]                   phase_i,
    output logic                                      inject_o,
    output mnt_req_t                                  op_o,
    output logic                                      scrub_o,
    input  logic                                      address_stage_i,
    input  logic     [NumBanks-1:0][BankRowWidth-1:0] row_i,
    input  logic                                      match_stage_i,

    // operation in the match stage
    output mnt_req_t match_op_o,
    output logic     match_scrub_o,

    // read words and refusals of the banks and the stash in the match stage
    input entry_t [NumBanks-1:0][BucketSlots-1:0] bank_read_entry_i,
    input logic   [NumBanks-1:0][BucketSlots-1:0] bank_read_uncorrectable_i,
    input logic   [NumBanks-1:0]                  bank_refused_i,
    input entry_t                                 stash_read_entry_i,
    input logic                                   stash_read_uncorrectable_i,
    input logic                                   stash_refused_i,

    // response fields made here, the probe flags come from the banks and the stash
    output logic   [   NumBanks-1:0][BankRowWidth-1:0] rsp_probe_row_o,
    output entry_t [BucketSlots-1:0]                   rsp_read_entry_o,
    output logic   [BucketSlots-1:0]                   rsp_read_uncorrectable_o,
    output logic                                       rsp_write_refused_o,

    // scrub completion
    output logic scrub_done_o
);

  // waiting for a slot, in the address stages, from the address to the match stage
  mnt_req_t                                     req_q;
  logic                                         req_scrub_q;
  logic                                         pending_q;
  mnt_req_t                                     front_q;
  logic                                         front_scrub_q;
  mnt_req_t                                     op_q;
  logic                                         scrub_q;
  logic                                         block_q;
  logic                                         scrub_flight_q;
  logic     [            1:0]                   in_flight_q;
  logic                                         accept;
  logic                                         writes;

  logic     [   NumBanks-1:0][BankRowWidth-1:0] probe_row_q;

  // response
  logic     [   NumBanks-1:0][BankRowWidth-1:0] probe_row;
  entry_t   [BucketSlots-1:0]                   read_entry;
  logic     [BucketSlots-1:0]                   read_uncorrectable;
  logic                                         refused;

  // handshake and slot request
  assign mnt_req_ready_o = init_done_i && !pending_q;
  assign accept          = mnt_req_valid_i && mnt_req_ready_o;
  assign inject_o        = pending_q && phase_i == 2'd3 && !block_q;
  assign writes          = req_q.op inside {MNT_WRITE, MNT_RETIRE};
  assign scrub_o         = req_scrub_q;

  // The entering operation gives the key, and the address stages read the one that entered last.
  // A write's bank write-back in its match stage still finds its row in front_q, because no
  // operation enters in the slot after it.
  assign op_o            = inject_o ? req_q : front_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q      <= 1'b0;
      req_scrub_q    <= 1'b0;
      front_scrub_q  <= 1'b0;
      scrub_q        <= 1'b0;
      block_q        <= 1'b0;
      scrub_flight_q <= 1'b0;
      in_flight_q    <= '0;
    end else begin
      if (accept) begin
        pending_q   <= 1'b1;
        req_scrub_q <= mnt_scrub_i;
      end else if (inject_o) begin
        pending_q <= 1'b0;
      end

      if (phase_i == 2'd3) begin
        block_q <= inject_o && writes;
      end

      if (inject_o) begin
        front_scrub_q <= req_scrub_q;
      end
      if (address_stage_i) begin
        scrub_q <= front_scrub_q;
      end

      if (inject_o && req_scrub_q) begin
        scrub_flight_q <= 1'b1;
      end else if (match_stage_i && scrub_q) begin
        scrub_flight_q <= 1'b0;
      end

      in_flight_q <= in_flight_q + 2'(accept) - 2'(match_stage_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      req_q <= mnt_req_i;
    end
    if (inject_o) begin
      front_q <= req_q;
    end
    if (address_stage_i) begin
      op_q        <= front_q;
      probe_row_q <= row_i;
    end
  end

  assign match_op_o    = op_q;
  assign match_scrub_o = scrub_q;

  // response
  // Only the addressed bank or the stash gives a read word, and the others give zero.
  always_comb begin
    read_entry         = '0;
    read_uncorrectable = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      read_entry |= bank_read_entry_i[bank];
      read_uncorrectable |= bank_read_uncorrectable_i[bank];
    end
    read_entry[0] |= stash_read_entry_i;
    read_uncorrectable[0] |= stash_read_uncorrectable_i;
  end

  assign probe_row = op_q.op == MNT_PROBE ? probe_row_q : '0;
  assign refused = op_q.op == MNT_WRITE && (|bank_refused_i || stash_refused_i);

  // scrub completion
  assign scrub_done_o = match_stage_i && scrub_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mnt_rsp_valid_o <= 1'b0;
    end else begin
      mnt_rsp_valid_o <= match_stage_i && !scrub_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (match_stage_i && !scrub_q) begin
      rsp_probe_row_o          <= probe_row;
      rsp_read_entry_o         <= read_entry;
      rsp_read_uncorrectable_o <= read_uncorrectable;
      rsp_write_refused_o      <= refused;
    end
  end

  // The probe's exact flags reuse the lookup key comparison, which equals a plain comparison
  // only for a key already masked by its own prefix lengths.
  `SME_ASSERT(ProbeKeyMasked, accept && mnt_req_i.op == MNT_PROBE |-> mask_key(
                              mnt_req_i.entry.key, mnt_req_i.entry.lens) == mnt_req_i.entry.key)
  `SME_ASSERT(ReqOpKnown,
              accept |-> mnt_req_i.op inside {MNT_PROBE, MNT_READ, MNT_WRITE, MNT_RETIRE})
  `SME_ASSERT(ReqRowInRange, accept |-> 32'(mnt_req_i.row) < BankRows)
  `SME_ASSERT_KNOWN(ReqValidKnown, mnt_req_valid_i)
  `SME_ASSERT_KNOWN(ReqKnown, accept ? mnt_req_i : '0)
  `SME_ASSERT(ReqHeld, mnt_req_valid_i && !mnt_req_ready_o |=> mnt_req_valid_i && $stable(mnt_req_i
                                                                                             ))
  `SME_ASSERT(InjectInPhase3, inject_o |-> phase_i == 2'd3)
  `SME_ASSERT(MatchInFlight, match_stage_i |-> in_flight_q != '0)
  `SME_ASSERT(AddressInFlight, address_stage_i |-> in_flight_q != '0)
  `SME_ASSERT(InFlightBound, accept |-> in_flight_q != 2'd3)
  `SME_ASSERT(ScrubOneInFlight, inject_o && req_scrub_q |-> !scrub_flight_q)
  `SME_ASSERT(RspOnePulse, mnt_rsp_valid_o |=> !mnt_rsp_valid_o)
  `SME_ASSERT(RspAfterMatch, mnt_rsp_valid_o |-> $past(match_stage_i))
  `SME_ASSERT(ScrubIsRowRead, accept && mnt_scrub_i |-> mnt_req_i.op == MNT_RETIRE)
  `SME_ASSERT_KNOWN(
      RspKnown,
      mnt_rsp_valid_o ? {rsp_probe_row_o, rsp_read_entry_o, rsp_read_uncorrectable_o, rsp_write_refused_o} : '0)

endmodule
