// Sequential multiplier, signed A by unsigned B, one bit of B per cycle.
//
// Used for the few products a search needs per event or per start, where a
// latency of 33 cycles costs nothing and a full array multiplier would be
// wasted. The product is held until the next start.
module cpg_acqmf_mul #(
    parameter A_W = 64,
    parameter B_W = 32
) (
    input clk,
    input rst_n,

    input                start,
    input  [    A_W-1:0] a,
    input  [    B_W-1:0] b,
    output               done,
    output [A_W+B_W-1:0] product
);

  localparam CW = $clog2(B_W + 1);
  localparam [CW-1:0] STEPS = B_W;

  reg  [ CW-1:0] count_reg;
  reg            done_reg;
  reg  [A_W-1:0] a_reg;
  reg  [  A_W:0] high_reg;
  reg  [B_W-1:0] low_reg;

  wire [  A_W:0] addend = low_reg[0] ? {a_reg[A_W-1], a_reg} : {(A_W + 1) {1'b0}};
  wire [  A_W:0] sum = high_reg + addend;

  // step control
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {CW{1'b0}};
      done_reg  <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        count_reg <= STEPS;
      end else if (count_reg != {CW{1'b0}}) begin
        count_reg <= count_reg - 1'b1;
        done_reg  <= (count_reg == {{(CW - 1) {1'b0}}, 1'b1});
      end
    end
  end

  // Shift-add. The sum keeps one guard bit, so adding A to a partial product
  // of A's sign never overflows before the arithmetic shift.
  always @(posedge clk) begin
    if (start) begin
      a_reg    <= a;
      high_reg <= {(A_W + 1) {1'b0}};
      low_reg  <= b;
    end else if (count_reg != {CW{1'b0}}) begin
      high_reg <= {sum[A_W], sum[A_W:1]};
      low_reg  <= {sum[0], low_reg[B_W-1:1]};
    end
  end

  assign done    = done_reg;
  assign product = {high_reg[A_W-1:0], low_reg};

endmodule
