// Cover points of the tracking loop
module cpg_loop_cov (
    input clk,
    input rst_n,
    input mismatch_valid
);

  // an assistance stream off by one symbol is found by the wipe-mismatch detector
  assist_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) mismatch_valid);

endmodule

bind cpg_loop cpg_loop_cov u_cpg_loop_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .mismatch_valid(mismatch_valid)
);
