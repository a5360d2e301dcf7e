// Unit testbench for cpg_acqmf and cpg_acqpost (through cpg_acq)
`timescale 1ns / 1ps
`include "cpg_defs.vh"

module tb_acq #(
    parameter L5_EN = 0
);

  localparam int NUM_CH = L5_EN ? 36 : 24;
  localparam longint CYCLE_LIMIT_DEFAULT = 40_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.389 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic mf_reg_req_valid = 1'b0;
  logic post_reg_req_valid = 1'b0;
  logic reg_req_write = 1'b0;
  logic [15:0] reg_req_addr = '0;
  logic [31:0] reg_req_wdata = '0;
  wire mf_reg_rsp_valid;
  wire [31:0] mf_reg_rsp_rdata;
  wire mf_reg_rsp_error;
  wire post_reg_rsp_valid;
  wire [31:0] post_reg_rsp_rdata;
  wire post_reg_rsp_error;
  wire [`CPG_IRQ_W-1:0] irq_event;
  logic time_break = 1'b0;

  logic l1_stream_valid = 1'b0;
  logic [63:0] l1_stream_index = '0;
  logic [5:0] l1_stream_i = '0;
  logic [5:0] l1_stream_q = '0;
  logic l1_stream_ok = 1'b1;
  logic l5_stream_valid = 1'b0;
  logic [63:0] l5_stream_index = '0;
  logic [4:0] l5_stream_i = '0;
  logic [4:0] l5_stream_q = '0;
  logic l5_stream_ok = 1'b1;

  wire [1:0] slot_enable;
  wire [1:0] seg_req_valid;
  logic [1:0] seg_req_ready;
  wire [11:0] seg_req_target;
  logic [1:0] seg_rsp_valid = '0;
  logic [1:0] seg_rsp_present = '0;
  logic [511:0] seg_rsp_data = '0;
  wire [1:0] seg_pop_valid;
  wire [11:0] seg_pop_target;
  wire [1:0] tcfg_req_valid;
  logic [1:0] tcfg_req_ready;
  wire [11:0] tcfg_req_target;
  logic [1:0] tcfg_rsp_valid = '0;
  logic [255:0] tcfg_rsp_data = '0;
  wire [1:0] code_req_valid;
  logic [1:0] code_req_ready;
  wire [11:0] code_req_target;
  wire [1:0] code_req_secondary;
  wire [15:0] code_req_word;
  logic [1:0] code_rsp_valid = '0;
  logic [127:0] code_rsp_data = '0;

  logic ho_req_valid = 1'b0;
  wire ho_req_ready;
  logic [15:0] ho_req_result = '0;
  logic [2:0] ho_req_peak = '0;
  wire ho_rsp_valid;
  wire ho_rsp_ok;
  wire [1023:0] ho_rsp_seed;

  wire rd_req_valid;
  logic rd_req_ready = 1'b0;
  wire [7:0] rd_req_ring;
  wire [4:0] rd_req_count;
  logic rd_data_valid = 1'b0;
  logic [127:0] rd_data = '0;
  logic rd_data_last = 1'b0;
  logic rd_done_valid = 1'b0;
  logic [4:0] rd_done_count = '0;
  logic rd_done_error = 1'b0;

  wire wr_req_valid;
  logic wr_req_ready = 1'b0;
  logic wr_req_accept = 1'b0;
  wire [7:0] wr_req_ring;
  wire [13:0] wr_req_beats;
  wire wr_data_valid;
  logic wr_data_ready = 1'b0;
  wire [127:0] wr_data;
  logic wr_done_valid = 1'b0;
  logic wr_done_error = 1'b0;

  cpg_acq #(
      .L5_EN(L5_EN)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .mf_reg_req_valid  (mf_reg_req_valid),
      .post_reg_req_valid(post_reg_req_valid),
      .reg_req_write     (reg_req_write),
      .reg_req_addr      (reg_req_addr),
      .reg_req_wdata     (reg_req_wdata),
      .mf_reg_rsp_valid  (mf_reg_rsp_valid),
      .mf_reg_rsp_rdata  (mf_reg_rsp_rdata),
      .mf_reg_rsp_error  (mf_reg_rsp_error),
      .post_reg_rsp_valid(post_reg_rsp_valid),
      .post_reg_rsp_rdata(post_reg_rsp_rdata),
      .post_reg_rsp_error(post_reg_rsp_error),
      .irq_event         (irq_event),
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
      .ho_req_valid      (ho_req_valid),
      .ho_req_ready      (ho_req_ready),
      .ho_req_result     (ho_req_result),
      .ho_req_peak       (ho_req_peak),
      .ho_rsp_valid      (ho_rsp_valid),
      .ho_rsp_ok         (ho_rsp_ok),
      .ho_rsp_seed       (ho_rsp_seed),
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
      .wr_req_valid      (wr_req_valid),
      .wr_req_ready      (wr_req_ready),
      .wr_req_accept     (wr_req_accept),
      .wr_req_ring       (wr_req_ring),
      .wr_req_beats      (wr_req_beats),
      .wr_data_valid     (wr_data_valid),
      .wr_data_ready     (wr_data_ready),
      .wr_data           (wr_data),
      .wr_done_valid     (wr_done_valid),
      .wr_done_error     (wr_done_error)
  );

  `include "acq_scenario.svh"
  `include "acq_models.svh"
  `include "acq_tests.svh"

endmodule

module tb_acq_l1l5;
  tb_acq #(.L5_EN(1)) u_tb ();
endmodule
