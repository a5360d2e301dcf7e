// One search slot: arming, lookups, front end and the slot's buffers.
//
// A start command arms the slot: it fetches the target configuration and the
// first segment, starts the NCO engine and waits for block S. From the first
// sample of S the front end wipes each tracking sample with the engine's
// carrier index, sums D of them, requantizes the sum to 4 bits and writes
// sample pairs into a two-millisecond buffer, while the replica bits go into a
// ring. Every finished millisecond is offered to the matched filter. Errors and
// aborts take the slot through a stop that waits until nothing of the search
// is left in flight.
`include "cpg_defs.vh"
`include "cpg_acq_defs.vh"

module cpg_acqmf_slot #(
    parameter SLOT        = 0,
    parameter L5_SLOT     = 0,
    parameter NUM_CH      = 24,
    parameter SAMP_COPIES = 1
) (
    input clk,
    input rst_n,

    // commands and configuration
    input                        cmd_start,
    input                        cmd_abort,
    input                        time_break,
    input                        cfg_band,
    input                        cfg_assist,
    input                        cfg_map,
    input [                 2:0] cfg_coh_log2,
    input [                 5:0] cfg_noncoh,
    input [                 3:0] cfg_mf_shift,
    input [                 3:0] cfg_fe_shift,
    input [                31:0] cfg_start_block,
    input [                31:0] cfg_bin,
    input [                31:0] cfg_rate_step,
    input [     `CPG_FREQ_W-1:0] cfg_freq,
    input [     `CPG_RATE_W-1:0] cfg_rate,
    input [`CPG_CODE_FRAC_W-1:0] cfg_code_frac,
    input [     `CPG_CHIP_W-1:0] cfg_code_chip,
    input [   `CPG_PERIOD_W-1:0] cfg_code_period,
    input [`CPG_SEC_INDEX_W-1:0] cfg_code_sec,
    input [                 4:0] cfg_sym_len,
    input [                 4:0] cfg_sym_phase,

    // status
    output [       `CPG_ASTATE_W-1:0] state,
    output [`CPG_SEARCH_STATUS_W-1:0] last_status,
    output                            refused,
    output                            overrun,
    output                            seg_late,
    output                            error_pulse,
    output                            slot_enable,

    // band streams
    input                        l1_stream_valid,
    input [    `CPG_INDEX_W-1:0] l1_stream_index,
    input [`CPG_L1_SAMPLE_W-1:0] l1_stream_i,
    input [`CPG_L1_SAMPLE_W-1:0] l1_stream_q,
    input                        l1_stream_ok,
    input                        l5_stream_valid,
    input [    `CPG_INDEX_W-1:0] l5_stream_index,
    input [`CPG_L5_SAMPLE_W-1:0] l5_stream_i,
    input [`CPG_L5_SAMPLE_W-1:0] l5_stream_q,
    input                        l5_stream_ok,

    // lookups
    output                     seg_req_valid,
    input                      seg_req_ready,
    output [`CPG_TARGET_W-1:0] seg_req_target,
    input                      seg_rsp_valid,
    input                      seg_rsp_present,
    input  [   `CPG_SEG_W-1:0] seg_rsp_data,
    output                     seg_pop_valid,
    output [`CPG_TARGET_W-1:0] seg_pop_target,

    output                     tcfg_req_valid,
    input                      tcfg_req_ready,
    output [`CPG_TARGET_W-1:0] tcfg_req_target,
    input                      tcfg_rsp_valid,
    input  [  `CPG_TCFG_W-1:0] tcfg_rsp_data,

    output                             code_req_valid,
    input                              code_req_ready,
    output [        `CPG_TARGET_W-1:0] code_req_target,
    output                             code_req_secondary,
    output [`CPG_CODE_WORD_ADDR_W-1:0] code_req_word,
    input                              code_rsp_valid,
    input  [     `CPG_CODE_WORD_W-1:0] code_rsp_data,

    // assistance reads through the shared DMA client
    output                       dma_req_valid,
    input                        dma_req_ready,
    output [    `CPG_RING_W-1:0] dma_req_ring,
    output [`CPG_RD_COUNT_W-1:0] dma_req_count,
    input                        dma_data_valid,
    input  [`CPG_AXI_DATA_W-1:0] dma_data,
    input                        dma_done_valid,
    input  [`CPG_RD_COUNT_W-1:0] dma_done_count,
    input                        dma_done_error,

    // matched filter
    output                      ms_ready,
    input                       ms_done,
    output                      mf_flush,
    input                       mf_busy,
    output                      search_l5,
    output [               3:0] search_mf_shift,
    input                       samp_rd_en,
    input  [SAMP_COPIES*15-1:0] samp_rd_addr,
    output [              15:0] samp_rd_data,
    input                       rep_rd_en,
    input  [               9:0] rep_rd_addr,
    output [              63:0] rep_rd_data,

    // post-processing
    output                            post_start,
    output [       `CPG_APARAM_W-1:0] post_param,
    output                            post_end,
    output [`CPG_SEARCH_STATUS_W-1:0] post_end_status,
    output                            post_seg_late,
    input                             post_free,
    input  [`CPG_SEARCH_STATUS_W-1:0] post_free_status
);

  localparam TW = `CPG_TARGET_W;
  localparam [31:0] TARGET_VALUE = NUM_CH + SLOT;
  localparam [31:0] RING_VALUE = {24'd0, `CPG_RING_ASSIST_BASE} + NUM_CH + SLOT;
  localparam [TW-1:0] TARGET = TARGET_VALUE[TW-1:0];
  localparam [`CPG_RING_W-1:0] ASSIST_RING = RING_VALUE[`CPG_RING_W-1:0];
  localparam SW = `CPG_SEARCH_STATUS_W;

  // ---------------------------------------------------------------------------
  // search configuration, copied at start
  // ---------------------------------------------------------------------------
  reg band_reg;
  reg assist_reg;
  reg map_reg;
  reg [2:0] coh_log2_reg;
  reg [5:0] noncoh_reg;
  reg [3:0] mf_shift_reg;
  reg [3:0] fe_shift_reg;
  reg [31:0] start_block_reg;
  reg [31:0] bin_reg;
  reg [31:0] rate_step_reg;
  reg [63:0] freq_reg;
  reg [63:0] rate_reg;
  reg [39:0] code_frac_reg;
  reg [13:0] code_chip_reg;
  reg [31:0] code_period_reg;
  reg [10:0] code_sec_reg;
  reg [4:0] sym_len_reg;
  reg [4:0] sym_phase_reg;
  reg [12:0] total_ms_reg;
  reg [31:0] total_samples_reg;

  wire [2:0] coh_clamped = (cfg_coh_log2 < 3'd3) ? 3'd3 : cfg_coh_log2;
  wire [63:0] start_index = {22'd0, start_block_reg, 10'd0};

  // ---------------------------------------------------------------------------
  // slot state
  // ---------------------------------------------------------------------------
  reg [`CPG_ASTATE_W-1:0] state_reg;
  reg [SW-1:0] last_status_reg;
  reg [SW-1:0] end_status_reg;
  reg refused_reg;
  reg overrun_reg;
  reg seg_late_reg;
  reg error_pulse_reg;
  reg post_start_reg;
  reg post_end_reg;
  reg end_sent_reg;
  reg to_post_reg;
  reg start_sent_reg;

  // engine
  wire engine_primed;
  wire engine_seg_take;
  wire engine_seg_late;
  wire engine_underrun;
  wire engine_quiet;
  reg engine_start_reg;
  wire engine_stop = (state_reg == `CPG_ASTATE_STOP) || (state_reg == `CPG_ASTATE_IDLE);

  // stream of the band
  wire stream_valid = band_reg ? l5_stream_valid : l1_stream_valid;
  wire [63:0] stream_index = band_reg ? l5_stream_index : l1_stream_index;
  wire [5:0] stream_i = band_reg ? {l5_stream_i[4], l5_stream_i} : l1_stream_i;
  wire [5:0] stream_q = band_reg ? {l5_stream_q[4], l5_stream_q} : l1_stream_q;
  wire stream_ok = band_reg ? l5_stream_ok : l1_stream_ok;

  // last index seen on each band, for the late-start check at the command
  reg l1_seen_reg;
  reg l5_seen_reg;
  reg [63:0] l1_last_reg;
  reg [63:0] l5_last_reg;

  always @(posedge clk) begin
    if (!rst_n || time_break) begin
      l1_seen_reg <= 1'b0;
      l5_seen_reg <= 1'b0;
    end else begin
      if (l1_stream_valid) begin
        l1_seen_reg <= 1'b1;
      end
      if (l5_stream_valid) begin
        l5_seen_reg <= 1'b1;
      end
    end
    if (l1_stream_valid) begin
      l1_last_reg <= l1_stream_index;
    end
    if (l5_stream_valid) begin
      l5_last_reg <= l5_stream_index;
    end
  end

  wire cmd_band = L5_SLOT ? cfg_band : 1'b0;
  wire [63:0] cmd_start_index = {22'd0, cfg_start_block, 10'd0};
  wire cmd_late = cmd_band ? (l5_seen_reg && (l5_last_reg >= cmd_start_index)) :
      (l1_seen_reg && (l1_last_reg >= cmd_start_index));

  // ---------------------------------------------------------------------------
  // lookups: target configuration, first and next segments
  // ---------------------------------------------------------------------------
  reg tcfg_req_reg;
  reg tcfg_wait_reg;
  reg tcfg_ok_reg;
  reg [13:0] code_len_reg;
  reg [11:0] sec_len_reg;
  reg boc_reg;
  reg [31:0] kaid_reg;
  reg [39:0] code_nom_reg;

  reg seg_req_reg;
  reg seg_wait_reg;
  reg seg_first_ok_reg;
  reg [`CPG_SEG_W-1:0] seg_first_reg;
  reg seg_next_ok_reg;
  reg [`CPG_SEG_W-1:0] seg_next_reg;
  reg [31:0] seg_offset_reg;
  reg seg_pop_reg;
  reg [7:0] seg_retry_reg;
  reg seg_calc_reg;
  reg seg_clamp_reg;
  reg [63:0] seg_switch_reg;
  reg [31:0] seg_low_reg;
  reg seg_borrow_reg;
  reg [31:0] seg_high_reg;
  reg [31:0] seg_high_less_reg;
  wire [32:0] seg_low_diff = {1'b0, seg_switch_reg[31:0]} - {1'b0, start_index[31:0]};
  wire [31:0] seg_high = seg_borrow_reg ? seg_high_less_reg : seg_high_reg;

  wire searching = (state_reg == `CPG_ASTATE_ARM) || (state_reg == `CPG_ASTATE_WAIT) ||
      (state_reg == `CPG_ASTATE_SAMPLE);
  wire [63:0] seg_switch = band_reg ? seg_rsp_data[`CPG_SEG_START] : {1'b0, seg_rsp_data[63:1]};

  always @(posedge clk) begin
    if (!rst_n) begin
      tcfg_req_reg  <= 1'b0;
      tcfg_wait_reg <= 1'b0;
      tcfg_ok_reg   <= 1'b0;
    end else begin
      if (tcfg_req_reg && tcfg_req_ready) begin
        tcfg_req_reg <= 1'b0;
      end
      if (tcfg_rsp_valid && tcfg_wait_reg) begin
        tcfg_wait_reg <= 1'b0;
        tcfg_ok_reg   <= (state_reg == `CPG_ASTATE_ARM);
      end
      if (state_reg == `CPG_ASTATE_IDLE) begin
        tcfg_ok_reg <= 1'b0;
        if (cmd_start && !cmd_late) begin
          tcfg_req_reg  <= 1'b1;
          tcfg_wait_reg <= 1'b1;
        end
      end
    end
    if (tcfg_rsp_valid && tcfg_wait_reg) begin
      code_len_reg <= tcfg_rsp_data[`CPG_TCFG_CODE_LEN];
      sec_len_reg  <= tcfg_rsp_data[`CPG_TCFG_SEC_LEN];
      boc_reg      <= tcfg_rsp_data[`CPG_TCFG_BOC];
      kaid_reg     <= tcfg_rsp_data[`CPG_TCFG_KAID];
      code_nom_reg <= tcfg_rsp_data[`CPG_TCFG_CODE_NOM];
    end
  end

  // Segments: the first one is taken at arming, then the head of the queue is
  // polled until present and held for the engine, which takes it at its switch.
  always @(posedge clk) begin
    if (!rst_n) begin
      seg_req_reg      <= 1'b0;
      seg_wait_reg     <= 1'b0;
      seg_first_ok_reg <= 1'b0;
      seg_next_ok_reg  <= 1'b0;
      seg_pop_reg      <= 1'b0;
      seg_retry_reg    <= 8'd0;
      seg_calc_reg     <= 1'b0;
      seg_clamp_reg    <= 1'b0;
    end else begin
      seg_pop_reg   <= 1'b0;
      seg_calc_reg  <= 1'b0;
      seg_clamp_reg <= seg_calc_reg;
      if (seg_req_reg && seg_req_ready) begin
        seg_req_reg <= 1'b0;
      end
      if (seg_retry_reg != 8'd0) begin
        seg_retry_reg <= seg_retry_reg - 1'b1;
      end

      if (seg_rsp_valid && seg_wait_reg) begin
        seg_wait_reg <= 1'b0;
        if (!searching) begin
          seg_retry_reg <= 8'd0;
        end else if (!seg_rsp_present) begin
          seg_retry_reg <= 8'd255;
        end else if (!seg_first_ok_reg) begin
          seg_first_ok_reg <= 1'b1;
          seg_pop_reg      <= 1'b1;
        end else begin
          seg_calc_reg <= 1'b1;
          seg_pop_reg  <= 1'b1;
        end
      end

      if (seg_clamp_reg) begin
        seg_next_ok_reg <= 1'b1;
      end
      if (engine_seg_take) begin
        seg_next_ok_reg <= 1'b0;
      end

      if (state_reg == `CPG_ASTATE_IDLE) begin
        seg_first_ok_reg <= 1'b0;
        seg_next_ok_reg  <= 1'b0;
      end else if (searching && !seg_req_reg && !seg_wait_reg && !seg_calc_reg &&
          !seg_clamp_reg && !seg_next_ok_reg && (seg_retry_reg == 8'd0) && tcfg_ok_reg) begin
        seg_req_reg  <= 1'b1;
        seg_wait_reg <= 1'b1;
      end
    end

    if (seg_rsp_valid && seg_wait_reg && seg_rsp_present) begin
      if (!seg_first_ok_reg) begin
        seg_first_reg <= seg_rsp_data;
      end else begin
        seg_next_reg   <= seg_rsp_data;
        seg_switch_reg <= seg_switch;
      end
    end

    // Switch offset, subtract and clamp in separate cycles. The subtract
    // forms the low half and both choices of the high half, and the clamp
    // takes the high half by the borrow.
    if (seg_calc_reg) begin
      seg_low_reg       <= seg_low_diff[31:0];
      seg_borrow_reg    <= seg_low_diff[32];
      seg_high_reg      <= seg_switch_reg[63:32] - start_index[63:32];
      seg_high_less_reg <= seg_switch_reg[63:32] - start_index[63:32] - 32'd1;
    end
    if (seg_clamp_reg) begin
      if (seg_high[31]) begin
        seg_offset_reg <= 32'd0;
      end else if (seg_high != 32'd0) begin
        seg_offset_reg <= 32'hffff_ffff;
      end else begin
        seg_offset_reg <= seg_low_reg;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // assistance words: two-word queue, committed when the read is done
  // ---------------------------------------------------------------------------
  reg [127:0] assist_word_reg[0:1];
  reg [1:0] assist_count_reg;
  reg assist_head_reg;
  reg [127:0] stage_word_reg[0:1];
  reg [1:0] stage_count_reg;
  reg dma_req_reg;
  reg dma_wait_reg;
  reg [1:0] dma_ask_reg;
  reg [9:0] dma_retry_reg;
  wire assist_pop;
  wire [1:0] assist_room = 2'd2 - assist_count_reg;
  wire assist_take = assist_pop && (assist_count_reg != 2'd0);
  wire assist_head_after = assist_head_reg ^ assist_take;
  wire [1:0] assist_count_after = assist_count_reg - {1'b0, assist_take};
  wire assist_commit = dma_done_valid && dma_wait_reg && !dma_done_error && searching;

  // words land behind the ones still queued
  always @(posedge clk) begin
    if (assist_commit && (stage_count_reg != 2'd0)) begin
      assist_word_reg[assist_head_after^assist_count_after[0]] <= stage_word_reg[0];
    end
    if (assist_commit && (stage_count_reg == 2'd2)) begin
      assist_word_reg[~(assist_head_after^assist_count_after[0])] <= stage_word_reg[1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      assist_count_reg <= 2'd0;
      assist_head_reg  <= 1'b0;
      stage_count_reg  <= 2'd0;
      dma_req_reg      <= 1'b0;
      dma_wait_reg     <= 1'b0;
      dma_retry_reg    <= 10'd0;
    end else begin
      if (dma_req_reg && dma_req_ready) begin
        dma_req_reg <= 1'b0;
      end
      if (dma_retry_reg != 10'd0) begin
        dma_retry_reg <= dma_retry_reg - 1'b1;
      end
      if (dma_data_valid && dma_wait_reg && (stage_count_reg != 2'd2)) begin
        stage_word_reg[stage_count_reg[0]] <= dma_data;
        stage_count_reg <= stage_count_reg + 1'b1;
      end

      if (state_reg == `CPG_ASTATE_IDLE) begin
        assist_count_reg <= 2'd0;
        assist_head_reg  <= 1'b0;
      end else begin
        assist_head_reg <= assist_head_after;
        if (dma_done_valid && dma_wait_reg && !dma_done_error && searching) begin
          assist_count_reg <= assist_count_after + stage_count_reg;
        end else begin
          assist_count_reg <= assist_count_after;
        end
      end
      if (dma_done_valid && dma_wait_reg) begin
        dma_wait_reg    <= 1'b0;
        stage_count_reg <= 2'd0;
        if (dma_done_error || (dma_done_count == {`CPG_RD_COUNT_W{1'b0}})) begin
          dma_retry_reg <= 10'd1023;
        end
      end

      if (searching && assist_reg && !dma_req_reg && !dma_wait_reg &&
          (dma_retry_reg == 10'd0) && (assist_room != 2'd0)) begin
        dma_req_reg  <= 1'b1;
        dma_wait_reg <= 1'b1;
        dma_ask_reg  <= assist_room;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // NCO engine and carrier index FIFO
  // ---------------------------------------------------------------------------
  // The FIFO lets the engine run up to 128 samples ahead. That covers its halt
  // of about 45 cycles at each of a block start and a segment switch close
  // together, even with a stream of seven samples in eight cycles.
  wire       car_push;
  wire [5:0] car_push_index;
  wire       car_pop;
  wire [5:0] car_index;
  wire       car_valid;
  wire [7:0] car_count;
  wire       rep_bit_valid;
  wire       rep_bit;
  // The engine stops at car_room, four entries before full, so a push is
  // always taken
  /* verilator lint_off UNUSEDSIGNAL */
  wire       car_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  cpg_acqmf_nco u_engine (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (engine_start_reg),
      .stop              (engine_stop),
      .band_l5           (band_reg),
      .boc               (boc_reg),
      .code_len          (code_len_reg),
      .sec_len           (sec_len_reg),
      .kaid              (kaid_reg),
      .code_nom          (code_nom_reg),
      .assist_en         (assist_reg),
      .sym_len           (sym_len_reg),
      .sym_phase         (sym_phase_reg),
      .total_ms          (total_ms_reg),
      .freq_o            (freq_reg),
      .rate_o            (rate_reg),
      .seg_first         (seg_first_reg),
      .code_frac         (code_frac_reg),
      .code_chip         (code_chip_reg),
      .code_period       (code_period_reg),
      .code_sec          (code_sec_reg),
      .seg_valid         (seg_next_ok_reg),
      .seg_data          (seg_next_reg),
      .seg_offset        (seg_offset_reg),
      .seg_take          (engine_seg_take),
      .code_req_valid    (code_req_valid),
      .code_req_ready    (code_req_ready),
      .code_req_secondary(code_req_secondary),
      .code_req_word     (code_req_word),
      .code_rsp_valid    (code_rsp_valid),
      .code_rsp_data     (code_rsp_data),
      .assist_valid      (assist_count_reg != 2'd0),
      .assist_data       (assist_word_reg[assist_head_reg]),
      .assist_pop        (assist_pop),
      .car_room          (car_count <= 8'd124),
      .car_valid         (car_push),
      .car_index         (car_push_index),
      .rep_valid         (rep_bit_valid),
      .rep_value         (rep_bit),
      .primed            (engine_primed),
      .seg_late          (engine_seg_late),
      .underrun          (engine_underrun),
      .quiet             (engine_quiet)
  );

  cpg_fifo_sync #(
      .WIDTH  (6),
      .DEPTH  (128),
      .COUNT_W(8)
  ) u_carrier_fifo (
      .clk    (clk),
      .rst_n  (rst_n && !engine_stop),
      .s_valid(car_push),
      .s_ready(car_push_ready),
      .s_data (car_push_index),
      .m_valid(car_valid),
      .m_ready(car_pop),
      .m_data (car_index),
      .count  (car_count)
  );

  // ---------------------------------------------------------------------------
  // front end and buffers
  // ---------------------------------------------------------------------------
  wire first_sample;
  wire sample_error;
  wire carrier_late;
  wire buffer_error;
  wire all_taken;

  cpg_acqmf_front #(
      .L5_SLOT    (L5_SLOT),
      .SAMP_COPIES(SAMP_COPIES)
  ) u_front (
      .clk          (clk),
      .rst_n        (rst_n),
      .band_l5      (band_reg),
      .fe_shift     (fe_shift_reg),
      .start_index  (start_index),
      .total_samples(total_samples_reg),
      .clear        (state_reg == `CPG_ASTATE_IDLE),
      .waiting      (state_reg == `CPG_ASTATE_WAIT),
      .sampling     (state_reg == `CPG_ASTATE_SAMPLE),
      .finishing    (state_reg == `CPG_ASTATE_FINISH),
      .stopping     (state_reg == `CPG_ASTATE_STOP),
      .stream_valid (stream_valid),
      .stream_index (stream_index),
      .stream_i     (stream_i),
      .stream_q     (stream_q),
      .stream_ok    (stream_ok),
      .car_valid    (car_valid),
      .car_index    (car_index),
      .car_pop      (car_pop),
      .rep_bit_valid(rep_bit_valid),
      .rep_bit      (rep_bit),
      .first_sample (first_sample),
      .sample_error (sample_error),
      .carrier_late (carrier_late),
      .buffer_error (buffer_error),
      .all_taken    (all_taken),
      .ms_ready     (ms_ready),
      .ms_done      (ms_done),
      .samp_rd_en   (samp_rd_en),
      .samp_rd_addr (samp_rd_addr),
      .samp_rd_data (samp_rd_data),
      .rep_rd_en    (rep_rd_en),
      .rep_rd_addr  (rep_rd_addr),
      .rep_rd_data  (rep_rd_data)
  );

  // ---------------------------------------------------------------------------
  // search state machine
  // ---------------------------------------------------------------------------
  wire quiet = engine_quiet && !tcfg_req_reg && !tcfg_wait_reg && !seg_req_reg &&
      !seg_wait_reg && !dma_req_reg && !dma_wait_reg;

  // The L5 sample of a restarted count arrives one cycle before its time
  // break, and the new index looks like a skip, or like a late start to a slot
  // that waits for its block. A lost or late sample is therefore held for one
  // cycle, so that a time break right behind it ends the search instead.
  reg lost_reg;
  reg lost_overrun_reg;
  reg late_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= `CPG_ASTATE_IDLE;
      last_status_reg  <= `CPG_SEARCH_OK;
      end_status_reg   <= `CPG_SEARCH_OK;
      refused_reg      <= 1'b0;
      overrun_reg      <= 1'b0;
      seg_late_reg     <= 1'b0;
      error_pulse_reg  <= 1'b0;
      engine_start_reg <= 1'b0;
      post_start_reg   <= 1'b0;
      post_end_reg     <= 1'b0;
      end_sent_reg     <= 1'b0;
      to_post_reg      <= 1'b0;
      lost_reg         <= 1'b0;
      lost_overrun_reg <= 1'b0;
      late_reg         <= 1'b0;
    end else begin
      error_pulse_reg  <= 1'b0;
      engine_start_reg <= 1'b0;
      post_start_reg   <= 1'b0;
      post_end_reg     <= 1'b0;
      lost_reg         <= 1'b0;
      late_reg         <= 1'b0;
      if (engine_seg_late) begin
        seg_late_reg <= 1'b1;
      end

      case (state_reg)
        `CPG_ASTATE_IDLE: begin
          if (cmd_start) begin
            refused_reg  <= 1'b0;
            overrun_reg  <= 1'b0;
            seg_late_reg <= 1'b0;
            to_post_reg  <= 1'b0;
            end_sent_reg <= 1'b0;
            if (cmd_late) begin
              refused_reg     <= 1'b1;
              last_status_reg <= `CPG_SEARCH_REFUSED_LATE;
              error_pulse_reg <= 1'b1;
            end else begin
              state_reg <= `CPG_ASTATE_ARM;
            end
          end
        end
        `CPG_ASTATE_ARM, `CPG_ASTATE_WAIT: begin
          if (state_reg == `CPG_ASTATE_ARM && tcfg_ok_reg && seg_first_ok_reg &&
              !start_sent_reg && !engine_start_reg) begin
            engine_start_reg <= 1'b1;
          end
          if (state_reg == `CPG_ASTATE_ARM && engine_primed) begin
            state_reg <= `CPG_ASTATE_WAIT;
          end
          if (time_break) begin
            end_status_reg <= `CPG_SEARCH_TIME_BREAK;
            state_reg      <= `CPG_ASTATE_STOP;
          end else if (late_reg) begin
            refused_reg    <= 1'b1;
            end_status_reg <= `CPG_SEARCH_REFUSED_LATE;
            state_reg      <= `CPG_ASTATE_STOP;
          end else if (cmd_abort) begin
            end_status_reg <= `CPG_SEARCH_ABORTED;
            state_reg      <= `CPG_ASTATE_STOP;
          end else if (stream_valid && (stream_index >= start_index) && !first_sample) begin
            late_reg <= 1'b1;
          end else if (first_sample) begin
            state_reg      <= `CPG_ASTATE_SAMPLE;
            post_start_reg <= 1'b1;
            to_post_reg    <= 1'b1;
          end
        end
        `CPG_ASTATE_SAMPLE: begin
          if (time_break) begin
            end_status_reg <= `CPG_SEARCH_TIME_BREAK;
            state_reg      <= `CPG_ASTATE_STOP;
          end else if (lost_reg) begin
            overrun_reg    <= lost_overrun_reg;
            end_status_reg <= `CPG_SEARCH_DATA_LOST;
            state_reg      <= `CPG_ASTATE_STOP;
          end else if (cmd_abort) begin
            end_status_reg <= `CPG_SEARCH_ABORTED;
            state_reg      <= `CPG_ASTATE_STOP;
          end else if (sample_error || buffer_error) begin
            lost_reg         <= 1'b1;
            lost_overrun_reg <= buffer_error || carrier_late;
          end else if (engine_underrun) begin
            end_status_reg <= `CPG_SEARCH_ASSIST_UNDERRUN;
            state_reg      <= `CPG_ASTATE_STOP;
          end else if (all_taken) begin
            state_reg <= `CPG_ASTATE_FINISH;
          end
        end
        `CPG_ASTATE_FINISH: begin
          if (post_free) begin
            last_status_reg <= post_free_status;
            state_reg       <= `CPG_ASTATE_IDLE;
          end else if (time_break) begin
            end_status_reg <= `CPG_SEARCH_TIME_BREAK;
            state_reg      <= `CPG_ASTATE_STOP;
          end else if (cmd_abort) begin
            end_status_reg <= `CPG_SEARCH_ABORTED;
            state_reg      <= `CPG_ASTATE_STOP;
          end
        end
        `CPG_ASTATE_STOP: begin
          // the matched filter drains first, then the post-processing is told
          if (!to_post_reg) begin
            if (quiet) begin
              last_status_reg <= end_status_reg;
              error_pulse_reg <= (end_status_reg != `CPG_SEARCH_ABORTED);
              state_reg       <= `CPG_ASTATE_IDLE;
            end
          end else if (!end_sent_reg) begin
            if (!mf_busy && quiet) begin
              post_end_reg <= 1'b1;
              end_sent_reg <= 1'b1;
            end
          end else if (post_free) begin
            // a search past its last partial sum ends as it would have
            last_status_reg <= post_free_status;
            error_pulse_reg <= (post_free_status != `CPG_SEARCH_OK) &&
                (post_free_status != `CPG_SEARCH_ABORTED);
            state_reg <= `CPG_ASTATE_IDLE;
          end
        end
        default: state_reg <= `CPG_ASTATE_IDLE;
      endcase
    end
  end

  // the engine is started once per search
  always @(posedge clk) begin
    if (!rst_n || (state_reg == `CPG_ASTATE_IDLE)) begin
      start_sent_reg <= 1'b0;
    end else if (engine_start_reg) begin
      start_sent_reg <= 1'b1;
    end
  end

  // configuration copy
  always @(posedge clk) begin
    if ((state_reg == `CPG_ASTATE_IDLE) && cmd_start) begin
      band_reg        <= cmd_band;
      assist_reg      <= cfg_assist;
      map_reg         <= cfg_map;
      coh_log2_reg    <= coh_clamped;
      noncoh_reg      <= cfg_noncoh;
      mf_shift_reg    <= cfg_mf_shift;
      fe_shift_reg    <= cfg_fe_shift;
      start_block_reg <= cfg_start_block;
      bin_reg         <= cfg_bin;
      rate_step_reg   <= cfg_rate_step;
      freq_reg        <= cfg_freq;
      rate_reg        <= cfg_rate;
      code_frac_reg   <= cfg_code_frac;
      code_chip_reg   <= cfg_code_chip;
      code_period_reg <= cfg_code_period;
      code_sec_reg    <= cfg_code_sec;
      sym_len_reg     <= cfg_sym_len;
      sym_phase_reg   <= cfg_sym_phase;
      total_ms_reg    <= ({7'd0, cfg_noncoh} + 13'd1) << coh_clamped;
    end
    total_samples_reg <= band_reg ? total_ms_reg * `CPG_AL5_MS_SAMPLES :
        total_ms_reg * `CPG_AL1_MS_SAMPLES;
  end

  // ---------------------------------------------------------------------------
  // parameters for the post-processing
  // ---------------------------------------------------------------------------
  wire [31:0] word0 = {4'd0, assist_reg, coh_log2_reg, 2'd0, band_reg, SLOT[0], 20'd0};
  wire [31:0] word2 = {5'd0, code_sec_reg, fe_shift_reg, mf_shift_reg, 2'd0, noncoh_reg};
  wire [31:0] word18 = {10'd0, code_chip_reg, code_frac_reg[39:32]};

  assign post_param = {
    37'd0,
    band_reg,
    noncoh_reg,
    coh_log2_reg,
    map_reg,
    kaid_reg,
    code_period_reg,
    word18,
    code_frac_reg[31:0],
    seg_first_reg[`CPG_SEG_CODE],
    seg_first_reg[`CPG_SEG_JERK],
    seg_first_reg[`CPG_SEG_RATE],
    seg_first_reg[`CPG_SEG_FREQ],
    rate_reg,
    freq_reg,
    32'd0,
    rate_step_reg,
    bin_reg,
    32'd0,
    word2,
    start_block_reg,
    word0
  };

  assign state = state_reg;
  assign last_status = last_status_reg;
  assign refused = refused_reg;
  assign overrun = overrun_reg;
  assign seg_late = seg_late_reg;
  assign error_pulse = error_pulse_reg;
  assign slot_enable = (state_reg != `CPG_ASTATE_IDLE);

  assign seg_req_valid = seg_req_reg;
  assign seg_req_target = TARGET;
  assign seg_pop_valid = seg_pop_reg;
  assign seg_pop_target = TARGET;
  assign tcfg_req_valid = tcfg_req_reg;
  assign tcfg_req_target = TARGET;
  assign code_req_target = TARGET;

  assign dma_req_valid = dma_req_reg;
  assign dma_req_ring = ASSIST_RING;
  assign dma_req_count = {{(`CPG_RD_COUNT_W - 2) {1'b0}}, dma_ask_reg};

  assign mf_flush = (state_reg == `CPG_ASTATE_STOP);
  assign search_l5 = band_reg;
  assign search_mf_shift = mf_shift_reg;

  assign post_start = post_start_reg;
  assign post_end = post_end_reg;
  assign post_end_status = end_status_reg;
  assign post_seg_late = seg_late_reg;

  // The band of a search comes from its register, and the spare fields of the
  // target configuration and the low start bit of a segment carry nothing here
  // verilator lint_off UNUSEDSIGNAL
  wire unused_bits = ^{tcfg_rsp_data[`CPG_TCFG_BAND], tcfg_rsp_data[31:28],
      tcfg_rsp_data[`CPG_TCFG_SPARE], seg_rsp_data[0]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
