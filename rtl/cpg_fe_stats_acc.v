// Window sum split into a low and a high half.
//
// The low half takes the addend every cycle and registers its carry, and the
// high half adds that carry and the addend's upper bits one cycle later, so no
// add is wider than about half the sum. The whole sum is on sum_final in the
// cycle after the last addition, while the high half is still being written.
module cpg_fe_stats_acc #(
    parameter WIDTH  = 33,
    parameter LOW_W  = 16,
    parameter ADD_W  = 9,
    parameter SIGNED = 1
) (
    input clk,
    input rst_n,

    input             add_valid,
    input             add_first,
    input [ADD_W-1:0] addend,

    output [WIDTH-1:0] sum_final
);

  localparam HIGH_W = WIDTH - LOW_W;

  reg  [ LOW_W-1:0] low_reg;
  reg  [HIGH_W-1:0] high_reg;
  reg  [HIGH_W-1:0] high_addend_reg;
  reg               high_valid_reg;
  reg               high_first_reg;
  reg               carry_reg;

  wire              sign;
  wire [ WIDTH-1:0] extended;
  wire [ LOW_W-1:0] low_base;
  wire [   LOW_W:0] low_sum;
  wire [HIGH_W-1:0] high_base;
  wire [HIGH_W-1:0] high_next;

  assign sign     = (SIGNED != 0) & addend[ADD_W-1];
  assign extended = {{(WIDTH - ADD_W) {sign}}, addend};

  // low half
  assign low_base = add_first ? {LOW_W{1'b0}} : low_reg;
  assign low_sum  = {1'b0, low_base} + {1'b0, extended[LOW_W-1:0]};

  always @(posedge clk) begin
    if (add_valid) begin
      low_reg         <= low_sum[LOW_W-1:0];
      high_addend_reg <= extended[WIDTH-1:LOW_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      high_valid_reg <= 1'b0;
      high_first_reg <= 1'b0;
      carry_reg      <= 1'b0;
    end else begin
      high_valid_reg <= add_valid;
      high_first_reg <= add_valid & add_first;
      carry_reg      <= add_valid & low_sum[LOW_W];
    end
  end

  // high half, one cycle behind
  assign high_base = high_first_reg ? {HIGH_W{1'b0}} : high_reg;
  assign high_next = high_base + high_addend_reg + {{(HIGH_W - 1) {1'b0}}, carry_reg};

  always @(posedge clk) begin
    if (high_valid_reg) begin
      high_reg <= high_next;
    end
  end

  assign sum_final = {high_next, low_reg};

endmodule
