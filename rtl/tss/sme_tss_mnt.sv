// Maintenance port: probes, reads, writes and retires in phase-3 slots, several in flight
//
// An accepted operation waits in a request register for the next phase-3 slot and travels down
// the lookup pipeline in it, so it reads the banks and the stash as a lookup would. Up to two
// operations are in the pipeline and one is waiting, and each is answered 8 cycles after it
// enters, in order. The banks and the stash build a write or retire's write-back in the match
// stage from the operation that we hand them, and no operation enters in the slot after it,
// which leaves that slot to the write-back. The scrubber and the arbiter that shares the port
// between it and the inserter sit here too, so every output comes from our own registers.
`include "sme_assert.svh"

module sme_tss_mnt
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_tss_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // inserter's maintenance port
    input  logic     mnt_req_valid_i,
    output logic     mnt_req_ready_o,
    input  mnt_req_t mnt_req_i,
    output logic     mnt_rsp_valid_o,

    // pipeline slot
    input  logic     [         1:0]                   phase_i,
    output logic                                      inject_o,
    output mnt_req_t                                  req_o,
    output mnt_req_t                                  front_o,
    input  logic                                      address_stage_i,
    input  logic     [NumBanks-1:0][BankRowWidth-1:0] row_i,
    input  logic                                      match_stage_i,

    // operation from its address stage to its match stage
    output mnt_req_t match_op_o,
    output logic     match_scrub_o,

    // read words and refusals of the banks and the stash in the match stage
    input entry_t [NumBanks-1:0][BucketSlots-1:0] bank_read_entry_i,
    input logic   [NumBanks-1:0][BucketSlots-1:0] bank_read_uncorrectable_i,
    input logic   [NumBanks-1:0]                  bank_refused_i,
    input entry_t                                 stash_read_entry_i,
    input logic                                   stash_read_uncorrectable_i,
    input logic                                   stash_refused_i,

    // uncorrectable words in the match stage, for the scrubber
    input logic [BankEntries-1:0] bank_bad_i,
    input logic [ StashSlots-1:0] stash_bad_i,

    // response fields made here, the probe flags come from the banks and the stash
    output logic   [   NumBanks-1:0][BankRowWidth-1:0] rsp_probe_row_o,
    output entry_t [BucketSlots-1:0]                   rsp_read_entry_o,
    output logic   [BucketSlots-1:0]                   rsp_read_uncorrectable_o,
    output logic                                       rsp_write_refused_o,

    // uncorrectable words found by the scrubber
    output logic           scrub_error_valid_o,
    output table_e         scrub_error_table_o,
    output error_address_t scrub_error_address_o
);

  // We count the init sweep with a counter of our own, which ends in the same cycle as
  // control's, and learn of phase 3 a cycle ahead, so neither reaches an output through gates.
  logic [BankRowWidth-1:0] sweep_row_q;
  logic                    init_done_q;
  logic                    phase3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_row_q <= '0;
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      sweep_row_q <= sweep_row_q + 1'b1;
      if (32'(sweep_row_q) == BankRows - 1) begin
        init_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase3_q <= 1'b0;
    end else begin
      phase3_q <= phase_i == 2'd2;
    end
  end

  // arbiter and scrubber
  logic                                         engine_valid;
  logic                                         engine_ready;
  mnt_req_t                                     engine_req;
  logic                                         engine_scrub;
  logic                                         scrub_valid;
  mnt_req_t                                     scrub_req;
  logic                                         scrub_grant;
  logic                                         scrub_active;
  logic                                         scrub_done;
  logic                                         scrub_pass_done;
  logic     [BankEntries-1:0]                   scrub_find;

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
  assign engine_ready = init_done_q && !pending_q;
  assign accept       = engine_valid && engine_ready;
  assign inject_o     = pending_q && phase3_q && !block_q;
  assign writes       = req_q.op inside {MNT_WRITE, MNT_RETIRE};

  // The entering operation gives the key, and the address stages read the one that entered last.
  assign req_o        = req_q;
  assign front_o      = front_q;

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
        req_scrub_q <= engine_scrub;
      end else if (inject_o) begin
        pending_q <= 1'b0;
      end

      if (phase3_q) begin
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
      req_q <= engine_req;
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

  // scrubber and arbiter
  assign scrub_done = match_stage_i && scrub_q;
  assign scrub_find = op_q.stash ? stash_bad_i : bank_bad_i;

  sme_tss_scrub u_scrub (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_q),
      .req_valid_o     (scrub_valid),
      .req_o           (scrub_req),
      .grant_i         (scrub_grant),
      .active_o        (scrub_active),
      .done_i          (scrub_done),
      .find_i          (scrub_find),
      .report_valid_o  (scrub_error_valid_o),
      .report_table_o  (scrub_error_table_o),
      .report_address_o(scrub_error_address_o),
      .pass_done_o     (scrub_pass_done)
  );

  sme_tss_arb u_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .phase_i       (phase_i),
      .ins_valid_i   (mnt_req_valid_i),
      .ins_ready_o   (mnt_req_ready_o),
      .ins_req_i     (mnt_req_i),
      .scrub_valid_i (scrub_valid),
      .scrub_grant_o (scrub_grant),
      .scrub_req_i   (scrub_req),
      .scrub_active_i(scrub_active),
      .engine_valid_o(engine_valid),
      .engine_ready_i(engine_ready),
      .engine_req_o  (engine_req),
      .engine_scrub_o(engine_scrub),
      .scrub_inject_i(inject_o && req_scrub_q)
  );

  // The pass end is watched by the testbench only.
  logic unused_scrub_pass_done;
  assign unused_scrub_pass_done = scrub_pass_done;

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
  `SME_ASSERT(ProbeKeyMasked, accept && engine_req.op == MNT_PROBE |-> mask_key(
                              engine_req.entry.key, engine_req.entry.lens) == engine_req.entry.key)
  `SME_ASSERT(ReqOpKnown,
              accept |-> engine_req.op inside {MNT_PROBE, MNT_READ, MNT_WRITE, MNT_RETIRE})
  `SME_ASSERT(ReqRowInRange, accept |-> 32'(engine_req.row) < BankRows)
  `SME_ASSERT_KNOWN(ReqValidKnown, mnt_req_valid_i)
  `SME_ASSERT_KNOWN(ReqKnown, accept ? engine_req : '0)
  `SME_ASSERT(ReqHeld, mnt_req_valid_i && !mnt_req_ready_o |=> mnt_req_valid_i && $stable(mnt_req_i
                                                                                             ))
  `SME_ASSERT(InjectInPhase3, inject_o |-> phase_i == 2'd3)
  `SME_ASSERT(PhaseKnownAhead, phase3_q == (phase_i == 2'd3))
  `SME_ASSERT(SweepKept, init_done_q == init_done_i)
  `SME_ASSERT(ScrubOpKept, scrub_done |-> !inject_o)
  `SME_ASSERT(MatchInFlight, match_stage_i |-> in_flight_q != '0)
  `SME_ASSERT(AddressInFlight, address_stage_i |-> in_flight_q != '0)
  `SME_ASSERT(InFlightBound, accept |-> in_flight_q != 2'd3)
  `SME_ASSERT(ScrubOneInFlight, inject_o && req_scrub_q |-> !scrub_flight_q)
  `SME_ASSERT(RspOnePulse, mnt_rsp_valid_o |=> !mnt_rsp_valid_o)
  `SME_ASSERT(RspAfterMatch, mnt_rsp_valid_o |-> $past(match_stage_i))
  `SME_ASSERT(ScrubIsRowRead, accept && engine_scrub |-> engine_req.op == MNT_RETIRE)
  `SME_ASSERT_KNOWN(
      RspKnown,
      mnt_rsp_valid_o ? {rsp_probe_row_o, rsp_read_entry_o, rsp_read_uncorrectable_o, rsp_write_refused_o} : '0)

endmodule
