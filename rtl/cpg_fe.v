// Front end: band capture with the receiver count in the fe_clk domain, the
// sample crossing into the core, the tracking streams, the FE registers, the
// band statistics, and the PPS and event stages that work on the fe count.
`include "cpg_defs.vh"
`include "cpg_fe_defs.vh"

module cpg_fe #(
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,
    input fe_clk,
    input fe_rst_n,

    input                        l1_valid,
    input [`CPG_FE_SAMPLE_W-1:0] l1_i,
    input [`CPG_FE_SAMPLE_W-1:0] l1_q,
    input                        l5_valid,
    input [`CPG_FE_SAMPLE_W-1:0] l5_i,
    input [`CPG_FE_SAMPLE_W-1:0] l5_q,

    output pps,
    input  event_in,

    input                        reg_req_valid,
    input                        reg_req_write,
    input  [`CPG_REG_ADDR_W-1:0] reg_req_addr,
    input  [`CPG_REG_DATA_W-1:0] reg_req_wdata,
    output                       reg_rsp_valid,
    output [`CPG_REG_DATA_W-1:0] reg_rsp_rdata,
    output                       reg_rsp_error,
    output [     `CPG_IRQ_W-1:0] irq_event,

    output                        l1_stream_valid,
    output [    `CPG_INDEX_W-1:0] l1_stream_index,
    output [`CPG_L1_SAMPLE_W-1:0] l1_stream_i,
    output [`CPG_L1_SAMPLE_W-1:0] l1_stream_q,
    output                        l1_stream_ok,
    output                        l5_stream_valid,
    output [    `CPG_INDEX_W-1:0] l5_stream_index,
    output [`CPG_L5_SAMPLE_W-1:0] l5_stream_i,
    output [`CPG_L5_SAMPLE_W-1:0] l5_stream_q,
    output                        l5_stream_ok,

    output                    count_valid,
    output [`CPG_COUNT_W-1:0] count,
    output                    fe_restart,

    input                     pps_req_valid,
    output                    pps_req_ready,
    input  [`CPG_COUNT_W-1:0] pps_req_count,
    input  [            31:0] pps_req_width,
    output                    pps_done_valid,
    output                    pps_done_late,
    output                    event_valid,
    output [`CPG_COUNT_W-1:0] event_count
);

  wire                            capture_enable;
  wire                            capturing;
  wire [        `CPG_COUNT_W-1:0] next_count;
  wire [                    31:0] dropped_gray;

  wire                            fifo_s_valid;
  wire                            fifo_s_ready;
  wire [     `CPG_FE_ENTRY_W-1:0] fifo_s_data;
  wire                            fifo_m_valid;
  wire                            fifo_m_ready;
  wire [     `CPG_FE_ENTRY_W-1:0] fifo_m_data;
  wire                            crossing_reset_fe;
  wire                            crossing_reset_core;

  wire                            count_known;
  wire                            missing_l1;
  wire                            missing_l5;
  wire                            gap_fill;
  wire                            loss;

  wire                            l1_band_ok;
  wire [    `CPG_L5_SAMPLE_W-1:0] l1_band_i;
  wire [    `CPG_L5_SAMPLE_W-1:0] l1_band_q;

  wire                            regs_req_valid;
  wire                            regs_rsp_valid;
  wire [     `CPG_REG_DATA_W-1:0] regs_rsp_rdata;
  wire                            regs_rsp_error;
  wire                            bank_select;
  wire                            bank_req_valid;
  wire                            bank_rsp_valid;
  wire [     `CPG_REG_DATA_W-1:0] bank_rsp_rdata;
  wire                            bank_rsp_error;

  wire                            stats_enable;
  wire [`CPG_FE_STATS_LOG2_W-1:0] stats_log2;
  wire                            stats_restart;
  wire [ `CPG_FE_STATS_BANDS-1:0] stats_release;
  wire [ `CPG_FE_STATS_BANDS-1:0] stats_held;
  wire [                    31:0] stats_lost_l1;
  wire [                    31:0] stats_lost_l5;
  wire                            stats_irq;

  // fe_clk domain capture
  cpg_fe_capture #(
      .L5_EN(L5_EN)
  ) u_capture (
      .fe_clk        (fe_clk),
      .fe_rst_n      (fe_rst_n),
      .capture_enable(capture_enable),
      .l1_valid      (l1_valid),
      .l1_i          (l1_i),
      .l1_q          (l1_q),
      .l5_valid      (l5_valid),
      .l5_i          (l5_i),
      .l5_q          (l5_q),
      .fifo_valid    (fifo_s_valid),
      .fifo_ready    (fifo_s_ready),
      .fifo_data     (fifo_s_data),
      .capturing     (capturing),
      .next_count    (next_count),
      .dropped_gray  (dropped_gray)
  );

  // sample crossing
  cpg_fifo_async #(
      .WIDTH     (`CPG_FE_ENTRY_W),
      .DEPTH_LOG2(4)
  ) u_fifo (
      .s_clk         (fe_clk),
      .s_rst_n       (fe_rst_n),
      .s_valid       (fifo_s_valid),
      .s_ready       (fifo_s_ready),
      .s_data        (fifo_s_data),
      .m_clk         (clk),
      .m_rst_n       (rst_n),
      .m_valid       (fifo_m_valid),
      .m_ready       (fifo_m_ready),
      .m_data        (fifo_m_data),
      .s_reset_active(crossing_reset_fe),
      .m_reset_active(crossing_reset_core)
  );

  // core-side streams
  cpg_fe_stream #(
      .L5_EN(L5_EN)
  ) u_stream (
      .clk            (clk),
      .rst_n          (rst_n),
      .fifo_valid     (fifo_m_valid),
      .fifo_ready     (fifo_m_ready),
      .fifo_data      (fifo_m_data),
      .l1_stream_valid(l1_stream_valid),
      .l1_stream_index(l1_stream_index),
      .l1_stream_i    (l1_stream_i),
      .l1_stream_q    (l1_stream_q),
      .l1_stream_ok   (l1_stream_ok),
      .l5_stream_valid(l5_stream_valid),
      .l5_stream_index(l5_stream_index),
      .l5_stream_i    (l5_stream_i),
      .l5_stream_q    (l5_stream_q),
      .l5_stream_ok   (l5_stream_ok),
      .l1_band_ok     (l1_band_ok),
      .l1_band_i      (l1_band_i),
      .l1_band_q      (l1_band_q),
      .count_valid    (count_valid),
      .count          (count),
      .count_known    (count_known),
      .fe_restart     (fe_restart),
      .missing_l1     (missing_l1),
      .missing_l5     (missing_l5),
      .gap_fill       (gap_fill)
  );

  // The bus forwards the FE region and the two statistics banks above it
  assign bank_select    = reg_req_addr[11];
  assign regs_req_valid = reg_req_valid & !bank_select;
  assign bank_req_valid = reg_req_valid & bank_select;

  // registers
  cpg_fe_regs #(
      .L5_EN(L5_EN)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_req_valid  (regs_req_valid),
      .reg_req_write  (reg_req_write),
      .reg_req_addr   (reg_req_addr),
      .reg_req_wdata  (reg_req_wdata),
      .reg_rsp_valid  (regs_rsp_valid),
      .reg_rsp_rdata  (regs_rsp_rdata),
      .reg_rsp_error  (regs_rsp_error),
      .capture_enable (capture_enable),
      .capturing_fe   (capturing),
      .dropped_gray_fe(dropped_gray),
      .crossing_reset (crossing_reset_core),
      .count_known    (count_known),
      .count          (count),
      .missing_l1     (missing_l1),
      .missing_l5     (missing_l5),
      .gap_fill       (gap_fill),
      .stats_enable   (stats_enable),
      .stats_log2     (stats_log2),
      .stats_restart  (stats_restart),
      .stats_release  (stats_release),
      .stats_held     (stats_held),
      .stats_lost_l1  (stats_lost_l1),
      .stats_lost_l5  (stats_lost_l5)
  );

  // statistics
  cpg_fe_stats #(
      .L5_EN(L5_EN)
  ) u_stats (
      .clk           (clk),
      .rst_n         (rst_n),
      .count_valid   (count_valid),
      .count         (count),
      .fe_restart    (fe_restart),
      .l1_ok         (l1_band_ok),
      .l1_i          (l1_band_i),
      .l1_q          (l1_band_q),
      .l5_ok         (l5_stream_ok),
      .l5_i          (l5_stream_i),
      .l5_q          (l5_stream_q),
      .stats_enable  (stats_enable),
      .stats_log2    (stats_log2),
      .stats_restart (stats_restart),
      .stats_release (stats_release),
      .stats_held    (stats_held),
      .stats_lost_l1 (stats_lost_l1),
      .stats_lost_l5 (stats_lost_l5),
      .stats_irq     (stats_irq),
      .bank_req_valid(bank_req_valid),
      .bank_req_write(reg_req_write),
      .bank_req_band (reg_req_addr[8]),
      .bank_req_word (reg_req_addr[`CPG_FE_BANK_WORD_W+1:2]),
      .bank_rsp_valid(bank_rsp_valid),
      .bank_rsp_rdata(bank_rsp_rdata),
      .bank_rsp_error(bank_rsp_error)
  );

  // one request at a time, so at most one of the two answers
  assign reg_rsp_valid = regs_rsp_valid | bank_rsp_valid;
  assign reg_rsp_rdata = bank_rsp_valid ? bank_rsp_rdata : regs_rsp_rdata;
  assign reg_rsp_error = bank_rsp_valid ? bank_rsp_error : regs_rsp_error;

  // PPS
  cpg_fe_pps u_pps (
      .clk                (clk),
      .crossing_reset_core(crossing_reset_core),
      .count_valid        (count_valid),
      .pps_req_valid      (pps_req_valid),
      .pps_req_ready      (pps_req_ready),
      .pps_req_count      (pps_req_count),
      .pps_req_width      (pps_req_width),
      .pps_done_valid     (pps_done_valid),
      .pps_done_late      (pps_done_late),
      .fe_clk             (fe_clk),
      .fe_rst_n           (fe_rst_n),
      .crossing_reset_fe  (crossing_reset_fe),
      .capturing          (capturing),
      .next_count         (next_count),
      .pps                (pps)
  );

  // events
  cpg_fe_event u_event (
      .fe_clk     (fe_clk),
      .fe_rst_n   (fe_rst_n),
      .event_in   (event_in),
      .capturing  (capturing),
      .next_count (next_count),
      .clk        (clk),
      .rst_n      (rst_n),
      .event_valid(event_valid),
      .event_count(event_count)
  );

  // interrupt, from registered pulses
  assign loss = gap_fill | missing_l1 | missing_l5;
  assign irq_event = ({{(`CPG_IRQ_W - 1) {1'b0}}, loss} << `CPG_IRQ_FE_LOSS) |
      ({{(`CPG_IRQ_W - 1) {1'b0}}, stats_irq} << `CPG_IRQ_FE_STATS);

endmodule
