// Limb-serial multiply-accumulate for the lane's block-start arithmetic.
//
// The 112-bit accumulator is kept as seven 16-bit limbs with four spare bits each, so
// an add touches every limb at once without carrying between them, and a 16x16
// product goes into two neighbouring limbs one cycle after it is formed. A normalize
// step moves one limb's spare bits into the next limb, and six steps in limb order
// leave an exact result modulo 2^112.
module cpg_corr_mac (
    input clk,

    input          op_load,
    input          op_add,
    input  [111:0] operand,
    input          carry_in,
    input          op_mul,
    input  [ 15:0] mul_a,
    input  [ 15:0] mul_b,
    input  [  2:0] mul_column,
    input          op_norm,
    input  [  2:0] norm_limb,
    output [111:0] result
);

  localparam LIMBS = 7;
  localparam LW = 16;
  localparam AW = 20;

  reg  [      AW-1:0] limb_reg          [0:LIMBS-1];
  reg  [    2*LW-1:0] product_reg;
  reg  [         2:0] product_col_reg;
  reg                 product_valid_reg;

  wire [LIMBS*LW-1:0] result_bits;

  // Product stage
  always @(posedge clk) begin
    product_valid_reg <= op_mul;
    product_reg       <= mul_a * mul_b;
    product_col_reg   <= mul_column;
  end

  // Limb update
  genvar limb;
  generate
    for (limb = 0; limb < LIMBS; limb = limb + 1) begin : g_limb
      wire [AW-1:0] base = op_load ? {AW{1'b0}} :
          ((op_norm && norm_limb == limb) ? {{(AW - LW) {1'b0}}, limb_reg[limb][LW-1:0]} :
          limb_reg[limb]);
      wire [AW-1:0] add_part = (op_load || op_add) ?
          {{(AW - LW) {1'b0}}, operand[limb*LW+:LW]} : {AW{1'b0}};
      wire [AW-1:0] carry_part = ((op_load || op_add) && limb == 0 && carry_in) ?
          {{(AW - 1) {1'b0}}, 1'b1} : {AW{1'b0}};
      wire [AW-1:0] low_part = (product_valid_reg && product_col_reg == limb) ?
          {{(AW - LW) {1'b0}}, product_reg[LW-1:0]} : {AW{1'b0}};
      wire [AW-1:0] high_part;
      wire [AW-1:0] norm_part;

      if (limb == 0) begin : g_first
        assign high_part = {AW{1'b0}};
        assign norm_part = {AW{1'b0}};
      end else begin : g_rest
        assign high_part = (product_valid_reg && product_col_reg == limb - 1) ?
            {{(AW - LW) {1'b0}}, product_reg[2*LW-1:LW]} : {AW{1'b0}};
        assign norm_part = (op_norm && norm_limb == limb - 1) ?
            {{LW{1'b0}}, limb_reg[limb-1][AW-1:LW]} : {AW{1'b0}};
      end

      always @(posedge clk) begin
        limb_reg[limb] <= base + add_part + carry_part + low_part + high_part + norm_part;
      end

      assign result_bits[limb*LW+:LW] = limb_reg[limb][LW-1:0];
    end
  endgenerate

  assign result = result_bits;

endmodule
