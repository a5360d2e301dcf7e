// Cover points of the segment fetches
module cpg_pred_fetch_cov (
    input clk,
    input rst_n,
    input issue_taken,
    input issue_before_move
);

  // a request that waited through a flush is taken before the ring move and dropped
  flush_waiting_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) issue_taken && issue_before_move);

endmodule

bind cpg_pred_fetch cpg_pred_fetch_cov u_cpg_pred_fetch_cov (
    .clk              (clk),
    .rst_n            (rst_n),
    .issue_taken      (issue_taken),
    .issue_before_move(issue_before_move)
);
