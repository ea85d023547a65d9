// Behavioural stand-in of the sme_pri epoch register and drain tracking
module tb_ins_pri (
    input  logic clk,
    input  logic rst_n,
    input  logic flip,
    output logic epoch,
    output logic drained
);

  import tb_ins_pkg::*;

  int unsigned drain_max = 40;
  int unsigned flips;
  int unsigned busy_cycles;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch   <= 1'b0;
      drained <= 1'b1;
      busy_cycles = 0;
    end else begin
      if (flip) begin
        if (!drained) begin
          tb_error("epoch flipped before the previous one drained");
        end
        flips++;
        epoch   <= !epoch;
        drained <= 1'b0;
        busy_cycles = 1 + ($urandom % drain_max);
      end else if (busy_cycles > 0) begin
        busy_cycles--;
        if (busy_cycles == 0) begin
          drained <= 1'b1;
        end
      end
    end
  end

endmodule
