// Correlator unit: sample rings, lanes, registers and counters.
//
// Each band has one ring. Lanes 0 and 1 run the L1 channels 0-11 and 12-23 on the L1
// ring, and in the L1/L5 build lanes 2 and 3 run the L5 channels 24-29 and 30-35 on the
// L5 ring. A time break, or a break in a band's stream index, halts that band's lanes
// and restarts its ring.
`include "cpg_defs.vh"
`include "cpg_corr_defs.vh"

module cpg_corr #(
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,

    // register port; writable fields use only some data bits
    input                        reg_req_valid,
    input                        reg_req_write,
    input  [`CPG_REG_ADDR_W-1:0] reg_req_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  [`CPG_REG_DATA_W-1:0] reg_req_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output                       reg_rsp_valid,
    output [`CPG_REG_DATA_W-1:0] reg_rsp_rdata,
    output                       reg_rsp_error,
    output [     `CPG_IRQ_W-1:0] irq_event,

    input time_break,

    // tracking streams
    input                        l1_stream_valid,
    input [    `CPG_INDEX_W-1:0] l1_stream_index,
    input [`CPG_L1_SAMPLE_W-1:0] l1_stream_i,
    input [`CPG_L1_SAMPLE_W-1:0] l1_stream_q,
    input                        l1_stream_ok,
    // The L5 stream, the L5 epochs and the inputs of lanes 2 and 3 are used in the
    // L1/L5 build only.
    /* verilator lint_off UNUSEDSIGNAL */
    input                        l5_stream_valid,
    input [    `CPG_INDEX_W-1:0] l5_stream_index,
    input [`CPG_L5_SAMPLE_W-1:0] l5_stream_i,
    input [`CPG_L5_SAMPLE_W-1:0] l5_stream_q,
    input                        l5_stream_ok,

    // measurement epochs
    input                        epoch_enable,
    input [    `CPG_INDEX_W-1:0] l1_epoch_index,
    input [`CPG_EPOCH_NUM_W-1:0] l1_epoch_number,
    input [    `CPG_INDEX_W-1:0] l5_epoch_index,
    input [`CPG_EPOCH_NUM_W-1:0] l5_epoch_number,
    /* verilator lint_on UNUSEDSIGNAL */

    // lookups, one client per lane
    /* verilator lint_off UNUSEDSIGNAL */
    output [                      `CPG_MAX_LANES-1:0] seg_req_valid,
    input  [                      `CPG_MAX_LANES-1:0] seg_req_ready,
    output [        `CPG_MAX_LANES*`CPG_TARGET_W-1:0] seg_req_target,
    input  [                      `CPG_MAX_LANES-1:0] seg_rsp_valid,
    input  [                      `CPG_MAX_LANES-1:0] seg_rsp_present,
    input  [           `CPG_MAX_LANES*`CPG_SEG_W-1:0] seg_rsp_data,
    output [                      `CPG_MAX_LANES-1:0] seg_pop_valid,
    output [        `CPG_MAX_LANES*`CPG_TARGET_W-1:0] seg_pop_target,
    output [                      `CPG_MAX_LANES-1:0] tcfg_req_valid,
    input  [                      `CPG_MAX_LANES-1:0] tcfg_req_ready,
    output [        `CPG_MAX_LANES*`CPG_TARGET_W-1:0] tcfg_req_target,
    input  [                      `CPG_MAX_LANES-1:0] tcfg_rsp_valid,
    input  [          `CPG_MAX_LANES*`CPG_TCFG_W-1:0] tcfg_rsp_data,
    output [                      `CPG_MAX_LANES-1:0] code_req_valid,
    input  [                      `CPG_MAX_LANES-1:0] code_req_ready,
    output [        `CPG_MAX_LANES*`CPG_TARGET_W-1:0] code_req_target,
    output [                      `CPG_MAX_LANES-1:0] code_req_secondary,
    output [`CPG_MAX_LANES*`CPG_CODE_WORD_ADDR_W-1:0] code_req_word,
    input  [                      `CPG_MAX_LANES-1:0] code_rsp_valid,
    input  [     `CPG_MAX_LANES*`CPG_CODE_WORD_W-1:0] code_rsp_data,
    output [                      `CPG_MAX_LANES-1:0] ctab_req_valid,
    input  [                      `CPG_MAX_LANES-1:0] ctab_req_ready,
    output [            `CPG_MAX_LANES*`CPG_CH_W-1:0] ctab_req_channel,
    output [                      `CPG_MAX_LANES-1:0] ctab_req_parity,
    input  [                      `CPG_MAX_LANES-1:0] ctab_rsp_valid,
    input  [          `CPG_MAX_LANES*`CPG_CORR_W-1:0] ctab_rsp_data,
    output [                      `CPG_MAX_LANES-1:0] mbox_req_valid,
    input  [                      `CPG_MAX_LANES-1:0] mbox_req_ready,
    output [            `CPG_MAX_LANES*`CPG_CH_W-1:0] mbox_req_channel,
    input  [                      `CPG_MAX_LANES-1:0] mbox_rsp_valid,
    input  [           `CPG_MAX_LANES*`CPG_CMD_W-1:0] mbox_rsp_data,

    // lane outputs
    output [             `CPG_MAX_LANES-1:0] dump_valid,
    input  [             `CPG_MAX_LANES-1:0] dump_ready,
    output [ `CPG_MAX_LANES*`CPG_DUMP_W-1:0] dump_data,
    output [             `CPG_MAX_LANES-1:0] snap_valid,
    input  [             `CPG_MAX_LANES-1:0] snap_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output [ `CPG_MAX_LANES*`CPG_SNAP_W-1:0] snap_data,
    output [             `CPG_MAX_LANES-1:0] lane_done_valid,
    output [`CPG_MAX_LANES*`CPG_BLOCK_W-1:0] lane_done_block,
    output [                `CPG_MAX_CH-1:0] chan_running,
    output [     `CPG_MAX_CH*`CPG_RUN_W-1:0] chan_run,
    output [     `CPG_MAX_CH*`CPG_SEQ_W-1:0] chan_cmd_seq
);

  localparam NUM_LANES = L5_EN ? 4 : 2;
  localparam NUM_CH = L5_EN ? 36 : 24;
  localparam BW = `CPG_CORR_BLOCK_ID_W;
  localparam AW = `CPG_CORR_RING_ADDR_W;
  localparam SPW = 2 * `CPG_SPACING_W;

  // ---------------------------------------------------------------------------
  // Registers: per-channel spacing
  // ---------------------------------------------------------------------------
  reg  [       NUM_CH*SPW-1:0] spacing_reg;

  // lane status gathered for the register reads
  wire [        NUM_LANES-1:0] lane_busy;
  wire [        NUM_LANES-1:0] lane_overrun;
  wire [        NUM_LANES-1:0] lane_late_corr;
  wire [        NUM_LANES-1:0] lane_seg_late;
  wire [        NUM_LANES-1:0] lane_error;
  wire [     NUM_LANES*32-1:0] lane_last_block;
  wire [     NUM_LANES*32-1:0] lane_last_cycles;
  wire [           NUM_CH-1:0] ch_running;
  wire [           NUM_CH-1:0] ch_start_late;
  wire [NUM_CH*`CPG_RUN_W-1:0] ch_run;
  wire [NUM_CH*`CPG_SEQ_W-1:0] ch_cmd_seq;

  // The time break is registered here, like the stream inputs in the rings, because
  // it reaches the control of every lane.
  reg                          break_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      break_reg <= 1'b0;
    end else begin
      break_reg <= time_break;
    end
  end

  // ---------------------------------------------------------------------------
  // L1 ring and lanes
  // ---------------------------------------------------------------------------
  wire                                       l1_halt;
  wire                                       l1_restart;
  wire [                                1:0] l1_rd_want;
  wire [                           2*AW-1:0] l1_rd_addr;
  wire [                                1:0] l1_rd_accept;
  wire [                                1:0] l1_rd_data_valid;
  wire [            16*`CPG_L1_SAMPLE_W-1:0] l1_rd_data;
  wire                                       l1_complete_valid;
  wire [                   `CPG_BLOCK_W-1:0] l1_complete_block;
  wire [                             BW-1:0] l1_first_block;
  wire [              `CPG_CORR_META*BW-1:0] l1_meta_block;
  wire [                 `CPG_CORR_META-1:0] l1_meta_valid;
  wire [                 `CPG_CORR_META-1:0] l1_meta_epoch;
  wire [ `CPG_CORR_META*`CPG_BLOCK_LOG2-1:0] l1_meta_offset;
  wire [`CPG_CORR_META*`CPG_EPOCH_NUM_W-1:0] l1_meta_number;

  assign l1_halt = break_reg || l1_restart;

  cpg_corr_ring #(
      .SAMPLE_W(`CPG_L1_SAMPLE_W)
  ) u_l1_ring (
      .clk           (clk),
      .rst_n         (rst_n),
      .time_break    (break_reg),
      .stream_valid  (l1_stream_valid),
      .stream_index  (l1_stream_index),
      .stream_i      (l1_stream_i),
      .stream_q      (l1_stream_q),
      .stream_ok     (l1_stream_ok),
      .epoch_enable  (epoch_enable),
      .epoch_index   (l1_epoch_index),
      .epoch_number  (l1_epoch_number),
      .rd_want       (l1_rd_want),
      .rd_addr       (l1_rd_addr),
      .rd_accept     (l1_rd_accept),
      .rd_data_valid (l1_rd_data_valid),
      .rd_data       (l1_rd_data),
      .restart       (l1_restart),
      .complete_valid(l1_complete_valid),
      .complete_block(l1_complete_block),
      .first_block   (l1_first_block),
      .meta_block    (l1_meta_block),
      .meta_valid    (l1_meta_valid),
      .meta_epoch    (l1_meta_epoch),
      .meta_offset   (l1_meta_offset),
      .meta_number   (l1_meta_number)
  );

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_l1_lane
      localparam CH_BASE = lane * `CPG_CH_PER_L1_LANE;
      localparam NCH = `CPG_CH_PER_L1_LANE;

      cpg_corr_lane #(
          .L5_BAND (0),
          .NUM_CH  (NCH),
          .CH_BASE (CH_BASE),
          .CH_AW   (4),
          .SAMPLE_W(`CPG_L1_SAMPLE_W)
      ) u_lane (
          .clk                (clk),
          .rst_n              (rst_n),
          .halt               (l1_halt),
          .rd_want            (l1_rd_want[lane]),
          .rd_addr            (l1_rd_addr[lane*AW+:AW]),
          .rd_accept          (l1_rd_accept[lane]),
          .rd_data_valid      (l1_rd_data_valid[lane]),
          .rd_data            (l1_rd_data),
          .ring_complete_valid(l1_complete_valid),
          .ring_complete_block(l1_complete_block),
          .ring_first_block   (l1_first_block),
          .meta_block         (l1_meta_block),
          .meta_valid         (l1_meta_valid),
          .meta_epoch         (l1_meta_epoch),
          .meta_offset        (l1_meta_offset),
          .meta_number        (l1_meta_number),
          .spacing            (spacing_reg[CH_BASE*SPW+:NCH*SPW]),
          .mbox_req_valid     (mbox_req_valid[lane]),
          .mbox_req_ready     (mbox_req_ready[lane]),
          .mbox_req_channel   (mbox_req_channel[lane*`CPG_CH_W+:`CPG_CH_W]),
          .mbox_rsp_valid     (mbox_rsp_valid[lane]),
          .mbox_rsp_data      (mbox_rsp_data[lane*`CPG_CMD_W+:`CPG_CMD_W]),
          .ctab_req_valid     (ctab_req_valid[lane]),
          .ctab_req_ready     (ctab_req_ready[lane]),
          .ctab_req_channel   (ctab_req_channel[lane*`CPG_CH_W+:`CPG_CH_W]),
          .ctab_req_parity    (ctab_req_parity[lane]),
          .ctab_rsp_valid     (ctab_rsp_valid[lane]),
          .ctab_rsp_data      (ctab_rsp_data[lane*`CPG_CORR_W+:`CPG_CORR_W]),
          .seg_req_valid      (seg_req_valid[lane]),
          .seg_req_ready      (seg_req_ready[lane]),
          .seg_req_target     (seg_req_target[lane*`CPG_TARGET_W+:`CPG_TARGET_W]),
          .seg_rsp_valid      (seg_rsp_valid[lane]),
          .seg_rsp_present    (seg_rsp_present[lane]),
          .seg_rsp_data       (seg_rsp_data[lane*`CPG_SEG_W+:`CPG_SEG_W]),
          .seg_pop_valid      (seg_pop_valid[lane]),
          .seg_pop_target     (seg_pop_target[lane*`CPG_TARGET_W+:`CPG_TARGET_W]),
          .tcfg_req_valid     (tcfg_req_valid[lane]),
          .tcfg_req_ready     (tcfg_req_ready[lane]),
          .tcfg_req_target    (tcfg_req_target[lane*`CPG_TARGET_W+:`CPG_TARGET_W]),
          .tcfg_rsp_valid     (tcfg_rsp_valid[lane]),
          .tcfg_rsp_data      (tcfg_rsp_data[lane*`CPG_TCFG_W+:`CPG_TCFG_W]),
          .code_req_valid     (code_req_valid[lane]),
          .code_req_ready     (code_req_ready[lane]),
          .code_req_target    (code_req_target[lane*`CPG_TARGET_W+:`CPG_TARGET_W]),
          .code_req_secondary (code_req_secondary[lane]),
          .code_req_word      (code_req_word[lane*`CPG_CODE_WORD_ADDR_W+:`CPG_CODE_WORD_ADDR_W]),
          .code_rsp_valid     (code_rsp_valid[lane]),
          .code_rsp_data      (code_rsp_data[lane*`CPG_CODE_WORD_W+:`CPG_CODE_WORD_W]),
          .dump_valid         (dump_valid[lane]),
          .dump_ready         (dump_ready[lane]),
          .dump_data          (dump_data[lane*`CPG_DUMP_W+:`CPG_DUMP_W]),
          .snap_valid         (snap_valid[lane]),
          .snap_ready         (snap_ready[lane]),
          .snap_data          (snap_data[lane*`CPG_SNAP_W+:`CPG_SNAP_W]),
          .lane_done_valid    (lane_done_valid[lane]),
          .lane_done_block    (lane_done_block[lane*`CPG_BLOCK_W+:`CPG_BLOCK_W]),
          .running            (ch_running[CH_BASE+:NCH]),
          .run                (ch_run[CH_BASE*`CPG_RUN_W+:NCH*`CPG_RUN_W]),
          .cmd_seq            (ch_cmd_seq[CH_BASE*`CPG_SEQ_W+:NCH*`CPG_SEQ_W]),
          .start_late         (ch_start_late[CH_BASE+:NCH]),
          .busy               (lane_busy[lane]),
          .last_block         (lane_last_block[lane*32+:32]),
          .last_cycles        (lane_last_cycles[lane*32+:32]),
          .overrun_event      (lane_overrun[lane]),
          .error_event        (lane_error[lane]),
          .late_corr_event    (lane_late_corr[lane]),
          .seg_late_event     (lane_seg_late[lane])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // L5 ring and lanes, or tie-offs in the L1 build
  // ---------------------------------------------------------------------------
  generate
    if (L5_EN) begin : g_l5
      wire                                       l5_halt;
      wire                                       l5_restart;
      wire [                                1:0] l5_rd_want;
      wire [                           2*AW-1:0] l5_rd_addr;
      wire [                                1:0] l5_rd_accept;
      wire [                                1:0] l5_rd_data_valid;
      wire [            16*`CPG_L5_SAMPLE_W-1:0] l5_rd_data;
      wire                                       l5_complete_valid;
      wire [                   `CPG_BLOCK_W-1:0] l5_complete_block;
      wire [                             BW-1:0] l5_first_block;
      wire [              `CPG_CORR_META*BW-1:0] l5_meta_block;
      wire [                 `CPG_CORR_META-1:0] l5_meta_valid;
      wire [                 `CPG_CORR_META-1:0] l5_meta_epoch;
      wire [ `CPG_CORR_META*`CPG_BLOCK_LOG2-1:0] l5_meta_offset;
      wire [`CPG_CORR_META*`CPG_EPOCH_NUM_W-1:0] l5_meta_number;

      assign l5_halt = break_reg || l5_restart;

      cpg_corr_ring #(
          .SAMPLE_W(`CPG_L5_SAMPLE_W)
      ) u_l5_ring (
          .clk           (clk),
          .rst_n         (rst_n),
          .time_break    (break_reg),
          .stream_valid  (l5_stream_valid),
          .stream_index  (l5_stream_index),
          .stream_i      (l5_stream_i),
          .stream_q      (l5_stream_q),
          .stream_ok     (l5_stream_ok),
          .epoch_enable  (epoch_enable),
          .epoch_index   (l5_epoch_index),
          .epoch_number  (l5_epoch_number),
          .rd_want       (l5_rd_want),
          .rd_addr       (l5_rd_addr),
          .rd_accept     (l5_rd_accept),
          .rd_data_valid (l5_rd_data_valid),
          .rd_data       (l5_rd_data),
          .restart       (l5_restart),
          .complete_valid(l5_complete_valid),
          .complete_block(l5_complete_block),
          .first_block   (l5_first_block),
          .meta_block    (l5_meta_block),
          .meta_valid    (l5_meta_valid),
          .meta_epoch    (l5_meta_epoch),
          .meta_offset   (l5_meta_offset),
          .meta_number   (l5_meta_number)
      );

      for (lane = 2; lane < 4; lane = lane + 1) begin : g_l5_lane
        localparam CH_BASE = `CPG_NUM_L1_CH + (lane - 2) * `CPG_CH_PER_L5_LANE;
        localparam NCH = `CPG_CH_PER_L5_LANE;

        cpg_corr_lane #(
            .L5_BAND (1),
            .NUM_CH  (NCH),
            .CH_BASE (CH_BASE),
            .CH_AW   (3),
            .SAMPLE_W(`CPG_L5_SAMPLE_W)
        ) u_lane (
            .clk                (clk),
            .rst_n              (rst_n),
            .halt               (l5_halt),
            .rd_want            (l5_rd_want[lane-2]),
            .rd_addr            (l5_rd_addr[(lane-2)*AW+:AW]),
            .rd_accept          (l5_rd_accept[lane-2]),
            .rd_data_valid      (l5_rd_data_valid[lane-2]),
            .rd_data            (l5_rd_data),
            .ring_complete_valid(l5_complete_valid),
            .ring_complete_block(l5_complete_block),
            .ring_first_block   (l5_first_block),
            .meta_block         (l5_meta_block),
            .meta_valid         (l5_meta_valid),
            .meta_epoch         (l5_meta_epoch),
            .meta_offset        (l5_meta_offset),
            .meta_number        (l5_meta_number),
            .spacing            (spacing_reg[CH_BASE*SPW+:NCH*SPW]),
            .mbox_req_valid     (mbox_req_valid[lane]),
            .mbox_req_ready     (mbox_req_ready[lane]),
            .mbox_req_channel   (mbox_req_channel[lane*`CPG_CH_W+:`CPG_CH_W]),
            .mbox_rsp_valid     (mbox_rsp_valid[lane]),
            .mbox_rsp_data      (mbox_rsp_data[lane*`CPG_CMD_W+:`CPG_CMD_W]),
            .ctab_req_valid     (ctab_req_valid[lane]),
            .ctab_req_ready     (ctab_req_ready[lane]),
            .ctab_req_channel   (ctab_req_channel[lane*`CPG_CH_W+:`CPG_CH_W]),
            .ctab_req_parity    (ctab_req_parity[lane]),
            .ctab_rsp_valid     (ctab_rsp_valid[lane]),
            .ctab_rsp_data      (ctab_rsp_data[lane*`CPG_CORR_W+:`CPG_CORR_W]),
            .seg_req_valid      (seg_req_valid[lane]),
            .seg_req_ready      (seg_req_ready[lane]),
            .seg_req_target     (seg_req_target[lane*`CPG_TARGET_W+:`CPG_TARGET_W]),
            .seg_rsp_valid      (seg_rsp_valid[lane]),
            .seg_rsp_present    (seg_rsp_present[lane]),
            .seg_rsp_data       (seg_rsp_data[lane*`CPG_SEG_W+:`CPG_SEG_W]),
            .seg_pop_valid      (seg_pop_valid[lane]),
            .seg_pop_target     (seg_pop_target[lane*`CPG_TARGET_W+:`CPG_TARGET_W]),
            .tcfg_req_valid     (tcfg_req_valid[lane]),
            .tcfg_req_ready     (tcfg_req_ready[lane]),
            .tcfg_req_target    (tcfg_req_target[lane*`CPG_TARGET_W+:`CPG_TARGET_W]),
            .tcfg_rsp_valid     (tcfg_rsp_valid[lane]),
            .tcfg_rsp_data      (tcfg_rsp_data[lane*`CPG_TCFG_W+:`CPG_TCFG_W]),
            .code_req_valid     (code_req_valid[lane]),
            .code_req_ready     (code_req_ready[lane]),
            .code_req_target    (code_req_target[lane*`CPG_TARGET_W+:`CPG_TARGET_W]),
            .code_req_secondary (code_req_secondary[lane]),
            .code_req_word      (code_req_word[lane*`CPG_CODE_WORD_ADDR_W+:`CPG_CODE_WORD_ADDR_W]),
            .code_rsp_valid     (code_rsp_valid[lane]),
            .code_rsp_data      (code_rsp_data[lane*`CPG_CODE_WORD_W+:`CPG_CODE_WORD_W]),
            .dump_valid         (dump_valid[lane]),
            .dump_ready         (dump_ready[lane]),
            .dump_data          (dump_data[lane*`CPG_DUMP_W+:`CPG_DUMP_W]),
            .snap_valid         (snap_valid[lane]),
            .snap_ready         (snap_ready[lane]),
            .snap_data          (snap_data[lane*`CPG_SNAP_W+:`CPG_SNAP_W]),
            .lane_done_valid    (lane_done_valid[lane]),
            .lane_done_block    (lane_done_block[lane*`CPG_BLOCK_W+:`CPG_BLOCK_W]),
            .running            (ch_running[CH_BASE+:NCH]),
            .run                (ch_run[CH_BASE*`CPG_RUN_W+:NCH*`CPG_RUN_W]),
            .cmd_seq            (ch_cmd_seq[CH_BASE*`CPG_SEQ_W+:NCH*`CPG_SEQ_W]),
            .start_late         (ch_start_late[CH_BASE+:NCH]),
            .busy               (lane_busy[lane]),
            .last_block         (lane_last_block[lane*32+:32]),
            .last_cycles        (lane_last_cycles[lane*32+:32]),
            .overrun_event      (lane_overrun[lane]),
            .error_event        (lane_error[lane]),
            .late_corr_event    (lane_late_corr[lane]),
            .seg_late_event     (lane_seg_late[lane])
        );
      end

      assign chan_running = ch_running;
    end else begin : g_no_l5
      assign seg_req_valid[3:2] = 2'b00;
      assign seg_req_target[4*`CPG_TARGET_W-1:2*`CPG_TARGET_W] = {(2 * `CPG_TARGET_W) {1'b0}};
      assign seg_pop_valid[3:2] = 2'b00;
      assign seg_pop_target[4*`CPG_TARGET_W-1:2*`CPG_TARGET_W] = {(2 * `CPG_TARGET_W) {1'b0}};
      assign tcfg_req_valid[3:2] = 2'b00;
      assign tcfg_req_target[4*`CPG_TARGET_W-1:2*`CPG_TARGET_W] = {(2 * `CPG_TARGET_W) {1'b0}};
      assign code_req_valid[3:2] = 2'b00;
      assign code_req_target[4*`CPG_TARGET_W-1:2*`CPG_TARGET_W] = {(2 * `CPG_TARGET_W) {1'b0}};
      assign code_req_secondary[3:2] = 2'b00;
      assign code_req_word[4*`CPG_CODE_WORD_ADDR_W-1:2*`CPG_CODE_WORD_ADDR_W] =
          {(2 * `CPG_CODE_WORD_ADDR_W) {1'b0}};
      assign ctab_req_valid[3:2] = 2'b00;
      assign ctab_req_channel[4*`CPG_CH_W-1:2*`CPG_CH_W] = {(2 * `CPG_CH_W) {1'b0}};
      assign ctab_req_parity[3:2] = 2'b00;
      assign mbox_req_valid[3:2] = 2'b00;
      assign mbox_req_channel[4*`CPG_CH_W-1:2*`CPG_CH_W] = {(2 * `CPG_CH_W) {1'b0}};
      assign dump_valid[3:2] = 2'b00;
      assign dump_data[4*`CPG_DUMP_W-1:2*`CPG_DUMP_W] = {(2 * `CPG_DUMP_W) {1'b0}};
      assign snap_valid[3:2] = 2'b00;
      assign snap_data[4*`CPG_SNAP_W-1:2*`CPG_SNAP_W] = {(2 * `CPG_SNAP_W) {1'b0}};
      assign lane_done_valid[3:2] = 2'b00;
      assign lane_done_block[4*`CPG_BLOCK_W-1:2*`CPG_BLOCK_W] = {(2 * `CPG_BLOCK_W) {1'b0}};
      assign chan_running = {{(`CPG_MAX_CH - NUM_CH) {1'b0}}, ch_running};
    end
  endgenerate

  // lane run and sequence numbers for channel control, zero past the build's channels
  genvar number_ch;
  generate
    for (number_ch = 0; number_ch < `CPG_MAX_CH; number_ch = number_ch + 1) begin : g_lane_numbers
      if (number_ch < NUM_CH) begin : g_built
        assign chan_run[number_ch*`CPG_RUN_W+:`CPG_RUN_W] = ch_run[number_ch*`CPG_RUN_W+:`CPG_RUN_W];
        assign chan_cmd_seq[number_ch*`CPG_SEQ_W+:`CPG_SEQ_W] =
            ch_cmd_seq[number_ch*`CPG_SEQ_W+:`CPG_SEQ_W];
      end else begin : g_absent
        assign chan_run[number_ch*`CPG_RUN_W+:`CPG_RUN_W]     = {`CPG_RUN_W{1'b0}};
        assign chan_cmd_seq[number_ch*`CPG_SEQ_W+:`CPG_SEQ_W] = {`CPG_SEQ_W{1'b0}};
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Counters and interrupts
  // ---------------------------------------------------------------------------
  reg  [          31:0] overrun_count_reg;
  reg  [          31:0] late_corr_count_reg;
  reg  [          31:0] seg_late_count_reg;
  reg  [ NUM_LANES-1:0] error_seen_reg;
  reg  [`CPG_IRQ_W-1:0] irq_reg;
  wire [           2:0] overrun_events;
  wire [           2:0] late_corr_events;
  wire [           2:0] seg_late_events;
  wire                  clear_write;
  wire [           3:0] clear_bits;

  function automatic [2:0] count_ones(input [NUM_LANES-1:0] bits);
    integer b;
    begin
      count_ones = 3'd0;
      for (b = 0; b < NUM_LANES; b = b + 1) begin
        count_ones = count_ones + {2'b00, bits[b]};
      end
    end
  endfunction

  function automatic [31:0] saturate_add(input [31:0] value, input [2:0] amount);
    reg [32:0] sum;
    begin
      sum = {1'b0, value} + {30'd0, amount};
      saturate_add = sum[32] ? 32'hffff_ffff : sum[31:0];
    end
  endfunction

  assign overrun_events   = count_ones(lane_overrun);
  assign late_corr_events = count_ones(lane_late_corr);
  assign seg_late_events  = count_ones(lane_seg_late);

  always @(posedge clk) begin
    if (!rst_n) begin
      overrun_count_reg   <= 32'd0;
      late_corr_count_reg <= 32'd0;
      seg_late_count_reg  <= 32'd0;
      error_seen_reg      <= {NUM_LANES{1'b0}};
      irq_reg             <= {`CPG_IRQ_W{1'b0}};
    end else begin
      overrun_count_reg <= (clear_write && clear_bits[0]) ? 32'd0 : saturate_add(
          overrun_count_reg, overrun_events
      );
      late_corr_count_reg <= (clear_write && clear_bits[1]) ? 32'd0 : saturate_add(
          late_corr_count_reg, late_corr_events
      );
      seg_late_count_reg <= (clear_write && clear_bits[2]) ? 32'd0 : saturate_add(
          seg_late_count_reg, seg_late_events
      );
      error_seen_reg      <= ((clear_write && clear_bits[3]) ? {NUM_LANES{1'b0}} : error_seen_reg) |
          lane_error;
      irq_reg <= {`CPG_IRQ_W{1'b0}};
      irq_reg[`CPG_IRQ_LANE_OVERRUN] <= |lane_overrun;
      irq_reg[`CPG_IRQ_LATE_CORR] <= |lane_late_corr;
      irq_reg[`CPG_IRQ_SEG_LATE] <= |lane_seg_late;
    end
  end

  assign irq_event = irq_reg;

  // ---------------------------------------------------------------------------
  // Register port
  // ---------------------------------------------------------------------------
  localparam [7:0] A_OVERRUN = 8'h00;
  localparam [7:0] A_LATE_CORR = 8'h04;
  localparam [7:0] A_SEG_LATE = 8'h08;
  localparam [7:0] A_CLEAR = 8'h0c;
  localparam [7:0] A_LANE_STATUS = 8'h10;
  localparam [4:0] A_CH_SPACING = 5'h00;
  localparam [4:0] A_CH_STATUS = 5'h04;

  localparam [15:0] GLOBAL_BASE = `CPG_REGION_CORR;
  localparam [15:0] CHANNEL_BASE = `CPG_REGION_CORR_CH;
  localparam CH_IW = L5_EN ? 6 : 5;

  wire             is_global = (reg_req_addr[15:8] == GLOBAL_BASE[15:8]);
  wire             is_channel = (reg_req_addr[15:12] == CHANNEL_BASE[15:12]);
  wire [      6:0] req_channel = reg_req_addr[11:5];
  wire [CH_IW-1:0] ch_index = req_channel[CH_IW-1:0];

  // per-channel and per-lane status padded to a power of two for the indexed reads
  localparam CH_PAD = (1 << CH_IW) - NUM_CH;
  localparam LANE_PAD = 4 - NUM_LANES;
  wire [(1 << CH_IW)-1:0] running_pad = {{CH_PAD{1'b0}}, ch_running};
  wire [(1 << CH_IW)-1:0] start_late_pad = {{CH_PAD{1'b0}}, ch_start_late};
  wire [(1 << CH_IW)*`CPG_RUN_W-1:0] run_pad = {{(CH_PAD * `CPG_RUN_W) {1'b0}}, ch_run};
  wire [(1 << CH_IW)*`CPG_SEQ_W-1:0] cmd_seq_pad = {{(CH_PAD * `CPG_SEQ_W) {1'b0}}, ch_cmd_seq};
  wire [(1 << CH_IW)*SPW-1:0] spacing_pad = {{(CH_PAD * SPW) {1'b0}}, spacing_reg};
  wire [4*32-1:0] last_block_pad;
  wire [4*32-1:0] last_cycles_pad;

  generate
    if (LANE_PAD == 0) begin : g_lanes_full
      assign last_block_pad  = lane_last_block;
      assign last_cycles_pad = lane_last_cycles;
    end else begin : g_lanes_pad
      assign last_block_pad  = {{(LANE_PAD * 32) {1'b0}}, lane_last_block};
      assign last_cycles_pad = {{(LANE_PAD * 32) {1'b0}}, lane_last_cycles};
    end
  endgenerate
  wire    [ 4:0] ch_offset = reg_req_addr[4:0];
  wire    [ 7:0] gl_offset = reg_req_addr[7:0];
  wire           channel_ok = is_channel && (req_channel < NUM_CH);
  wire    [ 4:0] new_spacing1 = reg_req_wdata[4:0];
  wire    [ 4:0] new_spacing2 = reg_req_wdata[12:8];
  wire           spacing_ok = (new_spacing1 != 5'd0) && (new_spacing2 > new_spacing1);
  wire    [ 1:0] lane_index = gl_offset[3:2];
  wire           lane_ok = ({1'b0, lane_index} < NUM_LANES);

  reg            rsp_valid_reg;
  reg     [31:0] rsp_rdata_reg;
  reg            rsp_error_reg;
  reg     [31:0] read_value;
  reg            read_error;
  reg            write_error;
  reg     [31:0] lane_status;
  reg     [31:0] channel_status;
  integer        l;

  always @(*) begin
    lane_status = 32'd0;
    for (l = 0; l < NUM_LANES; l = l + 1) begin
      lane_status[l]    = lane_busy[l];
      lane_status[8+l]  = 1'b1;
      lane_status[16+l] = error_seen_reg[l];
    end
    channel_status        = 32'd0;
    channel_status[0]     = running_pad[ch_index];
    channel_status[1]     = start_late_pad[ch_index];
    channel_status[15:8]  = run_pad[ch_index*`CPG_RUN_W+:`CPG_RUN_W];
    channel_status[23:16] = cmd_seq_pad[ch_index*`CPG_SEQ_W+:`CPG_SEQ_W];
  end

  always @(*) begin
    read_value = 32'd0;
    read_error = 1'b1;
    if (is_global) begin
      read_error = 1'b0;
      casez (gl_offset)
        A_OVERRUN:     read_value = overrun_count_reg;
        A_LATE_CORR:   read_value = late_corr_count_reg;
        A_SEG_LATE:    read_value = seg_late_count_reg;
        A_CLEAR:       read_value = 32'd0;
        A_LANE_STATUS: read_value = lane_status;
        8'b0010_??00: begin
          read_value = lane_ok ? last_block_pad[lane_index*32+:32] : 32'd0;
          read_error = !lane_ok;
        end
        8'b0011_??00: begin
          read_value = lane_ok ? last_cycles_pad[lane_index*32+:32] : 32'd0;
          read_error = !lane_ok;
        end
        default:       read_error = 1'b1;
      endcase
    end else if (channel_ok) begin
      read_error = 1'b0;
      case (ch_offset)
        A_CH_SPACING:
        read_value = {
          19'd0,
          spacing_pad[ch_index*SPW+`CPG_SPACING_W+:`CPG_SPACING_W],
          3'd0,
          spacing_pad[ch_index*SPW+:`CPG_SPACING_W]
        };
        A_CH_STATUS: read_value = channel_status;
        default: read_error = 1'b1;
      endcase
    end
  end

  always @(*) begin
    write_error = 1'b1;
    if (is_global) begin
      write_error = (gl_offset != A_CLEAR);
    end else if (channel_ok) begin
      write_error = !(ch_offset == A_CH_SPACING && spacing_ok);
    end
  end

  assign clear_write = reg_req_valid && reg_req_write && is_global && (gl_offset == A_CLEAR);
  assign clear_bits  = reg_req_wdata[3:0];

  wire spacing_write = reg_req_valid && reg_req_write && channel_ok &&
      (ch_offset == A_CH_SPACING) && spacing_ok;

  integer c;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < NUM_CH; c = c + 1) begin
        if (c < `CPG_NUM_L1_CH) begin
          spacing_reg[c*SPW+:SPW] <= {5'd20, 5'd10};
        end else begin
          spacing_reg[c*SPW+:SPW] <= {5'd4, 5'd2};
        end
      end
    end else if (spacing_write) begin
      spacing_reg[ch_index*SPW+:SPW] <= {new_spacing2, new_spacing1};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
      rsp_rdata_reg <= 32'd0;
      rsp_error_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= reg_req_valid;
      if (reg_req_valid) begin
        rsp_rdata_reg <= reg_req_write ? 32'd0 : read_value;
        rsp_error_reg <= reg_req_write ? write_error : read_error;
      end
    end
  end

  assign reg_rsp_valid = rsp_valid_reg;
  assign reg_rsp_rdata = rsp_rdata_reg;
  assign reg_rsp_error = rsp_error_reg;

endmodule
