// Formal harness of the dump bookkeeping in cpg_corr_lane_dp
`include "cpg_defs.vh"
`include "cpg_corr_defs.vh"

module cpg_corr_dump_fv #(
    parameter COUNT_W = 12
) (
    input clk,

    // turn order: a turn of the followed channel or of another one
    input begin_turn,
    input followed_turn,
    input restart,
    input stop,
    input go_now,
    input halt,

    // everything else about a turn is free
    input [         `CPG_CTXB_W-1:0] free_ctx,
    input [         `CPG_FREQ_W-1:0] free_freq,
    input [         `CPG_FREQ_W-1:0] free_rate,
    input [    `CPG_CODE_RATE_W-1:0] free_code_rate,
    input                            free_skip_first,
    input                            free_stop,
    input                            switch_mid,
    input [     `CPG_BLOCK_LOG2-1:0] switch_offset,
    input [    `CPG_CODE_RATE_W-1:0] switch_code_rate,
    input [         `CPG_CHIP_W-1:0] code_len,
    input [      `CPG_SEC_INDEX_W:0] sec_len,
    input [`CPG_CORR_BLOCK_ID_W-1:0] free_block,
    input                            sample_avail
);

  localparam CW = COUNT_W;
  localparam [CW-1:0] LAG = `CPG_CORR_LAG;
  localparam [10:0] MIN_PERIOD = 11'd1056;

  // Reset in the first cycle only, and a time break (halt) at any time after it. The
  // datapath's stage flags past the reset ones clear within a few cycles, long before
  // the prep stage can plan a turn, because the ring starts again after a break.
  reg        started_reg = 1'b0;
  reg  [3:0] warm_reg;
  wire       rst_n = started_reg;
  wire       dp_rst_n = rst_n && !halt;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (!dp_rst_n) warm_reg <= 4'd0;
    else if (warm_reg != 4'd15) warm_reg <= warm_reg + 1'b1;
  end

  // code length within the NCO rules
  always @(*) begin
    assume (code_len != 0 && code_len <= `CPG_CODE_MAX_CHIPS);
  end

  // ---------------------------------------------------------------------------
  // Turns, in the order the lane runs them
  // ---------------------------------------------------------------------------
  localparam [2:0] T_IDLE = 3'd0;
  localparam [2:0] T_LOAD = 3'd1;
  localparam [2:0] T_CODE = 3'd2;
  localparam [2:0] T_RUN = 3'd3;
  localparam [2:0] T_SAVE = 3'd4;

  reg [2:0] turn_state_reg;
  reg followed_reg;
  reg skip_first_reg;
  reg stop_reg;
  reg [`CPG_CORR_BLOCK_ID_W-1:0] block_reg;
  reg [`CPG_CORR_BLOCK_ID_W-1:0] followed_block_reg;
  reg running_reg;

  wire load = rst_n && warm_reg == 4'd15 && turn_state_reg == T_IDLE && begin_turn;
  wire go = turn_state_reg == T_CODE && go_now;
  wire start_turn = load && followed_turn && (!running_reg || restart);
  wire stop_turn = load && followed_turn && running_reg && !restart && stop;
  wire done;
  wire dump_valid;
  wire [`CPG_CTXB_W-1:0] save_ctx;
  wire [`CPG_CORR_TURN_W-1:0] turn_len = stop_reg ? `CPG_CORR_LAG : `CPG_BLOCK_LEN;

  always @(posedge clk) begin
    if (!dp_rst_n) begin
      turn_state_reg <= T_IDLE;
    end else begin
      case (turn_state_reg)
        T_IDLE:  if (load) turn_state_reg <= T_LOAD;
        T_LOAD:  turn_state_reg <= T_CODE;
        T_CODE:  if (go_now) turn_state_reg <= T_RUN;
        T_RUN:   if (done) turn_state_reg <= T_SAVE;
        default: turn_state_reg <= T_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (load) begin
      followed_reg   <= followed_turn;
      skip_first_reg <= followed_turn ? start_turn : free_skip_first && !free_stop;
      stop_reg       <= followed_turn ? stop_turn : free_stop;
      block_reg      <= followed_turn ? (start_turn ? free_block : followed_block_reg) : free_block;
    end
  end

  // the followed channel's saved context: code phase, open dump and flags
  // kept field by field, so the rest of the context drops out of the model
  reg [`CPG_CODE_FRAC_W-1:0] saved_frac_reg;
  reg [     `CPG_CHIP_W-1:0] saved_chip_reg;
  reg [   `CPG_PERIOD_W-1:0] saved_period_reg;
  reg [`CPG_SEC_INDEX_W-1:0] saved_sec_reg;
  reg                        saved_pend_valid_reg;
  reg [`CPG_CORR_TURN_W-1:0] saved_pend_turn_reg;
  reg [    `CPG_INDEX_W-1:0] saved_pend_index_reg;
  reg [   `CPG_PERIOD_W-1:0] saved_pend_period_reg;
  reg                        saved_partial_reg;
  reg [     `CPG_CTXB_W-1:0] load_ctx;

  always @(posedge clk) begin
    if (!dp_rst_n) begin
      running_reg <= 1'b0;
    end else if (start_turn) begin
      running_reg <= 1'b1;
    end else if (turn_state_reg == T_SAVE && followed_reg && stop_reg) begin
      running_reg <= 1'b0;
    end
    if (load && followed_turn) begin
      followed_block_reg <= (start_turn ? free_block : followed_block_reg) + 1'b1;
    end
    if (turn_state_reg == T_SAVE && followed_reg) begin
      saved_frac_reg        <= save_ctx[`CPG_CTXB_CODE_FRAC];
      saved_chip_reg        <= save_ctx[`CPG_CTXB_CODE_CHIP];
      saved_period_reg      <= save_ctx[`CPG_CTXB_CODE_PERIOD];
      saved_sec_reg         <= save_ctx[`CPG_CTXB_SEC_INDEX];
      saved_pend_valid_reg  <= save_ctx[`CPG_CTXB_PEND_VALID];
      saved_pend_turn_reg   <= {{(`CPG_CORR_TURN_W - `CPG_CTXB_PEND_TURN_W) {1'b0}}, save_ctx[`CPG_CTXB_PEND_TURN]};
      saved_pend_index_reg  <= save_ctx[`CPG_CTXB_PEND_INDEX];
      saved_pend_period_reg <= save_ctx[`CPG_CTXB_PEND_PERIOD];
      saved_partial_reg     <= save_ctx[`CPG_CTXB_FLAG_PARTIAL];
    end
  end

  always @(*) begin
    load_ctx = free_ctx;
    if (followed_turn && !start_turn) begin
      load_ctx[`CPG_CTXB_CODE_FRAC]    = saved_frac_reg;
      load_ctx[`CPG_CTXB_CODE_CHIP]    = saved_chip_reg;
      load_ctx[`CPG_CTXB_CODE_PERIOD]  = saved_period_reg;
      load_ctx[`CPG_CTXB_SEC_INDEX]    = saved_sec_reg;
      load_ctx[`CPG_CTXB_PEND_VALID]   = saved_pend_valid_reg;
      load_ctx[`CPG_CTXB_PEND_TURN]    = saved_pend_turn_reg[`CPG_CTXB_PEND_TURN_W-1:0];
      load_ctx[`CPG_CTXB_PEND_INDEX]   = saved_pend_index_reg;
      load_ctx[`CPG_CTXB_PEND_PERIOD]  = saved_pend_period_reg;
      load_ctx[`CPG_CTXB_FLAG_PARTIAL] = saved_partial_reg;
    end
    if (start_turn) begin
      // as the prep stage builds a START context
      load_ctx[`CPG_CTXB_PEND_VALID]   = 1'b0;
      load_ctx[`CPG_CTXB_FLAG_PARTIAL] = 1'b1;
    end
  end

  // Code and sample words are not modelled, so the window inputs are free
  cpg_corr_lane_dp u_dp (
      .clk              (clk),
      .rst_n            (dp_rst_n),
      .load             (load),
      .go               (go),
      .load_ctx         (load_ctx),
      .load_freq        (free_freq),
      .load_rate        (free_rate),
      .load_code_rate   (free_code_rate),
      .load_freq_o      (free_freq),
      .load_rate_o      (free_rate),
      .load_code_dll    (free_code_rate[`CPG_CODE_CORR_W-1:0]),
      .gen_enable       (!stop_reg),
      .skip_first       (skip_first_reg),
      .turn_len         (turn_len),
      .switch_mid       (switch_mid),
      .switch_offset    (switch_offset),
      .switch_freq      (free_freq),
      .switch_rate      (free_rate),
      .switch_code_rate (switch_code_rate),
      .code_len         (code_len),
      .sec_len          (sec_len),
      .boc              (1'b0),
      .spacing1         (5'd10),
      .spacing2         (5'd20),
      .block            (block_reg),
      .block_next       (block_reg + 1'b1),
      .prev_invalid     (1'b0),
      .cur_invalid      (1'b0),
      .late_corr        (1'b0),
      .seg_late         (1'b0),
      .epoch_present    (1'b0),
      .epoch_offset     (10'd0),
      .channel          (6'd0),
      .run              (8'd0),
      .overrun          (1'b0),
      .chip_prev        (1'b0),
      .chip_cur         (1'b0),
      .chip_next        (1'b0),
      .chip_step        (),
      .sec_word         (64'd0),
      .sample_avail     (sample_avail),
      .sample_i         (6'd0),
      .sample_q         (6'd0),
      .sample_pop       (),
      .dump_valid       (dump_valid),
      .dump_data        (),
      .snap_done        (),
      .snap_period      (),
      .snap_chip        (),
      .snap_frac        (),
      .snap_cycles      (),
      .snap_carrier_frac(),
      .snap_freq        (),
      .snap_rate        (),
      .busy             (),
      .done             (done),
      .save_ctx         (save_ctx),
      .sample_underrun  ()
  );

  // ---------------------------------------------------------------------------
  // Followed channel: samples generated and accumulated since its start
  // ---------------------------------------------------------------------------
  wire in_followed = dp_rst_n && followed_reg && turn_state_reg != T_IDLE;
  wire advance = in_followed && u_dp.advance;
  wire epoch = in_followed && u_dp.code_epoch;
  wire close = in_followed && u_dp.close9_reg;
  wire accumulate = in_followed && u_dp.active9_reg;

  // An epoch is flagged two cycles after the step that reaches it
  reg  [CW-1:0] gen_index_reg;
  reg  [CW-1:0] stepped1_reg;
  reg  [CW-1:0] stepped2_reg;
  reg  [  10:0] since_reg;
  reg           advance1_reg;

  always @(posedge clk) begin
    if (start_turn) begin
      gen_index_reg <= {CW{1'b0}};
      since_reg     <= 11'h7ff;
    end else begin
      if (advance) gen_index_reg <= gen_index_reg + 1'b1;
      if (epoch) begin
        since_reg <= {10'd0, advance1_reg} + {10'd0, advance};
      end else if (advance && since_reg != 11'h7ff) begin
        since_reg <= since_reg + 1'b1;
      end
    end
    stepped1_reg <= gen_index_reg + 1'b1;
    stepped2_reg <= stepped1_reg;
    advance1_reg <= advance;
  end

  // Code periods are longer than 1055 samples, as the NCO rules require. The span
  // runs from the step after the last epoch to the step that reached this one.
  always @(*) begin
    if (epoch) assume (since_reg - {10'd0, advance1_reg} >= MIN_PERIOD);
  end

  // the dump opened by each epoch and the samples accumulated since the last close
  reg          open_reg;
  reg [CW-1:0] open_index_reg;
  reg [CW-1:0] last_index_reg;
  reg [CW-1:0] corr_index_reg;
  reg [CW-1:0] counted_reg;
  reg          closed_once_reg;
  reg [31:0]   period_reg;
  reg [31:0]   open_period_reg;
  reg [CW-1:0] start_base_reg;
  wire [`CPG_INDEX_W-1:0] free_base = {free_block, 10'd0};

  always @(posedge clk) begin
    if (start_turn) begin
      open_reg        <= 1'b0;
      last_index_reg  <= {CW{1'b0}};
      corr_index_reg  <= {CW{1'b0}};
      counted_reg     <= {CW{1'b0}};
      closed_once_reg <= 1'b0;
      period_reg      <= free_ctx[`CPG_CTXB_CODE_PERIOD];
      start_base_reg  <= free_base[CW-1:0];
    end else begin
      if (epoch) begin
        open_reg        <= 1'b1;
        open_index_reg  <= stepped2_reg;
        open_period_reg <= period_reg;
        period_reg      <= period_reg + 1'b1;
      end
      if (close) begin
        open_reg        <= 1'b0;
        last_index_reg  <= open_index_reg;
        counted_reg     <= accumulate ? 1'b1 : 1'b0;
        closed_once_reg <= 1'b1;
      end else if (accumulate) begin
        counted_reg <= counted_reg + 1'b1;
      end
      if (accumulate) corr_index_reg <= corr_index_reg + 1'b1;
    end
  end

  // where the turn began, in samples generated and accumulated
  reg [CW-1:0] gen_base_reg;
  reg [CW-1:0] corr_base_reg;

  always @(posedge clk) begin
    if (load && followed_turn) begin
      gen_base_reg  <= start_turn ? {CW{1'b0}} : gen_index_reg;
      corr_base_reg <= start_turn ? {CW{1'b0}} : corr_index_reg;
    end
  end

  always @(posedge clk) begin
    if (rst_n && running_reg) begin
      // one epoch per code period: the last dump has closed before the next epoch
      if (epoch) assert (!open_reg);

      // a close only on the epoch sample, with one period's samples summed
      if (close) begin
        assert (open_reg);
        assert (accumulate);
        assert (corr_index_reg == open_index_reg);
        assert (counted_reg == open_index_reg - last_index_reg);
        assert (u_dp.pend_period_reg == open_period_reg);
        assert (u_dp.pend_index_reg[CW-1:0] == start_base_reg + open_index_reg);
        assert (u_dp.flag_partial_reg == !closed_once_reg);
      end

      // and never a missed one
      if (accumulate && open_reg && corr_index_reg == open_index_reg) assert (close);

      // A STOP turn sends the dumps whose epoch is before the stop sample and no other
      if (followed_reg && stop_reg && turn_state_reg != T_IDLE) begin
        assert (!epoch);
        if (close) assert (open_index_reg != gen_index_reg);
        if (turn_state_reg == T_SAVE) assert (!open_reg || open_index_reg == gen_index_reg);
      end
    end
  end

  // a time break drops the dumps not yet sent
  reg broken_reg;

  always @(posedge clk) begin
    if (!rst_n || load) broken_reg <= 1'b0;
    else if (halt) broken_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n && broken_reg) begin
      assert (!dump_valid);
      assert (turn_state_reg == T_IDLE && !u_dp.close9_reg && !u_dp.close10_reg);
      assert (!u_dp.capture_valid_reg);
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants that make the proof inductive
  // ---------------------------------------------------------------------------
  localparam TW = `CPG_CORR_TURN_W;
  integer stage;
  wire [CW-1:0] gen_count = u_dp.gen_count_reg;

  // turn samples that have left stage 9
  wire [CW-1:0] drain = u_dp.drain_reg;
  wire [CW-1:0] passed = u_dp.running_reg ? (gen_count >= 9 ? gen_count - 9 : 0) :
      u_dp.drain_reg != 0 ? turn_len + 1 - drain : turn_len;
  wire between = turn_state_reg == T_IDLE || !followed_reg;
  wire waiting = followed_reg && (turn_state_reg == T_LOAD || turn_state_reg == T_CODE);
  wire [CW-1:0] skip_lag = skip_first_reg ? LAG : {CW{1'b0}};
  wire [CW-1:0] point9 = u_dp.stage_count_reg[8*`CPG_CORR_TURN_W+:`CPG_CORR_TURN_W];
  wire [CW-1:0] since_open = gen_index_reg - open_index_reg;
  wire [CW-1:0] ahead = open_index_reg - corr_index_reg;
  wire [CW-1:0] pend_turn = u_dp.pend_turn_reg;
  wire [`CPG_INDEX_W-1:0] followed_base = {followed_block_reg, 10'd0};
  wire [`CPG_INDEX_W-1:0] turn_base = {block_reg, 10'd0};
  wire [CW-1:0] saved_pend_turn = saved_pend_turn_reg;

  always @(posedge clk) begin
    if (rst_n) begin
      assert (turn_state_reg <= T_SAVE);
      if (turn_state_reg != T_IDLE) assert (u_dp.gen_count_reg <= turn_len);
      if (u_dp.running_reg) assert (u_dp.gen_count_reg < turn_len);
      if (turn_state_reg != T_RUN) begin
        assert (!u_dp.running_reg && u_dp.drain_reg == 0 && !u_dp.done_reg);
        assert (u_dp.stage_valid_reg == 0);
      end else begin
        // the stage pipeline holds the last steps of the turn, in order
        for (stage = 1; stage <= 8; stage = stage + 1) begin
          if (u_dp.running_reg) begin
            assert (u_dp.stage_valid_reg[stage] == (u_dp.gen_count_reg >= stage));
            if (u_dp.gen_count_reg >= stage) begin
              assert (u_dp.stage_count_reg[(stage-1)*TW+:TW] == u_dp.gen_count_reg - stage);
            end
          end else if (u_dp.drain_reg != 0) begin
            assert (u_dp.drain_reg <= 10 && u_dp.gen_count_reg == turn_len);
            assert (u_dp.stage_valid_reg[stage] == (stage + u_dp.drain_reg >= 11));
            if (stage + u_dp.drain_reg >= 11) begin
              assert (u_dp.stage_count_reg[(stage-1)*TW+:TW] == turn_len + 10 - stage - u_dp.drain_reg);
            end
          end else begin
            assert (u_dp.stage_valid_reg[stage] == 1'b0 || u_dp.gen_count_reg == 0);
          end
        end
      end
      if (turn_state_reg == T_LOAD || turn_state_reg == T_CODE) begin
        assert (u_dp.gen_count_reg == 0 && !u_dp.close9_reg);
      end
    end
    if (rst_n && running_reg) begin
      assert (counted_reg == corr_index_reg - last_index_reg);
      if (open_reg) begin
        assert (since_reg[10:6] == 0 && since_reg[5:0] == since_open[5:0] && since_open[CW-1:6] == 0);
        assert (ahead < 64);
      end
      if (between) begin
        assert (followed_base[CW-1:0] == start_base_reg + gen_index_reg);
        assert (gen_index_reg - corr_index_reg == LAG);
        assert (saved_pend_valid_reg == open_reg);
        assert (saved_period_reg == period_reg);
        assert (saved_partial_reg == !closed_once_reg);
        if (open_reg) begin
          assert (ahead <= LAG);
          assert (saved_pend_turn == ahead);
          assert (saved_pend_period_reg == open_period_reg);
          assert (saved_pend_index_reg[CW-1:0] == start_base_reg + open_index_reg);
        end
      end else begin
        assert (turn_base[CW-1:0] == start_base_reg + gen_base_reg);
        assert (followed_block_reg == block_reg + 1'b1);
        assert (gen_index_reg == gen_base_reg + (stop_reg ? {CW{1'b0}} : gen_count));
        assert (gen_base_reg - corr_base_reg == LAG - skip_lag);
        if (skip_first_reg) assert (gen_base_reg == 0 && corr_base_reg == 0);
        assert (u_dp.pend_valid_reg == open_reg);
        assert (u_dp.u_code.period_reg == period_reg);
        assert (u_dp.flag_partial_reg == !closed_once_reg);
        if (waiting) begin
          assert (corr_index_reg == corr_base_reg);
        end else begin
          assert (corr_index_reg == corr_base_reg + (passed > skip_lag ? passed - skip_lag : {CW{1'b0}}));
        end
        if (accumulate) begin
          assert (corr_index_reg == corr_base_reg + point9 - skip_lag);
        end
        if (open_reg) begin
          assert (pend_turn == open_index_reg - corr_base_reg + skip_lag);
          assert (u_dp.pend_period_reg == open_period_reg);
          assert (u_dp.pend_index_reg[CW-1:0] == start_base_reg + open_index_reg);
        end
      end
    end
  end

endmodule
