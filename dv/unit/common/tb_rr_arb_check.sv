// Check of one sme_rr_arb size against a pointer model, with fairness bounds
module tb_rr_arb_check #(
    parameter string       TestName = "tb_sme_rr_arb",
    parameter int unsigned Seed     = 1,
    parameter int unsigned N        = 4,
    parameter int unsigned Cycles   = 4000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done_o
);

  `include "tb_report.svh"

  logic [N-1:0] req;
  logic [N-1:0] grant;
  logic         advance;

  sme_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (req),
      .grant_o  (grant),
      .advance_i(advance)
  );

  // Model pointer and, per requester, grants to others since it started waiting
  int unsigned pointer;
  int unsigned waited   [N];
  int unsigned max_wait;

  function automatic logic [N-1:0] model_grant();
    for (int unsigned offset = 0; offset < N; offset++) begin
      automatic int unsigned index = (pointer + offset) % N;
      if (req[index]) return N'(1) << index;
    end
    return '0;
  endfunction

  task automatic step(input logic [N-1:0] next_req, input bit next_advance);
    logic [N-1:0] expected;
    req = next_req;
    advance = next_advance;
    #1;
    expected = model_grant();
    check(grant == expected, $sformatf(
          "N=%0d: grant %b, expected %b (req %b, pointer %0d)", N, grant, expected, req, pointer));
    if (advance && grant != '0) begin
      for (int unsigned i = 0; i < N; i++) begin
        if (grant[i]) begin
          pointer   = (i + 1) % N;
          waited[i] = 0;
        end else if (req[i]) begin
          waited[i]++;
          if (waited[i] > max_wait) max_wait = waited[i];
          check(waited[i] < N, $sformatf(
                "N=%0d: requester %0d passed over %0d times", N, i, waited[i]));
        end
      end
    end
    for (int unsigned i = 0; i < N; i++) begin
      if (!req[i]) waited[i] = 0;
    end
    @(negedge clk);
  endtask

  initial begin
    logic [N-1:0] held;
    void'($urandom(Seed));
    done_o = 1'b0;
    req = '0;
    advance = 1'b0;
    pointer = 0;
    max_wait = 0;
    for (int unsigned i = 0; i < N; i++) waited[i] = 0;
    wait (rst_n === 1'b1);
    @(negedge clk);

    // Everyone requesting: grants rotate in index order
    for (int unsigned i = 0; i < 3 * N; i++) begin
      req = '1;
      #1;
      check(grant == N'(1) << (i % N), $sformatf(
            "N=%0d: grant %b in round-robin step %0d", N, grant, i));
      step('1, 1'b1);
    end

    // An unused grant does not move the pointer
    for (int unsigned i = 0; i < 8; i++) step('1, 1'b0);

    // Random requests that stay up until granted, with random advance
    held = '0;
    for (int unsigned i = 0; i < Cycles; i++) begin
      logic [N-1:0] fresh;
      for (int unsigned r = 0; r < N; r++) fresh[r] = $urandom_range(2) == 0;
      held = held | fresh;
      step(held, $urandom_range(3) != 0);
      if (advance) held = held & ~grant;
    end

    // Fully random requests
    for (int unsigned i = 0; i < Cycles; i++) begin
      logic [N-1:0] fresh;
      for (int unsigned r = 0; r < N; r++) fresh[r] = $urandom_range(1) == 0;
      step(fresh, $urandom_range(1) == 0);
    end

    if (N > 1) begin
      check(max_wait == N - 1, $sformatf("N=%0d: longest wait %0d, expected %0d", N, max_wait, N - 1
            ));
    end
    req = '0;
    done_o = 1'b1;
  end

endmodule
