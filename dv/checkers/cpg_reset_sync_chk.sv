// Assertions for cpg_reset_sync
module cpg_reset_sync_chk #(
    parameter OUTPUTS = 1
) (
    input               clk,
    input               rst_n_in,
    input [OUTPUTS-1:0] rst_n_out
);

  // The case equality lets a run that starts from unknown values with the
  // input already low pass its first edge, where every flop is still x.
  copies_match_output :
  assert property (@(posedge clk) rst_n_out === {OUTPUTS{rst_n_out[0]}})
  else $error("reset copies %b differ from output 0", $sampled(rst_n_out));

  // The input must be low on two edges in a row because a run that starts with
  // it low has no fall, and the flops only clear on the first edge.
  outputs_low_in_reset :
  assert property (@(posedge clk) !rst_n_in [* 2] |-> rst_n_out == {OUTPUTS{1'b0}})
  else $error("reset outputs %b high while the input is held low", $sampled(rst_n_out));

endmodule

bind cpg_reset_sync cpg_reset_sync_chk #(
    .OUTPUTS(OUTPUTS)
) u_cpg_reset_sync_chk (
    .clk      (clk),
    .rst_n_in (rst_n_in),
    .rst_n_out(rst_n_out)
);
