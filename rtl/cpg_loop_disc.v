// Discriminators of the integration stage. The taps are block-scaled, and the
// CORDIC gives the prompt angle and the early and late magnitudes, from which we
// form the phase, frequency and code errors. The linear phase error and the code
// error come from two dividers, and all three errors are held as filter inputs.
`include "cpg_loop_defs.vh"

module cpg_loop_disc (
    input clk,
    input rst_n,
    input busy,
    input [5:0] step,

    // this integration
    input [`CPG_LOOP_SUM_W-1:0] e_i,
    input [`CPG_LOOP_SUM_W-1:0] e_q,
    input [`CPG_LOOP_SUM_W-1:0] p_i,
    input [`CPG_LOOP_SUM_W-1:0] p_q,
    input [`CPG_LOOP_SUM_W-1:0] l_i,
    input [`CPG_LOOP_SUM_W-1:0] l_q,
    input                       wiped,
    input [`CPG_LOOP_LEN_W-1:0] length,
    input [               31:0] end_period,
    input                       gate_pll,
    input                       gate_fll,
    input                       gate_dll,

    // state before it
    input [`CPG_LOOP_SUM_W-1:0] amp_read,
    input [`CPG_LOOP_SUM_W-1:0] amp_old,
    input [`CPG_LOOP_ANGLE_W-1:0] theta_old,
    input prev_valid,
    input prev_wiped,
    input [31:0] prev_end,
    input phase_locked,

    // shared multiplier
    input  [23:0] amp_product,
    output [23:0] amp_scaled,

    // results
    output [`CPG_LOOP_ANGLE_W-1:0] theta_new,
    output [`CPG_LOOP_ANGLE_W-1:0] fe,
    output                         fe_valid,
    output                         four_quadrant,
    output [`CPG_LOOP_ANGLE_W-1:0] phi,
    output [  `CPG_LOOP_DLL_W-1:0] code,
    output [`CPG_LOOP_ANGLE_W-1:0] pk,
    output [`CPG_LOOP_ANGLE_W-1:0] fk,
    output [  `CPG_LOOP_DLL_W-1:0] dk
);

  localparam SW = `CPG_LOOP_SUM_W;
  localparam AW = `CPG_LOOP_ANGLE_W;

  // Schedule
  localparam [5:0] STEP_CORDIC = 6'd2;
  localparam [5:0] STEP_PHASE_DIV = 6'd8;
  localparam [5:0] STEP_ANGLE = 6'd19;

  // Scaling of the prompt, of early and late together, and of the (Q, aS) pair
  wire [24*2-1:0] scaled_p;
  wire [24*4-1:0] scaled_el;
  wire [24*2-1:0] scaled_s;

  cpg_loop_scale #(
      .COUNT(2),
      .IN_W (SW)
  ) u_scale_p (
      .clk   (clk),
      .values({p_q, p_i}),
      .scaled(scaled_p)
  );

  cpg_loop_scale #(
      .COUNT(4),
      .IN_W (SW)
  ) u_scale_el (
      .clk   (clk),
      .values({l_q, l_i, e_q, e_i}),
      .scaled(scaled_el)
  );

  cpg_loop_scale #(
      .COUNT(2),
      .IN_W (SW)
  ) u_scale_s (
      .clk   (clk),
      .values({amp_read, p_q}),
      .scaled(scaled_s)
  );

  // CORDIC
  wire cordic_done;
  wire [AW-1:0] theta;
  wire [23:0] magnitude_e;
  wire [23:0] magnitude_l;

  cpg_loop_cordic u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .start(busy && step == STEP_CORDIC),
      .vectors({
        scaled_el[95:72],
        scaled_el[71:48],
        scaled_el[47:24],
        scaled_el[23:0],
        scaled_p[47:24],
        scaled_p[23:0]
      }),
      .done(cordic_done),
      .theta(theta),
      .magnitude_early(magnitude_e),
      .magnitude_late(magnitude_l)
  );

  // Linear phase error, Q over 2 pi aS, when locked on a wiped signal. The
  // scaled aS goes to the multiplier at step 3 and 2 pi aS is back at step 7.
  wire linear = wiped && phase_locked && !amp_old[SW-1] && (amp_old != {SW{1'b0}});
  wire phase_div_done;
  wire [AW-1:0] phase_linear;
  reg [23:0] scaled_amp_reg;
  reg [23:0] scaled_q_reg;

  always @(posedge clk) begin
    if (busy && step == 6'd3) begin
      scaled_q_reg <= scaled_s[23:0];
    end
    if (busy && step == 6'd7) begin
      scaled_amp_reg <= amp_product;
    end
  end

  cpg_loop_lindiv #(
      .Y_W  (27),
      .Q_W  (AW),
      .FIRST(2),
      .LAST (24)
  ) u_phase_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (busy && step == STEP_PHASE_DIV),
      .numerator  ({{3{scaled_q_reg[23]}}, scaled_q_reg}),
      .denominator({3'd0, scaled_amp_reg}),
      .done       (phase_div_done),
      .quotient   (phase_linear)
  );

  // Angle, frequency and code discriminators
  wire [AW-1:0] theta_diff = theta - theta_old;
  wire adjacent = prev_valid && (end_period - prev_end == {27'd0, length});
  reg [AW-1:0] theta_reg;
  reg [AW-1:0] fe_reg;
  reg fe_valid_reg;
  reg [AW-1:0] phi_cordic_reg;
  wire [24:0] code_sum = {1'b0, magnitude_e} + {1'b0, magnitude_l};
  wire [24:0] code_diff = {1'b0, magnitude_e} - {1'b0, magnitude_l};
  reg code_zero_reg;
  wire code_div_done;
  wire [`CPG_LOOP_DLL_W-1:0] code_error;

  assign four_quadrant = wiped && prev_wiped;

  // Half-cycle fold: ((v + 2^22) mod 2^23) - 2^22
  function [AW-1:0] fold;
    input [22:0] value;
    reg [22:0] moved;
    begin
      moved = value + 23'h400000;
      fold  = {1'b0, moved} - 24'h400000;
    end
  endfunction

  always @(posedge clk) begin
    if (cordic_done) begin
      theta_reg <= theta;
      fe_valid_reg <= adjacent;
      fe_reg <= !adjacent ? {AW{1'b0}} : four_quadrant ? theta_diff : fold(theta_diff[22:0]);
      phi_cordic_reg <= wiped ? theta : fold(theta[22:0]);
      code_zero_reg <= (code_sum == 25'd0);
    end
  end

  // The start is flagged a step ahead, away from the divider's operand muxes
  reg code_div_start_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      code_div_start_reg <= 1'b0;
    end else begin
      code_div_start_reg <= busy && step == STEP_ANGLE - 6'd1;
    end
  end

  cpg_loop_lindiv #(
      .Y_W  (27),
      .Q_W  (`CPG_LOOP_DLL_W),
      .FIRST(1),
      .LAST (16)
  ) u_code_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (code_div_start_reg),
      .numerator  ({{2{code_diff[24]}}, code_diff}),
      .denominator({2'd0, code_sum}),
      .done       (code_div_done),
      .quotient   (code_error)
  );

  // Errors and filter inputs, taken as the dividers finish
  wire [AW-1:0] phi_now = linear ? phase_linear : phi_cordic_reg;
  wire [`CPG_LOOP_DLL_W-1:0] code_now = code_zero_reg ? {`CPG_LOOP_DLL_W{1'b0}} : code_error;
  reg [AW-1:0] phi_reg;
  reg [`CPG_LOOP_DLL_W-1:0] code_reg;
  reg [AW-1:0] pk_reg;
  reg [AW-1:0] fk_reg;
  reg [`CPG_LOOP_DLL_W-1:0] dk_reg;

  always @(posedge clk) begin
    if (phase_div_done) begin
      phi_reg <= phi_now;
      pk_reg  <= gate_pll ? phi_now : {AW{1'b0}};
      fk_reg  <= gate_fll ? fe_reg : {AW{1'b0}};
    end
    if (code_div_done) begin
      code_reg <= code_now;
      dk_reg   <= gate_dll ? code_now : {`CPG_LOOP_DLL_W{1'b0}};
    end
  end

  assign amp_scaled = scaled_s[47:24];
  assign theta_new = theta_reg;
  assign fe = fe_reg;
  assign fe_valid = fe_valid_reg;
  assign phi = phi_reg;
  assign code = code_reg;
  assign pk = pk_reg;
  assign fk = fk_reg;
  assign dk = dk_reg;

endmodule
