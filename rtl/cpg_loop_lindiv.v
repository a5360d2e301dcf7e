// Non-restoring division in linear CORDIC form, one quotient step per cycle
module cpg_loop_lindiv #(
    parameter Y_W   = 27,
    parameter Q_W   = 24,
    parameter FIRST = 1,
    parameter LAST  = 16
) (
    input            clk,
    input            rst_n,
    input            start,
    input  [Y_W-1:0] numerator,
    input  [Y_W-1:0] denominator,
    output           done,
    output [Q_W-1:0] quotient
);

  localparam STEPS = LAST - FIRST + 1;

  reg [Y_W-1:0] y_reg;
  reg [Y_W-1:0] step_reg;
  reg [Q_W-1:0] weight_reg;
  reg [Q_W-1:0] quotient_reg;
  reg [    5:0] count_reg;
  reg           busy_reg;
  reg           done_reg;

  // Control
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      done_reg  <= 1'b0;
      count_reg <= 6'd0;
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        busy_reg  <= 1'b1;
        count_reg <= 6'd0;
      end else if (busy_reg) begin
        count_reg <= count_reg + 6'd1;
        if (count_reg == STEPS - 1) begin
          busy_reg <= 1'b0;
          done_reg <= 1'b1;
        end
      end
    end
  end

  // The step size halves each cycle, so no barrel shifter is needed
  always @(posedge clk) begin
    if (start) begin
      y_reg        <= numerator;
      step_reg     <= denominator >> FIRST;
      weight_reg   <= {{(Q_W - 1) {1'b0}}, 1'b1} << (LAST - FIRST);
      quotient_reg <= {Q_W{1'b0}};
    end else if (busy_reg) begin
      if (!y_reg[Y_W-1]) begin
        y_reg        <= y_reg - step_reg;
        quotient_reg <= quotient_reg + weight_reg;
      end else begin
        y_reg        <= y_reg + step_reg;
        quotient_reg <= quotient_reg - weight_reg;
      end
      step_reg   <= step_reg >> 1;
      weight_reg <= weight_reg >> 1;
    end
  end

  assign done     = done_reg;
  assign quotient = quotient_reg;

endmodule
