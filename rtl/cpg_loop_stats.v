// Signal statistics of the integration stage. The prompt and noise powers are
// summed from the squares on the shared multiplier, the narrow-band averages of
// the prompt magnitudes and of aS move towards this integration's values, and
// the C/N0 estimator averages the powers and takes their logs.
`include "cpg_loop_defs.vh"

module cpg_loop_stats (
    input clk,
    input busy,
    input [5:0] step,

    // this integration
    input [`CPG_LOOP_SUM_W-1:0] p_i,
    input [`CPG_LOOP_SUM_W-1:0] p_q,
    input                       wiped,
    input [`CPG_LOOP_LEN_W-1:0] length,
    input [               15:0] cfg_read_data,
    input [               63:0] product,

    // state before it
    input                       stats_old,
    input [`CPG_LOOP_MAG_W-1:0] avg_i_old,
    input [`CPG_LOOP_MAG_W-1:0] avg_q_old,
    input [`CPG_LOOP_SUM_W-1:0] amp_old,
    input [`CPG_LOOP_POW_W-1:0] avg_p_old,
    input [`CPG_LOOP_POW_W-1:0] avg_n_old,

    // settings
    input [3:0] cn0_avg,
    input [3:0] amp_avg,
    input [3:0] lock_avg,

    // results
    output [`CPG_LOOP_MAG_W-1:0] avg_i_new,
    output [`CPG_LOOP_MAG_W-1:0] avg_q_new,
    output [`CPG_LOOP_SUM_W-1:0] avg_s_new,
    output [`CPG_LOOP_POW_W-1:0] avg_p_new,
    output [`CPG_LOOP_POW_W-1:0] avg_n_new,
    output [               38:0] ratio_q,
    output [`CPG_LOOP_CN0_W-1:0] cn0
);

  localparam SW = `CPG_LOOP_SUM_W;
  localparam MW = `CPG_LOOP_MAG_W;
  localparam PW = `CPG_LOOP_POW_W;
  localparam [5:0] STEP_CN0_FIRST = 6'd9;

  wire          at_step_0 = busy && step == 6'd0;

  // Powers of prompt and noise, each second square added in 32-bit halves, the
  // upper half one step after the lower
  reg  [PW-1:0] power_p_reg;
  reg  [PW-1:0] power_n_reg;
  reg  [  38:0] ratio_q_reg;
  reg  [  31:0] power_high_reg;
  reg           power_carry_reg;

  // The noise sum is flagged a step ahead, so that both sums share one adder
  // with no step compare in front of it. The flag selects 64 bits, so each
  // 32-bit half has its own copy, kept apart from synthesis merging.
  (* keep *)reg           power_noise_low_reg;
  (* keep *)reg           power_noise_high_reg;

  always @(posedge clk) begin
    power_noise_low_reg  <= (step == 6'd7);
    power_noise_high_reg <= (step == 6'd7);
  end

  wire [63:0] power_base = {
    power_noise_high_reg ? power_n_reg[63:32] : power_p_reg[63:32],
    power_noise_low_reg ? power_n_reg[31:0] : power_p_reg[31:0]
  };
  wire [32:0] power_low = {1'b0, power_base[31:0]} + {1'b0, product[31:0]};
  wire [31:0] power_high = power_base[63:32] + product[63:32];

  always @(posedge clk) begin
    if (busy) begin
      case (step)
        6'd4: power_p_reg <= product;
        6'd5: begin
          power_p_reg[31:0] <= power_low[31:0];
          power_carry_reg   <= power_low[32];
          power_high_reg    <= power_high;
        end
        6'd6: begin
          power_p_reg[63:32] <= power_high_reg + {31'd0, power_carry_reg};
          power_n_reg        <= product;
        end
        6'd8: begin
          power_n_reg[31:0] <= power_low[31:0];
          power_carry_reg   <= power_low[32];
          power_high_reg    <= power_high;
        end
        6'd9: begin
          power_n_reg[63:32] <= power_high_reg + {31'd0, power_carry_reg};
          ratio_q_reg        <= product[38:0];
        end
        default: begin
        end
      endcase
    end
  end

  // Narrow-band averages. The magnitudes and the input of aS are taken at step
  // 0. The average of aS runs in halves split at bit 21, with the difference
  // in steps 2 and 3 and the sum in steps 4 and 5.
  wire [MW-1:0] p_i_red = p_i[SW-1:12];
  wire [MW-1:0] p_q_red = p_q[SW-1:12];
  wire [MW-1:0] mag_i = p_i[SW-1] ? ~p_i_red[MW-1:0] + 1'b1 : p_i_red[MW-1:0];
  wire [MW-1:0] mag_q = p_q[SW-1] ? ~p_q_red[MW-1:0] + 1'b1 : p_q_red[MW-1:0];
  wire [SW-1:0] amp_input = (wiped || !p_i[SW-1]) ? p_i : ~p_i + 1'b1;
  reg [MW-1:0] mag_i_reg;
  reg [MW-1:0] mag_q_reg;
  reg [SW-1:0] amp_input_reg;
  wire [MW:0] diff_i = {1'b0, mag_i_reg} - {1'b0, avg_i_old};
  wire [MW:0] diff_q = {1'b0, mag_q_reg} - {1'b0, avg_q_old};
  reg [20:0] diff_s_low_reg;
  reg diff_s_carry_reg;
  reg avg_s_carry_reg;
  wire [21:0] diff_s_low = {1'b0, amp_input_reg[20:0]} + {1'b0, ~amp_old[20:0]} + 22'd1;
  wire [  20:0] diff_s_high = {amp_input_reg[SW-1], amp_input_reg[SW-1:21]} +
      ~{amp_old[SW-1], amp_old[SW-1:21]} + {20'd0, diff_s_carry_reg};
  wire [SW:0] diff_s = {diff_s_high, diff_s_low_reg};
  // A step towards the input never leaves the range of the average, so the
  // top bit of each step is dropped
  // verilator lint_off UNUSEDSIGNAL
  wire [MW:0] step_i = $signed(diff_i) >>> lock_avg;
  wire [MW:0] step_q = $signed(diff_q) >>> lock_avg;
  wire [SW:0] step_s = $signed(diff_s) >>> amp_avg;
  // verilator lint_on UNUSEDSIGNAL
  reg [MW-1:0] avg_i_new_reg;
  reg [MW-1:0] avg_q_new_reg;
  reg [SW-1:0] avg_s_new_reg;
  reg [MW-1:0] step_i_reg;
  reg [MW-1:0] step_q_reg;
  reg [SW-1:0] step_s_reg;
  wire [21:0] avg_s_low = {1'b0, amp_old[20:0]} + {1'b0, step_s_reg[20:0]};

  always @(posedge clk) begin
    if (at_step_0) begin
      mag_i_reg     <= mag_i;
      mag_q_reg     <= mag_q;
      amp_input_reg <= amp_input;
    end
    if (busy && step == 6'd2) begin
      step_i_reg       <= step_i[MW-1:0];
      step_q_reg       <= step_q[MW-1:0];
      diff_s_low_reg   <= diff_s_low[20:0];
      diff_s_carry_reg <= diff_s_low[21];
    end
    if (busy && step == 6'd3) begin
      avg_i_new_reg <= stats_old ? avg_i_old + step_i_reg : mag_i_reg;
      avg_q_new_reg <= stats_old ? avg_q_old + step_q_reg : mag_q_reg;
      step_s_reg    <= step_s[SW-1:0];
    end
    if (busy && step == 6'd4) begin
      if (stats_old) begin
        avg_s_new_reg[20:0] <= avg_s_low[20:0];
        avg_s_carry_reg     <= avg_s_low[21];
      end else begin
        avg_s_new_reg <= amp_input_reg;
      end
    end
    if (busy && step == 6'd5 && stats_old) begin
      avg_s_new_reg[SW-1:21] <= amp_old[SW-1:21] + step_s_reg[SW-1:21] + {19'd0, avg_s_carry_reg};
    end
  end

  // C/N0, with the channel's offset from the coefficient read of step 0
  reg [15:0] cn0_offset_reg;

  always @(posedge clk) begin
    if (busy && step == 6'd1) begin
      cn0_offset_reg <= cfg_read_data[15:0];
    end
  end

  cpg_loop_cn0 #(
      .FIRST_STEP(STEP_CN0_FIRST)
  ) u_cn0 (
      .clk       (clk),
      .busy      (busy),
      .step      (step),
      .first     (!stats_old),
      .power_p   (power_p_reg),
      .power_n   (power_n_reg),
      .avg_p_old (avg_p_old),
      .avg_n_old (avg_n_old),
      .length    (length),
      .cn0_offset(cn0_offset_reg),
      .cn0_avg   (cn0_avg),
      .avg_p_new (avg_p_new),
      .avg_n_new (avg_n_new),
      .cn0       (cn0)
  );

  assign avg_i_new = avg_i_new_reg;
  assign avg_q_new = avg_q_new_reg;
  assign avg_s_new = avg_s_new_reg;
  assign ratio_q   = ratio_q_reg;

endmodule
