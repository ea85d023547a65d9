// Behavioural stand-in of the SA command engine's handle check
module tb_ins_sa
  import sme_pkg::*;
  import tb_ins_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       hcheck_valid,
    output logic       hcheck_ready,
    input  sa_handle_t hcheck_sa,
    output logic       hcheck_rsp_valid,
    output code_e      hcheck_code
);

  // Handles named in refused answer with their code. With by_rule set, any other handle of
  // generation 0xff is stale and any with index bits 3:0 all ones is inbound.
  code_e           refused     [sa_handle_t];
  bit              by_rule;
  int unsigned     ready_percent = 60;
  int unsigned     asked;
  sa_handle_t      last_sa;
  int              wait_cycles;
  bit              pending;

  function automatic code_e verdict(sa_handle_t sa);
    if (refused.exists(sa)) begin
      return refused[sa];
    end
    if (by_rule && sa.gen == 8'hFF) begin
      return CODE_STALE_HANDLE;
    end
    if (by_rule && sa.index[3:0] == 4'hF) begin
      return CODE_WRONG_DIRECTION;
    end
    return CODE_OK;
  endfunction

  function automatic void clear();
    refused.delete();
    by_rule = 1'b0;
    asked   = 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hcheck_ready     <= 1'b0;
      hcheck_rsp_valid <= 1'b0;
      hcheck_code      <= CODE_OK;
      pending = 1'b0;
      wait_cycles = 0;
    end else begin
      hcheck_rsp_valid <= 1'b0;
      if (hcheck_valid && hcheck_ready) begin
        if (pending) begin
          tb_error("handle check taken while another one is pending");
        end
        asked++;
        last_sa = hcheck_sa;
        pending = 1'b1;
        wait_cycles = 1 + int'($urandom % 6);
        hcheck_ready <= 1'b0;
      end else if (pending) begin
        wait_cycles--;
        if (wait_cycles == 0) begin
          hcheck_rsp_valid <= 1'b1;
          hcheck_code      <= verdict(last_sa);
          pending = 1'b0;
        end
      end else begin
        hcheck_ready <= ($urandom % 100) < ready_percent;
      end
    end
  end

endmodule
