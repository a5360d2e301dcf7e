// Acquisition: search front ends and matched filter (cpg_acqmf) and the
// post-processing of their partial sums (cpg_acqpost).
`include "cpg_defs.vh"
`include "cpg_acq_defs.vh"

module cpg_acq #(
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,

    input                        mf_reg_req_valid,
    input                        post_reg_req_valid,
    input                        reg_req_write,
    input  [`CPG_REG_ADDR_W-1:0] reg_req_addr,
    input  [`CPG_REG_DATA_W-1:0] reg_req_wdata,
    output                       mf_reg_rsp_valid,
    output [`CPG_REG_DATA_W-1:0] mf_reg_rsp_rdata,
    output                       mf_reg_rsp_error,
    output                       post_reg_rsp_valid,
    output [`CPG_REG_DATA_W-1:0] post_reg_rsp_rdata,
    output                       post_reg_rsp_error,
    output [     `CPG_IRQ_W-1:0] irq_event,
    input                        time_break,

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

    output [`CPG_NUM_SLOTS-1:0] slot_enable,

    output [              `CPG_NUM_SLOTS-1:0] seg_req_valid,
    input  [              `CPG_NUM_SLOTS-1:0] seg_req_ready,
    output [`CPG_NUM_SLOTS*`CPG_TARGET_W-1:0] seg_req_target,
    input  [              `CPG_NUM_SLOTS-1:0] seg_rsp_valid,
    input  [              `CPG_NUM_SLOTS-1:0] seg_rsp_present,
    input  [   `CPG_NUM_SLOTS*`CPG_SEG_W-1:0] seg_rsp_data,
    output [              `CPG_NUM_SLOTS-1:0] seg_pop_valid,
    output [`CPG_NUM_SLOTS*`CPG_TARGET_W-1:0] seg_pop_target,

    output [              `CPG_NUM_SLOTS-1:0] tcfg_req_valid,
    input  [              `CPG_NUM_SLOTS-1:0] tcfg_req_ready,
    output [`CPG_NUM_SLOTS*`CPG_TARGET_W-1:0] tcfg_req_target,
    input  [              `CPG_NUM_SLOTS-1:0] tcfg_rsp_valid,
    input  [  `CPG_NUM_SLOTS*`CPG_TCFG_W-1:0] tcfg_rsp_data,

    output [                      `CPG_NUM_SLOTS-1:0] code_req_valid,
    input  [                      `CPG_NUM_SLOTS-1:0] code_req_ready,
    output [        `CPG_NUM_SLOTS*`CPG_TARGET_W-1:0] code_req_target,
    output [                      `CPG_NUM_SLOTS-1:0] code_req_secondary,
    output [`CPG_NUM_SLOTS*`CPG_CODE_WORD_ADDR_W-1:0] code_req_word,
    input  [                      `CPG_NUM_SLOTS-1:0] code_rsp_valid,
    input  [     `CPG_NUM_SLOTS*`CPG_CODE_WORD_W-1:0] code_rsp_data,

    input                    ho_req_valid,
    output                   ho_req_ready,
    input  [           15:0] ho_req_result,
    input  [            2:0] ho_req_peak,
    output                   ho_rsp_valid,
    output                   ho_rsp_ok,
    output [`CPG_SEED_W-1:0] ho_rsp_seed,

    output                       rd_req_valid,
    input                        rd_req_ready,
    output [    `CPG_RING_W-1:0] rd_req_ring,
    output [`CPG_RD_COUNT_W-1:0] rd_req_count,
    input                        rd_data_valid,
    input  [`CPG_AXI_DATA_W-1:0] rd_data,
    input                        rd_data_last,
    input                        rd_done_valid,
    input  [`CPG_RD_COUNT_W-1:0] rd_done_count,
    input                        rd_done_error,

    output                       wr_req_valid,
    input                        wr_req_ready,
    input                        wr_req_accept,
    output [    `CPG_RING_W-1:0] wr_req_ring,
    output [`CPG_WR_BEATS_W-1:0] wr_req_beats,
    output                       wr_data_valid,
    input                        wr_data_ready,
    output [`CPG_AXI_DATA_W-1:0] wr_data,
    input                        wr_done_valid,
    input                        wr_done_error
);

  localparam SW = `CPG_SEARCH_STATUS_W;

  wire [                1:0] post_start;
  wire [2*`CPG_APARAM_W-1:0] post_param;
  wire [                1:0] post_end;
  wire [           2*SW-1:0] post_end_status;
  wire [                1:0] post_seg_late;
  wire [                1:0] post_free;
  wire [           2*SW-1:0] post_free_status;
  wire [                1:0] ps_free;
  wire [               63:0] cell_sat;
  wire [               63:0] mf_sat;
  wire                       ps_valid;
  wire                       ps_slot;
  wire [    `CPG_AHYP_W-1:0] ps_hyp;
  wire [               31:0] ps_data;
  wire [     `CPG_IRQ_W-1:0] mf_irq;
  wire [     `CPG_IRQ_W-1:0] post_irq;

  cpg_acqmf #(
      .L5_EN(L5_EN)
  ) u_mf (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_req_valid     (mf_reg_req_valid),
      .reg_req_write     (reg_req_write),
      .reg_req_addr      (reg_req_addr),
      .reg_req_wdata     (reg_req_wdata),
      .reg_rsp_valid     (mf_reg_rsp_valid),
      .reg_rsp_rdata     (mf_reg_rsp_rdata),
      .reg_rsp_error     (mf_reg_rsp_error),
      .irq_event         (mf_irq),
      .time_break        (time_break),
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
      .slot_enable       (slot_enable),
      .seg_req_valid     (seg_req_valid),
      .seg_req_ready     (seg_req_ready),
      .seg_req_target    (seg_req_target),
      .seg_rsp_valid     (seg_rsp_valid),
      .seg_rsp_present   (seg_rsp_present),
      .seg_rsp_data      (seg_rsp_data),
      .seg_pop_valid     (seg_pop_valid),
      .seg_pop_target    (seg_pop_target),
      .tcfg_req_valid    (tcfg_req_valid),
      .tcfg_req_ready    (tcfg_req_ready),
      .tcfg_req_target   (tcfg_req_target),
      .tcfg_rsp_valid    (tcfg_rsp_valid),
      .tcfg_rsp_data     (tcfg_rsp_data),
      .code_req_valid    (code_req_valid),
      .code_req_ready    (code_req_ready),
      .code_req_target   (code_req_target),
      .code_req_secondary(code_req_secondary),
      .code_req_word     (code_req_word),
      .code_rsp_valid    (code_rsp_valid),
      .code_rsp_data     (code_rsp_data),
      .rd_req_valid      (rd_req_valid),
      .rd_req_ready      (rd_req_ready),
      .rd_req_ring       (rd_req_ring),
      .rd_req_count      (rd_req_count),
      .rd_data_valid     (rd_data_valid),
      .rd_data           (rd_data),
      .rd_data_last      (rd_data_last),
      .rd_done_valid     (rd_done_valid),
      .rd_done_count     (rd_done_count),
      .rd_done_error     (rd_done_error),
      .post_start        (post_start),
      .post_param        (post_param),
      .post_end          (post_end),
      .post_end_status   (post_end_status),
      .post_seg_late     (post_seg_late),
      .post_free         (post_free),
      .post_free_status  (post_free_status),
      .ps_free           (ps_free),
      .cell_sat          (cell_sat),
      .mf_sat            (mf_sat),
      .ps_valid          (ps_valid),
      .ps_slot           (ps_slot),
      .ps_hyp            (ps_hyp),
      .ps_data           (ps_data)
  );

  cpg_acqpost #(
      .L5_EN(L5_EN)
  ) u_post (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_req_valid   (post_reg_req_valid),
      .reg_req_write   (reg_req_write),
      .reg_req_addr    (reg_req_addr),
      .reg_req_wdata   (reg_req_wdata),
      .reg_rsp_valid   (post_reg_rsp_valid),
      .reg_rsp_rdata   (post_reg_rsp_rdata),
      .reg_rsp_error   (post_reg_rsp_error),
      .irq_event       (post_irq),
      .post_start      (post_start),
      .post_param      (post_param),
      .post_end        (post_end),
      .post_end_status (post_end_status),
      .post_seg_late   (post_seg_late),
      .post_free       (post_free),
      .post_free_status(post_free_status),
      .ps_free         (ps_free),
      .cell_sat        (cell_sat),
      .mf_sat          (mf_sat),
      .ps_valid        (ps_valid),
      .ps_slot         (ps_slot),
      .ps_hyp          (ps_hyp),
      .ps_data         (ps_data),
      .ho_req_valid    (ho_req_valid),
      .ho_req_ready    (ho_req_ready),
      .ho_req_result   (ho_req_result),
      .ho_req_peak     (ho_req_peak),
      .ho_rsp_valid    (ho_rsp_valid),
      .ho_rsp_ok       (ho_rsp_ok),
      .ho_rsp_seed     (ho_rsp_seed),
      .wr_req_valid    (wr_req_valid),
      .wr_req_ready    (wr_req_ready),
      .wr_req_accept   (wr_req_accept),
      .wr_req_ring     (wr_req_ring),
      .wr_req_beats    (wr_req_beats),
      .wr_data_valid   (wr_data_valid),
      .wr_data_ready   (wr_data_ready),
      .wr_data         (wr_data),
      .wr_done_valid   (wr_done_valid),
      .wr_done_error   (wr_done_error)
  );

  assign irq_event = mf_irq | post_irq;

endmodule
