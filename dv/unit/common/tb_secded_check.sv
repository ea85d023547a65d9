// SECDED check at one data width: clean words, every single error, random double errors, poison
module tb_secded_check
  import sme_ecc_pkg::*;
#(
    parameter string       TestName          = "tb_sme_secded",
    parameter int unsigned Seed              = 1,
    parameter int unsigned DataWidth         = 32,
    parameter int unsigned ParityWidth       = 7,
    parameter int unsigned Words             = 16,
    parameter int unsigned DoublesPerWord    = 200,
    parameter bit          ExhaustiveDoubles = 1'b0
) (
    input  logic clk,
    output logic done_o
);

  `include "tb_report.svh"

  localparam int unsigned CodeWidth = DataWidth + ParityWidth;

  logic [DataWidth-1:0] data;
  logic [CodeWidth-1:0] code;
  logic [CodeWidth-1:0] error;
  logic [CodeWidth-1:0] received;
  logic [DataWidth-1:0] decoded;
  logic                 single;
  logic                 double;

  sme_secded_enc #(
      .DataWidth(DataWidth)
  ) u_enc (
      .data_i(data),
      .code_o(code)
  );

  assign received = code ^ error;

  sme_secded_dec #(
      .DataWidth(DataWidth)
  ) u_dec (
      .code_i  (received),
      .data_o  (decoded),
      .single_o(single),
      .double_o(double)
  );

  int unsigned singles;
  int unsigned doubles;

  function automatic logic [DataWidth-1:0] random_word();
    logic [DataWidth-1:0] word;
    logic [31:0] chunk = '0;
    for (int unsigned i = 0; i < DataWidth; i++) begin
      if (i % 32 == 0) chunk = $urandom;
      word[i] = chunk[i%32];
    end
    return word;
  endfunction

  task automatic expect_clean(input string what);
    #1;
    check(code[DataWidth-1:0] === data, $sformatf(
          "k=%0d %s: data not in the low code bits", DataWidth, what));
    check(decoded === data && !single && !double, $sformatf(
          "k=%0d %s: clean word gave data %h single %0b double %0b",
          DataWidth,
          what,
          decoded,
          single,
          double
          ));
  endtask

  task automatic expect_single(input int unsigned position);
    error = '0;
    error[position] = 1'b1;
    #1;
    check(decoded === data && single === 1'b1 && double === 1'b0, $sformatf(
          "k=%0d: error at %0d gave data %h (sent %h) single %0b double %0b",
          DataWidth,
          position,
          decoded,
          data,
          single,
          double
          ));
    singles++;
  endtask

  task automatic expect_double(input int unsigned first, input int unsigned second);
    error = '0;
    error[first] = 1'b1;
    error[second] = 1'b1;
    #1;
    check(double === 1'b1 && single === 1'b0, $sformatf(
          "k=%0d: errors at %0d and %0d gave single %0b double %0b",
          DataWidth,
          first,
          second,
          single,
          double
          ));
    doubles++;
  endtask

  task automatic run_word(input string what);
    error = '0;
    expect_clean(what);
    for (int unsigned position = 0; position < CodeWidth; position++) expect_single(position);
    if (ExhaustiveDoubles) begin
      for (int unsigned first = 0; first < CodeWidth; first++) begin
        for (int unsigned second = first + 1; second < CodeWidth; second++) begin
          expect_double(first, second);
        end
      end
    end else begin
      for (int unsigned i = 0; i < DoublesPerWord; i++) begin
        automatic int unsigned first = $urandom_range(CodeWidth - 1);
        automatic int unsigned second = $urandom_range(CodeWidth - 2);
        if (second >= first) second++;
        expect_double(first, second);
      end
    end
    error = '0;
  endtask

  initial begin
    logic [CodeWidth-1:0] poison;
    void'($urandom(Seed));
    done_o = 1'b0;
    singles = 0;
    doubles = 0;
    error = '0;
    data = '0;
    @(negedge clk);

    check(secded_parity_width(DataWidth) == ParityWidth, $sformatf(
          "k=%0d: %0d check bits, expected %0d",
          DataWidth,
          secded_parity_width(
              DataWidth
          ),
          ParityWidth
          ));

    // Directed words
    data = '0;
    run_word("zeros");
    data = '1;
    run_word("ones");
    for (int unsigned i = 0; i < DataWidth; i++) begin
      data  = DataWidth'(1) << i;
      error = '0;
      expect_clean("walking one");
    end

    // Random words
    for (int unsigned word = 0; word < Words; word++) begin
      data = random_word();
      run_word("random");
      @(negedge clk);
    end

    // Poison decodes as uncorrectable, also after any further single error
    poison = CodeWidth'(secded_poison(DataWidth));
    data   = '0;
    #1;
    check((poison ^ code) != '0, $sformatf("k=%0d: poison is a valid code word", DataWidth));
    error = poison ^ code;
    #1;
    check(double === 1'b1 && single === 1'b0, $sformatf("k=%0d: poison not detected", DataWidth));
    for (int unsigned position = 0; position < CodeWidth; position++) begin
      error = poison ^ code;
      error[position] = !error[position];
      #1;
      check(double === 1'b1 && single === 1'b0, $sformatf(
            "k=%0d: poison with a flip at %0d decoded as single %0b double %0b",
            DataWidth,
            position,
            single,
            double
            ));
    end

    $display("INFO k=%0d: %0d single and %0d double errors injected", DataWidth, singles, doubles);
    done_o = 1'b1;
  end

endmodule
