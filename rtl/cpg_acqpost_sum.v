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
  reg carry_reg;
  reg [HIGH_W-1:0] high_reg;

  wire [LOW_W:0] low_sum = {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]} + {{(LOW_W - 1) {1'b0}}, c};

  always @(posedge clk) begin
    low_reg   <= low_sum[LOW_W-1:0];
    carry_reg <= low_sum[LOW_W];
    high_reg  <= a[WIDTH-1:LOW_W] + b[WIDTH-1:LOW_W] + {{(HIGH_W - 1) {1'b0}}, carry_reg};
  end

  assign sum = {high_reg, low_reg};

endmodule
