// Signed 32 x 32 multiplier, four pipeline stages
module cpg_loop_mult (
    input                clk,
    input  signed [31:0] a,
    input  signed [31:0] b,
    output signed [63:0] product
);

  reg signed  [31:0] a_reg;
  reg signed  [31:0] b_reg;
  reg signed  [31:0] high_reg;
  reg signed  [33:0] cross_a_reg;
  reg signed  [33:0] cross_b_reg;
  reg         [31:0] low_reg;
  reg signed  [31:0] high_2_reg;
  reg signed  [34:0] cross_reg;
  reg         [31:0] low_2_reg;
  reg signed  [63:0] product_reg;

  wire signed [16:0] a_high = {a_reg[31], a_reg[31:16]};
  wire signed [16:0] b_high = {b_reg[31], b_reg[31:16]};
  wire signed [16:0] a_low = {1'b0, a_reg[15:0]};
  wire signed [16:0] b_low = {1'b0, b_reg[15:0]};
  wire signed [31:0] high_full = $signed(a_reg[31:16]) * $signed(b_reg[31:16]);
  wire signed [33:0] cross_a = a_high * b_low;
  wire signed [33:0] cross_b = a_low * b_high;
  wire        [31:0] low_full = a_reg[15:0] * b_reg[15:0];

  always @(posedge clk) begin
    a_reg       <= a;
    b_reg       <= b;

    high_reg    <= high_full;
    cross_a_reg <= cross_a;
    cross_b_reg <= cross_b;
    low_reg     <= low_full;

    high_2_reg  <= high_reg;
    cross_reg   <= {cross_a_reg[33], cross_a_reg} + {cross_b_reg[33], cross_b_reg};
    low_2_reg   <= low_reg;

    product_reg <= {high_2_reg, low_2_reg} + ({{13{cross_reg[34]}}, cross_reg, 16'd0});
  end

  assign product = product_reg;

endmodule
