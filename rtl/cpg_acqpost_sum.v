// Sum of two words and a small term in two registered halves, for operands
// that hold still for two cycles before the sum is read.
module cpg_acqpost_sum #(
    parameter WIDTH = 64,
    parameter LOW_W = 32
) (
    input              clk,
    input  [WIDTH-1:0] a,
    input  [WIDTH-1:0] b,
    input  [      1:0] c,
    output [WIDTH-1:0] sum
);

  localparam HIGH_W = WIDTH - LOW_W;

  reg [LOW_W-1:0] low_reg;
  reg [1:0] carry_reg;
  reg [HIGH_W-1:0] high_reg;

  // Two all-ones halves and c of 2 or 3 carry 2 out of the low half, so the
  // carry is two bits wide.
  wire [LOW_W+1:0] low_sum = {2'b00, a[LOW_W-1:0]} + {2'b00, b[LOW_W-1:0]} + {{LOW_W{1'b0}}, c};

  always @(posedge clk) begin
    low_reg   <= low_sum[LOW_W-1:0];
    carry_reg <= low_sum[LOW_W+1:LOW_W];
    high_reg  <= a[WIDTH-1:LOW_W] + b[WIDTH-1:LOW_W] + {{(HIGH_W - 2) {1'b0}}, carry_reg};
  end

  assign sum = {high_reg, low_reg};

endmodule
