// Closed-form NCO jump over n samples of one piece.
//
// We take a full NCO state at sample m, its code rate G and code length L, and
// return the state at m + n for n up to 1024 with no block start or segment
// switch in between. The result equals n per-sample steps bit for bit as long
// as F stays inside its signed 64-bit range over the jump and the code wraps at
// most once. One jump enters per cycle and leaves five cycles later, and the
// fields the jump does not move pass through unchanged.
`include "cpg_defs.vh"

module cpg_gen_nco_jump #(
    parameter TAG_W = 1
) (
    input clk,
    input rst_n,

    input                        in_valid,
    input [`CPG_NCO_STATE_W-1:0] in_state,
    input [`CPG_CODE_RATE_W-1:0] in_code_rate,
    input [                13:0] in_code_len,
    input [                10:0] in_steps,
    input [           TAG_W-1:0] in_tag,

    output                        out_valid,
    output [`CPG_NCO_STATE_W-1:0] out_state,
    output                        out_wrap,
    output [           TAG_W-1:0] out_tag
);

  localparam SW = `CPG_NCO_STATE_W;
  localparam PW = `CPG_PHASE_W;
  localparam FW = `CPG_FREQ_W;
  localparam XW = `CPG_CHIP_W + `CPG_CODE_FRAC_W + 1;
  localparam HALF = PW / 2;

  // stage 0: inputs
  reg [              SW-1:0] state0_reg;
  reg [`CPG_CODE_RATE_W-1:0] rate0_reg;
  reg [                13:0] len0_reg;
  reg [                10:0] steps0_reg;

  // stage 1: sums, ramp and the products with n
  reg [              SW-1:0] state1_reg;
  reg [                13:0] len1_reg;
  reg [                10:0] steps1_reg;
  reg [              FW-1:0] freq1_reg;
  reg [                56:0] rate1_reg;
  reg [                18:0] ramp1_reg;
  reg [                62:0] rate_p_low1_reg;
  reg [                57:0] rate_p_high1_reg;
  reg [                62:0] rate_o_low1_reg;
  reg [                57:0] rate_o_high1_reg;
  reg [                45:0] code_low1_reg;
  reg [                44:0] code_high1_reg;

  // stage 2: phase products, new frequencies and code sum
  reg [              SW-1:0] state2_reg;
  reg [                13:0] len2_reg;
  reg [                70:0] freq_low2_reg;
  reg [                69:0] freq_high2_reg;
  reg [                64:0] ramp_a2_reg;
  reg [                64:0] ramp_b2_reg;
  reg [                62:0] ramp_c2_reg;
  reg [              XW-1:0] code2_reg;

  // stage 3: phase in carry-save form, low half added, code wrap
  reg [              SW-1:0] state3_reg;
  reg [            HALF-1:0] sum_high3_reg;
  reg [            HALF-1:0] carry_high3_reg;
  reg [              HALF:0] low3_reg;
  reg                        wrap3_reg;
  reg [              XW-2:0] code3_reg;

  // stage 4: high half of the phase, period count
  reg [              SW-1:0] state4_reg;
  reg                        wrap4_reg;

  reg [                 4:0] valid_reg;
  reg [         5*TAG_W-1:0] tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 5'd0;
    end else begin
      valid_reg <= {valid_reg[3:0], in_valid};
    end
  end

  always @(posedge clk) begin
    tag_reg <= {tag_reg[4*TAG_W-1:0], in_tag};
  end

  // stage 0
  always @(posedge clk) begin
    state0_reg <= in_state;
    rate0_reg  <= in_code_rate;
    len0_reg   <= in_code_len;
    steps0_reg <= in_steps;
  end

  // stage 1
  wire signed [FW-1:0] freq_p0 = state0_reg[`CPG_NCO_FREQ_P];
  wire signed [FW-1:0] freq_o0 = state0_reg[`CPG_NCO_FREQ_O];
  // The rates' low bits lie below the frequency LSB and drop out in the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [  63:0] rate_p0 = state0_reg[`CPG_NCO_RATE_P];
  wire        [  63:0] rate_o0 = state0_reg[`CPG_NCO_RATE_O];
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [  55:0] step_p0 = rate_p0[63:`CPG_RATE_SHIFT];
  wire signed [  55:0] step_o0 = rate_o0[63:`CPG_RATE_SHIFT];
  wire signed [   6:0] n_low0 = {1'b0, steps0_reg[5:0]};
  wire signed [   5:0] n_high0 = {1'b0, steps0_reg[10:6]};
  wire        [  10:0] steps_less0 = steps0_reg - 1'b1;

  // n(n - 1) is even and below 2^20, so bits 21, 20 and 0 are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [  21:0] pairs0 = {11'd0, steps0_reg} * {11'd0, steps_less0};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    state1_reg       <= state0_reg;
    len1_reg         <= len0_reg;
    steps1_reg       <= steps0_reg;
    freq1_reg        <= freq_p0 + freq_o0;
    rate1_reg        <= {step_p0[55], step_p0} + {step_o0[55], step_o0};
    ramp1_reg        <= pairs0[19:1];
    rate_p_low1_reg  <= step_p0 * n_low0;
    rate_p_high1_reg <= step_p0 * n_high0;
    rate_o_low1_reg  <= step_o0 * n_low0;
    rate_o_high1_reg <= step_o0 * n_high0;
    code_low1_reg    <= rate0_reg * steps0_reg[5:0];
    code_high1_reg   <= rate0_reg * steps0_reg[10:6];
  end

  // stage 2
  wire signed [FW-1:0] freq1 = freq1_reg;
  wire signed [56:0] rate1 = rate1_reg;
  wire signed [6:0] n_low1 = {1'b0, steps1_reg[5:0]};
  wire signed [5:0] n_high1 = {1'b0, steps1_reg[10:6]};
  wire signed [7:0] ramp_a1 = {1'b0, ramp1_reg[6:0]};
  wire signed [7:0] ramp_b1 = {1'b0, ramp1_reg[13:7]};
  wire signed [5:0] ramp_c1 = {1'b0, ramp1_reg[18:14]};
  wire [FW-1:0] freq_p1 = state1_reg[`CPG_NCO_FREQ_P];
  wire [FW-1:0] freq_o1 = state1_reg[`CPG_NCO_FREQ_O];
  wire        [FW-1:0] freq_p2 = freq_p1 + {rate_p_low1_reg[62], rate_p_low1_reg} + {rate_p_high1_reg, 6'd0};
  wire        [FW-1:0] freq_o2 = freq_o1 + {rate_o_low1_reg[62], rate_o_low1_reg} + {rate_o_high1_reg, 6'd0};
  wire [XW-1:0] code1 = {1'b0, state1_reg[`CPG_NCO_CODE_CHIP], state1_reg[`CPG_NCO_CODE_FRAC]};

  always @(posedge clk) begin
    state2_reg                  <= state1_reg;
    state2_reg[`CPG_NCO_FREQ_P] <= freq_p2;
    state2_reg[`CPG_NCO_FREQ_O] <= freq_o2;
    len2_reg                    <= len1_reg;
    freq_low2_reg               <= freq1 * n_low1;
    freq_high2_reg              <= freq1 * n_high1;
    ramp_a2_reg                 <= rate1 * ramp_a1;
    ramp_b2_reg                 <= rate1 * ramp_b1;
    ramp_c2_reg                 <= rate1 * ramp_c1;
    code2_reg                   <= code1 + {8'd0, code_low1_reg} + {3'd0, code_high1_reg, 6'd0};
  end

  // stage 3: P + n*F + n(n-1)/2*r as six terms, reduced to two. Carries out
  // of the top bit drop, as the phase wraps at 96 bits.
  function [PW-2:0] majority;
    input [PW-2:0] a;
    input [PW-2:0] b;
    input [PW-2:0] c;
    majority = (a & b) | (a & c) | (b & c);
  endfunction

  wire [PW-1:0] term_phase = state2_reg[`CPG_NCO_PHASE];
  wire [PW-1:0] term_f_low = {{(PW - 71) {freq_low2_reg[70]}}, freq_low2_reg};
  wire [PW-1:0] term_f_high = {{(PW - 76) {freq_high2_reg[69]}}, freq_high2_reg, 6'd0};
  wire [PW-1:0] term_r_a = {{(PW - 65) {ramp_a2_reg[64]}}, ramp_a2_reg};
  wire [PW-1:0] term_r_b = {{(PW - 72) {ramp_b2_reg[64]}}, ramp_b2_reg, 7'd0};
  wire [PW-1:0] term_r_c = {{(PW - 77) {ramp_c2_reg[62]}}, ramp_c2_reg, 14'd0};

  wire [PW-1:0] csa_s1 = term_phase ^ term_f_low ^ term_f_high;
  wire [PW-2:0] csa_m1 = majority(term_phase[PW-2:0], term_f_low[PW-2:0], term_f_high[PW-2:0]);
  wire [PW-1:0] csa_c1 = {csa_m1, 1'b0};
  wire [PW-1:0] csa_s2 = term_r_a ^ term_r_b ^ term_r_c;
  wire [PW-2:0] csa_m2 = majority(term_r_a[PW-2:0], term_r_b[PW-2:0], term_r_c[PW-2:0]);
  wire [PW-1:0] csa_c2 = {csa_m2, 1'b0};
  wire [PW-1:0] csa_s3 = csa_s1 ^ csa_c1 ^ csa_s2;
  wire [PW-2:0] csa_m3 = majority(csa_s1[PW-2:0], csa_c1[PW-2:0], csa_s2[PW-2:0]);
  wire [PW-1:0] csa_c3 = {csa_m3, 1'b0};
  wire [PW-1:0] csa_s4 = csa_s3 ^ csa_c3 ^ csa_c2;
  wire [PW-2:0] csa_m4 = majority(csa_s3[PW-2:0], csa_c3[PW-2:0], csa_c2[PW-2:0]);
  wire [PW-1:0] csa_c4 = {csa_m4, 1'b0};

  wire [  XW:0] code_less = {1'b0, code2_reg} - {1'b0, len2_reg, {`CPG_CODE_FRAC_W{1'b0}}};

  always @(posedge clk) begin
    state3_reg <= state2_reg;
    sum_high3_reg <= csa_s4[PW-1:HALF];
    carry_high3_reg <= csa_c4[PW-1:HALF];
    low3_reg <= {1'b0, csa_s4[HALF-1:0]} + {1'b0, csa_c4[HALF-1:0]};
    wrap3_reg <= !code_less[XW];
    code3_reg <= code_less[XW] ? code2_reg[XW-2:0] : code_less[XW-2:0];
  end

  // stage 4
  wire [HALF-1:0] high3 = sum_high3_reg + carry_high3_reg + {{(HALF - 1) {1'b0}}, low3_reg[HALF]};

  always @(posedge clk) begin
    state4_reg                       <= state3_reg;
    state4_reg[`CPG_NCO_PHASE]       <= {high3, low3_reg[HALF-1:0]};
    state4_reg[`CPG_NCO_CODE_FRAC]   <= code3_reg[`CPG_CODE_FRAC_W-1:0];
    state4_reg[`CPG_NCO_CODE_CHIP]   <= code3_reg[XW-2:`CPG_CODE_FRAC_W];
    state4_reg[`CPG_NCO_CODE_PERIOD] <= state3_reg[`CPG_NCO_CODE_PERIOD] + {31'd0, wrap3_reg};
    wrap4_reg                        <= wrap3_reg;
  end

  assign out_valid = valid_reg[4];
  assign out_state = state4_reg;
  assign out_wrap  = wrap4_reg;
  assign out_tag   = tag_reg[5*TAG_W-1:4*TAG_W];

endmodule
