// Target configuration table as the lookup clients and the register port see
// it: response data is only defined while its valid bit is high. Outputs are
// compared from the first reset on, because the proof starts the two designs
// from unrelated register values.
`include "cpg_defs.vh"
`include "cpg_gen_defs.vh"

module cpg_m013_wrap (
    input                                              clk,
    input                                              rst_n,
    input                                              reg_valid,
    input                                              reg_write,
    input  [                        `CPG_TARGET_W-1:0] reg_target,
    input  [                          `CPG_TREG_W-1:0] reg_offset,
    input  [                      `CPG_REG_DATA_W-1:0] reg_wdata,
    input  [                `CPG_NUM_TCFG_CLIENTS-1:0] tcfg_req_valid,
    input  [  `CPG_NUM_TCFG_CLIENTS*`CPG_TARGET_W-1:0] tcfg_req_target,
    output [                      `CPG_REG_DATA_W+1:0] reg_seen,
    output [`CPG_NUM_TCFG_CLIENTS*(`CPG_TCFG_W+2)-1:0] tcfg_seen
);

  localparam NC = `CPG_NUM_TCFG_CLIENTS;
  localparam CW = `CPG_TCFG_W;
  localparam RW = `CPG_REG_DATA_W + 2;

  reg                        reset_seen_reg = 1'b0;
  wire                       reg_done;
  wire [`CPG_REG_DATA_W-1:0] reg_rdata;
  wire                       reg_error;
  wire [             NC-1:0] req_ready;
  wire [             NC-1:0] rsp_valid;
  wire [          NC*CW-1:0] rsp_data;

  always @(posedge clk) begin
    if (!rst_n) reset_seen_reg <= 1'b1;
  end

  cpg_gen_tcfg #(
      .L5_EN(1)
  ) u_tcfg (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_valid      (reg_valid),
      .reg_write      (reg_write),
      .reg_target     (reg_target),
      .reg_offset     (reg_offset),
      .reg_wdata      (reg_wdata),
      .reg_done       (reg_done),
      .reg_rdata      (reg_rdata),
      .reg_error      (reg_error),
      .tcfg_req_valid (tcfg_req_valid),
      .tcfg_req_ready (req_ready),
      .tcfg_req_target(tcfg_req_target),
      .tcfg_rsp_valid (rsp_valid),
      .tcfg_rsp_data  (rsp_data)
  );

  assign reg_seen = reset_seen_reg ? {reg_done, reg_error, reg_rdata} : {RW{1'b0}};

  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_client
      assign tcfg_seen[c*(CW+2)+:CW+2] = reset_seen_reg ?
          {req_ready[c], rsp_valid[c], rsp_data[c*CW+:CW] & {CW{rsp_valid[c]}}} : {(CW + 2) {1'b0}};
    end
  endgenerate

endmodule
