// Unit testbench for cpg_acqpost_sum against a plain sum
`timescale 1ns / 1ps

module tb_acqpost_sum;

  localparam int RANDOM_SUMS = 20000;

  logic clk = 1'b0;
  always #1.389 clk = ~clk;

  logic [63:0] wide_a = '0;
  logic [63:0] wide_b = '0;
  logic [47:0] narrow_a = '0;
  logic [47:0] narrow_b = '0;
  logic [ 1:0] c = '0;
  wire  [63:0] wide_sum;
  wire  [47:0] narrow_sum;

  cpg_acqpost_sum #(
      .WIDTH(64),
      .LOW_W(32)
  ) u_wide (
      .clk(clk),
      .a  (wide_a),
      .b  (wide_b),
      .c  (c),
      .sum(wide_sum)
  );

  cpg_acqpost_sum #(
      .WIDTH(48),
      .LOW_W(24)
  ) u_narrow (
      .clk(clk),
      .a  (narrow_a),
      .b  (narrow_b),
      .c  (c),
      .sum(narrow_sum)
  );

  int errors = 0;
  int checked = 0;

  // operands held for two cycles, then both sums read
  task automatic check_sum(input logic [63:0] a, input logic [63:0] b, input logic [1:0] term);
    logic [63:0] wide_expected;
    logic [47:0] narrow_expected;
    wide_a   <= a;
    wide_b   <= b;
    narrow_a <= a[47:0];
    narrow_b <= b[47:0];
    c        <= term;
    repeat (2) @(posedge clk);
    #0.1;
    wide_expected   = a + b + 64'(term);
    narrow_expected = a[47:0] + b[47:0] + 48'(term);
    if (wide_sum !== wide_expected) begin
      if (errors < 10) begin
        $error("64-bit sum %h + %h + %0d: %h, expected %h", a, b, term, wide_sum, wide_expected);
      end
      errors++;
    end
    if (narrow_sum !== narrow_expected) begin
      if (errors < 10) begin
        $error("48-bit sum %h + %h + %0d: %h, expected %h", a[47:0], b[47:0], term, narrow_sum,
               narrow_expected);
      end
      errors++;
    end
    checked++;
  endtask

  // low halves of both widths near all ones or zero, high halves at the edges
  function automatic logic [63:0] edge_word(input int pick);
    logic [31:0] low;
    logic [31:0] high;
    case (pick % 4)
      0: low = 32'hFFFF_FFFF;
      1: low = 32'hFFFF_FFFE;
      2: low = 32'd0;
      default: low = 32'd1;
    endcase
    case ((pick / 4) % 3)
      0: high = 32'hFFFF_FFFF;
      1: high = 32'd0;
      default: high = $urandom;
    endcase
    return {high, low};
  endfunction

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    @(posedge clk);

    // edges: every pair of edge words with each small term
    for (int x = 0; x < 12; x++) begin
      for (int y = 0; y < 12; y++) begin
        for (int term = 0; term < 4; term++) check_sum(edge_word(x), edge_word(y), 2'(term));
      end
    end

    // the start values, complements of shifted words with low bits clear
    for (int term = 0; term < 4; term++) begin
      check_sum(~(64'h0 << 3), ~(64'h0 << 1), 2'(term));
      check_sum(~(64'h1234_5678_0000_0000 << 3), ~(64'hFEDC_BA98_0000_0000 << 1), 2'(term));
    end

    // random words
    for (int n = 0; n < RANDOM_SUMS; n++) begin
      check_sum({$urandom, $urandom}, {$urandom, $urandom}, 2'($urandom));
    end

    $display("%0d sums checked, %0d wrong", checked, errors);
    if (errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL");
    $finish;
  end

endmodule
