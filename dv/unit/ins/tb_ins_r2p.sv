// Behavioural stand-in of sme_r2p
module tb_ins_r2p
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import tb_ins_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    start,
    output logic                                    ready,
    input  selector_t                               selector,
    output logic                                    count_valid,
    output logic          [ExpansionCountWidth-1:0] count,
    output logic                                    too_many,
    output logic                                    entry_valid,
    input  logic                                    entry_ready,
    output prefix_entry_t                           entry,
    output logic                                    entry_last
);

  int unsigned   valid_percent = 70;
  int unsigned   expansions;
  prefix_entry_t queue_entries      [$];
  int            next_index;
  int            wait_cycles;
  bit            streaming;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready       <= 1'b1;
      count_valid <= 1'b0;
      count       <= '0;
      too_many    <= 1'b0;
      entry_valid <= 1'b0;
      entry       <= '0;
      entry_last  <= 1'b0;
      streaming   = 1'b0;
      wait_cycles = 0;
      queue_entries.delete();
    end else begin
      count_valid <= 1'b0;
      if (start) begin
        if (!ready) begin
          tb_error("expander started while busy");
        end
        expansions++;
        wait_cycles = 2 + int'($urandom % 3);
        expand(selector, queue_entries);
        ready <= 1'b0;
        next_index = 0;
        streaming  = 1'b0;
      end else if (wait_cycles > 0) begin
        wait_cycles--;
        if (wait_cycles == 0) begin
          int total;
          total = queue_entries.size();
          count_valid <= 1'b1;
          count       <= ExpansionCountWidth'(total > TooManyCount ? TooManyCount : total);
          too_many    <= total > MaxExpansion;
          if (total > MaxExpansion) begin
            ready <= 1'b1;
          end else begin
            streaming = 1'b1;
          end
        end
      end else if (streaming) begin
        if (entry_valid && entry_ready) begin
          entry_valid <= 1'b0;
          if (entry_last) begin
            streaming = 1'b0;
            ready <= 1'b1;
          end
        end else if (!entry_valid && ($urandom % 100) < valid_percent) begin
          entry_valid <= 1'b1;
          entry       <= queue_entries[next_index];
          entry_last  <= next_index == queue_entries.size() - 1;
          next_index++;
        end
      end
    end
  end

endmodule
