// Integration stage. Each complete integration runs through a fixed schedule of
// 47 steps in the discriminators, the signal statistics and the loop filters,
// ending in the lock detectors. The step counter alone decides what each
// operator works on, because every operator has a fixed latency. The result is
// a correction entry, a status word and the channel's new state. The aiding
// word of the integration is asked for at step 1 and gates the filter inputs,
// the wipe fallback and the discriminator record formed at the last step.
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

    // aiding word of the integration, answered the next cycle
    output                    use_valid,
    output [   `CPG_CH_W-1:0] use_channel,
    output [`CPG_BLOCK_W-1:0] use_block,
    input  [  `CPG_AID_W-1:0] use_word,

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
    output                    fallback_valid,
    output                    count_integration,

    // discriminator record
    output                   rec_valid,
    output [`CPG_DREC_W-1:0] rec_data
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
  localparam [5:0] STEP_CHECKS = 6'd20;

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

  // Aiding word, asked for once the integration has passed the check. The
  // gates are registered a step after the answer, long before the dividers
  // hand over the filter inputs.
  reg [`CPG_AID_W-1:0] word_reg;
  reg gate_pll_reg;
  reg gate_fll_reg;
  reg gate_dll_reg;
  reg aided_reg;
  wire [1:0] carrier = word_reg[`CPG_AID_CARRIER];

  reg use_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      use_valid_reg <= 1'b0;
    end else begin
      use_valid_reg <= at_step_0 && current && !hit;
    end
  end

  assign use_valid   = use_valid_reg;
  assign use_channel = channel;
  assign use_block   = rec_reg[`CPG_LOOP_REC_BLOCK];

  always @(posedge clk) begin
    if (busy_reg && step_reg == 6'd2) begin
      word_reg <= use_word;
    end
    if (busy_reg && step_reg == 6'd3) begin
      gate_pll_reg <= (carrier == `CPG_CARRIER_AIDED) ||
          (carrier == `CPG_CARRIER_SCALAR && pll_terms);
      gate_fll_reg <= (carrier == `CPG_CARRIER_SCALAR) && fll_terms;
      gate_dll_reg <= loop_on && !word_reg[`CPG_AID_CODE];
      aided_reg <= word_reg[`CPG_AID_CODE] || (carrier != `CPG_CARRIER_SCALAR);
    end
  end

  // Coefficients, one word per step from step 0. The statistics and the
  // filters take their words from the read data a step later.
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

  // Discriminators
  wire [23:0] amp_scaled;
  wire [63:0] product;
  wire [AW-1:0] theta_new;
  wire [AW-1:0] fe;
  wire fe_valid;
  wire four_quadrant;
  wire [AW-1:0] phi;
  wire [`CPG_LOOP_DLL_W-1:0] code;
  wire [AW-1:0] pk;
  wire [AW-1:0] fk;
  wire [`CPG_LOOP_DLL_W-1:0] dk;

  cpg_loop_disc u_disc (
      .clk          (clk),
      .rst_n        (rst_n),
      .busy         (busy_reg),
      .step         (step_reg),
      .e_i          (e_i),
      .e_q          (e_q),
      .p_i          (p_i),
      .p_q          (p_q),
      .l_i          (l_i),
      .l_q          (l_q),
      .wiped        (wiped),
      .length       (length),
      .end_period   (end_period),
      .gate_pll     (gate_pll_reg),
      .gate_fll     (gate_fll_reg),
      .gate_dll     (gate_dll_reg),
      .amp_read     (amp_read),
      .amp_old      (old[`CPG_LOOP_GST_AVG_S]),
      .theta_old    (old[`CPG_LOOP_GST_THETA]),
      .prev_valid   (old[`CPG_LOOP_GST_PREV_VALID]),
      .prev_wiped   (old[`CPG_LOOP_GST_PREV_WIPED]),
      .prev_end     (old[`CPG_LOOP_GST_PREV_END]),
      .phase_locked (locks_old[`CPG_LOOP_LOCK_PHASE]),
      .amp_product  (product[38:15]),
      .amp_scaled   (amp_scaled),
      .theta_new    (theta_new),
      .fe           (fe),
      .fe_valid     (fe_valid),
      .four_quadrant(four_quadrant),
      .phi          (phi),
      .code         (code),
      .pk           (pk),
      .fk           (fk),
      .dk           (dk)
  );

  // Powers, narrow-band averages and C/N0
  wire [MW-1:0] avg_i_new;
  wire [MW-1:0] avg_q_new;
  wire [SW-1:0] avg_s_new;
  wire [PW-1:0] avg_p_new;
  wire [PW-1:0] avg_n_new;
  wire [38:0] ratio_q;
  wire [`CPG_LOOP_CN0_W-1:0] cn0;

  cpg_loop_stats u_stats (
      .clk          (clk),
      .busy         (busy_reg),
      .step         (step_reg),
      .p_i          (p_i),
      .p_q          (p_q),
      .wiped        (wiped),
      .length       (length),
      .cfg_read_data(cfg_read_data[15:0]),
      .product      (product),
      .stats_old    (stats_old),
      .avg_i_old    (old[`CPG_LOOP_GST_AVG_I]),
      .avg_q_old    (old[`CPG_LOOP_GST_AVG_Q]),
      .amp_old      (old[`CPG_LOOP_GST_AVG_S]),
      .avg_p_old    (old[`CPG_LOOP_GST_AVG_P]),
      .avg_n_old    (old[`CPG_LOOP_GST_AVG_N]),
      .cn0_avg      (cn0_avg),
      .amp_avg      (amp_avg),
      .lock_avg     (lock_avg),
      .avg_i_new    (avg_i_new),
      .avg_q_new    (avg_q_new),
      .avg_s_new    (avg_s_new),
      .avg_p_new    (avg_p_new),
      .avg_n_new    (avg_n_new),
      .ratio_q      (ratio_q),
      .cn0          (cn0)
  );

  // Loop filters
  wire [63:0] term_p;
  wire [31:0] term_d;
  wire [63:0] d_freq;
  wire [`CPG_CORR_DRATE_W-1:0] d_rate;
  wire [31:0] d_code;

  cpg_loop_filter u_filter (
      .clk          (clk),
      .busy         (busy_reg),
      .step         (step_reg),
      .cfg_read_data(cfg_read_data),
      .p_i          (p_i),
      .p_q          (p_q),
      .n_i          (n_i),
      .n_q          (n_q),
      .amp_scaled   (amp_scaled),
      .avg_q_new    (avg_q_new),
      .pl_ratio     (pl_ratio),
      .pk           (pk),
      .fk           (fk),
      .dk           (dk),
      .term_p_old   (old[`CPG_LOOP_GST_TERM_P]),
      .term_d_old   (old[`CPG_LOOP_GST_TERM_D]),
      .product      (product),
      .term_p       (term_p),
      .term_d       (term_d),
      .d_freq       (d_freq),
      .d_rate       (d_rate),
      .d_code       (d_code)
  );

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
      .fe           (fe),
      .fe_valid     (fe_valid),
      .four_quadrant(four_quadrant),
      .window_old   (old[`CPG_LOOP_GST_WINDOW]),
      .count_old    (old[`CPG_LOOP_GST_MISMATCH]),
      .locks_old    (locks_old),
      .counts_old   (old[`CPG_LOOP_GST_LOCK_COUNTS]),
      .avg_i        (avg_i_new),
      .ratio_q      (ratio_q),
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
    state_new[`CPG_LOOP_GST_THETA]       = theta_new;
    state_new[`CPG_LOOP_GST_PREV_WIPED]  = wiped;
    state_new[`CPG_LOOP_GST_PREV_VALID]  = 1'b1;
    state_new[`CPG_LOOP_GST_PREV_END]    = end_period;
    state_new[`CPG_LOOP_GST_TERM_P]      = term_p;
    state_new[`CPG_LOOP_GST_TERM_D]      = term_d;
    state_new[`CPG_LOOP_GST_STATS]       = 1'b1;
    state_new[`CPG_LOOP_GST_AVG_P]       = avg_p_new;
    state_new[`CPG_LOOP_GST_AVG_N]       = avg_n_new;
    state_new[`CPG_LOOP_GST_AVG_I]       = avg_i_new;
    state_new[`CPG_LOOP_GST_AVG_Q]       = avg_q_new;
    state_new[`CPG_LOOP_GST_AVG_S]       = avg_s_new;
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
    d_code, d_rate, d_freq, rec_reg[`CPG_LOOP_REC_DUE], rec_reg[`CPG_LOOP_REC_RUN], seq_new
  };

  assign lstat_valid = write_state;
  assign lstat_channel = channel;
  assign lstat_data = {
    7'd0,
    aided_reg,
    !wiped,
    rec_reg[`CPG_LOOP_REC_UNDERRUN],
    fallback_by_index[index] || (fire && !aided_reg),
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
  assign fallback_valid = write_state && fire && !aided_reg;
  assign count_integration = write_state;

  // Discriminator record, wired from this integration's registers at the last
  // step. The record unit takes it in the cycle of rec_valid.
  reg [`CPG_DREC_W-1:0] drec;

  always @(*) begin
    drec                      = {`CPG_DREC_W{1'b0}};
    drec[`CPG_DREC_CHANNEL]   = channel;
    drec[`CPG_DREC_RUN]       = rec_reg[`CPG_LOOP_REC_RUN];
    drec[`CPG_DREC_SEQ]       = seq_new;
    drec[`CPG_DREC_AIDING]    = word_reg;
    drec[`CPG_DREC_GATE_PLL]  = gate_pll_reg;
    drec[`CPG_DREC_GATE_FLL]  = gate_fll_reg;
    drec[`CPG_DREC_GATE_DLL]  = gate_dll_reg;
    drec[`CPG_DREC_FE_VALID]  = fe_valid;
    drec[`CPG_DREC_INT_LEN]   = length;
    drec[`CPG_DREC_MODE]      = mode_reg;
    drec[`CPG_DREC_WIPED]     = wiped;
    drec[`CPG_DREC_LSTAT]     = lstat_data;
    drec[`CPG_DREC_BLOCK]     = rec_reg[`CPG_LOOP_REC_BLOCK];
    drec[`CPG_DREC_COUNT]     = rec_reg[`CPG_LOOP_REC_COUNT];
    drec[`CPG_DREC_PERIOD]    = end_period;
    drec[`CPG_DREC_PHI]       = {{(32 - AW) {phi[AW-1]}}, phi};
    drec[`CPG_DREC_FE]        = {{(32 - AW) {fe[AW-1]}}, fe};
    drec[`CPG_DREC_DISC_CODE] = {{(32 - `CPG_LOOP_DLL_W) {code[`CPG_LOOP_DLL_W-1]}}, code};
    drec[`CPG_DREC_PROMPT_I]  = {{(64 - SW) {p_i[SW-1]}}, p_i};
    drec[`CPG_DREC_PROMPT_Q]  = {{(64 - SW) {p_q[SW-1]}}, p_q};
    drec[`CPG_DREC_NOISE]     = avg_n_new;
    drec[`CPG_DREC_DFREQ]     = d_freq;
    drec[`CPG_DREC_DRATE]     = {{(64 - `CPG_CORR_DRATE_W) {d_rate[`CPG_CORR_DRATE_W-1]}}, d_rate};
    drec[`CPG_DREC_DCODE]     = d_code;
    drec[`CPG_DREC_CODE_DLL]  = rec_reg[`CPG_LOOP_REC_CODE_DLL];
    drec[`CPG_DREC_FREQ_O]    = rec_reg[`CPG_LOOP_REC_FREQ_O];
    drec[`CPG_DREC_RATE_O]    = rec_reg[`CPG_LOOP_REC_RATE_O];
  end

  assign rec_valid = write_state && word_reg[`CPG_AID_RECORD];
  assign rec_data  = drec;

endmodule
