// Iterative unsigned division by a small divisor, two quotient bits per cycle.
// The top dividend bit is divided as the operands are loaded, so the quotient
// is ready 17 cycles after the start.
module cpg_loop_divmod (
    input         clk,
    input         rst_n,
    input         start,
    input  [32:0] dividend,
    input  [ 4:0] divisor,
    output        done,
    output [32:0] quotient,
    output [ 4:0] remainder
);

  localparam STEPS = 16;

  reg  [32:0] bits_reg;
  reg  [ 4:0] divisor_reg;
  reg  [ 4:0] rem_reg;
  reg  [ 4:0] step_reg;
  reg         busy_reg;
  reg         done_reg;

  // The top bit alone reaches the divisor only when that is 1
  wire        take_0 = dividend[32] && (divisor == 5'd1);

  // Each partial remainder is below the divisor, so it fits in five bits
  wire [ 5:0] trial_1 = {rem_reg, bits_reg[32]};
  wire        take_1 = (trial_1 >= {1'b0, divisor_reg});
  wire [ 4:0] rem_1 = trial_1[4:0] - (take_1 ? divisor_reg : 5'd0);
  wire [ 5:0] trial_2 = {rem_1, bits_reg[31]};
  wire        take_2 = (trial_2 >= {1'b0, divisor_reg});
  wire [ 4:0] rem_2 = trial_2[4:0] - (take_2 ? divisor_reg : 5'd0);

  // Control
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      done_reg <= 1'b0;
      step_reg <= 5'd0;
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        busy_reg <= 1'b1;
        step_reg <= 5'd0;
      end else if (busy_reg) begin
        step_reg <= step_reg + 5'd1;
        if (step_reg == STEPS - 1) begin
          busy_reg <= 1'b0;
          done_reg <= 1'b1;
        end
      end
    end
  end

  // Datapath
  always @(posedge clk) begin
    if (start) begin
      bits_reg    <= {dividend[31:0], take_0};
      divisor_reg <= divisor;
      rem_reg     <= {4'd0, dividend[32] && !take_0};
    end else if (busy_reg) begin
      bits_reg <= {bits_reg[30:0], take_1, take_2};
      rem_reg  <= rem_2;
    end
  end

  assign done      = done_reg;
  assign quotient  = bits_reg;
  assign remainder = rem_reg;

endmodule
