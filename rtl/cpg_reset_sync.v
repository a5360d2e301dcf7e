// Reset synchronizer
module cpg_reset_sync #(
    parameter STAGES = 2
) (
    input  clk,
    input  rst_n_in,
    output rst_n_out
);

  reg [STAGES-1:0] chain_reg;

  // The only asynchronous reset in the design; everything downstream resets synchronously
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      chain_reg <= {STAGES{1'b0}};
    end else begin
      chain_reg <= {chain_reg[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_out = chain_reg[STAGES-1];

endmodule
