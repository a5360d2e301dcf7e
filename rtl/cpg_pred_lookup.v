// Segment lookup port.
//
// One round-robin arbiter shares the segment RAM's read port among the six
// clients. A request is accepted within six cycles and answered two cycles
// later with the head of the target's queue. The queue level is sampled in the
// same cycle as the RAM read, so a lookup sees every pop and commit made up to
// the cycle it was accepted in.
`include "cpg_defs.vh"
`include "cpg_pred_defs.vh"

module cpg_pred_lookup #(
    parameter NT = 26
) (
    input clk,
    input rst_n,

    input [NT*`CPG_PRED_COUNT_W-1:0]    queue_count,
    input [NT*`CPG_PRED_QUEUE_LOG2-1:0] queue_head,

    input      [              `CPG_NUM_SEG_CLIENTS-1:0] seg_req_valid,
    output     [              `CPG_NUM_SEG_CLIENTS-1:0] seg_req_ready,
    input      [`CPG_NUM_SEG_CLIENTS*`CPG_TARGET_W-1:0] seg_req_target,
    output reg [              `CPG_NUM_SEG_CLIENTS-1:0] seg_rsp_valid,
    output     [              `CPG_NUM_SEG_CLIENTS-1:0] seg_rsp_present,
    output     [   `CPG_NUM_SEG_CLIENTS*`CPG_SEG_W-1:0] seg_rsp_data,

    output                                          ram_rd_en,
    output [`CPG_TARGET_W+`CPG_PRED_QUEUE_LOG2-1:0] ram_rd_addr,
    input  [                        `CPG_SEG_W-1:0] ram_rd_data
);

  localparam NC = `CPG_NUM_SEG_CLIENTS;
  localparam TW = `CPG_TARGET_W;
  localparam QL = `CPG_PRED_QUEUE_LOG2;
  localparam CW = `CPG_PRED_COUNT_W;


  wire    [NC-1:0] grant;
  reg     [TW-1:0] grant_target;
  reg     [NC-1:0] read_id_reg;
  reg     [TW-1:0] read_target_reg;
  reg              present_reg;
  integer          c;

  cpg_gen_arbiter #(
      .N(NC)
  ) u_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(seg_req_valid),
      .enable (1'b1),
      .grant  (grant)
  );

  assign seg_req_ready = grant;

  always @(*) begin
    grant_target = {TW{1'b0}};
    for (c = 0; c < NC; c = c + 1) begin
      if (grant[c]) begin
        grant_target = seg_req_target[c*TW+:TW];
      end
    end
  end

  // RAM read and queue level
  reg [CW-1:0] read_count;
  reg [QL-1:0] read_head;

  always @(*) begin
    read_count = {CW{1'b0}};
    read_head  = {QL{1'b0}};
    for (c = 0; c < NT; c = c + 1) begin
      if (read_target_reg == c[TW-1:0]) begin
        read_count = queue_count[c*CW+:CW];
        read_head  = queue_head[c*QL+:QL];
      end
    end
  end

  assign ram_rd_en   = |read_id_reg;
  assign ram_rd_addr = {read_target_reg, read_head};

  always @(posedge clk) begin
    if (!rst_n) begin
      read_id_reg   <= {NC{1'b0}};
      seg_rsp_valid <= {NC{1'b0}};
    end else begin
      read_id_reg   <= grant;
      seg_rsp_valid <= read_id_reg;
    end
  end

  always @(posedge clk) begin
    read_target_reg <= grant_target;
    present_reg     <= (read_count != {CW{1'b0}});
  end

  assign seg_rsp_present = {NC{present_reg}};
  assign seg_rsp_data    = {NC{ram_rd_data}};

endmodule
