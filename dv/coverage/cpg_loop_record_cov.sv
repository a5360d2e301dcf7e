// Cover points of the discriminator record path
module cpg_loop_record_cov (
    input clk,
    input rst_n,
    input in_drop
);

  // a record finds the FIFO full and is dropped
  record_fifo_drop :
  cover property (@(posedge clk) disable iff (!rst_n) in_drop);

endmodule

bind cpg_loop_record cpg_loop_record_cov u_cpg_loop_record_cov (
    .clk    (clk),
    .rst_n  (rst_n),
    .in_drop(in_drop_reg)
);
