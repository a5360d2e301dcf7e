// Handover fast-forward engine of channel control.
//
// A request names a channel, a search result and a peak. We fetch the result's
// seed and the channel's target configuration, build the channel's NCO state at
// the search's start block S, and step it block by block through the channel's
// own prediction segments until the block is at least two ahead of the band.
// The carrier recurrence runs one block per cycle (two at a segment switch),
// and the phase and code sums follow it in a pipeline.
`include "cpg_defs.vh"

module cpg_chan_ff #(
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,
    input time_break,

    input                  ff_req_valid,
    output                 ff_req_ready,
    input  [`CPG_CH_W-1:0] ff_req_channel,
    input  [         15:0] ff_req_result,
    input  [          2:0] ff_req_peak,

    output                        ff_done_valid,
    output [       `CPG_CH_W-1:0] ff_done_channel,
    output                        ff_done_ok,
    output [                 3:0] ff_done_reason,
    output [    `CPG_BLOCK_W-1:0] ff_done_block,
    output [`CPG_NCO_STATE_W-1:0] ff_done_state,
    output [                31:0] ff_done_cycles,

    // Only the block number of a stream index is used, and the L5 stream
    // only in the L1/L5 build
    /* verilator lint_off UNUSEDSIGNAL */
    input                    l1_stream_valid,
    input [`CPG_INDEX_W-1:0] l1_stream_index,
    input                    l5_stream_valid,
    input [`CPG_INDEX_W-1:0] l5_stream_index,
    /* verilator lint_on UNUSEDSIGNAL */

    output        ho_req_valid,
    input         ho_req_ready,
    output [15:0] ho_req_result,
    output [ 2:0] ho_req_peak,

    input                   ho_rsp_valid,
    input                   ho_rsp_ok,
    input [`CPG_SEED_W-1:0] ho_rsp_seed,

    output                     tcfg_req_valid,
    input                      tcfg_req_ready,
    output [`CPG_TARGET_W-1:0] tcfg_req_target,
    input                      tcfg_rsp_valid,
    // BOC and the spare bits do not move the NCOs
    /* verilator lint_off UNUSEDSIGNAL */
    input  [  `CPG_TCFG_W-1:0] tcfg_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */

    output                     seg_req_valid,
    input                      seg_req_ready,
    output [`CPG_TARGET_W-1:0] seg_req_target,
    input                      seg_rsp_valid,
    input                      seg_rsp_present,
    input  [   `CPG_SEG_W-1:0] seg_rsp_data,

    output                     seg_pop_valid,
    output [`CPG_TARGET_W-1:0] seg_pop_target
);

  localparam NUM_CH = L5_EN ? `CPG_MAX_CH : `CPG_NUM_L1_CH;
  localparam [`CPG_CH_W-1:0] LAST_CH = NUM_CH - 1;
  localparam [`CPG_CH_W-1:0] FIRST_L5_CH = `CPG_NUM_L1_CH;
  localparam FW = `CPG_FREQ_W;
  localparam RW = `CPG_RATE_W;
  localparam JW = `CPG_JERK_W;
  localparam BW = `CPG_BLOCK_W;
  localparam GW = `CPG_CODE_CORR_W;
  localparam [BW-1:0] ONE_BLOCK = 1;
  localparam [BW-1:0] TWO_BLOCKS = 2;

  `include "cpg_gen_add.vh"

  // answer codes, after the refusal codes of channel control
  localparam [3:0] REASON_NONE = 4'd0;
  localparam [3:0] REASON_TIME_BREAK = 4'd5;
  localparam [3:0] REASON_NOT_HELD = 4'd6;
  localparam [3:0] REASON_BAD_BAND = 4'd7;
  localparam [3:0] REASON_BAD_CHANNEL = 4'd8;
  localparam [3:0] REASON_SEG_LATE = 4'd9;
  localparam [3:0] REASON_SEG_WAIT = 4'd10;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_FETCH = 3'd1;
  localparam [2:0] ST_OFFSET = 3'd2;
  localparam [2:0] ST_SETUP = 3'd3;
  localparam [2:0] ST_RUN = 3'd4;
  localparam [2:0] ST_DRAIN = 3'd5;
  localparam [2:0] ST_FLUSH = 3'd6;

  // lookup progress
  localparam [1:0] LK_NONE = 2'd0;
  localparam [1:0] LK_ASK = 2'd1;
  localparam [1:0] LK_WAIT = 2'd2;
  localparam [1:0] LK_DONE = 2'd3;

  // The pipelines behind the recurrence are empty this long after the last piece
  localparam [3:0] DRAIN_CYCLES = 4'd14;
  // Longest wait for an absent head segment, above the 1,024-cycle fetch retry
  localparam [11:0] SEG_WAIT_CYCLES = 12'd4095;

  reg [2:0] state_reg;
  reg [1:0] ho_lookup_reg;
  reg [1:0] tcfg_lookup_reg;

  // request
  reg [`CPG_CH_W-1:0] channel_reg;
  reg [15:0] result_reg;
  reg [2:0] peak_reg;
  reg band_reg;
  reg [31:0] cycles_reg;

  // seed
  reg seed_ok_reg;
  reg seed_band_reg;
  reg [BW-1:0] start_block_reg;
  reg [31:0] bin_spacing_reg;
  reg [31:0] rate_step_reg;
  reg [8:0] hypothesis_reg;
  reg [3:0] bin_reg;
  reg [1:0] rate_index_reg;
  reg [`CPG_PERIOD_W-1:0] code_period_reg;
  reg [`CPG_CHIP_W-1:0] code_chip_reg;
  reg [`CPG_CODE_FRAC_W-1:0] code_frac_reg;
  reg [`CPG_SEC_INDEX_W-1:0] sec_index_reg;

  // target configuration
  reg [13:0] code_len_reg;
  reg [11:0] sec_len_reg;
  reg tcfg_band_reg;
  reg [`CPG_KAID_W-1:0] kaid_reg;
  reg [`CPG_CODE_RATE_W-1:0] code_nom_reg;

  // handover offsets
  reg [FW-1:0] bin_offset_reg;
  reg [RW-1:0] rate_offset_reg;

  // recurrence at the start of block blk_reg, each 64-bit word in two halves
  reg [BW-1:0] blk_reg;
  reg [31:0] freq_p_low_reg;
  reg [31:0] freq_p_high_reg;
  reg [31:0] freq_o_low_reg;
  reg [31:0] freq_o_high_reg;
  reg [31:0] rate_p_low_reg;
  reg [31:0] rate_p_high_reg;
  reg [31:0] rate_o_low_reg;
  reg [31:0] rate_o_high_reg;
  reg [JW-1:0] jerk_reg;
  reg [GW-1:0] code_seg_reg;
  wire [RW-1:0] rate_o = {rate_o_high_reg, rate_o_low_reg};
  reg fresh_reg;
  reg split_reg;
  reg late_reg;
  reg starved_reg;
  reg [11:0] wait_reg;
  reg [3:0] drain_reg;

  // adds pending on the high halves
  reg freq_p_step_reg;
  reg freq_p_carry_reg;
  reg freq_o_step_reg;
  reg [31:0] freq_o_addend_reg;
  reg freq_o_carry_reg;
  reg rate_p_up_reg;
  reg rate_p_down_reg;
  reg [31:0] rate_o_addend_reg;
  reg rate_o_carry_reg;
  reg [1:0] rate_p_top_reg;
  reg [1:0] rate_o_top_reg;

  // piece on its way to the pipelines, low halves first
  reg early_valid_reg;
  reg early_back_reg;
  reg early_head_reg;
  reg [31:0] early_freq_p_low_reg;
  reg [31:0] early_freq_o_low_reg;
  reg [31:0] early_rate_p_low_reg;
  reg [31:0] early_head_freq_reg;
  reg [31:0] early_head_rate_reg;
  reg [31:0] early_offset_reg;
  reg early_carry_reg;
  reg [GW-1:0] early_code_seg_reg;
  reg [12:0] early_steps_reg;

  // piece handed to the pipelines
  reg piece_valid_reg;
  reg piece_back_reg;
  reg [FW-1:0] piece_freq_p_reg;
  reg [FW-1:0] piece_freq_o_reg;
  reg [RW-1:0] piece_rate_p_reg;
  reg [GW-1:0] piece_code_seg_reg;
  reg [12:0] piece_steps_reg;

  // current blocks of the bands plus two
  reg [BW-1:0] limit_l1_reg;
  reg [BW-1:0] limit_l5_reg;

  // answer
  reg done_valid_reg;
  reg done_ok_reg;
  reg [3:0] done_reason_reg;
  reg [BW-1:0] done_block_reg;
  reg [`CPG_NCO_STATE_W-1:0] done_state_reg;
  reg [31:0] done_cycles_reg;

  // ---------------------------------------------------------------------
  // Bands
  // ---------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      limit_l1_reg <= {BW{1'b0}};
    end else if (l1_stream_valid) begin
      limit_l1_reg <= l1_stream_index[`CPG_BLOCK_LOG2+BW-1:`CPG_BLOCK_LOG2] + TWO_BLOCKS;
    end
  end

  generate
    if (L5_EN != 0) begin : g_l5
      always @(posedge clk) begin
        if (!rst_n) begin
          limit_l5_reg <= {BW{1'b0}};
        end else if (l5_stream_valid) begin
          limit_l5_reg <= l5_stream_index[`CPG_BLOCK_LOG2+BW-1:`CPG_BLOCK_LOG2] + TWO_BLOCKS;
        end
      end
    end else begin : g_no_l5
      always @(posedge clk) begin
        limit_l5_reg <= {BW{1'b0}};
      end
    end
  endgenerate

  wire [BW-1:0] limit = band_reg ? limit_l5_reg : limit_l1_reg;

  // ---------------------------------------------------------------------
  // Segments
  // ---------------------------------------------------------------------
  wire seg_head_ready;
  wire seg_busy;
  wire [BW-1:0] head_block;
  wire [9:0] head_offset;
  wire [FW-1:0] head_freq;
  wire [RW-1:0] head_rate;
  wire [JW-1:0] head_jerk;
  wire [GW-1:0] head_code;
  wire [FW-1:0] head_freq_end;
  wire [RW-1:0] head_rate_end;
  wire [FW-1:0] head_offset_step;
  wire consume;

  cpg_chan_ff_seg u_seg (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (state_reg == ST_RUN),
      .band            (band_reg),
      .target          (channel_reg),
      .rate_o_step     (rate_o[RW-1:`CPG_RATE_SHIFT]),
      .consume         (consume),
      .seg_req_valid   (seg_req_valid),
      .seg_req_ready   (seg_req_ready),
      .seg_req_target  (seg_req_target),
      .seg_rsp_valid   (seg_rsp_valid),
      .seg_rsp_present (seg_rsp_present),
      .seg_rsp_data    (seg_rsp_data),
      .seg_pop_valid   (seg_pop_valid),
      .seg_pop_target  (seg_pop_target),
      .head_ready      (seg_head_ready),
      .busy            (seg_busy),
      .head_block      (head_block),
      .head_offset     (head_offset),
      .head_freq       (head_freq),
      .head_rate       (head_rate),
      .head_jerk       (head_jerk),
      .head_code       (head_code),
      .head_freq_end   (head_freq_end),
      .head_rate_end   (head_rate_end),
      .head_offset_step(head_offset_step)
  );

  // ---------------------------------------------------------------------
  // Block decisions
  // ---------------------------------------------------------------------
  wire [BW-1:0] ahead = blk_reg - limit;
  wire [BW-1:0] head_distance = head_block - blk_reg;
  wire head_before = head_distance[BW-1];
  wire head_here = head_distance == {BW{1'b0}};
  wire running = state_reg == ST_RUN;

  wire act_split_end = running && split_reg;
  wire act_stop = running && !split_reg && fresh_reg && !ahead[BW-1];
  wire act_open = running && !split_reg && !act_stop;
  wire act_load = act_open && seg_head_ready && (head_before || (head_here && head_offset == 10'd0));
  wire act_split = act_open && seg_head_ready && head_here && head_offset != 10'd0;
  wire act_block = act_open && (seg_head_ready ? (!head_before && !head_here) : starved_reg);
  wire act_stall = act_open && !seg_head_ready && !starved_reg;

  assign consume = act_load || act_split_end;

  // ---------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------
  wire accept = ff_req_valid && ff_req_ready;
  wire channel_bad = ff_req_channel > LAST_CH;
  wire request_band = ff_req_channel >= FIRST_L5_CH;
  wire lookups_done = ho_lookup_reg == LK_DONE && tcfg_lookup_reg == LK_DONE;
  wire lookups_idle = ho_lookup_reg != LK_ASK && ho_lookup_reg != LK_WAIT &&
      tcfg_lookup_reg != LK_ASK && tcfg_lookup_reg != LK_WAIT;
  wire band_bad = seed_band_reg != band_reg || tcfg_band_reg != band_reg;
  wire drained = drain_reg == DRAIN_CYCLES;
  wire abandon = time_break && state_reg != ST_IDLE && state_reg != ST_FLUSH;

  reg [2:0] state_next;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE: if (accept && !time_break && !channel_bad) state_next = ST_FETCH;
      ST_FETCH: if (lookups_done) state_next = (!seed_ok_reg || band_bad) ? ST_IDLE : ST_OFFSET;
      ST_OFFSET: state_next = ST_SETUP;
      ST_SETUP: state_next = ST_RUN;
      ST_RUN: if (act_stop) state_next = ST_DRAIN;
      ST_DRAIN: if (drained && !seg_busy) state_next = ST_IDLE;
      ST_FLUSH: if (drained && !seg_busy && lookups_idle) state_next = ST_IDLE;
      default: state_next = ST_IDLE;
    endcase
    if (abandon) state_next = ST_FLUSH;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // request capture and cycle count
  always @(posedge clk) begin
    if (accept) begin
      channel_reg <= ff_req_channel;
      result_reg  <= ff_req_result;
      peak_reg    <= ff_req_peak;
      band_reg    <= request_band;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || accept) begin
      cycles_reg <= 32'd1;
    end else begin
      cycles_reg <= cycles_reg + 32'd1;
    end
  end

  // seed and configuration lookups
  wire start_lookups = state_reg == ST_IDLE && accept && !time_break && !channel_bad;

  always @(posedge clk) begin
    if (!rst_n) begin
      ho_lookup_reg   <= LK_NONE;
      tcfg_lookup_reg <= LK_NONE;
    end else begin
      case (ho_lookup_reg)
        LK_ASK:  if (ho_req_ready) ho_lookup_reg <= LK_WAIT;
        LK_WAIT: if (ho_rsp_valid) ho_lookup_reg <= LK_DONE;
        default: ho_lookup_reg <= start_lookups ? LK_ASK : ho_lookup_reg;
      endcase
      case (tcfg_lookup_reg)
        LK_ASK:  if (tcfg_req_ready) tcfg_lookup_reg <= LK_WAIT;
        LK_WAIT: if (tcfg_rsp_valid) tcfg_lookup_reg <= LK_DONE;
        default: tcfg_lookup_reg <= start_lookups ? LK_ASK : tcfg_lookup_reg;
      endcase
    end
  end

  // seed fields (result record words, then the peak)
  function automatic [31:0] seed_word;
    input [`CPG_SEED_W-1:0] seed;
    input integer index;
    seed_word = seed[32*index+:32];
  endfunction

  wire seed_take = ho_lookup_reg == LK_WAIT && ho_rsp_valid;

  always @(posedge clk) begin
    if (seed_take) begin
      seed_ok_reg     <= ho_rsp_ok;
      seed_band_reg   <= ho_rsp_seed[21];
      start_block_reg <= seed_word(ho_rsp_seed, 1);
      sec_index_reg   <= ho_rsp_seed[64+26:64+16];
      bin_spacing_reg <= seed_word(ho_rsp_seed, 4);
      rate_step_reg   <= seed_word(ho_rsp_seed, 5);
      code_frac_reg   <= {ho_rsp_seed[18*32+7:18*32], seed_word(ho_rsp_seed, 17)};
      code_chip_reg   <= ho_rsp_seed[18*32+21:18*32+8];
      code_period_reg <= seed_word(ho_rsp_seed, 19);
      hypothesis_reg  <= ho_rsp_seed[672+8:672];
      bin_reg         <= ho_rsp_seed[672+12:672+9];
      rate_index_reg  <= ho_rsp_seed[672+14:672+13];
    end
  end

  always @(posedge clk) begin
    if (tcfg_lookup_reg == LK_WAIT && tcfg_rsp_valid) begin
      code_len_reg  <= tcfg_rsp_data[`CPG_TCFG_CODE_LEN];
      sec_len_reg   <= tcfg_rsp_data[`CPG_TCFG_SEC_LEN];
      tcfg_band_reg <= tcfg_rsp_data[`CPG_TCFG_BAND];
      kaid_reg      <= tcfg_rsp_data[`CPG_TCFG_KAID];
      code_nom_reg  <= tcfg_rsp_data[`CPG_TCFG_CODE_NOM];
    end
  end

  // bin and rate hypothesis of the peak
  wire signed [ 4:0] bin_index = $signed({1'b0, bin_reg}) - 5'sd8;
  wire signed [ 2:0] rate_index = $signed({1'b0, rate_index_reg}) - 3'sd2;
  // The bin offset is formed in two halves of the spacing. They are taken every
  // cycle from the seed, which stands one cycle before ST_OFFSET, and joined
  // there by the carry-select add.
  wire signed [21:0] bin_low = bin_index * $signed({1'b0, bin_spacing_reg[15:0]});
  wire signed [21:0] bin_high = bin_index * $signed({1'b0, bin_spacing_reg[31:16]});
  reg signed  [21:0] bin_low_reg;
  reg signed  [21:0] bin_high_reg;

  always @(posedge clk) begin
    bin_low_reg  <= bin_low;
    bin_high_reg <= bin_high;
  end

  // Only bits 37:0 of the 64-bit sum are the product
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] bin_sum = add_split(
      {{42{bin_low_reg[21]}}, bin_low_reg}, {{26{bin_high_reg[21]}}, bin_high_reg, 16'd0}, 1'b0
  );
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [37:0] bin_product = bin_sum[37:0];
  wire signed [34:0] rate_product = rate_index * $signed(rate_step_reg);

  always @(posedge clk) begin
    if (state_reg == ST_OFFSET) begin
      bin_offset_reg  <= {{(FW - 54) {bin_product[37]}}, bin_product, 16'd0};
      rate_offset_reg <= {{(RW - 35) {rate_product[34]}}, rate_product};
    end
  end

  // delay of the hypothesis in tracking samples: h * 10 on L1, h * 2 on L5
  wire [12:0] delay_steps = band_reg ? {3'd0, hypothesis_reg, 1'b0} :
      {1'b0, hypothesis_reg, 3'd0} + {3'd0, hypothesis_reg, 1'b0};

  // ---------------------------------------------------------------------
  // Recurrence
  // ---------------------------------------------------------------------
  // An add changes the low half of a word at once and the high half in the
  // next cycle, with the carry, so every high half stands for the block before
  // the low half. The jerk, a 32-bit signed step, moves the high half of R_p by
  // one at most. The high half of a frequency step comes from the high half
  // of its rate, which is then a cycle old as well. A load writes both halves
  // at once, which puts the high half a cycle early. No piece and no frequency
  // step reads a word in the cycle that loads it, so that does no harm.
  wire [32:0] freq_p_step_low = {1'b0, freq_p_low_reg} + {1'b0, rate_p_low_reg[29:8], 10'd0};
  wire [32:0] freq_o_step_low = {1'b0, freq_o_low_reg} + {1'b0, rate_o_low_reg[29:8], 10'd0};
  wire [32:0] freq_o_offset_low = {1'b0, freq_o_low_reg} + {1'b0, bin_offset_reg[31:0]};
  wire [32:0] rate_p_jerk_low = {1'b0, rate_p_low_reg} + {1'b0, jerk_reg};
  wire [32:0] rate_o_offset_low = {1'b0, rate_o_low_reg} + {1'b0, rate_offset_reg[31:0]};

  wire [31:0] freq_p_high_step = freq_p_step_reg ? {rate_p_high_reg[29:0], rate_p_top_reg} : 32'd0;
  wire [31:0] freq_o_high_step = freq_o_step_reg ? {rate_o_high_reg[29:0], rate_o_top_reg} :
      freq_o_addend_reg;

  always @(posedge clk) begin
    if (seed_take) begin
      freq_o_low_reg  <= seed_word(ho_rsp_seed, 7);
      freq_o_high_reg <= seed_word(ho_rsp_seed, 8);
      rate_o_low_reg  <= seed_word(ho_rsp_seed, 9);
      rate_o_high_reg <= seed_word(ho_rsp_seed, 10);
      freq_p_low_reg  <= seed_word(ho_rsp_seed, 11);
      freq_p_high_reg <= seed_word(ho_rsp_seed, 12);
      rate_p_low_reg  <= seed_word(ho_rsp_seed, 13);
      rate_p_high_reg <= seed_word(ho_rsp_seed, 14);
      jerk_reg        <= seed_word(ho_rsp_seed, 15);
      code_seg_reg    <= seed_word(ho_rsp_seed, 16);
    end else begin
      freq_p_high_reg <= freq_p_high_reg + freq_p_high_step + {31'd0, freq_p_carry_reg};
      freq_o_high_reg <= freq_o_high_reg + freq_o_high_step + {31'd0, freq_o_carry_reg};
      if (rate_p_up_reg) rate_p_high_reg <= rate_p_high_reg + 32'd1;
      else if (rate_p_down_reg) rate_p_high_reg <= rate_p_high_reg - 32'd1;
      rate_o_high_reg <= rate_o_high_reg + rate_o_addend_reg + {31'd0, rate_o_carry_reg};
      if (state_reg == ST_SETUP) begin
        freq_o_low_reg <= freq_o_offset_low[31:0];
        rate_o_low_reg <= rate_o_offset_low[31:0];
        blk_reg        <= start_block_reg;
      end else if (act_split_end) begin
        blk_reg         <= blk_reg + ONE_BLOCK;
        freq_p_low_reg  <= head_freq_end[31:0];
        freq_p_high_reg <= head_freq_end[63:32];
        freq_o_low_reg  <= freq_o_step_low[31:0];
        rate_p_low_reg  <= head_rate_end[31:0];
        rate_p_high_reg <= head_rate_end[63:32];
        jerk_reg        <= head_jerk;
        code_seg_reg    <= head_code;
      end else if (act_load) begin
        freq_p_low_reg  <= head_freq[31:0];
        freq_p_high_reg <= head_freq[63:32];
        rate_p_low_reg  <= head_rate[31:0];
        rate_p_high_reg <= head_rate[63:32];
        jerk_reg        <= head_jerk;
        code_seg_reg    <= head_code;
      end else if (act_block) begin
        blk_reg        <= blk_reg + ONE_BLOCK;
        freq_p_low_reg <= freq_p_step_low[31:0];
        freq_o_low_reg <= freq_o_step_low[31:0];
        rate_p_low_reg <= rate_p_jerk_low[31:0];
      end
    end
  end

  // Setup comes before the run and the run takes one action per cycle, so
  // these adds never meet
  wire setup_add = state_reg == ST_SETUP;
  wire freq_o_step_add = act_block || act_split_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      freq_p_step_reg   <= 1'b0;
      freq_p_carry_reg  <= 1'b0;
      freq_o_step_reg   <= 1'b0;
      freq_o_addend_reg <= 32'd0;
      freq_o_carry_reg  <= 1'b0;
      rate_p_up_reg     <= 1'b0;
      rate_p_down_reg   <= 1'b0;
      rate_o_addend_reg <= 32'd0;
      rate_o_carry_reg  <= 1'b0;
    end else begin
      freq_p_step_reg <= act_block;
      freq_p_carry_reg <= act_block && freq_p_step_low[32];
      freq_o_step_reg <= freq_o_step_add;
      freq_o_addend_reg <= setup_add ? bin_offset_reg[63:32] : 32'd0;
      freq_o_carry_reg <= setup_add ? freq_o_offset_low[32] : freq_o_step_add && freq_o_step_low[32];
      rate_p_up_reg <= act_block && rate_p_jerk_low[32] && !jerk_reg[JW-1];
      rate_p_down_reg <= act_block && !rate_p_jerk_low[32] && jerk_reg[JW-1];
      rate_o_addend_reg <= setup_add ? rate_offset_reg[63:32] : 32'd0;
      rate_o_carry_reg <= setup_add && rate_o_offset_low[32];
    end
  end

  always @(posedge clk) begin
    rate_p_top_reg <= rate_p_low_reg[31:30];
    rate_o_top_reg <= rate_o_low_reg[31:30];
  end

  always @(posedge clk) begin
    if (!rst_n || state_reg != ST_RUN) begin
      fresh_reg <= 1'b1;
      split_reg <= 1'b0;
    end else begin
      fresh_reg <= act_split_end || act_block;
      split_reg <= act_split;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || state_reg == ST_SETUP) begin
      late_reg    <= 1'b0;
      starved_reg <= 1'b0;
      wait_reg    <= 12'd0;
    end else begin
      if (act_load && head_before && blk_reg != start_block_reg) late_reg <= 1'b1;
      if (act_stall) begin
        wait_reg <= wait_reg + 12'd1;
        if (wait_reg == SEG_WAIT_CYCLES) starved_reg <= 1'b1;
      end else if (seg_head_ready) begin
        wait_reg <= 12'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || (state_reg != ST_DRAIN && state_reg != ST_FLUSH)) begin
      drain_reg <= 4'd0;
    end else if (!drained) begin
      drain_reg <= drain_reg + 4'd1;
    end
  end

  // ---------------------------------------------------------------------
  // Pieces: the delay at S goes first (code only), then every block or
  // part of a block
  // ---------------------------------------------------------------------
  // The low halves of a piece are taken in its own cycle and the high halves
  // a cycle later, when they have caught up. At the end of a split block the
  // piece takes the head segment's values, and its offset frequency is formed
  // in halves in the same way.
  wire [32:0] piece_offset_low = {1'b0, freq_o_low_reg} + {1'b0, head_offset_step[31:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      early_valid_reg <= 1'b0;
      piece_valid_reg <= 1'b0;
    end else begin
      early_valid_reg <= state_reg == ST_SETUP || act_block || act_split || act_split_end;
      piece_valid_reg <= early_valid_reg;
    end
  end

  always @(posedge clk) begin
    early_back_reg      <= state_reg == ST_SETUP;
    early_head_reg      <= act_split_end;
    early_head_freq_reg <= head_freq[63:32];
    early_head_rate_reg <= head_rate[63:32];
    early_offset_reg    <= act_split_end ? head_offset_step[63:32] : 32'd0;
    early_carry_reg     <= act_split_end && piece_offset_low[32];
    if (act_split_end) begin
      early_freq_p_low_reg <= head_freq[31:0];
      early_freq_o_low_reg <= piece_offset_low[31:0];
      early_rate_p_low_reg <= head_rate[31:0];
      early_code_seg_reg   <= head_code;
      early_steps_reg      <= 13'd1024 - {3'd0, head_offset};
    end else begin
      early_freq_p_low_reg <= freq_p_low_reg;
      early_freq_o_low_reg <= freq_o_low_reg;
      early_rate_p_low_reg <= rate_p_low_reg;
      early_code_seg_reg   <= code_seg_reg;
      if (state_reg == ST_SETUP) early_steps_reg <= delay_steps;
      else early_steps_reg <= act_split ? {3'd0, head_offset} : 13'd1024;
    end
  end

  wire [31:0] piece_freq_o_high = freq_o_high_reg + early_offset_reg + {31'd0, early_carry_reg};

  always @(posedge clk) begin
    piece_back_reg <= early_back_reg;
    piece_freq_p_reg <= {
      early_head_reg ? early_head_freq_reg : freq_p_high_reg, early_freq_p_low_reg
    };
    piece_freq_o_reg <= {piece_freq_o_high, early_freq_o_low_reg};
    piece_rate_p_reg <= {
      early_head_reg ? early_head_rate_reg : rate_p_high_reg, early_rate_p_low_reg
    };
    piece_code_seg_reg <= early_code_seg_reg;
    piece_steps_reg <= early_steps_reg;
  end

  // carrier phase advance of each piece, from a state with P = 0
  reg [`CPG_NCO_STATE_W-1:0] jump_in;

  always @(*) begin
    jump_in                  = {`CPG_NCO_STATE_W{1'b0}};
    jump_in[`CPG_NCO_FREQ_P] = piece_freq_p_reg;
    jump_in[`CPG_NCO_FREQ_O] = piece_freq_o_reg;
    jump_in[`CPG_NCO_RATE_P] = piece_rate_p_reg;
    jump_in[`CPG_NCO_RATE_O] = rate_o;
  end

  wire jump_valid;

  // Only the phase of the jump is used, and its code part runs at rate 0
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CPG_NCO_STATE_W-1:0] jump_out;
  wire jump_wrap;
  wire jump_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  cpg_gen_nco_jump #(
      .TAG_W(1)
  ) u_jump (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (piece_valid_reg && !piece_back_reg),
      .in_state    (jump_in),
      .in_code_rate({`CPG_CODE_RATE_W{1'b0}}),
      .in_code_len (14'd1),
      .in_steps    (piece_steps_reg[10:0]),
      .in_tag      (1'b0),
      .out_valid   (jump_valid),
      .out_state   (jump_out),
      .out_wrap    (jump_wrap),
      .out_tag     (jump_tag)
  );

  // code rate and code advance of each piece
  wire rate_valid;
  wire rate_back;
  wire [52:0] rate_step;

  cpg_chan_ff_rate #(
      .TAG_W(1)
  ) u_rate (
      .clk        (clk),
      .rst_n      (rst_n),
      .kaid       (kaid_reg),
      .code_nom   (code_nom_reg),
      .in_valid   (piece_valid_reg),
      .in_freq_p  (piece_freq_p_reg),
      .in_freq_o  (piece_freq_o_reg),
      .in_code_seg(piece_code_seg_reg),
      .in_steps   (piece_steps_reg),
      .in_tag     (piece_back_reg),
      .out_valid  (rate_valid),
      .out_step   (rate_step),
      .out_tag    (rate_back)
  );

  wire [`CPG_PHASE_W-1:0] phase;
  wire [`CPG_PERIOD_W-1:0] period;
  wire [`CPG_CHIP_W-1:0] chip;
  wire [`CPG_CODE_FRAC_W-1:0] frac;
  wire [`CPG_SEC_INDEX_W-1:0] sec_index;

  cpg_chan_ff_acc u_acc (
      .clk        (clk),
      .rst_n      (rst_n),
      .init       (state_reg == ST_SETUP),
      .init_period(code_period_reg),
      .init_chip  (code_chip_reg),
      .init_frac  (code_frac_reg),
      .init_sec   (sec_index_reg),
      .code_len   (code_len_reg),
      .sec_len    (sec_len_reg),
      .phase_valid(jump_valid && state_reg != ST_FLUSH),
      .phase_step (jump_out[`CPG_NCO_PHASE]),
      .code_valid (rate_valid && state_reg != ST_FLUSH),
      .code_back  (rate_back),
      .code_step  (rate_step),
      .phase      (phase),
      .period     (period),
      .chip       (chip),
      .frac       (frac),
      .sec_index  (sec_index)
  );

  // ---------------------------------------------------------------------
  // Answer
  // ---------------------------------------------------------------------
  reg [`CPG_NCO_STATE_W-1:0] final_state;

  always @(*) begin
    final_state                       = {`CPG_NCO_STATE_W{1'b0}};
    final_state[`CPG_NCO_PHASE]       = phase;
    final_state[`CPG_NCO_FREQ_P]      = {freq_p_high_reg, freq_p_low_reg};
    final_state[`CPG_NCO_FREQ_O]      = {freq_o_high_reg, freq_o_low_reg};
    final_state[`CPG_NCO_RATE_P]      = {rate_p_high_reg, rate_p_low_reg};
    final_state[`CPG_NCO_RATE_O]      = rate_o;
    final_state[`CPG_NCO_JERK]        = jerk_reg;
    final_state[`CPG_NCO_CODE_SEG]    = code_seg_reg;
    final_state[`CPG_NCO_CODE_FRAC]   = frac;
    final_state[`CPG_NCO_CODE_CHIP]   = chip;
    final_state[`CPG_NCO_CODE_PERIOD] = period;
    final_state[`CPG_NCO_SEC_INDEX]   = sec_index;
  end

  wire answer_refused = state_reg == ST_IDLE && accept && (time_break || channel_bad);
  wire answer_lookup = state_reg == ST_FETCH && !abandon && lookups_done && (!seed_ok_reg || band_bad);
  wire answer_done = state_reg == ST_DRAIN && !abandon && drained && !seg_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= answer_refused || answer_lookup || answer_done || abandon;
    end
  end

  always @(posedge clk) begin
    if (answer_refused || answer_lookup || answer_done || abandon) begin
      done_ok_reg     <= answer_done;
      done_cycles_reg <= answer_refused ? 32'd1 : cycles_reg + 32'd1;
      done_block_reg  <= answer_done ? blk_reg : {BW{1'b0}};
      done_state_reg  <= answer_done ? final_state : {`CPG_NCO_STATE_W{1'b0}};
    end
    if (answer_refused) begin
      done_reason_reg <= time_break ? REASON_TIME_BREAK : REASON_BAD_CHANNEL;
    end else if (abandon) begin
      done_reason_reg <= REASON_TIME_BREAK;
    end else if (answer_lookup) begin
      done_reason_reg <= seed_ok_reg ? REASON_BAD_BAND : REASON_NOT_HELD;
    end else if (answer_done) begin
      done_reason_reg <= late_reg ? REASON_SEG_LATE : starved_reg ? REASON_SEG_WAIT : REASON_NONE;
    end
  end

  reg [`CPG_CH_W-1:0] done_channel_reg;

  always @(posedge clk) begin
    if (answer_refused) begin
      done_channel_reg <= ff_req_channel;
    end else if (answer_lookup || answer_done || abandon) begin
      done_channel_reg <= channel_reg;
    end
  end

  assign ff_req_ready    = state_reg == ST_IDLE && !done_valid_reg;
  assign ff_done_valid   = done_valid_reg;
  assign ff_done_channel = done_channel_reg;
  assign ff_done_ok      = done_ok_reg;
  assign ff_done_reason  = done_reason_reg;
  assign ff_done_block   = done_block_reg;
  assign ff_done_state   = done_state_reg;
  assign ff_done_cycles  = done_cycles_reg;

  assign ho_req_valid    = ho_lookup_reg == LK_ASK;
  assign ho_req_result   = result_reg;
  assign ho_req_peak     = peak_reg;
  assign tcfg_req_valid  = tcfg_lookup_reg == LK_ASK;
  assign tcfg_req_target = channel_reg;

endmodule
