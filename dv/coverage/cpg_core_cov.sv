// Cover points that need more than one unit
module cpg_core_cov #(
    parameter NCH = 24
) (
    input fe_clk,
    input fe_rst_n,
    input fe_drop,
    input [NCH-1:0] chan_running
);

  // the sample FIFO overflows while a channel tracks; chan_running is
  // quasi-static, so sampling it on fe_clk is good enough for a cover
  fifo_overflow_tracking :
  cover property (@(posedge fe_clk) disable iff (!fe_rst_n) fe_drop && |chan_running);

endmodule

bind cpg_core cpg_core_cov #(
    .NCH(NCH)
) u_cpg_core_cov (
    .fe_clk      (fe_clk),
    .fe_rst_n    (fe_core_rst_n),
    .fe_drop     (u_fe.u_capture.drop),
    .chan_running(chan_running)
);
