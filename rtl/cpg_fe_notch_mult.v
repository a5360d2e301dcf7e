// Complex multiplier of the notch stage, operands to sums in three cycles.
//
// The sign that a * b and a * conj(b) put on the products of b's imaginary
// part is taken into that operand when it is registered, and each product is
// formed as two partial products along b, so the sum stage is one plain add
// of five terms per part with no add or subtract choice on its path.
`include "cpg_fe_mit_defs.vh"

module cpg_fe_notch_mult (
    input clk,
    input rst_n,

    // a * b takes both operands, and a * conj(b) (in_conjugate) keeps the last b
    input                            in_valid,
    input                            in_conjugate,
    input [        `CPG_MIT_D_W-1:0] in_a_re,
    input [        `CPG_MIT_D_W-1:0] in_a_im,
    input [        `CPG_MIT_D_W-1:0] in_b_re,
    input [        `CPG_MIT_D_W-1:0] in_b_im,
    input [`CPG_MIT_NOTCH_SUM_W-1:0] in_round,

    output [`CPG_MIT_NOTCH_SUM_W-1:0] out_re,
    output [`CPG_MIT_NOTCH_SUM_W-1:0] out_im
);

  localparam DW = `CPG_MIT_D_W;
  localparam SW = `CPG_MIT_NOTCH_SUM_W;
  localparam LW = `CPG_MIT_NOTCH_SPLIT_W;
  localparam PW = DW + LW + 1;

  // operands
  reg signed  [   DW-1:0] a_re_reg;
  reg signed  [   DW-1:0] a_im_reg;
  reg signed  [   DW-1:0] b_re_reg;
  reg signed  [   DW-1:0] b_im_reg;
  reg signed  [     DW:0] b_im_for_re_reg;
  reg signed  [     DW:0] b_im_for_im_reg;
  reg         [   SW-1:0] round_reg;
  reg                     valid_reg;

  // partial products, each of an operand and one half of b
  reg signed  [   PW-1:0] real_real_low_reg;
  reg signed  [   PW-1:0] real_real_high_reg;
  reg signed  [   PW-1:0] imag_imag_low_reg;
  reg signed  [   PW-1:0] imag_imag_high_reg;
  reg signed  [   PW-1:0] real_imag_low_reg;
  reg signed  [   PW-1:0] real_imag_high_reg;
  reg signed  [   PW-1:0] imag_real_low_reg;
  reg signed  [   PW-1:0] imag_real_high_reg;
  reg         [   SW-1:0] round_2_reg;
  reg                     valid_2_reg;

  // sums
  reg         [   SW-1:0] re_reg;
  reg         [   SW-1:0] im_reg;

  wire signed [   DW-1:0] b_im_held;
  wire signed [     DW:0] b_im_plus;
  wire signed [     DW:0] b_im_minus;

  // halves of b: the low half unsigned, the high half with the sign
  wire signed [     LW:0] b_re_low = {1'b0, b_re_reg[LW-1:0]};
  wire signed [DW-LW-1:0] b_re_high = b_re_reg[DW-1:LW];
  wire signed [     LW:0] b_im_for_re_low = {1'b0, b_im_for_re_reg[LW-1:0]};
  wire signed [  DW-LW:0] b_im_for_re_high = b_im_for_re_reg[DW:LW];
  wire signed [     LW:0] b_im_for_im_low = {1'b0, b_im_for_im_reg[LW-1:0]};
  wire signed [  DW-LW:0] b_im_for_im_high = b_im_for_im_reg[DW:LW];

  // b's imaginary part with the sign of each product
  assign b_im_held  = in_conjugate ? b_im_reg : in_b_im;
  assign b_im_plus  = {b_im_held[DW-1], b_im_held};
  assign b_im_minus = -b_im_plus;

  always @(posedge clk) begin
    if (in_valid) begin
      a_re_reg        <= in_a_re;
      a_im_reg        <= in_a_im;
      round_reg       <= in_round;
      b_im_for_re_reg <= in_conjugate ? b_im_plus : b_im_minus;
      b_im_for_im_reg <= in_conjugate ? b_im_minus : b_im_plus;
      if (!in_conjugate) begin
        b_re_reg <= in_b_re;
        b_im_reg <= in_b_im;
      end
    end
  end

  // The sums hold until the next operation reaches them
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg   <= 1'b0;
      valid_2_reg <= 1'b0;
    end else begin
      valid_reg   <= in_valid;
      valid_2_reg <= valid_reg;
    end
  end

  // A full 24 x 25 product does not fit in one cycle, so each is split
  // along b and the halves meet in the sum stage.
  always @(posedge clk) begin
    if (valid_reg) begin
      real_real_low_reg  <= a_re_reg * b_re_low;
      real_real_high_reg <= a_re_reg * b_re_high;
      imag_imag_low_reg  <= a_im_reg * b_im_for_re_low;
      imag_imag_high_reg <= a_im_reg * b_im_for_re_high;
      real_imag_low_reg  <= a_re_reg * b_im_for_im_low;
      real_imag_high_reg <= a_re_reg * b_im_for_im_high;
      imag_real_low_reg  <= a_im_reg * b_re_low;
      imag_real_high_reg <= a_im_reg * b_re_high;
      round_2_reg        <= round_reg;
    end
  end

  // a conj(b) = (ar br + ai bi) + j (ai br - ar bi)
  wire signed [SW-1:0] real_real =
      {{(SW - PW) {real_real_low_reg[PW-1]}}, real_real_low_reg} +
      ({{(SW - PW) {real_real_high_reg[PW-1]}}, real_real_high_reg} <<< LW);
  wire signed [SW-1:0] imag_imag =
      {{(SW - PW) {imag_imag_low_reg[PW-1]}}, imag_imag_low_reg} +
      ({{(SW - PW) {imag_imag_high_reg[PW-1]}}, imag_imag_high_reg} <<< LW);
  wire signed [SW-1:0] real_imag =
      {{(SW - PW) {real_imag_low_reg[PW-1]}}, real_imag_low_reg} +
      ({{(SW - PW) {real_imag_high_reg[PW-1]}}, real_imag_high_reg} <<< LW);
  wire signed [SW-1:0] imag_real =
      {{(SW - PW) {imag_real_low_reg[PW-1]}}, imag_real_low_reg} +
      ({{(SW - PW) {imag_real_high_reg[PW-1]}}, imag_real_high_reg} <<< LW);

  always @(posedge clk) begin
    if (valid_2_reg) begin
      re_reg <= real_real + imag_imag + round_2_reg;
      im_reg <= imag_real + real_imag + round_2_reg;
    end
  end

  assign out_re = re_reg;
  assign out_im = im_reg;

endmodule
