// Prefix cover of one selector range

`include "sme_assert.svh"

// We cover [lo, hi] with the fewest aligned blocks, lowest address first, and store them in a
// flop buffer. Below the highest bit where lo and hi differ, the blocks above lo sit at the zero
// bits of lo (taken in ascending order) and the blocks below hi at the one bits of hi (taken in
// descending order), so each cycle only picks the next bit of one of two masks, with no adder.
module sme_r2p_field #(
    parameter  int unsigned Width      = 32,
    localparam int unsigned Depth      = 2 * Width - 2,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned LenWidth   = $clog2(Width + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  start_i,
    input  logic [     Width-1:0] lo_i,
    input  logic [     Width-1:0] hi_i,
    output logic                  done_o,
    output logic [CountWidth-1:0] count_o,
    input  logic [CountWidth-1:0] read_index_i,
    output logic [     Width-1:0] read_prefix_o,
    output logic [  LenWidth-1:0] read_len_o
);

  // Bit p of a block mask stands for a block of 2^p addresses, so bit Width is the whole space.
  typedef logic [Width-1:0] word_t;
  typedef logic [Width:0] mask_t;

  typedef enum logic [1:0] {
    PhaseIdle,
    PhaseMasks,
    PhaseGenerate
  } phase_e;

  // all ones at and below the highest set bit
  function automatic word_t smear_down(word_t value);
    word_t smeared;
    smeared = value;
    for (int unsigned shift = 1; shift < Width; shift = shift * 2) begin
      smeared = smeared | (smeared >> shift);
    end
    return smeared;
  endfunction

  // all ones at and above the lowest set bit
  function automatic mask_t smear_up(mask_t value);
    mask_t smeared;
    smeared = value;
    for (int unsigned shift = 1; shift <= Width; shift = shift * 2) begin
      smeared = smeared | (smeared << shift);
    end
    return smeared;
  endfunction

  function automatic logic [LenWidth-1:0] block_len(mask_t onehot);
    logic [LenWidth-1:0] len;
    len = '0;
    for (int unsigned position = 0; position <= Width; position++) begin
      if (onehot[position]) begin
        len = len | LenWidth'(Width - position);
      end
    end
    return len;
  endfunction

  phase_e                                phase_q;
  word_t                                 span_q;
  mask_t                                 left_q;
  word_t                                 right_q;
  logic                                  pick_valid_q;
  word_t                                 pick_prefix_q;
  logic   [  LenWidth-1:0]               pick_len_q;
  logic   [CountWidth-1:0]               count_q;
  word_t  [     Depth-1:0]               prefix_q;
  logic   [     Depth-1:0][LenWidth-1:0] len_q;

  word_t                                 inner;
  word_t                                 lo_low;
  word_t                                 hi_gap;
  mask_t                                 lo_low_smear;
  mask_t                                 hi_gap_smear;
  mask_t                                 left_start;
  word_t                                 right_start;

  mask_t                                 left_smear;
  mask_t                                 left_onehot;
  word_t                                 left_prefix;
  word_t                                 right_smear;
  word_t                                 right_onehot;
  word_t                                 right_prefix;

  // span of the range: bits at and below the highest bit where lo and hi differ
  assign inner = span_q >> 1;

  // starting masks
  always_comb begin
    lo_low       = lo_i & inner;
    hi_gap       = ~hi_i & inner;
    lo_low_smear = smear_up({1'b0, lo_low});
    hi_gap_smear = smear_up({1'b0, hi_gap});

    if ((lo_low | hi_gap) == '0) begin
      // one aligned block, bit 0 when lo == hi
      left_start  = {span_q, 1'b1} & ~{1'b0, span_q};
      right_start = '0;
    end else begin
      if (lo_low == '0) begin
        left_start = {1'b0, span_q & ~inner};
      end else begin
        left_start = {1'b0, lo_low & ~word_t'(lo_low_smear << 1)}
                   | {1'b0, ~lo_i & inner & word_t'(lo_low_smear << 1)};
      end
      if (hi_gap == '0) begin
        right_start = span_q & ~inner;
      end else begin
        right_start = (hi_gap & ~word_t'(hi_gap_smear << 1))
                    | (hi_i & inner & word_t'(hi_gap_smear << 1));
      end
    end
  end

  // next block above lo, lowest first
  always_comb begin
    left_smear  = smear_up(left_q);
    left_onehot = left_q & ~(left_smear << 1);
    left_prefix = (lo_i & left_smear[Width-1:0]) | (left_onehot[Width-1:0] & inner);
  end

  // next block below hi, highest first
  always_comb begin
    right_smear  = smear_down(right_q);
    right_onehot = right_q & ~(right_smear >> 1);
    right_prefix = hi_i & ~((right_smear >> 1) | (right_onehot & inner));
  end

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= PhaseIdle;
      left_q       <= '0;
      right_q      <= '0;
      pick_valid_q <= 1'b0;
      count_q      <= '0;
    end else begin
      pick_valid_q <= 1'b0;

      unique case (phase_q)
        PhaseIdle: begin
          if (start_i) begin
            phase_q <= PhaseMasks;
          end
        end

        PhaseMasks: begin
          left_q  <= left_start;
          right_q <= right_start;
          count_q <= '0;
          phase_q <= PhaseGenerate;
        end

        PhaseGenerate: begin
          if (left_q != '0) begin
            left_q       <= left_q ^ left_onehot;
            pick_valid_q <= 1'b1;
          end else if (right_q != '0) begin
            right_q      <= right_q ^ right_onehot;
            pick_valid_q <= 1'b1;
          end else begin
            // the last pick is written in this cycle
            phase_q <= PhaseIdle;
          end
        end

        default: phase_q <= PhaseIdle;
      endcase

      if (pick_valid_q) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  // datapath
  always_ff @(posedge clk_i) begin
    if (phase_q == PhaseIdle && start_i) begin
      span_q <= smear_down(lo_i ^ hi_i);
    end

    if (phase_q == PhaseGenerate) begin
      if (left_q != '0) begin
        pick_prefix_q <= left_prefix;
        pick_len_q    <= block_len(left_onehot);
      end else begin
        pick_prefix_q <= right_prefix;
        pick_len_q    <= block_len({1'b0, right_onehot});
      end
    end

    if (pick_valid_q) begin
      prefix_q[count_q] <= pick_prefix_q;
      len_q[count_q]    <= pick_len_q;
    end
  end

  assign done_o        = (phase_q == PhaseIdle);
  assign count_o       = count_q;
  // Depth is no power of two, so an index past the list reads zero rather than an undefined word
  assign read_prefix_o = (read_index_i < CountWidth'(Depth)) ? prefix_q[read_index_i] : '0;
  assign read_len_o    = (read_index_i < CountWidth'(Depth)) ? len_q[read_index_i] : '0;

  // assertions
  `SME_ASSERT_KNOWN(StartKnown, start_i)
  `SME_ASSERT(StartWhenIdle, start_i |-> phase_q == PhaseIdle)
  `SME_ASSERT(RangeOrdered, phase_q == PhaseMasks |-> lo_i <= hi_i)
  `SME_ASSERT(RangeHeld, phase_q != PhaseIdle |-> $stable(lo_i) && $stable(hi_i))
  `SME_ASSERT(WriteInBuffer, pick_valid_q |-> count_q < CountWidth'(Depth))
  `SME_ASSERT(ReadInList, done_o |-> read_index_i < count_q || count_q == '0)
  `SME_ASSERT(OnePrefixPerBit, phase_q == PhaseGenerate |-> $onehot0(left_onehot) && $onehot0
                               (right_onehot))

endmodule
