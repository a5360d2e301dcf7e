// Integration stage. Each complete integration runs through a fixed schedule of
// 47 steps: scaling, a three-lane CORDIC, two linear divisions, the loop
// filters on one shared multiplier, the C/N0 log table and the lock detectors.
// The step counter alone decides what each operator works on, because every
// operator has a fixed latency. The result is a correction entry, a status word
// and the channel's new state.
`include "cpg_defs.vh"
`include "cpg_loop_defs.vh"

module cpg_loop_integ #(
    parameter NUM_CH = 24
) (
    input clk,
    input rst_n,

    // records from the intake
    input                        record_valid,
    output                       record_ready,
    input  [`CPG_LOOP_REC_W-1:0] record_data,

    // channel state
    input [            NUM_CH-1:0] active,
    input [ `CPG_RUN_W*NUM_CH-1:0] run,
    input [`CPG_MODE_W*NUM_CH-1:0] mode,
    input [            NUM_CH-1:0] fallback,
    input                          start_valid,
    input                          stop_valid,
    input [         `CPG_CH_W-1:0] command_channel,
    input                          time_break,

    // global settings
    input [ 3:0] cn0_avg,
    input [ 3:0] amp_avg,
    input [ 3:0] lock_avg,
    input [ 7:0] pl_ratio,
    input [ 7:0] lock_in,
    input [ 7:0] lock_out,
    input [23:0] fl_thresh,
    input [15:0] cl_thresh,
    input [ 7:0] mm_window,
    input [ 7:0] mm_thresh,

    // per-channel coefficient reads, answered the next cycle
    output                      cfg_read_valid,
    output [$clog2(NUM_CH)+3:0] cfg_read_addr,
    input  [              31:0] cfg_read_data,

    // results
    output                    corr_valid,
    output [   `CPG_CH_W-1:0] corr_channel,
    output [ `CPG_CORR_W-1:0] corr_data,
    output                    lstat_valid,
    output [   `CPG_CH_W-1:0] lstat_channel,
    output [`CPG_LSTAT_W-1:0] lstat_data,
    output                    done_valid,
    output [   `CPG_CH_W-1:0] done_channel,
    output                    mismatch_valid,
    output                    count_integration
);

  localparam CW = `CPG_CH_W;
  localparam SW = `CPG_LOOP_SUM_W;
  localparam AW = `CPG_LOOP_ANGLE_W;
  localparam MW = `CPG_LOOP_MAG_W;
  localparam PW = `CPG_LOOP_POW_W;
  localparam IDX_W = $clog2(NUM_CH);
  localparam [31:0] LAST_CH_WORD = NUM_CH - 1;
  localparam [IDX_W-1:0] LAST_INDEX = LAST_CH_WORD[IDX_W-1:0];
  localparam SPAN = 1 << IDX_W;
  localparam PAD = SPAN - NUM_CH;
  localparam LAST_STEP = 6'd46;

  // Schedule
  localparam [5:0] STEP_CORDIC = 6'd2;
  localparam [5:0] STEP_PHASE_DIV = 6'd8;
  localparam [5:0] STEP_CN0_FIRST = 6'd9;
  localparam [5:0] STEP_ANGLE = 6'd19;
  localparam [5:0] STEP_CHECKS = 6'd20;
  localparam [5:0] STEP_FILTER = 6'd33;
  localparam [5:0] STEP_TERM_P = 6'd39;

  reg busy_reg;
  reg [5:0] step_reg;
  reg killed_reg;

  // Record fields
  reg [`CPG_LOOP_REC_W-1:0] rec_reg;
  wire [SW-1:0] e_i = rec_reg[`CPG_LOOP_REC_E_I];
  wire [SW-1:0] e_q = rec_reg[`CPG_LOOP_REC_E_Q];
  wire [SW-1:0] p_i = rec_reg[`CPG_LOOP_REC_P_I];
  wire [SW-1:0] p_q = rec_reg[`CPG_LOOP_REC_P_Q];
  wire [SW-1:0] l_i = rec_reg[`CPG_LOOP_REC_L_I];
  wire [SW-1:0] l_q = rec_reg[`CPG_LOOP_REC_L_Q];
  wire [SW-1:0] n_i = rec_reg[`CPG_LOOP_REC_N_I];
  wire [SW-1:0] n_q = rec_reg[`CPG_LOOP_REC_N_Q];
  wire [CW-1:0] channel = rec_reg[`CPG_LOOP_REC_CHANNEL];
  wire [4:0] length = rec_reg[`CPG_LOOP_REC_LEN];
  wire [31:0] end_period = rec_reg[`CPG_LOOP_REC_END];
  wire wiped = rec_reg[`CPG_LOOP_REC_WIPED];

  wire [IDX_W-1:0] index = channel[IDX_W-1:0];

  // Channel inputs padded with zeros to every index, so that no read by index
  // passes their end
  wire [SPAN-1:0] active_by_index = {{PAD{1'b0}}, active};
  wire [`CPG_RUN_W*SPAN-1:0] run_by_index = {{(`CPG_RUN_W * PAD) {1'b0}}, run};
  wire [`CPG_MODE_W*SPAN-1:0] mode_by_index = {{(`CPG_MODE_W * PAD) {1'b0}}, mode};
  wire [SPAN-1:0] fallback_by_index = {{PAD{1'b0}}, fallback};
  wire          current = (channel < NUM_CH) && active_by_index[index] &&
      (run_by_index[index*`CPG_RUN_W+:`CPG_RUN_W] == rec_reg[`CPG_LOOP_REC_RUN]);
  wire hit = ((start_valid || stop_valid) && command_channel == channel) || time_break;

  // Sequencer
  assign record_ready = rst_n && !busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg   <= 1'b0;
      step_reg   <= 6'd0;
      killed_reg <= 1'b0;
    end else begin
      if (!busy_reg) begin
        if (record_valid) begin
          busy_reg   <= 1'b1;
          step_reg   <= 6'd0;
          killed_reg <= 1'b0;
        end
      end else begin
        step_reg <= step_reg + 6'd1;
        if (step_reg == 6'd0) begin
          if (!current || hit) begin
            busy_reg <= 1'b0;
          end
        end
        if (step_reg == LAST_STEP) begin
          busy_reg <= 1'b0;
        end
        if (hit) begin
          killed_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!busy_reg && record_valid) begin
      rec_reg <= record_data;
    end
  end

  wire                 at_step_0 = busy_reg && step_reg == 6'd0;
  wire                 finish = busy_reg && step_reg == LAST_STEP;

  // Fresh flags, set by START and reset
  reg     [NUM_CH-1:0] fresh_reg;
  reg                  fresh_used_reg;
  integer              c;

  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg <= {NUM_CH{1'b1}};
    end else begin
      for (c = 0; c < NUM_CH; c = c + 1) begin
        if (at_step_0 && current && channel == c[CW-1:0]) begin
          fresh_reg[c] <= 1'b0;
        end
        if (start_valid && command_channel == c[CW-1:0]) begin
          fresh_reg[c] <= 1'b1;
        end
      end
    end
  end

  // State RAM
  wire [`CPG_LOOP_GST_W-1:0] state_read;
  reg  [`CPG_LOOP_GST_W-1:0] old_reg;
  reg  [`CPG_LOOP_GST_W-1:0] state_new;
  wire                       write_state = finish && !killed_reg;

  cpg_ram_sp #(
      .WIDTH (`CPG_LOOP_GST_W),
      .DEPTH (NUM_CH),
      .ADDR_W(IDX_W)
  ) u_state (
      .clk  (clk),
      .en   ((at_step_0 && current) || write_state),
      .we   (write_state),
      .addr (index),
      .wdata(state_new),
      .rdata(state_read)
  );

  always @(posedge clk) begin
    if (at_step_0) begin
      fresh_used_reg <= (index <= LAST_INDEX) ? fresh_reg[index] : 1'b0;
    end
    if (busy_reg && step_reg == 6'd1) begin
      old_reg <= fresh_used_reg ? {`CPG_LOOP_GST_W{1'b0}} : state_read;
    end
  end

  // Only the scaling of aS needs the state at step 1, and it takes it straight
  // from the RAM, whose read data hold until the write at the last step
  wire [`CPG_LOOP_GST_W-1:0] old = old_reg;
  wire [SW-1:0] amp_read = fresh_used_reg ? {SW{1'b0}} : state_read[`CPG_LOOP_GST_AVG_S];
  wire [`CPG_LOOP_LOCK_CODE:0] locks_old = old[`CPG_LOOP_GST_LOCKS];
  wire stats_old = old[`CPG_LOOP_GST_STATS];

  // Mode, read once per integration
  reg [`CPG_MODE_W-1:0] mode_reg;

  always @(posedge clk) begin
    if (at_step_0) begin
      mode_reg <= mode_by_index[index*`CPG_MODE_W+:`CPG_MODE_W];
    end
  end

  wire pll_terms = (mode_reg == `CPG_MODE_FLL_PLL) || (mode_reg == `CPG_MODE_PLL);
  wire fll_terms = (mode_reg == `CPG_MODE_FLL) || (mode_reg == `CPG_MODE_FLL_PLL);
  wire loop_on = (mode_reg != `CPG_MODE_OFF);

  // Coefficients, one word per step from step 0
  reg [3:0] cfg_word;

  always @(*) begin
    case (step_reg)
      6'd0: cfg_word = `CPG_LOOP_CH_CN0_OFFSET;
      6'd1: cfg_word = `CPG_LOOP_CH_K_PP;
      6'd2: cfg_word = `CPG_LOOP_CH_K_PI;
      6'd3: cfg_word = `CPG_LOOP_CH_K_FF;
      6'd4: cfg_word = `CPG_LOOP_CH_K_PR;
      6'd5: cfg_word = `CPG_LOOP_CH_K_FR;
      6'd6: cfg_word = `CPG_LOOP_CH_K_DP;
      6'd7: cfg_word = `CPG_LOOP_CH_K_DI;
      6'd8: cfg_word = `CPG_LOOP_CH_SHIFT_P;
      default: cfg_word = `CPG_LOOP_CH_SHIFT_FD;
    endcase
  end

  assign cfg_read_valid = busy_reg && step_reg <= 6'd9;
  assign cfg_read_addr  = {index, cfg_word};

  reg [15:0] cn0_offset_reg;
  reg [31:0] coef_reg       [0:6];
  reg [ 5:0] shift_reg_pp;
  reg [ 5:0] shift_reg_pi;
  reg [ 5:0] shift_reg_pr;
  reg [ 5:0] shift_reg_ff;
  reg [ 5:0] shift_reg_fr;
  reg [ 5:0] shift_reg_dp;
  reg [ 5:0] shift_reg_di;

  always @(posedge clk) begin
    if (busy_reg) begin
      case (step_reg)
        6'd1: cn0_offset_reg <= cfg_read_data[15:0];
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

  // Scaling of the prompt, of early and late together, and of the (Q, aS) pair
  wire [24*2-1:0] scaled_p;
  wire [24*4-1:0] scaled_el;
  wire [24*2-1:0] scaled_s;
  wire [  SW-1:0] amp_old = old[`CPG_LOOP_GST_AVG_S];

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
  wire          cordic_done;
  wire [AW-1:0] theta;
  wire [  23:0] magnitude_e;
  wire [  23:0] magnitude_l;

  cpg_loop_cordic u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .start(busy_reg && step_reg == STEP_CORDIC),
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

  // Shared multiplier, operands chosen by step, product four steps later
  reg signed  [               31:0] mult_a;
  reg signed  [               31:0] mult_b;
  wire signed [               63:0] product;
  reg         [               23:0] scaled_amp_reg;
  reg         [               23:0] scaled_q_reg;
  reg         [             AW-1:0] pk_reg;
  reg         [             AW-1:0] fk_reg;
  reg         [`CPG_LOOP_DLL_W-1:0] dk_reg;
  reg         [             MW-1:0] avg_q_new_reg;

  // Sums with the low 12 bits dropped, 29 bits sign-extended to 32
  wire        [               31:0] p_i_red = {{3{p_i[SW-1]}}, p_i[SW-1:12]};
  wire        [               31:0] p_q_red = {{3{p_q[SW-1]}}, p_q[SW-1:12]};
  wire        [               31:0] n_i_red = {{3{n_i[SW-1]}}, n_i[SW-1:12]};
  wire        [               31:0] n_q_red = {{3{n_q[SW-1]}}, n_q[SW-1:12]};

  always @(*) begin
    mult_a = 32'sd0;
    mult_b = 32'sd0;
    case (step_reg)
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
        mult_a = {{8{scaled_s[47]}}, scaled_s[47:24]};
        mult_b = 32'sd205887;
      end
      6'd4: begin
        mult_a = n_q_red[31:0];
        mult_b = n_q_red[31:0];
      end
      6'd5: begin
        mult_a = {3'd0, avg_q_new_reg};
        mult_b = {24'd0, pl_ratio};
      end
      STEP_FILTER: begin
        mult_a = coef_reg[0];
        mult_b = {{8{pk_reg[AW-1]}}, pk_reg};
      end
      STEP_FILTER + 6'd1: begin
        mult_a = coef_reg[1];
        mult_b = {{8{pk_reg[AW-1]}}, pk_reg};
      end
      STEP_FILTER + 6'd2: begin
        mult_a = coef_reg[2];
        mult_b = {{8{fk_reg[AW-1]}}, fk_reg};
      end
      STEP_FILTER + 6'd3: begin
        mult_a = coef_reg[3];
        mult_b = {{8{pk_reg[AW-1]}}, pk_reg};
      end
      STEP_FILTER + 6'd4: begin
        mult_a = coef_reg[4];
        mult_b = {{8{fk_reg[AW-1]}}, fk_reg};
      end
      STEP_FILTER + 6'd5: begin
        mult_a = coef_reg[5];
        mult_b = {{14{dk_reg[`CPG_LOOP_DLL_W-1]}}, dk_reg};
      end
      STEP_FILTER + 6'd6: begin
        mult_a = coef_reg[6];
        mult_b = {{14{dk_reg[`CPG_LOOP_DLL_W-1]}}, dk_reg};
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

  // Powers of prompt and noise, each second square added in 32-bit halves, the
  // upper half one step after the lower
  reg [PW-1:0] power_p_reg;
  reg [PW-1:0] power_n_reg;
  reg [  38:0] ratio_q_reg;
  reg [  31:0] power_high_reg;
  reg          power_carry_reg;
  reg          power_noise_reg;

  // The noise sum is flagged a step ahead, so that both sums share one adder
  // with no step compare in front of it
  always @(posedge clk) begin
    power_noise_reg <= (step_reg == 6'd7);
  end

  wire [63:0] power_base = power_noise_reg ? power_n_reg : power_p_reg;
  wire [32:0] power_low = {1'b0, power_base[31:0]} + {1'b0, product[31:0]};
  wire [31:0] power_high = power_base[63:32] + product[63:32];

  always @(posedge clk) begin
    if (busy_reg) begin
      case (step_reg)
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
        6'd7: scaled_amp_reg <= product[38:15];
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
  wire [MW-1:0] mag_i = p_i[SW-1] ? ~p_i_red[MW-1:0] + 1'b1 : p_i_red[MW-1:0];
  wire [MW-1:0] mag_q = p_q[SW-1] ? ~p_q_red[MW-1:0] + 1'b1 : p_q_red[MW-1:0];
  wire [SW-1:0] amp_input = (wiped || !p_i[SW-1]) ? p_i : ~p_i + 1'b1;
  reg [MW-1:0] mag_i_reg;
  reg [MW-1:0] mag_q_reg;
  reg [SW-1:0] amp_input_reg;
  wire [MW-1:0] avg_i_old = old[`CPG_LOOP_GST_AVG_I];
  wire [MW-1:0] avg_q_old = old[`CPG_LOOP_GST_AVG_Q];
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
    if (busy_reg && step_reg == 6'd2) begin
      step_i_reg       <= step_i[MW-1:0];
      step_q_reg       <= step_q[MW-1:0];
      diff_s_low_reg   <= diff_s_low[20:0];
      diff_s_carry_reg <= diff_s_low[21];
    end
    if (busy_reg && step_reg == 6'd3) begin
      avg_i_new_reg <= stats_old ? avg_i_old + step_i_reg : mag_i_reg;
      avg_q_new_reg <= stats_old ? avg_q_old + step_q_reg : mag_q_reg;
      step_s_reg    <= step_s[SW-1:0];
    end
    if (busy_reg && step_reg == 6'd4) begin
      if (stats_old) begin
        avg_s_new_reg[20:0] <= avg_s_low[20:0];
        avg_s_carry_reg     <= avg_s_low[21];
      end else begin
        avg_s_new_reg <= amp_input_reg;
      end
    end
    if (busy_reg && step_reg == 6'd5 && stats_old) begin
      avg_s_new_reg[SW-1:21] <= amp_old[SW-1:21] + step_s_reg[SW-1:21] + {19'd0, avg_s_carry_reg};
    end
  end

  // C/N0
  wire [PW-1:0] avg_p_new;
  wire [PW-1:0] avg_n_new;
  wire [  15:0] cn0;

  cpg_loop_cn0 #(
      .FIRST_STEP(STEP_CN0_FIRST)
  ) u_cn0 (
      .clk       (clk),
      .busy      (busy_reg),
      .step      (step_reg),
      .first     (!stats_old),
      .power_p   (power_p_reg),
      .power_n   (power_n_reg),
      .avg_p_old (old[`CPG_LOOP_GST_AVG_P]),
      .avg_n_old (old[`CPG_LOOP_GST_AVG_N]),
      .length    (length),
      .cn0_offset(cn0_offset_reg),
      .cn0_avg   (cn0_avg),
      .avg_p_new (avg_p_new),
      .avg_n_new (avg_n_new),
      .cn0       (cn0)
  );

  // Linear phase error, Q over 2 pi aS, when locked on a wiped signal
  wire linear = wiped && locks_old[`CPG_LOOP_LOCK_PHASE] && !amp_old[SW-1] &&
      (amp_old != {SW{1'b0}});
  wire phase_div_done;
  wire [AW-1:0] phase_linear;

  always @(posedge clk) begin
    if (busy_reg && step_reg == 6'd3) begin
      scaled_q_reg <= scaled_s[23:0];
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
      .start      (busy_reg && step_reg == STEP_PHASE_DIV),
      .numerator  ({{3{scaled_q_reg[23]}}, scaled_q_reg}),
      .denominator({3'd0, scaled_amp_reg}),
      .done       (phase_div_done),
      .quotient   (phase_linear)
  );

  // Angle, frequency and code discriminators
  wire [AW-1:0] theta_old = old[`CPG_LOOP_GST_THETA];
  wire [AW-1:0] theta_diff = theta - theta_old;
  wire          fe_valid = old[`CPG_LOOP_GST_PREV_VALID] &&
      (end_period - old[`CPG_LOOP_GST_PREV_END] == {27'd0, length});
  wire four_quadrant = wiped && old[`CPG_LOOP_GST_PREV_WIPED];
  reg [AW-1:0] theta_reg;
  reg [AW-1:0] fe_reg;
  reg fe_valid_reg;
  reg [AW-1:0] phi_cordic_reg;
  wire [24:0] code_sum = {1'b0, magnitude_e} + {1'b0, magnitude_l};
  wire [24:0] code_diff = {1'b0, magnitude_e} - {1'b0, magnitude_l};
  reg code_zero_reg;
  wire code_div_done;
  wire [`CPG_LOOP_DLL_W-1:0] code_error;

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
      fe_valid_reg <= fe_valid;
      fe_reg <= !fe_valid ? {AW{1'b0}} : four_quadrant ? theta_diff : fold(theta_diff[22:0]);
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
      code_div_start_reg <= busy_reg && step_reg == STEP_ANGLE - 6'd1;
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

  // Filter inputs, taken as the dividers finish
  always @(posedge clk) begin
    if (phase_div_done) begin
      pk_reg <= !pll_terms ? {AW{1'b0}} : linear ? phase_linear : phi_cordic_reg;
      fk_reg <= fll_terms ? fe_reg : {AW{1'b0}};
    end
    if (code_div_done) begin
      dk_reg <= (!loop_on || code_zero_reg) ? {`CPG_LOOP_DLL_W{1'b0}} : code_error;
    end
  end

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
    case (step_reg)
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
  wire [63:0] term_p_old = old[`CPG_LOOP_GST_TERM_P];
  wire [31:0] term_d_old = old[`CPG_LOOP_GST_TERM_D];
  reg  [63:0] term_p_reg;
  reg  [31:0] term_d_reg;
  reg  [63:0] d_freq_reg;
  reg  [63:0] d_rate_reg;
  reg  [31:0] d_code_reg;
  reg         freq_carry_reg;
  reg         rate_carry_reg;

  // The 64-bit sums run in 32-bit halves. The carry out of a lower half joins
  // the upper half one step later, so each sum is complete a step after its
  // last term.
  // The first term of dF and of dD subtracts the held one, and the step that
  // ends dF adds its last carry alone. These steps are flagged a step ahead,
  // so that each sum has one adder and no step compare in front of it.
  reg         freq_first_reg;
  reg         freq_last_reg;
  reg         code_first_reg;

  always @(posedge clk) begin
    freq_first_reg <= (step_reg == STEP_TERM_P - 6'd1);
    freq_last_reg  <= (step_reg == STEP_TERM_P + 6'd2);
    code_first_reg <= (step_reg == STEP_TERM_P + 6'd4);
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
    if (busy_reg) begin
      case (step_reg)
        STEP_TERM_P, STEP_TERM_P + 6'd1, STEP_TERM_P + 6'd2: begin
          if (step_reg == STEP_TERM_P) begin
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

  // Wipe-mismatch check and lock detectors
  wire        fire;
  wire [ 7:0] window_new;
  wire [ 7:0] count_new;
  wire [ 2:0] locks_new;
  wire [23:0] counts_new;

  cpg_loop_lock u_lock (
      .clk          (clk),
      .update       (busy_reg && step_reg == STEP_CHECKS),
      .loop_on      (loop_on),
      .fe           (fe_reg),
      .fe_valid     (fe_valid_reg),
      .four_quadrant(four_quadrant),
      .window_old   (old[`CPG_LOOP_GST_WINDOW]),
      .count_old    (old[`CPG_LOOP_GST_MISMATCH]),
      .locks_old    (locks_old),
      .counts_old   (old[`CPG_LOOP_GST_LOCK_COUNTS]),
      .avg_i        (avg_i_new_reg),
      .ratio_q      (ratio_q_reg),
      .cn0          (cn0),
      .mm_window    (mm_window),
      .mm_thresh    (mm_thresh),
      .fl_thresh    (fl_thresh),
      .cl_thresh    (cl_thresh),
      .lock_in      (lock_in),
      .lock_out     (lock_out),
      .fire         (fire),
      .window_new   (window_new),
      .count_new    (count_new),
      .locks_new    (locks_new),
      .counts_new   (counts_new)
  );

  // New state
  wire       ever_code = old[`CPG_LOOP_GST_EVER_CODE] || locks_new[`CPG_LOOP_LOCK_CODE];
  wire [7:0] seq_new = old[`CPG_LOOP_GST_SEQ] + {7'd0, loop_on};

  always @(*) begin
    state_new                            = {`CPG_LOOP_GST_W{1'b0}};
    state_new[`CPG_LOOP_GST_THETA]       = theta_reg;
    state_new[`CPG_LOOP_GST_PREV_WIPED]  = wiped;
    state_new[`CPG_LOOP_GST_PREV_VALID]  = 1'b1;
    state_new[`CPG_LOOP_GST_PREV_END]    = end_period;
    state_new[`CPG_LOOP_GST_TERM_P]      = term_p_reg;
    state_new[`CPG_LOOP_GST_TERM_D]      = term_d_reg;
    state_new[`CPG_LOOP_GST_STATS]       = 1'b1;
    state_new[`CPG_LOOP_GST_AVG_P]       = avg_p_new;
    state_new[`CPG_LOOP_GST_AVG_N]       = avg_n_new;
    state_new[`CPG_LOOP_GST_AVG_I]       = avg_i_new_reg;
    state_new[`CPG_LOOP_GST_AVG_Q]       = avg_q_new_reg;
    state_new[`CPG_LOOP_GST_AVG_S]       = avg_s_new_reg;
    state_new[`CPG_LOOP_GST_LOCKS]       = locks_new;
    state_new[`CPG_LOOP_GST_LOCK_COUNTS] = counts_new;
    state_new[`CPG_LOOP_GST_EVER_CODE]   = ever_code;
    state_new[`CPG_LOOP_GST_WINDOW]      = window_new;
    state_new[`CPG_LOOP_GST_MISMATCH]    = count_new;
    state_new[`CPG_LOOP_GST_SEQ]         = seq_new;
  end

  // Outputs
  wire lost = ever_code && !locks_new[`CPG_LOOP_LOCK_CODE];

  assign corr_valid = write_state && loop_on;
  assign corr_channel = channel;
  assign corr_data = {
    d_code_reg,
    d_rate_reg[`CPG_CORR_DRATE_W-1:0],
    d_freq_reg,
    rec_reg[`CPG_LOOP_REC_DUE],
    rec_reg[`CPG_LOOP_REC_RUN],
    seq_new
  };

  assign lstat_valid = write_state;
  assign lstat_channel = channel;
  assign lstat_data = {
    8'd0,
    !wiped,
    rec_reg[`CPG_LOOP_REC_UNDERRUN],
    fallback_by_index[index] || fire,
    lost,
    rec_reg[`CPG_LOOP_REC_BIT_SYNC],
    locks_new[2],
    locks_new[1],
    locks_new[0],
    cn0
  };

  assign done_valid = (busy_reg && step_reg == 6'd0 && (!current || hit)) || finish;
  assign done_channel = channel;
  assign mismatch_valid = write_state && fire;
  assign count_integration = write_state;

endmodule
