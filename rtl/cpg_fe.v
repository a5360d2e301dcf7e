// Front end: band capture with the receiver count in the fe_clk domain, the
// sample crossing into the core, the gap fill, the mitigation chains, the
// tracking streams, the FE registers, the band statistics, and the PPS and
// event stages that work on the fe count.
`include "cpg_defs.vh"
`include "cpg_fe_defs.vh"
`include "cpg_fe_mit_defs.vh"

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
    output [ `CPG_IRQ_REG_W-1:0] irq_event,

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

    // block summaries, with count_valid of each block's last count
    output                          l1_summary_valid,
    output [`CPG_MIT_SUMMARY_W-1:0] l1_summary,
    output                          l5_summary_valid,
    output [`CPG_MIT_SUMMARY_W-1:0] l5_summary,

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

  wire                            fill_valid;
  wire                            fill_ready;
  wire [        `CPG_COUNT_W-1:0] fill_count;
  wire                            fill_restart;
  wire                            fill_gap;
  wire                            fill_l1_present;
  wire [    `CPG_FE_SAMPLE_W-1:0] fill_l1_i;
  wire [    `CPG_FE_SAMPLE_W-1:0] fill_l1_q;
  wire                            fill_l5_present;
  wire [    `CPG_FE_SAMPLE_W-1:0] fill_l5_i;
  wire [    `CPG_FE_SAMPLE_W-1:0] fill_l5_q;

  wire                            mit_valid;
  wire [        `CPG_COUNT_W-1:0] mit_count;
  wire                            mit_restart;
  wire                            mit_gap;
  wire                            mit_l1_present;
  wire                            mit_l1_blanked;
  wire [    `CPG_FE_SAMPLE_W-1:0] mit_l1_i;
  wire [    `CPG_FE_SAMPLE_W-1:0] mit_l1_q;
  wire [    `CPG_FE_SAMPLE_W-1:0] mit_l1_raw_i;
  wire [    `CPG_FE_SAMPLE_W-1:0] mit_l1_raw_q;
  wire                            mit_l5_present;
  wire                            mit_l5_blanked;
  wire [    `CPG_FE_SAMPLE_W-1:0] mit_l5_i;
  wire [    `CPG_FE_SAMPLE_W-1:0] mit_l5_q;
  wire [    `CPG_FE_SAMPLE_W-1:0] mit_l5_raw_i;
  wire [    `CPG_FE_SAMPLE_W-1:0] mit_l5_raw_q;
  wire                            mit_l1_summary_valid;
  wire [  `CPG_MIT_SUMMARY_W-1:0] mit_l1_summary;
  wire                            mit_l5_summary_valid;
  wire [  `CPG_MIT_SUMMARY_W-1:0] mit_l5_summary;
  wire                            mit_select;
  wire                            mit_req_valid;
  wire                            mit_rsp_valid;
  wire [     `CPG_REG_DATA_W-1:0] mit_rsp_rdata;
  wire                            mit_rsp_error;
  wire                            mit_irq_overload;
  wire                            mit_irq_notch;

  wire                            l1_band_ok;
  wire [    `CPG_L5_SAMPLE_W-1:0] l1_band_i;
  wire [    `CPG_L5_SAMPLE_W-1:0] l1_band_q;
  wire                            l5_band_ok;
  wire [    `CPG_L5_SAMPLE_W-1:0] l5_band_i;
  wire [    `CPG_L5_SAMPLE_W-1:0] l5_band_q;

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
  wire [ `CPG_FE_STATS_BANDS-1:0] stats_source;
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

  // gap fill
  cpg_fe_stream_fill #(
      .L5_EN(L5_EN)
  ) u_fill (
      .clk         (clk),
      .rst_n       (rst_n),
      .fifo_valid  (fifo_m_valid),
      .fifo_ready  (fifo_m_ready),
      .fifo_data   (fifo_m_data),
      .m_valid     (fill_valid),
      .m_ready     (fill_ready),
      .m_count     (fill_count),
      .m_restart   (fill_restart),
      .m_gap       (fill_gap),
      .m_l1_present(fill_l1_present),
      .m_l1_i      (fill_l1_i),
      .m_l1_q      (fill_l1_q),
      .m_l5_present(fill_l5_present),
      .m_l5_i      (fill_l5_i),
      .m_l5_q      (fill_l5_q),
      .missing_l1  (missing_l1),
      .missing_l5  (missing_l5),
      .gap_fill    (gap_fill)
  );

  // mitigation chains
  cpg_fe_mit #(
      .L5_EN(L5_EN)
  ) u_mit (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_valid           (fill_valid),
      .s_ready           (fill_ready),
      .s_count           (fill_count),
      .s_restart         (fill_restart),
      .s_gap             (fill_gap),
      .s_l1_present      (fill_l1_present),
      .s_l1_i            (fill_l1_i),
      .s_l1_q            (fill_l1_q),
      .s_l5_present      (fill_l5_present),
      .s_l5_i            (fill_l5_i),
      .s_l5_q            (fill_l5_q),
      .m_valid           (mit_valid),
      .m_count           (mit_count),
      .m_restart         (mit_restart),
      .m_gap             (mit_gap),
      .m_l1_present      (mit_l1_present),
      .m_l1_blanked      (mit_l1_blanked),
      .m_l1_i            (mit_l1_i),
      .m_l1_q            (mit_l1_q),
      .m_l1_raw_i        (mit_l1_raw_i),
      .m_l1_raw_q        (mit_l1_raw_q),
      .m_l5_present      (mit_l5_present),
      .m_l5_blanked      (mit_l5_blanked),
      .m_l5_i            (mit_l5_i),
      .m_l5_q            (mit_l5_q),
      .m_l5_raw_i        (mit_l5_raw_i),
      .m_l5_raw_q        (mit_l5_raw_q),
      .m_l1_summary_valid(mit_l1_summary_valid),
      .m_l1_summary      (mit_l1_summary),
      .m_l5_summary_valid(mit_l5_summary_valid),
      .m_l5_summary      (mit_l5_summary),
      .reg_req_valid     (mit_req_valid),
      .reg_req_write     (reg_req_write),
      .reg_req_addr      (reg_req_addr),
      .reg_req_wdata     (reg_req_wdata),
      .reg_rsp_valid     (mit_rsp_valid),
      .reg_rsp_rdata     (mit_rsp_rdata),
      .reg_rsp_error     (mit_rsp_error),
      .irq_overload      (mit_irq_overload),
      .irq_notch         (mit_irq_notch)
  );

  // Gaps are counted where they are filled, so the flag is not needed after
  // the chain
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_mit_gap = mit_gap;
  /* verilator lint_on UNUSEDSIGNAL */

  // tracking streams
  cpg_fe_stream #(
      .L5_EN(L5_EN)
  ) u_stream (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_valid           (mit_valid),
      .s_count           (mit_count),
      .s_restart         (mit_restart),
      .s_l1_present      (mit_l1_present),
      .s_l1_blanked      (mit_l1_blanked),
      .s_l1_i            (mit_l1_i),
      .s_l1_q            (mit_l1_q),
      .s_l1_raw_i        (mit_l1_raw_i),
      .s_l1_raw_q        (mit_l1_raw_q),
      .s_l5_present      (mit_l5_present),
      .s_l5_blanked      (mit_l5_blanked),
      .s_l5_i            (mit_l5_i),
      .s_l5_q            (mit_l5_q),
      .s_l5_raw_i        (mit_l5_raw_i),
      .s_l5_raw_q        (mit_l5_raw_q),
      .s_l1_summary_valid(mit_l1_summary_valid),
      .s_l1_summary      (mit_l1_summary),
      .s_l5_summary_valid(mit_l5_summary_valid),
      .s_l5_summary      (mit_l5_summary),
      .stats_source      (stats_source),
      .l1_stream_valid   (l1_stream_valid),
      .l1_stream_index   (l1_stream_index),
      .l1_stream_i       (l1_stream_i),
      .l1_stream_q       (l1_stream_q),
      .l1_stream_ok      (l1_stream_ok),
      .l5_stream_valid   (l5_stream_valid),
      .l5_stream_index   (l5_stream_index),
      .l5_stream_i       (l5_stream_i),
      .l5_stream_q       (l5_stream_q),
      .l5_stream_ok      (l5_stream_ok),
      .l1_band_ok        (l1_band_ok),
      .l1_band_i         (l1_band_i),
      .l1_band_q         (l1_band_q),
      .l5_band_ok        (l5_band_ok),
      .l5_band_i         (l5_band_i),
      .l5_band_q         (l5_band_q),
      .l1_summary_valid  (l1_summary_valid),
      .l1_summary        (l1_summary),
      .l5_summary_valid  (l5_summary_valid),
      .l5_summary        (l5_summary),
      .count_valid       (count_valid),
      .count             (count),
      .count_known       (count_known),
      .fe_restart        (fe_restart)
  );

  // The bus forwards the FE region, the two statistics banks above it and the
  // mitigation region
  assign mit_select     = reg_req_addr[`CPG_MIT_REGION_BIT];
  assign bank_select    = !mit_select & reg_req_addr[11];
  assign regs_req_valid = reg_req_valid & !mit_select & !bank_select;
  assign bank_req_valid = reg_req_valid & bank_select;
  assign mit_req_valid  = reg_req_valid & mit_select;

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
      .stats_source   (stats_source),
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
      .l5_ok         (l5_band_ok),
      .l5_i          (l5_band_i),
      .l5_q          (l5_band_q),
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

  // one request at a time, so at most one of the three answers
  assign reg_rsp_valid = regs_rsp_valid | bank_rsp_valid | mit_rsp_valid;
  assign reg_rsp_rdata = bank_rsp_valid ? bank_rsp_rdata :
      mit_rsp_valid ? mit_rsp_rdata : regs_rsp_rdata;
  assign reg_rsp_error = bank_rsp_valid ? bank_rsp_error :
      mit_rsp_valid ? mit_rsp_error : regs_rsp_error;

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
  assign irq_event = ({{(`CPG_IRQ_REG_W - 1) {1'b0}}, loss} << `CPG_IRQ_FE_LOSS) |
      ({{(`CPG_IRQ_REG_W - 1) {1'b0}}, stats_irq} << `CPG_IRQ_FE_STATS) |
      ({{(`CPG_IRQ_REG_W - 1) {1'b0}}, mit_irq_overload} << `CPG_IRQ_MIT_OVERLOAD) |
      ({{(`CPG_IRQ_REG_W - 1) {1'b0}}, mit_irq_notch} << `CPG_IRQ_MIT_NOTCH);

endmodule
