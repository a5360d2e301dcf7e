// Correlator lane: runs its channels in turn on each complete block of its band.
//
// The prep stage works one plan ahead. The run side takes a plan once its block is in
// the ring and both output FIFOs have room for the turn's one dump and one snapshot,
// loads the datapath from the running context, primes the code window and runs the
// 1024 samples. At the end of the turn it writes the running context back, sends the
// snapshot, and after the last channel of a block reports the block done.
`include "cpg_defs.vh"
`include "cpg_corr_defs.vh"

module cpg_corr_lane #(
    parameter L5_BAND  = 0,
    parameter NUM_CH   = 12,
    parameter CH_BASE  = 0,
    parameter CH_AW    = 4,
    parameter SAMPLE_W = 6
) (
    input clk,
    input rst_n,
    input halt,

    // ring
    output                                           rd_want,
    output [              `CPG_CORR_RING_ADDR_W-1:0] rd_addr,
    input                                            rd_accept,
    input                                            rd_data_valid,
    input  [                        16*SAMPLE_W-1:0] rd_data,
    input                                            ring_complete_valid,
    input  [                       `CPG_BLOCK_W-1:0] ring_complete_block,
    input  [               `CPG_CORR_BLOCK_ID_W-1:0] ring_first_block,
    input  [`CPG_CORR_META*`CPG_CORR_BLOCK_ID_W-1:0] meta_block,
    input  [                     `CPG_CORR_META-1:0] meta_valid,
    input  [                     `CPG_CORR_META-1:0] meta_epoch,
    input  [     `CPG_CORR_META*`CPG_BLOCK_LOG2-1:0] meta_offset,
    input  [    `CPG_CORR_META*`CPG_EPOCH_NUM_W-1:0] meta_number,

    // spacing registers of the lane's channels
    input [NUM_CH*2*`CPG_SPACING_W-1:0] spacing,

    // lookups
    output                             mbox_req_valid,
    input                              mbox_req_ready,
    output [            `CPG_CH_W-1:0] mbox_req_channel,
    input                              mbox_rsp_valid,
    input  [           `CPG_CMD_W-1:0] mbox_rsp_data,
    output                             ctab_req_valid,
    input                              ctab_req_ready,
    output [            `CPG_CH_W-1:0] ctab_req_channel,
    output                             ctab_req_parity,
    input                              ctab_rsp_valid,
    input  [          `CPG_CORR_W-1:0] ctab_rsp_data,
    output                             seg_req_valid,
    input                              seg_req_ready,
    output [        `CPG_TARGET_W-1:0] seg_req_target,
    input                              seg_rsp_valid,
    input                              seg_rsp_present,
    input  [           `CPG_SEG_W-1:0] seg_rsp_data,
    output                             seg_pop_valid,
    output [        `CPG_TARGET_W-1:0] seg_pop_target,
    output                             tcfg_req_valid,
    input                              tcfg_req_ready,
    output [        `CPG_TARGET_W-1:0] tcfg_req_target,
    input                              tcfg_rsp_valid,
    input  [          `CPG_TCFG_W-1:0] tcfg_rsp_data,
    output                             code_req_valid,
    input                              code_req_ready,
    output [        `CPG_TARGET_W-1:0] code_req_target,
    output                             code_req_secondary,
    output [`CPG_CODE_WORD_ADDR_W-1:0] code_req_word,
    input                              code_rsp_valid,
    input  [     `CPG_CODE_WORD_W-1:0] code_rsp_data,

    // outputs
    output                    dump_valid,
    input                     dump_ready,
    output [ `CPG_DUMP_W-1:0] dump_data,
    output                    snap_valid,
    input                     snap_ready,
    output [ `CPG_SNAP_W-1:0] snap_data,
    output                    lane_done_valid,
    output [`CPG_BLOCK_W-1:0] lane_done_block,

    // status and events
    output [           NUM_CH-1:0] running,
    output [NUM_CH*`CPG_RUN_W-1:0] run,
    output [NUM_CH*`CPG_SEQ_W-1:0] cmd_seq,
    output [           NUM_CH-1:0] start_late,
    output                         busy,
    output [     `CPG_BLOCK_W-1:0] last_block,
    output [                 31:0] last_cycles,
    output                         overrun_event,
    output                         error_event,
    output                         late_corr_event,
    output                         seg_late_event
);

  localparam BW = `CPG_CORR_BLOCK_ID_W;
  localparam OW = `CPG_BLOCK_LOG2;
  localparam FIFO_DEPTH = 2;
  localparam [`CPG_CORR_TURN_W-1:0] FULL_TURN = `CPG_BLOCK_LEN;
  localparam [`CPG_CORR_TURN_W-1:0] STOP_TURN = `CPG_CORR_LAG;

  // spacing padded to 2^CH_AW channels for the read by channel index
  localparam SPW = 2 * `CPG_SPACING_W;
  wire [(1 << CH_AW)*SPW-1:0] spacing_pad = {{(((1 << CH_AW) - NUM_CH) * SPW) {1'b0}}, spacing};

  // run states
  localparam [2:0] R_PLAN = 3'd0;
  localparam [2:0] R_LOAD = 3'd1;
  localparam [2:0] R_CODE = 3'd2;
  localparam [2:0] R_RUN = 3'd3;
  localparam [2:0] R_SAVE = 3'd4;
  localparam [2:0] R_BLOCK_END = 3'd5;

  // ---------------------------------------------------------------------------
  // Prep stage
  // ---------------------------------------------------------------------------
  wire                        ctxb_read_req;
  wire [           CH_AW-1:0] ctxb_read_channel;
  wire                        ctxb_read_grant;
  wire                        plan_valid;
  wire                        plan_take;
  wire [                 1:0] plan_kind;
  wire                        plan_start;
  wire                        plan_last;
  wire [           CH_AW-1:0] plan_channel;
  wire [       `CPG_CH_W-1:0] plan_global_channel;
  wire [      `CPG_RUN_W-1:0] plan_run;
  wire [              BW-1:0] plan_block;
  wire [              BW-1:0] plan_block_prev;
  wire [              BW-1:0] plan_block_next;
  wire [     `CPG_FREQ_W-1:0] plan_freq;
  wire [     `CPG_FREQ_W-1:0] plan_rate;
  wire [`CPG_CODE_RATE_W-1:0] plan_code_rate;
  wire [     `CPG_FREQ_W-1:0] plan_freq_o;
  wire [     `CPG_FREQ_W-1:0] plan_rate_o;
  wire [`CPG_CODE_CORR_W-1:0] plan_code_dll;
  wire                        plan_switch_mid;
  wire [              OW-1:0] plan_switch_offset;
  wire [     `CPG_FREQ_W-1:0] plan_switch_freq;
  wire [     `CPG_FREQ_W-1:0] plan_switch_rate;
  wire [`CPG_CODE_RATE_W-1:0] plan_switch_code_rate;
  wire                        plan_late_corr;
  wire                        plan_seg_late;
  wire [     `CPG_CHIP_W-1:0] plan_code_len;
  wire [  `CPG_SEC_INDEX_W:0] plan_sec_len;
  wire                        plan_boc;
  wire [     `CPG_CTXB_W-1:0] plan_start_ctx;

  reg  [                 2:0] run_state_reg;

  cpg_corr_prep #(
      .L5_BAND(L5_BAND),
      .NUM_CH (NUM_CH),
      .CH_BASE(CH_BASE),
      .CH_AW  (CH_AW)
  ) u_prep (
      .clk                  (clk),
      .rst_n                (rst_n),
      .halt                 (halt),
      .begin_valid          (ring_complete_valid),
      .begin_block          (ring_first_block),
      .mbox_req_valid       (mbox_req_valid),
      .mbox_req_ready       (mbox_req_ready),
      .mbox_req_channel     (mbox_req_channel),
      .mbox_rsp_valid       (mbox_rsp_valid),
      .mbox_rsp_data        (mbox_rsp_data),
      .ctab_req_valid       (ctab_req_valid),
      .ctab_req_ready       (ctab_req_ready),
      .ctab_req_channel     (ctab_req_channel),
      .ctab_req_parity      (ctab_req_parity),
      .ctab_rsp_valid       (ctab_rsp_valid),
      .ctab_rsp_data        (ctab_rsp_data),
      .seg_req_valid        (seg_req_valid),
      .seg_req_ready        (seg_req_ready),
      .seg_req_target       (seg_req_target),
      .seg_rsp_valid        (seg_rsp_valid),
      .seg_rsp_present      (seg_rsp_present),
      .seg_rsp_data         (seg_rsp_data),
      .seg_pop_valid        (seg_pop_valid),
      .seg_pop_target       (seg_pop_target),
      .tcfg_req_valid       (tcfg_req_valid),
      .tcfg_req_ready       (tcfg_req_ready),
      .tcfg_req_target      (tcfg_req_target),
      .tcfg_rsp_valid       (tcfg_rsp_valid),
      .tcfg_rsp_data        (tcfg_rsp_data),
      .ctxb_read_req        (ctxb_read_req),
      .ctxb_read_channel    (ctxb_read_channel),
      .ctxb_read_grant      (ctxb_read_grant),
      .plan_valid           (plan_valid),
      .plan_take            (plan_take),
      .plan_kind            (plan_kind),
      .plan_start           (plan_start),
      .plan_last            (plan_last),
      .plan_channel         (plan_channel),
      .plan_global_channel  (plan_global_channel),
      .plan_run             (plan_run),
      .plan_block           (plan_block),
      .plan_block_prev      (plan_block_prev),
      .plan_block_next      (plan_block_next),
      .plan_freq            (plan_freq),
      .plan_rate            (plan_rate),
      .plan_code_rate       (plan_code_rate),
      .plan_freq_o          (plan_freq_o),
      .plan_rate_o          (plan_rate_o),
      .plan_code_dll        (plan_code_dll),
      .plan_switch_mid      (plan_switch_mid),
      .plan_switch_offset   (plan_switch_offset),
      .plan_switch_freq     (plan_switch_freq),
      .plan_switch_rate     (plan_switch_rate),
      .plan_switch_code_rate(plan_switch_code_rate),
      .plan_late_corr       (plan_late_corr),
      .plan_seg_late        (plan_seg_late),
      .plan_code_len        (plan_code_len),
      .plan_sec_len         (plan_sec_len),
      .plan_boc             (plan_boc),
      .plan_start_ctx       (plan_start_ctx),
      .running              (running),
      .run                  (run),
      .cmd_seq              (cmd_seq),
      .start_late           (start_late),
      .late_corr_event      (late_corr_event),
      .seg_late_event       (seg_late_event)
  );

  // ---------------------------------------------------------------------------
  // Block status from the ring
  // ---------------------------------------------------------------------------
  // A plan's block does not change while the plan waits, so the test can be a cycle old
  reg  plan_block_ready_reg;
  reg  plan_seen_reg;
  wire plan_block_ready = plan_block_ready_reg && plan_seen_reg;

  always @(posedge clk) begin
    plan_block_ready_reg <= ring_complete_valid &&
        ($signed(ring_complete_block - plan_block[`CPG_BLOCK_W-1:0]) >= 0);
  end
  wire [2:0] cur_slot = plan_block[2:0];
  wire [2:0] prev_slot = plan_block_prev[2:0];
  wire cur_tag = (meta_block[cur_slot*BW+:BW] == plan_block);
  wire prev_tag = (meta_block[prev_slot*BW+:BW] == plan_block_prev);

  // ---------------------------------------------------------------------------
  // Active turn
  // ---------------------------------------------------------------------------
  reg [1:0] kind_reg;
  reg start_reg;
  reg last_reg;
  reg [CH_AW-1:0] channel_reg;
  reg [`CPG_CH_W-1:0] global_channel_reg;
  reg [`CPG_RUN_W-1:0] run_reg;
  reg [BW-1:0] block_reg;
  reg [BW-1:0] block_next_reg;
  reg prev_invalid_reg;
  reg cur_invalid_reg;
  reg epoch_present_reg;
  reg [OW-1:0] epoch_offset_reg;
  reg [`CPG_EPOCH_NUM_W-1:0] epoch_number_reg;
  reg switch_mid_reg;
  reg [OW-1:0] switch_offset_reg;
  reg [`CPG_FREQ_W-1:0] switch_freq_reg;
  reg [`CPG_FREQ_W-1:0] switch_rate_reg;
  reg [`CPG_CODE_RATE_W-1:0] switch_code_rate_reg;
  reg late_corr_reg;
  reg seg_late_reg;
  reg [`CPG_CHIP_W-1:0] code_len_reg;
  reg [`CPG_SEC_INDEX_W:0] sec_len_reg;
  reg boc_reg;
  reg [`CPG_SPACING_W-1:0] spacing1_reg;
  reg [`CPG_SPACING_W-1:0] spacing2_reg;
  reg overrun_reg;
  reg overrun_seen_reg;
  reg snap_pending_reg;

  wire [1:0] fifo_dump_count;
  wire [1:0] fifo_snap_count;
  wire room = (fifo_dump_count < FIFO_DEPTH) && (fifo_snap_count < FIFO_DEPTH);
  wire plan_is_turn = (plan_kind != `CPG_PLAN_SKIP);
  wire                          take_now = (run_state_reg == R_PLAN) && plan_valid &&
      plan_block_ready && (!plan_is_turn || room) && !halt;
  wire load_now = take_now && plan_is_turn;
  wire gen_enable = (kind_reg == `CPG_PLAN_RUN);

  wire [`CPG_CTXB_W-1:0] ctxb_rdata;
  wire [`CPG_CTXB_W-1:0] load_ctx = plan_start ? plan_start_ctx : ctxb_rdata;
  wire [`CPG_CTXB_W-1:0] save_ctx;
  wire dp_done;
  wire snap_done;
  wire dp_busy;
  wire code_ready;
  wire samples_ready;
  wire go = (run_state_reg == R_CODE) && (code_ready || !gen_enable) && samples_ready;
  wire save_now = (run_state_reg == R_SAVE) && gen_enable;

  // A skip plan only moves the turn order on
  always @(posedge clk) begin
    if (!rst_n || halt) begin
      run_state_reg    <= R_PLAN;
      snap_pending_reg <= 1'b0;
      overrun_seen_reg <= 1'b0;
    end else begin
      case (run_state_reg)
        R_PLAN: begin
          if (take_now) begin
            run_state_reg <= plan_is_turn ? R_LOAD : (plan_last ? R_BLOCK_END : R_PLAN);
          end
          snap_pending_reg <= 1'b0;
          overrun_seen_reg <= 1'b0;
        end
        R_LOAD: run_state_reg <= R_CODE;
        R_CODE: begin
          if (go) begin
            run_state_reg <= R_RUN;
          end
        end
        R_RUN: begin
          if (dp_done) begin
            run_state_reg <= R_SAVE;
          end
        end
        R_SAVE: run_state_reg <= last_reg ? R_BLOCK_END : R_PLAN;
        default: begin
          if (fifo_snap_count == 2'd0) begin
            run_state_reg <= R_PLAN;
          end
        end
      endcase
      if (run_state_reg == R_RUN || run_state_reg == R_CODE) begin
        overrun_seen_reg <= overrun_seen_reg | overrun_reg;
      end
      if (snap_done) begin
        snap_pending_reg <= 1'b1;
      end
    end
  end

  // turn parameters, held from the load to the write-back
  always @(posedge clk) begin
    if (take_now) begin
      kind_reg             <= plan_kind;
      start_reg            <= plan_start;
      last_reg             <= plan_last;
      channel_reg          <= plan_channel;
      global_channel_reg   <= plan_global_channel;
      run_reg              <= plan_run;
      block_reg            <= plan_block;
      block_next_reg       <= plan_block_next;
      prev_invalid_reg     <= !(prev_tag && meta_valid[prev_slot]);
      cur_invalid_reg      <= !(cur_tag && meta_valid[cur_slot]);
      epoch_present_reg    <= cur_tag && meta_epoch[cur_slot];
      epoch_offset_reg     <= meta_offset[cur_slot*OW+:OW];
      epoch_number_reg     <= meta_number[cur_slot*`CPG_EPOCH_NUM_W+:`CPG_EPOCH_NUM_W];
      switch_mid_reg       <= plan_switch_mid;
      switch_offset_reg    <= plan_switch_offset;
      switch_freq_reg      <= plan_switch_freq;
      switch_rate_reg      <= plan_switch_rate;
      switch_code_rate_reg <= plan_switch_code_rate;
      late_corr_reg        <= plan_late_corr;
      seg_late_reg         <= plan_seg_late;
      code_len_reg         <= plan_code_len;
      sec_len_reg          <= plan_sec_len;
      boc_reg              <= plan_boc;
      spacing1_reg         <= spacing_pad[plan_channel*SPW+:`CPG_SPACING_W];
      spacing2_reg         <= spacing_pad[plan_channel*SPW+`CPG_SPACING_W+:`CPG_SPACING_W];
    end
  end

  // overrun: the writer has started block k + 3
  always @(posedge clk) begin
    overrun_reg <= ring_complete_valid &&
        ($signed(ring_complete_block - block_reg[`CPG_BLOCK_W-1:0]) >= 2);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      plan_seen_reg <= 1'b0;
    end else begin
      plan_seen_reg <= plan_valid && !take_now;
    end
  end

  assign plan_take = take_now;

  // ---------------------------------------------------------------------------
  // Running context RAM: write-back has the port, reads for the prep go between
  // ---------------------------------------------------------------------------
  assign ctxb_read_grant = ctxb_read_req && !save_now;

  cpg_ram_sp #(
      .WIDTH (`CPG_CTXB_W),
      .DEPTH (1 << CH_AW),
      .ADDR_W(CH_AW)
  ) u_ctxb (
      .clk  (clk),
      .en   (save_now || ctxb_read_grant),
      .we   (save_now),
      .addr (save_now ? channel_reg : ctxb_read_channel),
      .wdata(save_ctx),
      .rdata(ctxb_rdata)
  );

  // ---------------------------------------------------------------------------
  // Code window and samples
  // ---------------------------------------------------------------------------
  wire                        chip_step;
  wire                        chip_prev;
  wire                        chip_cur;
  wire                        chip_next;
  wire                        code_underflow;
  wire [`CPG_CODE_WORD_W-1:0] sec_word;
  wire                        turn_end = (run_state_reg == R_SAVE);

  cpg_corr_code u_code (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (load_now && plan_kind == `CPG_PLAN_RUN),
      .flush             (turn_end || halt),
      .target            (plan_global_channel),
      .code_len          (plan_code_len),
      .chip              (load_ctx[`CPG_CTXB_CODE_CHIP]),
      .sec_word_index    (load_ctx[`CPG_CTXB_SEC_INDEX_MSB:`CPG_CTXB_SEC_INDEX_LSB+6]),
      .sec_enable        (plan_sec_len != {(`CPG_SEC_INDEX_W + 1) {1'b0}}),
      .ready             (code_ready),
      .chip_step         (chip_step),
      .chip_prev         (chip_prev),
      .chip_cur          (chip_cur),
      .chip_next         (chip_next),
      .underflow         (code_underflow),
      .sec_word          (sec_word),
      .code_req_valid    (code_req_valid),
      .code_req_ready    (code_req_ready),
      .code_req_target   (code_req_target),
      .code_req_secondary(code_req_secondary),
      .code_req_word     (code_req_word),
      .code_rsp_valid    (code_rsp_valid),
      .code_rsp_data     (code_rsp_data)
  );

  wire                sample_pop;
  wire                sample_avail;
  wire [SAMPLE_W-1:0] sample_i;
  wire [SAMPLE_W-1:0] sample_q;

  cpg_corr_samples #(
      .SAMPLE_W(SAMPLE_W)
  ) u_samples (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (load_now),
      .flush        (turn_end || halt),
      .block_slot   (plan_block[1:0]),
      .rd_want      (rd_want),
      .rd_addr      (rd_addr),
      .rd_accept    (rd_accept),
      .rd_data_valid(rd_data_valid),
      .rd_data      (rd_data),
      .pop          (sample_pop),
      .ready        (samples_ready),
      .avail        (sample_avail),
      .sample_i     (sample_i),
      .sample_q     (sample_q)
  );

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------
  wire                   dp_dump_valid;
  wire [`CPG_DUMP_W-1:0] dp_dump_data;
  wire [           31:0] snap_period;
  wire [           15:0] snap_chip;
  wire [           31:0] snap_frac;
  wire [           31:0] snap_cycles;
  wire [           31:0] snap_carrier_frac;
  wire [           31:0] snap_freq;
  wire [           31:0] snap_rate;
  wire                   sample_underrun;

  cpg_corr_lane_dp #(
      .L5_BAND (L5_BAND),
      .SAMPLE_W(SAMPLE_W)
  ) u_dp (
      .clk              (clk),
      .rst_n            (rst_n && !halt),
      .load             (load_now),
      .go               (go),
      .load_ctx         (load_ctx),
      .load_freq        (plan_freq),
      .load_rate        (plan_rate),
      .load_code_rate   (plan_code_rate),
      .load_freq_o      (plan_freq_o),
      .load_rate_o      (plan_rate_o),
      .load_code_dll    (plan_code_dll),
      .gen_enable       (gen_enable),
      .skip_first       (start_reg),
      .turn_len         (gen_enable ? FULL_TURN : STOP_TURN),
      .switch_mid       (switch_mid_reg),
      .switch_offset    (switch_offset_reg),
      .switch_freq      (switch_freq_reg),
      .switch_rate      (switch_rate_reg),
      .switch_code_rate (switch_code_rate_reg),
      .code_len         (code_len_reg),
      .sec_len          (sec_len_reg),
      .boc              (boc_reg),
      .spacing1         (spacing1_reg),
      .spacing2         (spacing2_reg),
      .block            (block_reg),
      .block_next       (block_next_reg),
      .prev_invalid     (prev_invalid_reg),
      .cur_invalid      (cur_invalid_reg),
      .late_corr        (late_corr_reg),
      .seg_late         (seg_late_reg),
      .epoch_present    (epoch_present_reg),
      .epoch_offset     (epoch_offset_reg),
      .channel          (global_channel_reg),
      .run              (run_reg),
      .overrun          (overrun_reg),
      .chip_prev        (chip_prev),
      .chip_cur         (chip_cur),
      .chip_next        (chip_next),
      .chip_step        (chip_step),
      .sec_word         (sec_word),
      .sample_avail     (sample_avail),
      .sample_i         (sample_i),
      .sample_q         (sample_q),
      .sample_pop       (sample_pop),
      .dump_valid       (dp_dump_valid),
      .dump_data        (dp_dump_data),
      .snap_done        (snap_done),
      .snap_period      (snap_period),
      .snap_chip        (snap_chip),
      .snap_frac        (snap_frac),
      .snap_cycles      (snap_cycles),
      .snap_carrier_frac(snap_carrier_frac),
      .snap_freq        (snap_freq),
      .snap_rate        (snap_rate),
      .busy             (dp_busy),
      .done             (dp_done),
      .save_ctx         (save_ctx),
      .sample_underrun  (sample_underrun)
  );

  // ---------------------------------------------------------------------------
  // Output FIFOs
  // ---------------------------------------------------------------------------
  wire                   dump_fifo_ready;
  wire                   snap_fifo_ready;
  wire                   snap_push = turn_end && snap_pending_reg && gen_enable;
  reg  [`CPG_SNAP_W-1:0] snap_word;
  reg  [            9:0] snap_flags;

  always @(*) begin
    snap_flags                           = 10'd0;
    snap_flags[`CPG_SFLAG_VALID]         = 1'b1;
    snap_flags[`CPG_SFLAG_INVALID_BLOCK] = cur_invalid_reg || overrun_seen_reg;
    snap_flags[`CPG_SFLAG_SEG_LATE]      = seg_late_reg;
    snap_flags[`CPG_SFLAG_LATE_CORR]     = late_corr_reg;
    snap_word                            = {`CPG_SNAP_W{1'b0}};
    snap_word[`CPG_SNAP_CHANNEL]         = global_channel_reg;
    snap_word[`CPG_SNAP_FLAGS]           = snap_flags;
    snap_word[`CPG_SNAP_EPOCH]           = epoch_number_reg;
    snap_word[`CPG_SNAP_PERIOD]          = snap_period;
    snap_word[`CPG_SNAP_CHIP]            = snap_chip;
    snap_word[`CPG_SNAP_CODE_FRAC]       = snap_frac;
    snap_word[`CPG_SNAP_CYCLES]          = snap_cycles;
    snap_word[`CPG_SNAP_CARRIER_FRAC]    = snap_carrier_frac;
    snap_word[`CPG_SNAP_FREQ]            = snap_freq;
    snap_word[`CPG_SNAP_CODE_RATE]       = snap_rate;
  end

  cpg_fifo_sync #(
      .WIDTH  (`CPG_DUMP_W),
      .DEPTH  (FIFO_DEPTH),
      .COUNT_W(2)
  ) u_dump_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(dp_dump_valid),
      .s_ready(dump_fifo_ready),
      .s_data (dp_dump_data),
      .m_valid(dump_valid),
      .m_ready(dump_ready),
      .m_data (dump_data),
      .count  (fifo_dump_count)
  );

  cpg_fifo_sync #(
      .WIDTH  (`CPG_SNAP_W),
      .DEPTH  (FIFO_DEPTH),
      .COUNT_W(2)
  ) u_snap_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(snap_push),
      .s_ready(snap_fifo_ready),
      .s_data (snap_word),
      .m_valid(snap_valid),
      .m_ready(snap_ready),
      .m_data (snap_data),
      .count  (fifo_snap_count)
  );

  // ---------------------------------------------------------------------------
  // Block done, cycle count and events
  // ---------------------------------------------------------------------------
  reg done_valid_reg;
  reg [`CPG_BLOCK_W-1:0] done_block_reg;
  reg block_open_reg;
  reg [31:0] cycle_count_reg;
  reg [31:0] last_cycles_reg;
  reg overrun_event_reg;
  wire block_end = (run_state_reg == R_BLOCK_END) && (fifo_snap_count == 2'd0) && !halt;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg    <= 1'b0;
      done_block_reg    <= {`CPG_BLOCK_W{1'b0}};
      block_open_reg    <= 1'b0;
      cycle_count_reg   <= 32'd0;
      last_cycles_reg   <= 32'd0;
      overrun_event_reg <= 1'b0;
    end else begin
      done_valid_reg    <= block_end;
      overrun_event_reg <= turn_end && overrun_seen_reg && !halt;
      if (block_end) begin
        done_block_reg  <= block_reg[`CPG_BLOCK_W-1:0];
        last_cycles_reg <= cycle_count_reg + 1'b1;
        block_open_reg  <= 1'b0;
      end else if (take_now && !block_open_reg) begin
        block_open_reg  <= 1'b1;
        cycle_count_reg <= 32'd0;
      end else if (block_open_reg) begin
        cycle_count_reg <= cycle_count_reg + 1'b1;
      end
      if (halt) begin
        block_open_reg <= 1'b0;
      end
    end
  end

  assign lane_done_valid = done_valid_reg;
  assign lane_done_block = done_block_reg;
  assign busy = (run_state_reg != R_PLAN) || dp_busy;
  assign last_block = done_block_reg;
  assign last_cycles = last_cycles_reg;
  assign overrun_event = overrun_event_reg;

  // None of these can happen by construction, so they are reported rather than handled
  assign error_event = code_underflow || sample_underrun || (dp_dump_valid && !dump_fifo_ready) ||
      (snap_push && !snap_fifo_ready);

endmodule
