// Closed-form NCO jump over n samples of one piece.
//
// We take a full NCO state at sample m, its code rate G and code length L, and
// return the state at m + n for n up to 1024 with no block start or segment
// switch in between. The result equals n per-sample steps bit for bit as long
// as F stays inside its signed 64-bit range over the jump and the code wraps at
// most once. One jump enters per cycle and leaves six cycles later, and the
// fields the jump does not move pass through unchanged. Products are formed
// from slices of at most 20 bits, and no stage adds more than 33 bits.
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
  localparam CW = `CPG_CHIP_W;
  localparam DEPTH = 6;

  reg [DEPTH-1:0] valid_reg;
  reg [DEPTH*TAG_W-1:0] tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
    end else begin
      valid_reg <= {valid_reg[DEPTH-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    tag_reg <= {tag_reg[(DEPTH-1)*TAG_W-1:0], in_tag};
  end

  // Three words reduced to a save word and a carry word of the same sum, the
  // carry word in the upper half. The carry out of the top bit drops, as the
  // phase wraps at 96 bits.
  function automatic [2*PW-1:0] compress;
    input [PW-1:0] a;
    input [PW-1:0] b;
    input [PW-1:0] c;
    compress = {
      (a[PW-2:0] & b[PW-2:0]) | (a[PW-2:0] & c[PW-2:0]) | (b[PW-2:0] & c[PW-2:0]), 1'b0, a ^ b ^ c
    };
  endfunction

  // n times a 56-bit rate step, as two rows of 16-bit slices that do not
  // overlap, so that the rows add to the product modulo 2^64
  function automatic [2*FW-1:0] step_rows;
    input [55:0] step;
    input [10:0] n;
    reg [26:0] slice0;
    reg [26:0] slice1;
    reg [26:0] slice2;
    reg signed [15:0] slice3;
    begin
      slice0    = step[15:0] * n;
      slice1    = step[31:16] * n;
      slice2    = step[47:32] * n;
      slice3    = $signed(step[55:48]) * $signed({1'b0, n});
      step_rows = {slice3, 5'd0, slice1, 16'd0, 5'd0, slice2, 5'd0, slice0};
    end
  endfunction

  // A frequency and its two rows, as the low word of their sum with its
  // carry, and the high words of the save and carry words
  function automatic [96:0] freq_split;
    input [FW-1:0] freq;
    input [2*FW-1:0] rows;
    reg [FW-1:0] even;
    reg [FW-1:0] odd;
    reg [FW-1:0] save;
    reg [FW-1:0] carry;
    reg [  32:0] low;
    begin
      even = rows[FW-1:0];
      odd = rows[2*FW-1:FW];
      save = freq ^ even ^ odd;
      carry = {
        (freq[FW-2:0] & even[FW-2:0]) | (freq[FW-2:0] & odd[FW-2:0]) | (even[FW-2:0] & odd[FW-2:0]),
        1'b0
      };
      low = {1'b0, save[31:0]} + {1'b0, carry[31:0]};
      freq_split = {carry[63:32], save[63:32], low};
    end
  endfunction

  // stage 0: inputs, with the low words of F = F_p + F_o and r = r_p + r_o
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FW-1:0] in_freq_p = in_state[`CPG_NCO_FREQ_P];
  wire [FW-1:0] in_freq_o = in_state[`CPG_NCO_FREQ_O];
  wire [FW-1:0] in_rate_p = in_state[`CPG_NCO_RATE_P];
  wire [FW-1:0] in_rate_o = in_state[`CPG_NCO_RATE_O];
  /* verilator lint_on UNUSEDSIGNAL */

  reg [SW-1:0] state0_reg;
  reg [`CPG_CODE_RATE_W-1:0] rate0_reg;
  reg [13:0] len0_reg;
  reg [10:0] steps0_reg;
  reg [32:0] freq_low0_reg;
  reg [32:0] rate_sum_low0_reg;

  always @(posedge clk) begin
    state0_reg        <= in_state;
    rate0_reg         <= in_code_rate;
    len0_reg          <= in_code_len;
    steps0_reg        <= in_steps;
    freq_low0_reg     <= {1'b0, in_freq_p[31:0]} + {1'b0, in_freq_o[31:0]};
    rate_sum_low0_reg <= {1'b0, in_rate_p[39:8]} + {1'b0, in_rate_o[39:8]};
  end

  // stage 1: high words of F and r, the ramp n(n - 1)/2, and the products of
  // the rates and G with n

  // The rates' low bits lie below the frequency LSB and drop out in the shift,
  // and only the high words of F_p and F_o are added here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] rate_p0 = state0_reg[`CPG_NCO_RATE_P];
  wire [63:0] rate_o0 = state0_reg[`CPG_NCO_RATE_O];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [55:0] step_p0 = rate_p0[63:`CPG_RATE_SHIFT];
  wire [55:0] step_o0 = rate_o0[63:`CPG_RATE_SHIFT];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FW-1:0] freq_p0 = state0_reg[`CPG_NCO_FREQ_P];
  wire [FW-1:0] freq_o0 = state0_reg[`CPG_NCO_FREQ_O];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] freq_high0 = freq_p0[63:32] + freq_o0[63:32] + {31'd0, freq_low0_reg[32]};
  wire [24:0] rate_sum_high0 = {step_p0[55], step_p0[55:32]} + {step_o0[55], step_o0[55:32]} +
      {24'd0, rate_sum_low0_reg[32]};
  wire [10:0] steps_less0 = steps0_reg - 1'b1;
  // n(n - 1) is even and below 2^20, so bits 21, 20 and 0 are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [21:0] pairs0 = {11'd0, steps0_reg} * {11'd0, steps_less0};
  /* verilator lint_on UNUSEDSIGNAL */

  reg [SW-1:0] state1_reg;
  reg [13:0] len1_reg;
  reg [FW-1:0] freq1_reg;
  reg [56:0] rate_sum1_reg;
  reg [10:0] steps1_reg;
  reg [10:0] steps_copy1_reg;
  reg [18:0] ramp1_reg;
  reg [18:0] ramp_copy1_reg;
  reg [2*FW-1:0] step_p1_reg;
  reg [2*FW-1:0] step_o1_reg;
  reg [30:0] code_low1_reg;
  reg [30:0] code_high1_reg;

  always @(posedge clk) begin
    state1_reg     <= state0_reg;
    len1_reg       <= len0_reg;
    freq1_reg      <= {freq_high0, freq_low0_reg[31:0]};
    rate_sum1_reg  <= {rate_sum_high0, rate_sum_low0_reg[31:0]};
    steps1_reg     <= steps0_reg;
    ramp1_reg      <= pairs0[19:1];
    step_p1_reg    <= step_rows(step_p0, steps0_reg);
    step_o1_reg    <= step_rows(step_o0, steps0_reg);
    code_low1_reg  <= rate0_reg[19:0] * steps0_reg;
    code_high1_reg <= rate0_reg[39:20] * steps0_reg;
  end

  // Each of n and the ramp drives eight slice products. The upper slices take
  // a copy that loads only for a valid jump, which keeps synthesis from
  // merging it with the plain register, so every copy drives half the load.
  always @(posedge clk) begin
    if (valid_reg[0]) begin
      steps_copy1_reg <= steps0_reg;
      ramp_copy1_reg  <= pairs0[19:1];
    end
  end

  // stage 2: n * F in four slices of F, n(n - 1)/2 * r in four slices of r by
  // the two parts of the ramp, the new frequencies' low words and the code
  // sums
  wire signed [11:0] n_copy1 = {1'b0, steps_copy1_reg};
  wire signed [10:0] ramp_low_copy1 = {1'b0, ramp_copy1_reg[9:0]};
  wire signed [9:0] ramp_high_copy1 = {1'b0, ramp_copy1_reg[18:10]};
  wire [96:0] freq_p_split1 = freq_split(state1_reg[`CPG_NCO_FREQ_P], step_p1_reg);
  wire [96:0] freq_o_split1 = freq_split(state1_reg[`CPG_NCO_FREQ_O], step_o1_reg);
  wire [39:0] frac1 = state1_reg[`CPG_NCO_CODE_FRAC];
  wire [20:0] frac_low1 = {1'b0, frac1[19:0]} + {1'b0, code_low1_reg[19:0]};
  wire [21:0] frac_high1 = {2'd0, frac1[39:20]} + {11'd0, code_low1_reg[30:20]} +
      {2'd0, code_high1_reg[19:0]};

  reg [SW-1:0] state2_reg;
  reg [13:0] len2_reg;
  reg [26:0] freq_slice0_2_reg;
  reg [26:0] freq_slice1_2_reg;
  reg [26:0] freq_slice2_2_reg;
  reg [27:0] freq_slice3_2_reg;
  reg [25:0] ramp_low0_2_reg;
  reg [25:0] ramp_low1_2_reg;
  reg [25:0] ramp_low2_2_reg;
  reg [19:0] ramp_low3_2_reg;
  reg [24:0] ramp_high0_2_reg;
  reg [24:0] ramp_high1_2_reg;
  reg [24:0] ramp_high2_2_reg;
  reg [18:0] ramp_high3_2_reg;
  reg [96:0] freq_p2_reg;
  reg [96:0] freq_o2_reg;
  reg [20:0] frac_low2_reg;
  reg [21:0] frac_high2_reg;
  reg [CW:0] chip2_reg;

  always @(posedge clk) begin
    state2_reg        <= state1_reg;
    len2_reg          <= len1_reg;
    freq_slice0_2_reg <= freq1_reg[15:0] * steps1_reg;
    freq_slice1_2_reg <= freq1_reg[31:16] * steps1_reg;
    freq_slice2_2_reg <= freq1_reg[47:32] * steps_copy1_reg;
    freq_slice3_2_reg <= $signed(freq1_reg[63:48]) * n_copy1;
    ramp_low0_2_reg   <= rate_sum1_reg[15:0] * ramp1_reg[9:0];
    ramp_low1_2_reg   <= rate_sum1_reg[31:16] * ramp1_reg[9:0];
    ramp_low2_2_reg   <= rate_sum1_reg[47:32] * ramp_copy1_reg[9:0];
    ramp_low3_2_reg   <= $signed(rate_sum1_reg[56:48]) * ramp_low_copy1;
    ramp_high0_2_reg  <= rate_sum1_reg[15:0] * ramp1_reg[18:10];
    ramp_high1_2_reg  <= rate_sum1_reg[31:16] * ramp1_reg[18:10];
    ramp_high2_2_reg  <= rate_sum1_reg[47:32] * ramp_copy1_reg[18:10];
    ramp_high3_2_reg  <= $signed(rate_sum1_reg[56:48]) * ramp_high_copy1;
    freq_p2_reg       <= freq_p_split1;
    freq_o2_reg       <= freq_o_split1;
    frac_low2_reg     <= frac_low1;
    frac_high2_reg    <= frac_high1;
    chip2_reg         <= {1'b0, state1_reg[`CPG_NCO_CODE_CHIP]} + {4'd0, code_high1_reg[30:20]};
  end

  // stage 3: P + n*F + n(n - 1)/2*r as seven rows, each holding two slices
  // side by side, reduced to two and added one word per stage
  wire [PW-1:0] row_phase = state2_reg[`CPG_NCO_PHASE];
  wire [PW-1:0] row_freq_even = {37'd0, freq_slice2_2_reg, 5'd0, freq_slice0_2_reg};
  wire [PW-1:0] row_freq_odd = {
    {20{freq_slice3_2_reg[27]}}, freq_slice3_2_reg, 5'd0, freq_slice1_2_reg, 16'd0
  };
  wire [PW-1:0] row_ramp_low_even = {38'd0, ramp_low2_2_reg, 6'd0, ramp_low0_2_reg};
  wire [PW-1:0] row_ramp_low_odd = {
    {28{ramp_low3_2_reg[19]}}, ramp_low3_2_reg, 6'd0, ramp_low1_2_reg, 16'd0
  };
  wire [PW-1:0] row_ramp_high_even = {29'd0, ramp_high2_2_reg, 7'd0, ramp_high0_2_reg, 10'd0};
  wire [PW-1:0] row_ramp_high_odd = {
    {19{ramp_high3_2_reg[18]}}, ramp_high3_2_reg, 7'd0, ramp_high1_2_reg, 26'd0
  };

  wire [2*PW-1:0] level_a = compress(row_phase, row_freq_even, row_freq_odd);
  wire [2*PW-1:0] level_b = compress(row_ramp_low_even, row_ramp_low_odd, row_ramp_high_even);
  wire [2*PW-1:0] level_c = compress(level_a[PW-1:0], level_a[2*PW-1:PW], level_b[PW-1:0]);
  wire [2*PW-1:0] level_d = compress(level_c[PW-1:0], level_c[2*PW-1:PW], level_b[2*PW-1:PW]);
  wire [2*PW-1:0] level_e = compress(level_d[PW-1:0], level_d[2*PW-1:PW], row_ramp_high_odd);
  wire [PW-1:0] phase_save2 = level_e[PW-1:0];
  wire [PW-1:0] phase_carry2 = level_e[2*PW-1:PW];
  wire [32:0] phase_low2 = {1'b0, phase_save2[31:0]} + {1'b0, phase_carry2[31:0]};

  wire [31:0] freq_p_high2 = freq_p2_reg[64:33] + freq_p2_reg[96:65] + {31'd0, freq_p2_reg[32]};
  wire [31:0] freq_o_high2 = freq_o2_reg[64:33] + freq_o2_reg[96:65] + {31'd0, freq_o2_reg[32]};
  wire [21:0] frac_high_sum2 = frac_high2_reg + {21'd0, frac_low2_reg[20]};

  reg [SW-1:0] state3_reg;
  reg [13:0] len3_reg;
  reg [31:0] phase_low3_reg;
  reg phase_up3_reg;
  reg [PW-33:0] phase_save3_reg;
  reg [PW-33:0] phase_carry3_reg;
  reg [CW:0] chip3_reg;
  reg [1:0] chip_carry3_reg;

  always @(posedge clk) begin
    state3_reg                     <= state2_reg;
    state3_reg[`CPG_NCO_FREQ_P]    <= {freq_p_high2, freq_p2_reg[31:0]};
    state3_reg[`CPG_NCO_FREQ_O]    <= {freq_o_high2, freq_o2_reg[31:0]};
    state3_reg[`CPG_NCO_CODE_FRAC] <= {frac_high_sum2[19:0], frac_low2_reg[19:0]};
    len3_reg                       <= len2_reg;
    phase_low3_reg                 <= phase_low2[31:0];
    phase_up3_reg                  <= phase_low2[32];
    phase_save3_reg                <= phase_save2[PW-1:32];
    phase_carry3_reg               <= phase_carry2[PW-1:32];
    chip3_reg                      <= chip2_reg;
    chip_carry3_reg                <= frac_high_sum2[21:20];
  end

  // stage 4: middle word of the phase, code wrap
  wire [32:0] phase_middle3 = {1'b0, phase_save3_reg[31:0]} + {1'b0, phase_carry3_reg[31:0]} +
      {32'd0, phase_up3_reg};
  wire [CW:0] chip_sum3 = chip3_reg + {{(CW - 1) {1'b0}}, chip_carry3_reg};
  wire [CW+1:0] chip_less3 = {1'b0, chip_sum3} - {2'd0, len3_reg};
  wire wrap3 = !chip_less3[CW+1];

  reg [SW-1:0] state4_reg;
  reg [63:0] phase_low4_reg;
  reg phase_up4_reg;
  reg [31:0] phase_save4_reg;
  reg [31:0] phase_carry4_reg;
  reg wrap4_reg;

  always @(posedge clk) begin
    state4_reg                     <= state3_reg;
    state4_reg[`CPG_NCO_CODE_CHIP] <= wrap3 ? chip_less3[CW-1:0] : chip_sum3[CW-1:0];
    phase_low4_reg                 <= {phase_middle3[31:0], phase_low3_reg};
    phase_up4_reg                  <= phase_middle3[32];
    phase_save4_reg                <= phase_save3_reg[63:32];
    phase_carry4_reg               <= phase_carry3_reg[63:32];
    wrap4_reg                      <= wrap3;
  end

  // stage 5: high word of the phase, period count
  wire [31:0] phase_high4 = phase_save4_reg + phase_carry4_reg + {31'd0, phase_up4_reg};

  reg [SW-1:0] state5_reg;
  reg wrap5_reg;

  always @(posedge clk) begin
    state5_reg                       <= state4_reg;
    state5_reg[`CPG_NCO_PHASE]       <= {phase_high4, phase_low4_reg};
    state5_reg[`CPG_NCO_CODE_PERIOD] <= state4_reg[`CPG_NCO_CODE_PERIOD] + {31'd0, wrap4_reg};
    wrap5_reg                        <= wrap4_reg;
  end

  assign out_valid = valid_reg[DEPTH-1];
  assign out_state = state5_reg;
  assign out_wrap  = wrap5_reg;
  assign out_tag   = tag_reg[DEPTH*TAG_W-1:(DEPTH-1)*TAG_W];

endmodule
