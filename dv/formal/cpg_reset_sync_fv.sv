// Formal harness of cpg_reset_sync: the copies equal output 0 on every edge,
// and all outputs are low while the input is held low
module cpg_reset_sync_fv #(
    parameter STAGES  = 2,
    parameter OUTPUTS = 2
) (
    input clk,
    input rst_n_in
);

  wire [OUTPUTS-1:0] rst_n_out;

  cpg_reset_sync #(
      .STAGES (STAGES),
      .OUTPUTS(OUTPUTS)
  ) u_dut (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out)
  );

  // power-on reset held over the first edge
  reg reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n_in) reset_seen_reg <= 1'b1;
  end

  always @(*) begin
    if (!reset_seen_reg) assume (!rst_n_in);
  end

  // input low on the previous edge
  reg held_reg = 1'b0;

  always @(posedge clk) held_reg <= !rst_n_in;

  // The assertions are clocked, so they see the values just before the edge,
  // as the checker's concurrent assertions sample them in simulation.
  always @(posedge clk) begin
    // copies_match_output
    assert (rst_n_out === {OUTPUTS{rst_n_out[0]}});

    // outputs_low_in_reset
    if (held_reg && !rst_n_in) assert (rst_n_out == {OUTPUTS{1'b0}});
  end

endmodule
