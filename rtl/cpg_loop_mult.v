// Signed 32 x 32 multiplier, four pipeline stages
module cpg_loop_mult (
    input                clk,
    input  signed [31:0] a,
    input  signed [31:0] b,
    output signed [63:0] product
);

  // Each operand half is held twice, once as it is and once inverted, and
  // each copy feeds one partial product. Synthesis merges registers that hold
  // equal values, so the second copy is stored inverted to keep the fan-out of
  // every operand bit to one multiplier array.
  reg [15:0] a_high_reg;
  reg [15:0] a_high_n_reg;
  reg [15:0] b_high_reg;
  reg [15:0] b_high_n_reg;
  reg [15:0] a_low_reg;
  reg [15:0] a_low_n_reg;
  reg [15:0] b_low_reg;
  reg [15:0] b_low_n_reg;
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
  wire signed [31:0] high_full = $signed(a_high_reg) * $signed(b_high_reg);
  wire [15:0] a_high_copy = ~a_high_n_reg;
  wire [15:0] b_high_copy = ~b_high_n_reg;
  wire [15:0] a_low_copy = ~a_low_n_reg;
  wire [15:0] b_low_copy = ~b_low_n_reg;
  wire [31:0] cross_a = a_high_copy * b_low_reg;
  wire [31:0] cross_b = a_low_reg * b_high_copy;
  wire [31:0] low_full = a_low_copy * b_low_copy;
  wire [16:0] fix = (a_high_copy[15] ? {1'b0, b_low_reg} : 17'd0) +
      (b_high_copy[15] ? {1'b0, a_low_reg} : 17'd0);

  // The cross products are added in two parts, so that no stage holds a sum
  // wider than 32 bits: bits 16 to 31 with their two carries, and the high
  // word with the upper parts of the cross products.
  wire [17:0] mid_sum = {2'b00, low_reg[31:16]} + {2'b00, cross_a_reg[15:0]} +
      {2'b00, cross_b_reg[15:0]};
  wire [31:0] high_sum = high_reg + {16'd0, cross_a_reg[31:16]} + {16'd0, cross_b_reg[31:16]};
  wire [31:0] high_final = high_2_reg + {30'd0, mid_2_reg[17:16]} - {15'd0, fix_2_reg};

  always @(posedge clk) begin
    a_high_reg   <= a[31:16];
    a_high_n_reg <= ~a[31:16];
    b_high_reg   <= b[31:16];
    b_high_n_reg <= ~b[31:16];
    a_low_reg    <= a[15:0];
    a_low_n_reg  <= ~a[15:0];
    b_low_reg    <= b[15:0];
    b_low_n_reg  <= ~b[15:0];

    high_reg     <= high_full;
    cross_a_reg  <= cross_a;
    cross_b_reg  <= cross_b;
    low_reg      <= low_full;
    fix_reg      <= fix;

    high_2_reg   <= high_sum;
    mid_2_reg    <= mid_sum;
    low_2_reg    <= low_reg[15:0];
    fix_2_reg    <= fix_reg;

    product_reg  <= {high_final, mid_2_reg[15:0], low_2_reg};
  end

  assign product = product_reg;

endmodule
