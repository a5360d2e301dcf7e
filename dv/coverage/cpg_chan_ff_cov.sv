// Cover points of the handover engine
`include "cpg_defs.vh"

module cpg_chan_ff_cov (
    input clk,
    input rst_n,
    input done_valid,
    input done_ok,
    input [`CPG_BLOCK_W-1:0] done_block,
    input [`CPG_BLOCK_W-1:0] start_block
);

  // 4 s of L1 blocks, 4 * 40.92e6 / 2048 rounded up
  localparam [`CPG_BLOCK_W-1:0] FOUR_SECONDS = 79922;

  handover_after_4s :
  cover property (@(posedge clk) disable iff (!rst_n)
      done_valid && done_ok && done_block - start_block >= FOUR_SECONDS);

endmodule

bind cpg_chan_ff cpg_chan_ff_cov u_cpg_chan_ff_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .done_valid (ff_done_valid),
    .done_ok    (ff_done_ok),
    .done_block (ff_done_block),
    .start_block(start_block_reg)
);
