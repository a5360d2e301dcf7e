// Segment lookup port as its clients and the segment RAM see it: the present
// flag is only defined with its valid bit, and the RAM only reads when enabled
`include "cpg_defs.vh"
`include "cpg_pred_defs.vh"

module cpg_m016_wrap #(
    parameter NT = 38
) (
    input                                             clk,
    input                                             rst_n,
    input  [                NT*`CPG_PRED_COUNT_W-1:0] queue_count,
    input  [             NT*`CPG_PRED_QUEUE_LOG2-1:0] queue_head,
    input  [                `CPG_NUM_SEG_CLIENTS-1:0] seg_req_valid,
    output [                `CPG_NUM_SEG_CLIENTS-1:0] seg_req_ready,
    input  [  `CPG_NUM_SEG_CLIENTS*`CPG_TARGET_W-1:0] seg_req_target,
    output [              2*`CPG_NUM_SEG_CLIENTS-1:0] seg_rsp,
    output [     `CPG_NUM_SEG_CLIENTS*`CPG_SEG_W-1:0] seg_rsp_data,
    output [1+`CPG_TARGET_W+`CPG_PRED_QUEUE_LOG2-1:0] ram_read,
    input  [                          `CPG_SEG_W-1:0] ram_rd_data
);

  localparam NC = `CPG_NUM_SEG_CLIENTS;
  localparam AW = `CPG_TARGET_W + `CPG_PRED_QUEUE_LOG2;

  wire [NC-1:0] rsp_valid;
  wire [NC-1:0] rsp_present;
  wire          rd_en;
  wire [AW-1:0] rd_addr;

  cpg_pred_lookup #(
      .NT(NT)
  ) u_lookup (
      .clk            (clk),
      .rst_n          (rst_n),
      .queue_count    (queue_count),
      .queue_head     (queue_head),
      .seg_req_valid  (seg_req_valid),
      .seg_req_ready  (seg_req_ready),
      .seg_req_target (seg_req_target),
      .seg_rsp_valid  (rsp_valid),
      .seg_rsp_present(rsp_present),
      .seg_rsp_data   (seg_rsp_data),
      .ram_rd_en      (rd_en),
      .ram_rd_addr    (rd_addr),
      .ram_rd_data    (ram_rd_data)
  );

  assign seg_rsp  = {rsp_valid, rsp_present & rsp_valid};
  assign ram_read = {rd_en, rd_addr & {AW{rd_en}}};

endmodule
