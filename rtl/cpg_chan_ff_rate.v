// Code rate and code step of one piece for the handover engine.
//
// We recompute G = G_nom + ((F * K_aid) >>> 62) + G_seg from the piece's
// frequency parts and return the code advance steps * G. One piece enters per
// cycle and leaves seven cycles later. The 64 by 32 product is formed from
// eight 16 by 16 partial products so that no stage holds more than one wide add.
`include "cpg_defs.vh"

module cpg_chan_ff_rate #(
    parameter TAG_W = 1
) (
    input clk,
    input rst_n,

    input [     `CPG_KAID_W-1:0] kaid,
    input [`CPG_CODE_RATE_W-1:0] code_nom,

    input                        in_valid,
    input [     `CPG_FREQ_W-1:0] in_freq_p,
    input [     `CPG_FREQ_W-1:0] in_freq_o,
    input [`CPG_CODE_CORR_W-1:0] in_code_seg,
    input [                12:0] in_steps,
    input [           TAG_W-1:0] in_tag,

    output             out_valid,
    output [     52:0] out_step,
    output [TAG_W-1:0] out_tag
);

  localparam GW = `CPG_CODE_RATE_W;
  localparam FW = `CPG_FREQ_W;
  localparam DEPTH = 7;

  `include "cpg_gen_add.vh"

  reg [DEPTH-1:0] valid_reg;
  reg [DEPTH*TAG_W-1:0] tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
    end else begin
      valid_reg <= {valid_reg[DEPTH-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    tag_reg <= {tag_reg[(DEPTH-1)*TAG_W-1:0], in_tag};
  end

  // stage 1: frequency and the fixed part of the rate
  reg [FW-1:0] freq1_reg;
  reg [GW-1:0] base1_reg;
  reg [  12:0] steps1_reg;

  always @(posedge clk) begin
    freq1_reg <= in_freq_p + in_freq_o;
    base1_reg  <= code_nom + {{(GW - `CPG_CODE_CORR_W) {in_code_seg[`CPG_CODE_CORR_W-1]}}, in_code_seg};
    steps1_reg <= in_steps;
  end

  // stage 2: partial products, frequency chunk i by aiding chunk j
  wire signed [16:0] kaid_low = {1'b0, kaid[15:0]};
  wire signed [16:0] kaid_high = {1'b0, kaid[31:16]};
  wire signed [16:0] freq_chunk0 = {1'b0, freq1_reg[15:0]};
  wire signed [16:0] freq_chunk1 = {1'b0, freq1_reg[31:16]};
  wire signed [16:0] freq_chunk2 = {1'b0, freq1_reg[47:32]};
  wire signed [16:0] freq_chunk3 = {freq1_reg[63], freq1_reg[63:48]};

  reg signed [33:0] part00_reg;
  reg signed [33:0] part10_reg;
  reg signed [33:0] part20_reg;
  reg signed [31:0] part30_reg;
  reg signed [33:0] part01_reg;
  reg signed [33:0] part11_reg;
  reg signed [33:0] part21_reg;
  reg signed [31:0] part31_reg;
  reg [GW-1:0] base2_reg;
  reg [12:0] steps2_reg;

  always @(posedge clk) begin
    part00_reg <= freq_chunk0 * kaid_low;
    part10_reg <= freq_chunk1 * kaid_low;
    part20_reg <= freq_chunk2 * kaid_low;
    part30_reg <= freq_chunk3 * kaid_low;
    part01_reg <= freq_chunk0 * kaid_high;
    part11_reg <= freq_chunk1 * kaid_high;
    part21_reg <= freq_chunk2 * kaid_high;
    part31_reg <= freq_chunk3 * kaid_high;
    base2_reg  <= base1_reg;
    steps2_reg <= steps1_reg;
  end

  // stage 3: F times each aiding half, modulo 2^80 where it fits
  function automatic [79:0] row_sum;
    input [33:0] p0;
    input [33:0] p1;
    input [33:0] p2;
    input [31:0] p3;
    row_sum = {{46{p0[33]}}, p0} + {{30{p1[33]}}, p1, 16'd0} + {{14{p2[33]}}, p2, 32'd0} +
        {p3, 48'd0};
  endfunction

  reg [  79:0] row_low3_reg;
  reg [  79:0] row_high3_reg;
  reg [GW-1:0] base3_reg;
  reg [  12:0] steps3_reg;

  always @(posedge clk) begin
    row_low3_reg  <= row_sum(part00_reg, part10_reg, part20_reg, part30_reg);
    row_high3_reg <= row_sum(part01_reg, part11_reg, part21_reg, part31_reg);
    base3_reg     <= base2_reg;
    steps3_reg    <= steps2_reg;
  end

  // stage 4: the product's bits 95:62; the low bits only carry into them
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  95:0] product3 = {{16{row_low3_reg[79]}}, row_low3_reg} + {row_high3_reg, 16'd0};
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [  33:0] aided4_reg;
  reg  [GW-1:0] base4_reg;
  reg  [  12:0] steps4_reg;

  always @(posedge clk) begin
    aided4_reg <= product3[95:62];
    base4_reg  <= base3_reg;
    steps4_reg <= steps3_reg;
  end

  // stage 5: code rate
  reg [GW-1:0] rate5_reg;
  reg [  12:0] steps5_reg;

  always @(posedge clk) begin
    rate5_reg  <= base4_reg + {{(GW - 34) {aided4_reg[33]}}, aided4_reg};
    steps5_reg <= steps4_reg;
  end

  // stage 6: step products on the low seven and high six bits of the count,
  // each in two parts split at bit 20 of the rate
  reg [26:0] step_ll6_reg;
  reg [26:0] step_hl6_reg;
  reg [25:0] step_lh6_reg;
  reg [25:0] step_hh6_reg;

  always @(posedge clk) begin
    step_ll6_reg <= rate5_reg[19:0] * steps5_reg[6:0];
    step_hl6_reg <= rate5_reg[GW-1:20] * steps5_reg[6:0];
    step_lh6_reg <= rate5_reg[19:0] * steps5_reg[12:7];
    step_hh6_reg <= rate5_reg[GW-1:20] * steps5_reg[12:7];
  end

  // stage 7: the four parts, reduced by two carry-save steps
  reg [52:0] step7_reg;
  wire [127:0] step_a = save_carry(
      {37'd0, step_ll6_reg}, {17'd0, step_hl6_reg, 20'd0}, {31'd0, step_lh6_reg, 7'd0}
  );
  wire [127:0] step_b = save_carry(step_a[63:0], step_a[127:64], {11'd0, step_hh6_reg, 27'd0});
  // The step stays below 2^53, so the top bits of the sum are not read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] step_sum = add_split(step_b[63:0], step_b[127:64], 1'b0);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    step7_reg <= step_sum[52:0];
  end

  assign out_valid = valid_reg[DEPTH-1];
  assign out_step  = step7_reg;
  assign out_tag   = tag_reg[DEPTH*TAG_W-1:(DEPTH-1)*TAG_W];

endmodule
