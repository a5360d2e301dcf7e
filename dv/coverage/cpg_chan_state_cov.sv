// Cover points of the channel state machine
module cpg_chan_state_cov (
    input clk,
    input rst_n,
    input judge,
    input judge_active,
    input status_lost,
    input status_aided
);

  // a loss reported by an aided integration of a running channel is not acted on
  aided_loss_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    judge && judge_active && status_lost && status_aided);

endmodule

bind cpg_chan_state cpg_chan_state_cov u_cpg_chan_state_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .judge       (judge),
    .judge_active(judge_active),
    .status_lost (status_lost_reg),
    .status_aided(status_aided_reg)
);
