// Ids touched by the staged batch
//
// A short list of distinct policy ids feeds the action retire. An id already listed is not
// added again. When the list is full and a new id arrives, the overflow flag is set and the
// retire walks every policy id instead, which is slower but touches the same rows.
`include "sme_assert.svh"

module sme_ins_journal
  import sme_pkg::*;
  import sme_ins_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         add_i,
    input  logic [    PolicyIdWidth-1:0] add_id_i,
    input  logic                         clear_i,
    input  logic [JournalIndexWidth-1:0] index_i,
    output logic [    PolicyIdWidth-1:0] id_o,
    output logic [JournalCountWidth-1:0] count_o,
    output logic                         overflow_o
);

  logic [     JournalDepth-1:0][PolicyIdWidth-1:0] id_q;
  logic [JournalCountWidth-1:0]                    count_q;
  logic                                            overflow_q;
  logic [     JournalDepth-1:0]                    listed;
  logic                                            known;
  logic                                            append;

  always_comb begin
    for (int unsigned i = 0; i < JournalDepth; i++) begin
      listed[i] = (JournalCountWidth'(i) < count_q) && (id_q[i] == add_id_i);
    end
  end

  assign known  = |listed;
  assign append = add_i && !known && (count_q != JournalCountWidth'(JournalDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      overflow_q <= 1'b0;
    end else if (clear_i) begin
      count_q    <= '0;
      overflow_q <= 1'b0;
    end else if (add_i && !known) begin
      if (append) begin
        count_q <= count_q + 1'b1;
      end else begin
        overflow_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (append && !clear_i) begin
      id_q[count_q[JournalIndexWidth-1:0]] <= add_id_i;
    end
  end

  assign id_o       = id_q[index_i];
  assign count_o    = count_q;
  assign overflow_o = overflow_q;

  `SME_ASSERT_KNOWN(AddKnown, add_i)
  `SME_ASSERT_KNOWN(ClearKnown, clear_i)
  `SME_ASSERT(CountInRange, 32'(count_q) <= JournalDepth)
  `SME_ASSERT(NoAddWithClear, !(add_i && clear_i))

endmodule
