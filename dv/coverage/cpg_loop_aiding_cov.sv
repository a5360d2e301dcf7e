// Cover points of the aiding words
module cpg_loop_aiding_cov (
    input clk,
    input rst_n,
    input use_ok,
    input use_apply
);

  // an integration at or after the pending block takes the pending word
  aiding_pending_applied :
  cover property (@(posedge clk) disable iff (!rst_n) use_ok && use_apply);

endmodule

bind cpg_loop_aiding cpg_loop_aiding_cov u_cpg_loop_aiding_cov (
    .clk      (clk),
    .rst_n    (rst_n),
    .use_ok   (use_ok),
    .use_apply(use_apply)
);
