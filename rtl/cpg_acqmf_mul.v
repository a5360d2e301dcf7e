// Sequential multiplier, signed A by unsigned B, one bit of B per cycle.
//
// Used for the few products a search needs per event or per start, where a
// latency of 35 cycles costs nothing and a full array multiplier would be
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

  localparam CW = $clog2(B_W + 3);
  localparam [CW-1:0] STEPS = B_W + 2;
  localparam HW = A_W - 30;

  reg [CW-1:0] count_reg;
  reg done_reg;
  reg [A_W-1:0] a_reg;
  reg [HW-1:0] high_reg;
  reg [31:0] low_sum_reg;
  reg [1:0] pending_reg;
  reg [B_W-1:0] low_reg;

  // The partial product is held as an upper part, a lower part of 32 bits and
  // the carry out of the lower part, which waits at bit 31 for the next step.
  // The shift puts the upper part's low bit at bit 31 as well, so the carry
  // can reach 2. The two parts are added apart, which keeps each add to about
  // 34 bits. After the steps, one cycle adds the waiting carry into the lower
  // part and the next takes the carry out of it into the upper part, through
  // the addend register, so the upper part has one adder. The upper part has
  // two guard bits, so its sum never overflows.
  wire stepping = count_reg > {{(CW - 2) {1'b0}}, 2'd2};
  wire resolving = count_reg == {{(CW - 2) {1'b0}}, 2'd2};
  wire settling = count_reg == {{(CW - 1) {1'b0}}, 1'b1};
  reg [HW-1:0] addend_high_reg;
  reg [31:0] addend_low_reg;
  wire [HW-1:0] a_high = {{(HW - A_W + 32) {a_reg[A_W-1]}}, a_reg[A_W-1:32]};
  wire take_next = (count_reg > {{(CW - 2) {1'b0}}, 2'd3}) && low_reg[1];
  wire [33:0] sum_low = {2'b00, low_sum_reg} + {2'b00, addend_low_reg} + {1'b0, pending_reg, 31'd0};
  wire [HW-1:0] sum_high = high_reg + addend_high_reg;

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
        done_reg  <= settling;
      end
    end
  end

  // Shift-add, then the last carry
  always @(posedge clk) begin
    if (start) begin
      a_reg           <= a;
      high_reg        <= {HW{1'b0}};
      low_sum_reg     <= 32'd0;
      pending_reg     <= 2'd0;
      low_reg         <= b;
      // The addend of each step is chosen a step ahead, from the next bit of B
      addend_high_reg <= b[0] ? {{(HW - A_W + 32) {a[A_W-1]}}, a[A_W-1:32]} : {HW{1'b0}};
      addend_low_reg  <= b[0] ? a[31:0] : 32'd0;
    end else if (stepping) begin
      high_reg        <= {sum_high[HW-1], sum_high[HW-1:1]};
      low_sum_reg     <= {sum_high[0], sum_low[31:1]};
      pending_reg     <= sum_low[33:32];
      low_reg         <= {sum_low[0], low_reg[B_W-1:1]};
      addend_high_reg <= take_next ? a_high : {HW{1'b0}};
      addend_low_reg  <= take_next ? a_reg[31:0] : 32'd0;
    end else if (resolving) begin
      low_sum_reg     <= sum_low[31:0];
      pending_reg     <= 2'd0;
      addend_high_reg <= {{(HW - 2) {1'b0}}, sum_low[33:32]};
    end else if (settling) begin
      high_reg        <= sum_high;
      addend_high_reg <= {HW{1'b0}};
    end
  end

  assign done    = done_reg;
  assign product = {high_reg[A_W-33:0], low_sum_reg, low_reg};

endmodule
