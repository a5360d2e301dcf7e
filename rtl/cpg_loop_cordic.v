// Vectoring CORDIC on three vectors at once, one iteration per cycle. The
// prompt lane returns its angle in 2^-24 cycle, the early and late lanes their
// magnitudes with the CORDIC gain left in.
`include "cpg_loop_defs.vh"

module cpg_loop_cordic (
    input                             clk,
    input                             rst_n,
    input                             start,
    input  [`CPG_LOOP_CORDIC_W*6-1:0] vectors,
    output                            done,
    output [   `CPG_LOOP_ANGLE_W-1:0] theta,
    output [  `CPG_LOOP_CORDIC_W-1:0] magnitude_early,
    output [  `CPG_LOOP_CORDIC_W-1:0] magnitude_late
);

  localparam W = `CPG_LOOP_CORDIC_W;
  localparam AW = `CPG_LOOP_ANGLE_W;
  localparam [3:0] LAST_ITERATION = 4'd15;
  localparam [AW-1:0] HALF_CYCLE = 24'h800000;

  // Angle table, round(atan(2^-i) / (2 pi) * 2^24)
  function [AW-1:0] arctan;
    input [3:0] i;
    begin
      case (i)
        4'd0: arctan = 24'd2097152;
        4'd1: arctan = 24'd1238021;
        4'd2: arctan = 24'd654136;
        4'd3: arctan = 24'd332050;
        4'd4: arctan = 24'd166669;
        4'd5: arctan = 24'd83416;
        4'd6: arctan = 24'd41718;
        4'd7: arctan = 24'd20860;
        4'd8: arctan = 24'd10430;
        4'd9: arctan = 24'd5215;
        4'd10: arctan = 24'd2608;
        4'd11: arctan = 24'd1304;
        4'd12: arctan = 24'd652;
        4'd13: arctan = 24'd326;
        4'd14: arctan = 24'd163;
        default: arctan = 24'd81;
      endcase
    end
  endfunction

  reg     [ W-1:0] x_reg         [0:2];
  reg     [ W-1:0] y_reg         [0:2];
  reg     [AW-1:0] z_reg;
  reg     [   3:0] iteration_reg;
  reg              busy_reg;
  reg              done_reg;

  reg     [ W-1:0] x_next        [0:2];
  reg     [ W-1:0] y_next        [0:2];
  reg     [AW-1:0] z_next;
  reg     [ W-1:0] x_shift;
  reg     [ W-1:0] y_shift;
  integer          lane;

  // One iteration on every lane
  always @(*) begin
    for (lane = 0; lane < 3; lane = lane + 1) begin
      x_shift = $signed(x_reg[lane]) >>> iteration_reg;
      y_shift = $signed(y_reg[lane]) >>> iteration_reg;
      if (!y_reg[lane][W-1]) begin
        x_next[lane] = x_reg[lane] + y_shift;
        y_next[lane] = y_reg[lane] - x_shift;
      end else begin
        x_next[lane] = x_reg[lane] - y_shift;
        y_next[lane] = y_reg[lane] + x_shift;
      end
    end
    if (!y_reg[0][W-1]) begin
      z_next = z_reg + arctan(iteration_reg);
    end else begin
      z_next = z_reg - arctan(iteration_reg);
    end
  end

  // Control
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg      <= 1'b0;
      done_reg      <= 1'b0;
      iteration_reg <= 4'd0;
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        busy_reg      <= 1'b1;
        iteration_reg <= 4'd0;
      end else if (busy_reg) begin
        iteration_reg <= iteration_reg + 4'd1;
        if (iteration_reg == LAST_ITERATION) begin
          busy_reg <= 1'b0;
          done_reg <= 1'b1;
        end
      end
    end
  end

  // Start with the vector turned into the right half plane
  always @(posedge clk) begin
    for (lane = 0; lane < 3; lane = lane + 1) begin
      if (start) begin
        if (vectors[(2*lane)*W+W-1]) begin
          x_reg[lane] <= ~vectors[(2*lane)*W+:W] + 1'b1;
          y_reg[lane] <= ~vectors[(2*lane+1)*W+:W] + 1'b1;
        end else begin
          x_reg[lane] <= vectors[(2*lane)*W+:W];
          y_reg[lane] <= vectors[(2*lane+1)*W+:W];
        end
      end else if (busy_reg) begin
        x_reg[lane] <= x_next[lane];
        y_reg[lane] <= y_next[lane];
      end
    end
    if (start) begin
      z_reg <= vectors[W-1] ? HALF_CYCLE : {AW{1'b0}};
    end else if (busy_reg) begin
      z_reg <= z_next;
    end
  end

  assign done            = done_reg;
  assign theta           = z_reg;
  assign magnitude_early = x_reg[1];
  assign magnitude_late  = x_reg[2];

endmodule
