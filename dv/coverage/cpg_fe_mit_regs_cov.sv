// Cover point of one band's registers
module cpg_fe_mit_regs_cov (
    input clk,
    input rst_n,
    input cancel
);

  // a restart cancels a pending APPLY
  mit_apply_cancelled :
  cover property (@(posedge clk) disable iff (!rst_n) cancel);

endmodule

bind cpg_fe_mit_regs cpg_fe_mit_regs_cov u_cpg_fe_mit_regs_cov (
    .clk   (clk),
    .rst_n (rst_n),
    .cancel(cancel)
);
