// Reports the handover_after_4s cover point to tb_top, because the simulator
// counts no cover property. The condition and its signals are those of the
// cover point in the coverage build.
`include "cpg_defs.vh"

module cpg_tb_cover_report (
    input clk,
    input rst_n,
    input done_valid,
    input done_ok,
    input [`CPG_BLOCK_W-1:0] done_block,
    input [`CPG_BLOCK_W-1:0] start_block
);

  localparam [`CPG_BLOCK_W-1:0] FOUR_SECONDS = 79922;

  always @(posedge clk) begin
    if (rst_n && done_valid && done_ok && done_block - start_block >= FOUR_SECONDS) begin
      $display("%t cover handover_after_4s, %0d blocks", $realtime, done_block - start_block);
      tb_top.cover_handover_4s = tb_top.cover_handover_4s + 1;
    end
  end

endmodule

bind cpg_chan_ff cpg_tb_cover_report u_cpg_tb_cover_report (
    .clk        (clk),
    .rst_n      (rst_n),
    .done_valid (ff_done_valid),
    .done_ok    (ff_done_ok),
    .done_block (ff_done_block),
    .start_block(start_block_reg)
);
