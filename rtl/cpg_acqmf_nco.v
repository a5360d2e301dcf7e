// Search slot NCO engine: carrier and code NCO, prediction events and replica.
//
// The engine steps the slot's NCOs one tracking sample per cycle from the
// search start, ahead of the stream, and hands the carrier index of every
// sample to the front end through its FIFO. Before a block start or a segment
// switch it halts, waits for the deskewed state, forms the new frequency, rate
// and code rate (a sequential multiply for the carrier aiding) and steps into
// the event sample with both NCOs switched. At the middle of every decimation
// window it forms the replica bit from the code window, the secondary window
// and the assistance word. The code NCO starts half a code step before C_S, so
// the replica at the middle sample stands for the centre of its window.
`include "cpg_defs.vh"
`include "cpg_acq_defs.vh"

module cpg_acqmf_nco (
    input clk,
    input rst_n,

    input start,
    input stop,

    // search constants, valid from start
    input                        band_l5,
    input                        boc,
    input [     `CPG_CHIP_W-1:0] code_len,
    input [  `CPG_SEC_INDEX_W:0] sec_len,
    input [     `CPG_KAID_W-1:0] kaid,
    input [`CPG_CODE_RATE_W-1:0] code_nom,
    input                        assist_en,
    input [                 4:0] sym_len,
    input [                 4:0] sym_phase,
    input [                12:0] total_ms,
    input [     `CPG_FREQ_W-1:0] freq_o,
    input [     `CPG_RATE_W-1:0] rate_o,
    input [      `CPG_SEG_W-1:0] seg_first,
    input [`CPG_CODE_FRAC_W-1:0] code_frac,
    input [     `CPG_CHIP_W-1:0] code_chip,
    input [   `CPG_PERIOD_W-1:0] code_period,
    input [`CPG_SEC_INDEX_W-1:0] code_sec,

    // next prediction segment, switch sample counted from the search start
    input                   seg_valid,
    input  [`CPG_SEG_W-1:0] seg_data,
    input  [          31:0] seg_offset,
    output                  seg_take,

    // code lookups
    output                             code_req_valid,
    input                              code_req_ready,
    output                             code_req_secondary,
    output [`CPG_CODE_WORD_ADDR_W-1:0] code_req_word,
    input                              code_rsp_valid,
    input  [     `CPG_CODE_WORD_W-1:0] code_rsp_data,

    // assistance words in stream order
    input          assist_valid,
    input  [127:0] assist_data,
    output         assist_pop,

    // carrier index per sample
    input        car_room,
    output       car_valid,
    output [5:0] car_index,

    // replica value per decimated sample, 1 for -1
    output rep_valid,
    output rep_value,

    output primed,
    output seg_late,
    output underrun,
    output quiet
);

  localparam FW = `CPG_FREQ_W;
  localparam GW = `CPG_CODE_RATE_W;
  localparam CW = `CPG_CHIP_W;
  localparam XW = `CPG_SEC_INDEX_W;

  `include "cpg_gen_add.vh"
  localparam WA = `CPG_CODE_WORD_ADDR_W;

  localparam [3:0] E_IDLE = 4'd0;
  localparam [3:0] E_INIT = 4'd1;
  localparam [3:0] E_INIT_MUL = 4'd2;
  localparam [3:0] E_INIT_G = 4'd3;
  localparam [3:0] E_FILL = 4'd4;
  localparam [3:0] E_RUN = 4'd5;
  localparam [3:0] E_EV_WAIT = 4'd6;
  localparam [3:0] E_EV_CALC = 4'd7;
  localparam [3:0] E_EV_RATE = 4'd8;
  localparam [3:0] E_EV_MUL = 4'd9;
  localparam [3:0] E_EV_G = 4'd10;
  localparam [3:0] E_EV_GO = 4'd11;
  localparam [3:0] E_DONE = 4'd12;
  localparam [3:0] E_LOAD = 4'd13;
  localparam [3:0] E_INIT_BACK = 4'd14;

  reg  [    3:0] state_reg;

  // prediction and offset state
  reg  [ FW-1:0] rate_p_reg;
  reg  [   31:0] jerk_reg;
  reg  [   31:0] code_seg_reg;
  reg  [ FW-1:0] rate_o_step_reg;
  reg  [ FW-1:0] rate_step_reg;
  reg  [   31:0] fo_low_reg;
  reg  [   31:0] fo_high_reg;
  reg            fo_carry_reg;
  reg            fo_step_reg;

  // event working values
  reg  [ FW-1:0] freq_next_reg;
  reg  [ FW-1:0] rate_p_next_reg;
  reg  [   31:0] jerk_next_reg;
  reg  [   31:0] code_seg_next_reg;
  reg  [ FW-1:0] rate_next_reg;
  reg            rate_carry_reg;
  reg  [ GW-1:0] code_rate_reg;
  reg            apply_reg;
  reg            late_reg;
  reg  [    1:0] wait_reg;

  // sample position
  reg  [   31:0] sample_reg;
  reg  [   15:0] in_ms_reg;
  reg  [   12:0] ms_reg;
  reg  [    3:0] decim_reg;

  // step pipeline: advance (or load) and replica instant, three cycles
  reg  [    2:0] step_pipe_reg;
  reg  [    2:0] instant_pipe_reg;

  wire [   15:0] last_in_ms = band_l5 ? (`CPG_AL5_MS_SAMPLES - 1) : (`CPG_AL1_MS_SAMPLES - 1);
  wire [    3:0] last_decim = band_l5 ? (`CPG_AL5_DECIM - 1) : (`CPG_AL1_DECIM - 1);
  wire [    3:0] mid_decim = band_l5 ? (`CPG_AL5_DECIM / 2) : (`CPG_AL1_DECIM / 2);
  wire           last_sample = (ms_reg == total_ms - 1'b1) && (in_ms_reg == last_in_ms);
  wire [   31:0] next_sample = sample_reg + 1'b1;
  wire           next_block = (next_sample[`CPG_BLOCK_LOG2-1:0] == {`CPG_BLOCK_LOG2{1'b0}});
  wire           seg_due = seg_valid && (seg_offset == next_sample);
  wire           seg_overdue = seg_valid && (seg_offset < next_sample) && next_block;
  wire           event_next = next_block || seg_due;

  // multiplier for the carrier aiding
  reg            mul_start_reg;
  wire           mul_done;
  wire [FW+31:0] mul_product;

  cpg_acqmf_mul #(
      .A_W(FW),
      .B_W(32)
  ) u_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (mul_start_reg),
      .a      (freq_next_reg),
      .b      (kaid),
      .done   (mul_done),
      .product(mul_product)
  );

  // aided code rate, K_aid at 2^-38 chip per cycle
  localparam AID_SHIFT = 62;
  localparam AW = FW + 32 - AID_SHIFT;

  wire [AW-1:0] aid_term = mul_product[FW+31:AID_SHIFT];
  // The three terms are reduced to two by a carry-save step before the add.
  // Only the low GW bits of the 64-bit forms are read.
  wire [63:0] aid_wide = {{(64 - AW) {aid_term[AW-1]}}, aid_term};
  wire [63:0] nom_wide = {{(64 - GW) {1'b0}}, code_nom};
  wire [63:0] seg_wide = {{32{code_seg_next_reg[31]}}, code_seg_next_reg};
  wire [127:0] aid_pair = save_carry(aid_wide, nom_wide, seg_wide);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] aided_sum = add_split(aid_pair[63:0], aid_pair[127:64], 1'b0);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GW-1:0] aided_rate = aided_sum[GW-1:0];

  // Code start half a step back: C_S - floor(G / 2), borrowing from the chip
  // and, at chip 0, from the period, secondary index and symbol position
  reg [`CPG_CODE_FRAC_W-1:0] back_frac_reg;
  reg back_borrow_reg;
  reg back_wrap_reg;
  wire [CW-1:0] back_chip;
  wire [`CPG_PERIOD_W-1:0] back_period;
  wire [XW-1:0] back_sec;

  // NCOs
  reg nco_load;
  reg advance;
  reg switch_now;
  wire [5:0] carrier_index;
  // Only the carrier index leaves the slot; the phase is 0 at S by definition
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CPG_PHASE_W-1:0] carrier_phase;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FW-1:0] carrier_freq;

  cpg_gen_carrier_nco u_carrier (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (nco_load),
      .load_phase  ({`CPG_PHASE_W{1'b0}}),
      .load_freq   (freq_next_reg),
      .load_rate   (rate_next_reg),
      .advance     (advance),
      .switch_valid(switch_now),
      .switch_freq (freq_next_reg),
      .switch_rate (rate_next_reg),
      .index       (carrier_index),
      .phase       (carrier_phase),
      .freq        (carrier_freq)
  );

  // The replica takes the deskewed state, so the skewed outputs stay open
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CPG_CODE_FRAC_W-1:0] code_frac_now;
  wire [GW-1:0] code_rate_now;
  wire [CW-1:0] code_chip_now;
  wire code_chip_step;
  wire [`CPG_PERIOD_W-1:0] epoch_period;
  wire [XW-1:0] epoch_sec;
  wire [GW-1:0] state_rate;
  wire [`CPG_PERIOD_W-1:0] state_period;
  /* verilator lint_on UNUSEDSIGNAL */
  wire code_epoch;
  wire [`CPG_CODE_FRAC_W-1:0] state_frac;
  wire [CW-1:0] state_chip;
  wire [XW-1:0] state_sec;

  cpg_gen_code_nco u_code (
      .clk         (clk),
      .rst_n       (rst_n),
      .code_len    (code_len),
      .sec_len     (sec_len),
      .load        (nco_load),
      .load_frac   (back_frac_reg),
      .load_chip   (back_chip),
      .load_period (back_period),
      .load_sec    (back_sec),
      .load_rate   (code_rate_reg),
      .advance     (advance),
      .switch_valid(switch_now),
      .switch_rate (code_rate_reg),
      .frac        (code_frac_now),
      .rate        (code_rate_now),
      .chip        (code_chip_now),
      .chip_step   (code_chip_step),
      .epoch       (code_epoch),
      .epoch_period(epoch_period),
      .epoch_sec   (epoch_sec),
      .state_frac  (state_frac),
      .state_chip  (state_chip),
      .state_period(state_period),
      .state_sec   (state_sec),
      .state_rate  (state_rate)
  );

  // code and secondary windows
  reg [WA-1:0] word_idx_reg[0:2];
  reg [63:0] word_data_reg[0:2];
  reg [2:0] word_ok_reg;
  reg [WA-1:0] sec_idx_reg[0:1];
  reg [63:0] sec_data_reg[0:1];
  reg [1:0] sec_ok_reg;
  reg fetch_busy_reg;
  reg fetch_sec_reg;
  reg [WA-1:0] fetch_word_reg;
  reg req_valid_reg;

  wire [WA-1:0] last_word = code_len[CW-1:6] - {{(WA - 1) {1'b0}}, (code_len[5:0] == 6'd0)};
  wire [XW:0] sec_last = sec_len - 1'b1;
  wire [WA-1:0] sec_last_word = {{(WA - 5) {1'b0}}, sec_last[10:6]};
  wire sec_none = (sec_len == {(XW + 1) {1'b0}});

  function [WA-1:0] next_word;
    input [WA-1:0] index;
    input [WA-1:0] last;
    begin
      next_word = (index == last) ? {WA{1'b0}} : index + 1'b1;
    end
  endfunction

  wire window_ok = (&word_ok_reg) && (sec_none || (&sec_ok_reg));

  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] back_sum = add_split(
      {
        {(64 - `CPG_CODE_FRAC_W) {1'b0}}, code_frac
      },
      ~{{(65 - GW) {1'b0}}, code_rate_reg[GW-1:1]},
      1'b1
  );
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`CPG_CODE_FRAC_W:0] back_diff = back_sum[`CPG_CODE_FRAC_W:0];
  wire back_borrow = back_diff[`CPG_CODE_FRAC_W];
  wire back_epoch = back_borrow && (code_chip == {CW{1'b0}});
  wire [XW-1:0] back_sec_last = sec_len[XW-1:0] - 1'b1;

  // The borrow is registered in E_INIT_BACK and the chip, period and secondary
  // index are chosen from it in E_LOAD, because the 41-bit difference leaves
  // no time for the choice in its own cycle. The search constants hold.
  always @(posedge clk) begin
    if (state_reg == E_INIT_BACK) begin
      back_frac_reg   <= back_diff[`CPG_CODE_FRAC_W-1:0];
      back_borrow_reg <= back_borrow;
      back_wrap_reg   <= back_epoch;
    end
  end

  assign back_chip = !back_borrow_reg ? code_chip :
      (back_wrap_reg ? code_len - 1'b1 : code_chip - 1'b1);
  assign back_period = back_wrap_reg ? code_period - 1'b1 : code_period;
  assign back_sec = (!back_wrap_reg || sec_none) ? code_sec :
      ((code_sec == {XW{1'b0}}) ? back_sec_last : code_sec - 1'b1);

  // assistance word in use
  reg [127:0] assist_word_reg;
  reg [15:0] assist_index_reg;
  reg assist_ok_reg;
  reg [15:0] symbol_reg;
  reg [4:0] sym_pos_reg;
  wire [4:0] sym_last = (sym_len == 5'd0) ? 5'd0 : sym_len - 1'b1;

  // replica stage
  wire instant3 = step_pipe_reg[2] && instant_pipe_reg[2];
  wire [WA-1:0] chip_word = {{(WA - CW + 6) {1'b0}}, state_chip[CW-1:6]};
  wire in_first = (chip_word == word_idx_reg[0]);
  wire [63:0] chip_source = in_first ? word_data_reg[0] : word_data_reg[1];
  wire chip_bit = chip_source[state_chip[5:0]];
  wire [WA-1:0] sec_word = {{(WA - XW + 6) {1'b0}}, state_sec[XW-1:6]};
  wire sec_in_first = (sec_word == sec_idx_reg[0]);
  wire [63:0] sec_source = sec_in_first ? sec_data_reg[0] : sec_data_reg[1];
  wire sec_bit = !sec_none && sec_source[state_sec[5:0]];
  wire [15:0] symbol_word = {7'd0, symbol_reg[15:7]};
  wire assist_same = (symbol_word == assist_index_reg);
  wire [127:0] assist_source = assist_same ? assist_word_reg : assist_data;
  wire assist_bit = assist_en && assist_source[symbol_reg[6:0]];
  wire need_assist = instant3 && assist_en && !assist_same;
  wire sub_bit = boc && state_frac[`CPG_CODE_FRAC_W-1];

  reg rep_valid_reg;
  reg rep_value_reg;
  reg seg_take_reg;
  reg seg_late_reg;
  reg underrun_reg;
  reg assist_pop_reg;

  // control
  wire can_step = car_room && window_ok && !last_sample;

  always @(*) begin
    nco_load   = 1'b0;
    advance    = 1'b0;
    switch_now = 1'b0;
    case (state_reg)
      E_LOAD:  nco_load = 1'b1;
      E_RUN:   advance = can_step && !event_next;
      E_EV_GO: begin
        advance    = can_step;
        switch_now = can_step;
      end
      default: ;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      state_reg        <= E_IDLE;
      mul_start_reg    <= 1'b0;
      step_pipe_reg    <= 3'd0;
      instant_pipe_reg <= 3'd0;
      seg_take_reg     <= 1'b0;
      seg_late_reg     <= 1'b0;
    end else begin
      mul_start_reg <= 1'b0;
      seg_take_reg <= 1'b0;
      seg_late_reg <= 1'b0;
      step_pipe_reg <= {step_pipe_reg[1:0], nco_load | advance};
      instant_pipe_reg <= {
        instant_pipe_reg[1:0], nco_load ? (mid_decim == 4'd0) : (decim_reg == mid_decim - 1'b1)
      };
      case (state_reg)
        E_IDLE: begin
          if (start) begin
            state_reg <= E_INIT;
          end
        end
        E_INIT: begin
          mul_start_reg <= 1'b1;
          state_reg     <= E_INIT_MUL;
        end
        E_INIT_MUL: begin
          state_reg <= E_INIT_G;
        end
        E_INIT_G: begin
          if (mul_done) begin
            state_reg <= E_INIT_BACK;
          end
        end
        E_INIT_BACK: state_reg <= E_LOAD;
        E_LOAD:      state_reg <= E_FILL;
        E_FILL: begin
          if (window_ok && (!assist_en || assist_ok_reg)) begin
            state_reg <= E_RUN;
          end
        end
        E_RUN: begin
          if (last_sample) begin
            state_reg <= E_DONE;
          end else if (can_step && event_next) begin
            state_reg <= E_EV_WAIT;
          end
        end
        E_EV_WAIT: begin
          if (wait_reg == 2'd3) begin
            state_reg <= E_EV_CALC;
          end
        end
        E_EV_CALC:   state_reg <= E_EV_RATE;
        E_EV_RATE: begin
          mul_start_reg <= 1'b1;
          state_reg     <= E_EV_MUL;
        end
        E_EV_MUL: begin
          if (mul_done) begin
            state_reg <= E_EV_G;
          end
        end
        E_EV_G:      state_reg <= E_EV_GO;
        E_EV_GO: begin
          if (can_step) begin
            state_reg    <= E_RUN;
            seg_take_reg <= apply_reg;
            seg_late_reg <= apply_reg && late_reg;
          end
        end
        default:     ;
      endcase
    end
  end

  // deskew wait before an event
  always @(posedge clk) begin
    if (state_reg != E_EV_WAIT) begin
      wait_reg <= 2'd0;
    end else if (wait_reg != 2'd3) begin
      wait_reg <= wait_reg + 1'b1;
    end
  end

  // Offset frequency, stepped in two registered halves like the carrier NCO
  wire [32:0] fo_low_sum = {1'b0, fo_low_reg} + {1'b0, rate_o_step_reg[31:0]};

  always @(posedge clk) begin
    fo_step_reg <= advance;
    if (nco_load) begin
      fo_low_reg   <= freq_o[31:0];
      fo_high_reg  <= freq_o[FW-1:32];
      fo_carry_reg <= 1'b0;
    end else begin
      if (advance) begin
        fo_low_reg   <= fo_low_sum[31:0];
        fo_carry_reg <= fo_low_sum[32];
      end
      if (fo_step_reg) begin
        fo_high_reg <= fo_high_reg + rate_o_step_reg[FW-1:32] + {31'd0, fo_carry_reg};
      end
    end
  end

  // start values and event arithmetic
  wire [FW-1:0] seg_freq = seg_data[`CPG_SEG_FREQ];
  wire [FW-1:0] seg_rate = seg_data[`CPG_SEG_RATE];
  wire [FW-1:0] fo_now = {fo_high_reg, fo_low_reg};

  // The start frequency is added in halves, the upper one taking the carry in
  // E_INIT, before the multiplier reads it
  wire [FW-1:0] first_freq = seg_first[`CPG_SEG_FREQ];
  wire [32:0] first_low_sum = {1'b0, first_freq[31:0]} + {1'b0, freq_o[31:0]};
  reg first_carry_reg;

  // The event's next frequency is added in E_EV_CALC as a lower half with its
  // carry and an upper half without it, and E_EV_RATE adds the carry to the
  // chosen upper half. The segment, the offset frequency and the carrier all
  // hold over both states.
  reg [31:0] seg_low_reg;
  reg [1:0] seg_carry_reg;
  reg [31:0] seg_high_reg;
  reg [31:0] carrier_low_reg;
  reg carrier_carry_reg;
  reg [31:0] carrier_high_reg;
  wire [33:0] seg_low_sum = {2'b00, seg_freq[31:0]} + {2'b00, fo_now[31:0]} +
      {2'b00, rate_o_step_reg[31:0]};
  wire [32:0] carrier_low_sum = {1'b0, carrier_freq[31:0]} + {1'b0, rate_step_reg[31:0]};

  // The jerk step of the prediction rate is added ahead in two registered
  // halves. The rate and jerk hold from E_LOAD or E_EV_GO until the next
  // E_EV_CALC, at least five cycles later, so the sum is ready by then.
  reg [32:0] jerk_low_reg;
  reg [31:0] jerk_high_reg;

  always @(posedge clk) begin
    jerk_low_reg  <= {1'b0, rate_p_reg[31:0]} + {1'b0, jerk_reg};
    jerk_high_reg <= rate_p_reg[FW-1:32] + {32{jerk_reg[31]}} + {31'd0, jerk_low_reg[32]};
  end

  wire [FW-1:0] rate_p_jerk = {jerk_high_reg, jerk_low_reg[31:0]};

  // The rate sum is split into registered halves, with the upper half taken in
  // the multiply state that follows. Nothing reads rate_next_reg before then.
  wire [FW-1:0] rate_p_scaled = {{8{rate_p_next_reg[FW-1]}}, rate_p_next_reg[FW-1:8]};
  wire [32:0] rate_low_sum = {1'b0, rate_p_scaled[31:0]} + {1'b0, rate_o_step_reg[31:0]};
  wire [FW-33:0] rate_high_sum = rate_p_scaled[FW-1:32] + rate_o_step_reg[FW-1:32] +
      {{(FW - 33) {1'b0}}, rate_carry_reg};

  always @(posedge clk) begin
    case (state_reg)
      E_IDLE: begin
        if (start) begin
          rate_o_step_reg   <= {{8{rate_o[FW-1]}}, rate_o[FW-1:8]};
          rate_p_next_reg   <= seg_first[`CPG_SEG_RATE];
          jerk_next_reg     <= seg_first[`CPG_SEG_JERK];
          code_seg_next_reg <= seg_first[`CPG_SEG_CODE];
          freq_next_reg     <= {first_freq[63:32] + freq_o[63:32], first_low_sum[31:0]};
          first_carry_reg   <= first_low_sum[32];
        end
      end
      E_INIT: begin
        freq_next_reg[63:32] <= freq_next_reg[63:32] + {31'd0, first_carry_reg};
        rate_next_reg[31:0]  <= rate_low_sum[31:0];
        rate_carry_reg       <= rate_low_sum[32];
      end
      E_INIT_MUL: begin
        rate_next_reg[FW-1:32] <= rate_high_sum;
      end
      E_INIT_G: begin
        code_rate_reg <= aided_rate;
      end
      E_LOAD: begin
        rate_p_reg    <= rate_p_next_reg;
        jerk_reg      <= jerk_next_reg;
        code_seg_reg  <= code_seg_next_reg;
        rate_step_reg <= rate_next_reg;
      end
      E_EV_CALC: begin
        apply_reg         <= seg_due || seg_overdue;
        late_reg          <= seg_overdue && !seg_due;
        seg_low_reg       <= seg_low_sum[31:0];
        seg_carry_reg     <= seg_low_sum[33:32];
        seg_high_reg      <= seg_freq[63:32] + fo_now[63:32] + rate_o_step_reg[63:32];
        carrier_low_reg   <= carrier_low_sum[31:0];
        carrier_carry_reg <= carrier_low_sum[32];
        carrier_high_reg  <= carrier_freq[63:32] + rate_step_reg[63:32];
        if (seg_due || seg_overdue) begin
          rate_p_next_reg   <= seg_rate;
          jerk_next_reg     <= seg_data[`CPG_SEG_JERK];
          code_seg_next_reg <= seg_data[`CPG_SEG_CODE];
        end else begin
          rate_p_next_reg <= next_block ? rate_p_jerk : rate_p_reg;
          jerk_next_reg <= jerk_reg;
          code_seg_next_reg <= code_seg_reg;
        end
      end
      E_EV_RATE: begin
        freq_next_reg <= apply_reg ? {seg_high_reg + {30'd0, seg_carry_reg}, seg_low_reg} :
            {carrier_high_reg + {31'd0, carrier_carry_reg}, carrier_low_reg};
        rate_next_reg[31:0] <= rate_low_sum[31:0];
        rate_carry_reg <= rate_low_sum[32];
      end
      E_EV_MUL: begin
        rate_next_reg[FW-1:32] <= rate_high_sum;
      end
      E_EV_G: begin
        code_rate_reg <= aided_rate;
      end
      E_EV_GO: begin
        if (can_step) begin
          rate_p_reg    <= rate_p_next_reg;
          jerk_reg      <= jerk_next_reg;
          code_seg_reg  <= code_seg_next_reg;
          rate_step_reg <= rate_next_reg;
        end
      end
      default: ;
    endcase
  end

  // sample position
  always @(posedge clk) begin
    if (nco_load) begin
      sample_reg <= 32'd0;
      in_ms_reg  <= 16'd0;
      ms_reg     <= 13'd0;
      decim_reg  <= 4'd0;
    end else if (advance) begin
      sample_reg <= next_sample;
      decim_reg  <= (decim_reg == last_decim) ? 4'd0 : decim_reg + 1'b1;
      if (in_ms_reg == last_in_ms) begin
        in_ms_reg <= 16'd0;
        ms_reg    <= ms_reg + 1'b1;
      end else begin
        in_ms_reg <= in_ms_reg + 1'b1;
      end
    end
  end

  // code and secondary word windows
  integer k;
  reg [WA-1:0] word_idx_next[0:2];
  reg [63:0] word_data_next[0:2];
  reg [2:0] word_ok_next;
  reg [WA-1:0] sec_idx_next[0:1];
  reg [63:0] sec_data_next[0:1];
  reg [1:0] sec_ok_next;
  wire shift_words = instant3 && !in_first;
  wire shift_sec = instant3 && !sec_none && !sec_in_first;
  wire fill_now = code_rsp_valid && fetch_busy_reg;

  always @(*) begin
    for (k = 0; k < 3; k = k + 1) begin
      word_idx_next[k]  = word_idx_reg[k];
      word_data_next[k] = word_data_reg[k];
    end
    for (k = 0; k < 2; k = k + 1) begin
      sec_idx_next[k]  = sec_idx_reg[k];
      sec_data_next[k] = sec_data_reg[k];
    end
    word_ok_next = word_ok_reg;
    sec_ok_next  = sec_ok_reg;

    if (shift_words) begin
      word_idx_next[0]  = word_idx_reg[1];
      word_data_next[0] = word_data_reg[1];
      word_idx_next[1]  = word_idx_reg[2];
      word_data_next[1] = word_data_reg[2];
      word_idx_next[2]  = next_word(word_idx_reg[2], last_word);
      word_ok_next      = {1'b0, word_ok_reg[2:1]};
    end
    if (shift_sec) begin
      sec_idx_next[0]  = sec_idx_reg[1];
      sec_data_next[0] = sec_data_reg[1];
      sec_idx_next[1]  = next_word(sec_idx_reg[1], sec_last_word);
      sec_ok_next      = {1'b0, sec_ok_reg[1]};
    end

    // A response fills every slot still waiting for its word
    for (k = 0; k < 3; k = k + 1) begin
      if (fill_now && !fetch_sec_reg && !word_ok_next[k] &&
          (word_idx_next[k] == fetch_word_reg)) begin
        word_ok_next[k]   = 1'b1;
        word_data_next[k] = code_rsp_data;
      end
    end
    for (k = 0; k < 2; k = k + 1) begin
      if (fill_now && fetch_sec_reg && !sec_ok_next[k] && (sec_idx_next[k] == fetch_word_reg)) begin
        sec_ok_next[k]   = 1'b1;
        sec_data_next[k] = code_rsp_data;
      end
    end
  end

  always @(posedge clk) begin
    if (state_reg == E_IDLE) begin
      word_ok_reg <= 3'd0;
      sec_ok_reg  <= 2'd0;
      if (start) begin
        word_idx_reg[0] <= {{(WA - CW + 6) {1'b0}}, code_chip[CW-1:6]};
        sec_idx_reg[0]  <= {{(WA - XW + 6) {1'b0}}, code_sec[XW-1:6]};
      end
    end else if (state_reg == E_INIT) begin
      word_idx_reg[1] <= next_word(word_idx_reg[0], last_word);
      word_idx_reg[2] <= next_word(next_word(word_idx_reg[0], last_word), last_word);
      sec_idx_reg[1]  <= next_word(sec_idx_reg[0], sec_last_word);
    end else begin
      for (k = 0; k < 3; k = k + 1) begin
        word_idx_reg[k]  <= word_idx_next[k];
        word_data_reg[k] <= word_data_next[k];
      end
      for (k = 0; k < 2; k = k + 1) begin
        sec_idx_reg[k]  <= sec_idx_next[k];
        sec_data_reg[k] <= sec_data_next[k];
      end
      word_ok_reg <= word_ok_next;
      sec_ok_reg  <= sec_ok_next;
    end
  end

  // one code request at a time: the primary window first, then the secondary
  wire want_primary = (state_reg != E_IDLE) && (state_reg != E_INIT) && (word_ok_reg != 3'b111);
  wire want_secondary = (state_reg != E_IDLE) && (state_reg != E_INIT) && !sec_none &&
      (sec_ok_reg != 2'b11);
  wire [WA-1:0] primary_pick = !word_ok_reg[0] ? word_idx_reg[0] :
      (!word_ok_reg[1] ? word_idx_reg[1] : word_idx_reg[2]);
  wire [WA-1:0] secondary_pick = !sec_ok_reg[0] ? sec_idx_reg[0] : sec_idx_reg[1];

  // A request in flight when the search stops still gets its response, so the
  // engine holds it until then and reports quiet afterwards.
  wire fetching = (state_reg != E_IDLE) && (state_reg != E_INIT) && !stop;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_busy_reg <= 1'b0;
      req_valid_reg  <= 1'b0;
    end else begin
      if (req_valid_reg && code_req_ready) begin
        req_valid_reg <= 1'b0;
      end
      if (code_rsp_valid && fetch_busy_reg) begin
        fetch_busy_reg <= 1'b0;
      end else if (!fetch_busy_reg && fetching && (want_primary || want_secondary)) begin
        fetch_busy_reg <= 1'b1;
        req_valid_reg  <= 1'b1;
        fetch_sec_reg  <= !want_primary;
        fetch_word_reg <= want_primary ? primary_pick : secondary_pick;
      end
    end
  end


  // assistance symbols and words
  always @(posedge clk) begin
    if (state_reg == E_IDLE) begin
      assist_ok_reg    <= 1'b0;
      assist_index_reg <= 16'd0;
      symbol_reg       <= 16'd0;
      sym_pos_reg      <= sym_phase;
    end else begin
      // a start half a step back in the previous period sits at its last position
      if ((state_reg == E_LOAD) && back_wrap_reg) begin
        sym_pos_reg <= (sym_phase == 5'd0) ? sym_last : sym_phase - 1'b1;
        symbol_reg  <= (sym_phase == 5'd0) ? 16'hffff : 16'd0;
      end
      if (assist_en && !assist_ok_reg && assist_valid) begin
        assist_ok_reg   <= 1'b1;
        assist_word_reg <= assist_data;
      end else if (need_assist && assist_valid) begin
        assist_word_reg  <= assist_data;
        assist_index_reg <= assist_index_reg + 1'b1;
      end
      if (step_pipe_reg[1] && code_epoch) begin
        if (sym_pos_reg >= sym_last) begin
          sym_pos_reg <= 5'd0;
          symbol_reg  <= symbol_reg + 1'b1;
        end else begin
          sym_pos_reg <= sym_pos_reg + 1'b1;
        end
      end
    end
  end

  // outputs of the replica stage
  always @(posedge clk) begin
    if (!rst_n || stop || (state_reg == E_IDLE)) begin
      rep_valid_reg  <= 1'b0;
      underrun_reg   <= 1'b0;
      assist_pop_reg <= 1'b0;
    end else begin
      rep_valid_reg <= instant3;
      underrun_reg <= need_assist && !assist_valid;
      assist_pop_reg <= (assist_en && !assist_ok_reg && assist_valid) ||
          (need_assist && assist_valid);
    end
    rep_value_reg <= chip_bit ^ sub_bit ^ sec_bit ^ assist_bit;
  end

  // The switch sample of a segment arrives as seg_offset, only the top
  // fraction bit of the code phase matters for the subcarrier, and the aiding
  // product is truncated below bit 62
  // verilator lint_off UNUSEDSIGNAL
  wire unused_bits = ^{seg_first[`CPG_SEG_START], seg_data[`CPG_SEG_START],
      state_frac[`CPG_CODE_FRAC_W-2:0], sec_last[XW], sec_last[5:0],
      mul_product[AID_SHIFT-1:0]};
  // verilator lint_on UNUSEDSIGNAL

  assign code_req_valid = req_valid_reg;
  assign code_req_secondary = fetch_sec_reg;
  assign code_req_word = fetch_word_reg;
  assign car_valid = step_pipe_reg[1];
  assign car_index = carrier_index;
  assign rep_valid = rep_valid_reg;
  assign rep_value = rep_value_reg;
  assign primed = (state_reg == E_RUN) || ((state_reg >= E_EV_WAIT) && (state_reg <= E_DONE));
  assign seg_take = seg_take_reg;
  assign seg_late = seg_late_reg;
  assign underrun = underrun_reg;
  assign quiet = !fetch_busy_reg && !req_valid_reg;
  assign assist_pop = assist_pop_reg;

endmodule
