// Signed 32 x 32 multiplier, four pipeline stages
module cpg_loop_mult (
    input                clk,
    input  signed [31:0] a,
    input  signed [31:0] b,
    output signed [63:0] product
);

  // Each partial product reads its own copy of both operand halves, so that an
  // operand bit drives one multiplier array only. Synthesis joins registers
  // that hold equal or complementary values, so the copies carry keep.
  (* keep *) reg [15:0] high_a_reg;
  (* keep *) reg [15:0] high_b_reg;
  (* keep *) reg [15:0] cross_a_a_reg;
  (* keep *) reg [15:0] cross_a_b_reg;
  (* keep *) reg [15:0] cross_b_a_reg;
  (* keep *) reg [15:0] cross_b_b_reg;
  (* keep *) reg [15:0] low_a_reg;
  (* keep *) reg [15:0] low_b_reg;
  reg signed [31:0] high_reg;
  reg [31:0] cross_a_reg;
  reg [31:0] cross_b_reg;
  reg [31:0] low_reg;
  reg [16:0] fix_reg;
  reg signed [31:0] high_2_reg;
  reg [17:0] mid_2_reg;
  reg [15:0] low_2_reg;
  reg [16:0] fix_2_reg;
  reg signed [63:0] product_reg;

  // The cross products are taken unsigned. A negative upper half of one
  // operand then leaves the other operand's lower half, shifted up by 16, to
  // be taken off the high word, which the last stage does.
  wire signed [31:0] high_full = $signed(high_a_reg) * $signed(high_b_reg);
  wire [31:0] cross_a = cross_a_a_reg * cross_a_b_reg;
  wire [31:0] cross_b = cross_b_a_reg * cross_b_b_reg;
  wire [31:0] low_full = low_a_reg * low_b_reg;
  wire [16:0] fix = (cross_a_a_reg[15] ? {1'b0, cross_a_b_reg} : 17'd0) +
      (cross_b_b_reg[15] ? {1'b0, cross_b_a_reg} : 17'd0);

  // The cross products are added in two parts, so that no stage holds a sum
  // wider than 32 bits: bits 16 to 31 with their two carries, and the high
  // word with the upper parts of the cross products.
  wire [17:0] mid_sum = {2'b00, low_reg[31:16]} + {2'b00, cross_a_reg[15:0]} +
      {2'b00, cross_b_reg[15:0]};
  wire [31:0] high_sum = high_reg + {16'd0, cross_a_reg[31:16]} + {16'd0, cross_b_reg[31:16]};
  wire [31:0] high_final = high_2_reg + {30'd0, mid_2_reg[17:16]} - {15'd0, fix_2_reg};

  always @(posedge clk) begin
    high_a_reg    <= a[31:16];
    high_b_reg    <= b[31:16];
    cross_a_a_reg <= a[31:16];
    cross_a_b_reg <= b[15:0];
    cross_b_a_reg <= a[15:0];
    cross_b_b_reg <= b[31:16];
    low_a_reg     <= a[15:0];
    low_b_reg     <= b[15:0];

    high_reg      <= high_full;
    cross_a_reg   <= cross_a;
    cross_b_reg   <= cross_b;
    low_reg       <= low_full;
    fix_reg       <= fix;

    high_2_reg    <= high_sum;
    mid_2_reg     <= mid_sum;
    low_2_reg     <= low_reg[15:0];
    fix_2_reg     <= fix_reg;

    product_reg   <= {high_final, mid_2_reg[15:0], low_2_reg};
  end

  assign product = product_reg;

endmodule
