// Signed 32 x 32 multiplier, four pipeline stages
module cpg_loop_mult (
    input                clk,
    input  signed [31:0] a,
    input  signed [31:0] b,
    output signed [63:0] product
);

  reg signed [31:0] a_reg;
  reg signed [31:0] b_reg;
  reg signed [31:0] high_reg;
  reg signed [33:0] cross_a_reg;
  reg signed [33:0] cross_b_reg;
  reg [31:0] low_reg;
  reg signed [31:0] high_2_reg;
  reg [17:0] mid_2_reg;
  reg [15:0] low_2_reg;
  reg signed [63:0] product_reg;

  wire signed [16:0] a_high = {a_reg[31], a_reg[31:16]};
  wire signed [16:0] b_high = {b_reg[31], b_reg[31:16]};
  wire signed [16:0] a_low = {1'b0, a_reg[15:0]};
  wire signed [16:0] b_low = {1'b0, b_reg[15:0]};
  wire signed [31:0] high_full = $signed(a_reg[31:16]) * $signed(b_reg[31:16]);
  wire signed [33:0] cross_a = a_high * b_low;
  wire signed [33:0] cross_b = a_low * b_high;
  wire [31:0] low_full = a_reg[15:0] * b_reg[15:0];

  // The cross products are added in two parts, so that no stage holds a sum
  // wider than 32 bits: bits 16 to 31 with their two carries, and the high
  // word with the upper parts of the cross products.
  wire signed [31:0] cross_a_high = {{14{cross_a_reg[33]}}, cross_a_reg[33:16]};
  wire signed [31:0] cross_b_high = {{14{cross_b_reg[33]}}, cross_b_reg[33:16]};
  wire [17:0] mid_sum = {2'b00, low_reg[31:16]} + {2'b00, cross_a_reg[15:0]} +
      {2'b00, cross_b_reg[15:0]};

  always @(posedge clk) begin
    a_reg       <= a;
    b_reg       <= b;

    high_reg    <= high_full;
    cross_a_reg <= cross_a;
    cross_b_reg <= cross_b;
    low_reg     <= low_full;

    high_2_reg  <= high_reg + cross_a_high + cross_b_high;
    mid_2_reg   <= mid_sum;
    low_2_reg   <= low_reg[15:0];

    product_reg <= {high_2_reg + {30'd0, mid_2_reg[17:16]}, mid_2_reg[15:0], low_2_reg};
  end

  assign product = product_reg;

endmodule
