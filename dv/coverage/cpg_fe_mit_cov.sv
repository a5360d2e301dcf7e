// Cover points of the mitigation chain
module cpg_fe_mit_cov (
    input clk,
    input rst_n,
    input irq_overload,
    input irq_notch
);

  // a blanking window is closed by force
  mit_overload :
  cover property (@(posedge clk) disable iff (!rst_n) irq_overload);

  // a notch stage's applied state changes
  mit_notch_applied :
  cover property (@(posedge clk) disable iff (!rst_n) irq_notch);

endmodule

bind cpg_fe_mit cpg_fe_mit_cov u_cpg_fe_mit_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .irq_overload(irq_overload),
    .irq_notch   (irq_notch)
);
