// Loop filters of the integration stage, on the one shared multiplier. The step
// counter picks the multiplier's operands: the squares for the powers early on,
// then each filter coefficient against its discriminator output. Every product
// is rounded and shifted into a term, and the terms are summed into the phase,
// frequency, rate and code corrections.
`include "cpg_defs.vh"
`include "cpg_loop_defs.vh"

module cpg_loop_filter (
    input clk,
    input busy,
    input [5:0] step,

    // coefficients, answered a step after each read
    input [31:0] cfg_read_data,

    // operands
    input [  `CPG_LOOP_SUM_W-1:0] p_i,
    input [  `CPG_LOOP_SUM_W-1:0] p_q,
    input [  `CPG_LOOP_SUM_W-1:0] n_i,
    input [  `CPG_LOOP_SUM_W-1:0] n_q,
    input [                 23:0] amp_scaled,
    input [  `CPG_LOOP_MAG_W-1:0] avg_q_new,
    input [                  7:0] pl_ratio,
    input [`CPG_LOOP_ANGLE_W-1:0] pk,
    input [`CPG_LOOP_ANGLE_W-1:0] fk,
    input [  `CPG_LOOP_DLL_W-1:0] dk,

    // terms held from the previous integration
    input [63:0] term_p_old,
    input [31:0] term_d_old,

    // results
    output [63:0] product,
    output [63:0] term_p,
    output [31:0] term_d,
    output [63:0] d_freq,
    output [`CPG_CORR_DRATE_W-1:0] d_rate,
    output [31:0] d_code
);

  localparam SW = `CPG_LOOP_SUM_W;
  localparam AW = `CPG_LOOP_ANGLE_W;

  // Schedule
  localparam [5:0] STEP_FILTER = 6'd33;
  localparam [5:0] STEP_TERM_P = 6'd39;

  // Coefficients
  reg [31:0] coef_reg     [0:6];
  reg [ 5:0] shift_reg_pp;
  reg [ 5:0] shift_reg_pi;
  reg [ 5:0] shift_reg_pr;
  reg [ 5:0] shift_reg_ff;
  reg [ 5:0] shift_reg_fr;
  reg [ 5:0] shift_reg_dp;
  reg [ 5:0] shift_reg_di;

  always @(posedge clk) begin
    if (busy) begin
      case (step)
        6'd2: coef_reg[0] <= cfg_read_data;
        6'd3: coef_reg[1] <= cfg_read_data;
        6'd4: coef_reg[2] <= cfg_read_data;
        6'd5: coef_reg[3] <= cfg_read_data;
        6'd6: coef_reg[4] <= cfg_read_data;
        6'd7: coef_reg[5] <= cfg_read_data;
        6'd8: coef_reg[6] <= cfg_read_data;
        6'd9: begin
          shift_reg_pp <= cfg_read_data[5:0];
          shift_reg_pi <= cfg_read_data[13:8];
          shift_reg_pr <= cfg_read_data[21:16];
        end
        6'd10: begin
          shift_reg_ff <= cfg_read_data[5:0];
          shift_reg_fr <= cfg_read_data[13:8];
          shift_reg_dp <= cfg_read_data[21:16];
          shift_reg_di <= cfg_read_data[29:24];
        end
        default: begin
        end
      endcase
    end
  end

  // Shared multiplier, operands chosen by step, product four steps later
  reg signed [31:0] mult_a;
  reg signed [31:0] mult_b;

  // Sums with the low 12 bits dropped, 29 bits sign-extended to 32
  wire [31:0] p_i_red = {{3{p_i[SW-1]}}, p_i[SW-1:12]};
  wire [31:0] p_q_red = {{3{p_q[SW-1]}}, p_q[SW-1:12]};
  wire [31:0] n_i_red = {{3{n_i[SW-1]}}, n_i[SW-1:12]};
  wire [31:0] n_q_red = {{3{n_q[SW-1]}}, n_q[SW-1:12]};

  always @(*) begin
    mult_a = 32'sd0;
    mult_b = 32'sd0;
    case (step)
      6'd0: begin
        mult_a = p_i_red[31:0];
        mult_b = p_i_red[31:0];
      end
      6'd1: begin
        mult_a = p_q_red[31:0];
        mult_b = p_q_red[31:0];
      end
      6'd2: begin
        mult_a = n_i_red[31:0];
        mult_b = n_i_red[31:0];
      end
      6'd3: begin
        mult_a = {{8{amp_scaled[23]}}, amp_scaled};
        mult_b = 32'sd205887;
      end
      6'd4: begin
        mult_a = n_q_red[31:0];
        mult_b = n_q_red[31:0];
      end
      6'd5: begin
        mult_a = {3'd0, avg_q_new};
        mult_b = {24'd0, pl_ratio};
      end
      STEP_FILTER: begin
        mult_a = coef_reg[0];
        mult_b = {{8{pk[AW-1]}}, pk};
      end
      STEP_FILTER + 6'd1: begin
        mult_a = coef_reg[1];
        mult_b = {{8{pk[AW-1]}}, pk};
      end
      STEP_FILTER + 6'd2: begin
        mult_a = coef_reg[2];
        mult_b = {{8{fk[AW-1]}}, fk};
      end
      STEP_FILTER + 6'd3: begin
        mult_a = coef_reg[3];
        mult_b = {{8{pk[AW-1]}}, pk};
      end
      STEP_FILTER + 6'd4: begin
        mult_a = coef_reg[4];
        mult_b = {{8{fk[AW-1]}}, fk};
      end
      STEP_FILTER + 6'd5: begin
        mult_a = coef_reg[5];
        mult_b = {{14{dk[`CPG_LOOP_DLL_W-1]}}, dk};
      end
      STEP_FILTER + 6'd6: begin
        mult_a = coef_reg[6];
        mult_b = {{14{dk[`CPG_LOOP_DLL_W-1]}}, dk};
      end
      default: begin
      end
    endcase
  end

  cpg_loop_mult u_mult (
      .clk    (clk),
      .a      (mult_a),
      .b      (mult_b),
      .product(product)
  );

  // Terms: rounded and shifted two steps after each product
  reg [ 5:0] shift_now_reg;
  reg [ 5:0] shift_reg;
  reg [31:0] rounded_low_reg;
  reg [31:0] rounded_high_reg;
  reg        rounded_carry_reg;
  reg [63:0] term_reg;

  reg [ 5:0] shift_ahead;
  reg [63:0] half_reg;

  // The shift of each step is chosen one step ahead, together with its
  // rounding half, so the rounding is a plain add behind the product. The
  // step counter holds only at 0, 1 and past the last step, where the table
  // gives shift_reg_di on both sides.
  always @(*) begin
    case (step)
      STEP_FILTER + 6'd3: shift_ahead = shift_reg_pp;
      STEP_FILTER + 6'd4: shift_ahead = shift_reg_pi;
      STEP_FILTER + 6'd5: shift_ahead = shift_reg_ff;
      STEP_FILTER + 6'd6: shift_ahead = shift_reg_pr;
      STEP_FILTER + 6'd7: shift_ahead = shift_reg_fr;
      STEP_FILTER + 6'd8: shift_ahead = shift_reg_dp;
      default: shift_ahead = shift_reg_di;
    endcase
  end

  // The rounding add is split at bit 32, and the upper half takes the carry
  // as the term is shifted
  wire [32:0] rounded_low = {1'b0, product[31:0]} + {1'b0, half_reg[31:0]};
  wire [63:0] rounded = {rounded_high_reg + {31'd0, rounded_carry_reg}, rounded_low_reg};

  always @(posedge clk) begin
    shift_now_reg     <= shift_ahead;
    half_reg          <= (shift_ahead == 6'd0) ? 64'd0 : (64'd1 << (shift_ahead - 6'd1));
    shift_reg         <= shift_now_reg;
    rounded_low_reg   <= rounded_low[31:0];
    rounded_carry_reg <= rounded_low[32];
    rounded_high_reg  <= product[63:32] + half_reg[63:32];
    term_reg          <= $signed(rounded) >>> shift_reg;
  end

  // Sums of terms
  reg [63:0] term_p_reg;
  reg [31:0] term_d_reg;
  reg [63:0] d_freq_reg;
  reg [63:0] d_rate_reg;
  reg [31:0] d_code_reg;
  reg        freq_carry_reg;
  reg        rate_carry_reg;

  // The 64-bit sums run in 32-bit halves. The carry out of a lower half joins
  // the upper half one step later, so each sum is complete a step after its
  // last term.
  // The first term of dF and of dD subtracts the held one, and the step that
  // ends dF adds its last carry alone. These steps are flagged a step ahead,
  // so that each sum has one adder and no step compare in front of it.
  reg        freq_first_reg;
  reg        freq_last_reg;
  reg        code_first_reg;

  always @(posedge clk) begin
    freq_first_reg <= (step == STEP_TERM_P - 6'd1);
    freq_last_reg  <= (step == STEP_TERM_P + 6'd2);
    code_first_reg <= (step == STEP_TERM_P + 6'd4);
  end

  wire [63:0] freq_base = freq_first_reg ? ~term_p_old : d_freq_reg;
  wire [63:0] freq_term = freq_last_reg ? 64'd0 : term_reg;
  wire freq_carry = freq_carry_reg && !freq_first_reg;
  wire [32:0] freq_low = {1'b0, freq_base[31:0]} + {1'b0, freq_term[31:0]} +
      {32'd0, freq_first_reg};
  wire [31:0] freq_high = freq_base[63:32] + freq_term[63:32] + {31'd0, freq_carry};
  wire [32:0] rate_low = {1'b0, d_rate_reg[31:0]} + {1'b0, term_reg[31:0]};
  wire [31:0] code_base = code_first_reg ? ~term_d_old : d_code_reg;
  wire [31:0] d_code_next = code_base + term_reg[31:0] + {31'd0, code_first_reg};

  always @(posedge clk) begin
    if (busy) begin
      case (step)
        STEP_TERM_P, STEP_TERM_P + 6'd1, STEP_TERM_P + 6'd2: begin
          if (step == STEP_TERM_P) begin
            term_p_reg <= term_reg;
          end
          d_freq_reg[31:0]  <= freq_low[31:0];
          d_freq_reg[63:32] <= freq_high;
          freq_carry_reg    <= freq_low[32];
        end
        STEP_TERM_P + 6'd3: begin
          d_freq_reg[63:32] <= freq_high;
          d_rate_reg        <= term_reg;
        end
        STEP_TERM_P + 6'd4: begin
          d_rate_reg[31:0]  <= rate_low[31:0];
          d_rate_reg[63:32] <= d_rate_reg[63:32] + term_reg[63:32];
          rate_carry_reg    <= rate_low[32];
        end
        STEP_TERM_P + 6'd5: begin
          d_rate_reg[63:32] <= d_rate_reg[63:32] + {31'd0, rate_carry_reg};
          term_d_reg <= term_reg[31:0];
          d_code_reg <= d_code_next;
        end
        STEP_TERM_P + 6'd6: d_code_reg <= d_code_next;
        default: begin
        end
      endcase
    end
  end

  assign term_p = term_p_reg;
  assign term_d = term_d_reg;
  assign d_freq = d_freq_reg;
  assign d_rate = d_rate_reg[`CPG_CORR_DRATE_W-1:0];
  assign d_code = d_code_reg;

endmodule
