// Cover points of the time base
`include "cpg_defs.vh"

module cpg_time_cov (
    input clk,
    input rst_n,
    input change_valid,
    input change_is_set,
    input [`CPG_COUNT_W-1:0] change_count,
    input pps_req_valid,
    input pps_req_ready,
    input [`CPG_COUNT_W-1:0] pps_req_count
);

  reg step_seen_reg;
  reg [`CPG_COUNT_W-1:0] step_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_seen_reg <= 1'b0;
    end else if (change_valid && !change_is_set) begin
      step_seen_reg  <= 1'b1;
      step_count_reg <= change_count;
    end
  end

  // target minus step count in -1 to +1, as an unsigned compare
  wire [`CPG_COUNT_W-1:0] distance = pps_req_count - step_count_reg + 1'b1;

  pps_near_steer_step :
  cover property (@(posedge clk) disable iff (!rst_n)
      pps_req_valid && pps_req_ready && step_seen_reg && distance <= 2);

endmodule

bind cpg_time cpg_time_cov u_cpg_time_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .change_valid (change_valid),
    .change_is_set(change_is_set),
    .change_count (u_change.count_reg),
    .pps_req_valid(pps_req_valid),
    .pps_req_ready(pps_req_ready),
    .pps_req_count(pps_req_count)
);
