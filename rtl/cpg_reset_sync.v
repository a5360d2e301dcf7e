// Reset synchronizer with copies of its last stage
module cpg_reset_sync #(
    parameter STAGES  = 2,
    parameter OUTPUTS = 1
) (
    input                clk,
    input                rst_n_in,
    output [OUTPUTS-1:0] rst_n_out
);

  reg [STAGES-1:0] chain_reg;

  // The only asynchronous clears in the design; everything downstream resets synchronously
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      chain_reg <= {STAGES{1'b0}};
    end else begin
      chain_reg <= {chain_reg[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_out[0] = chain_reg[STAGES-1];

  generate
    if (OUTPUTS > 1) begin : g_copy
      reg [OUTPUTS-2:0] copy_reg;

      // Copies of the last stage, each on a net of its own, so a few gates can
      // take the reset without waiting for the buffer tree of a large net on
      // output 0. The attribute stops synthesis from joining them with the
      // chain's last flop, which holds the same value.
      (* keep *)
      always @(posedge clk or negedge rst_n_in) begin
        if (!rst_n_in) begin
          copy_reg <= {(OUTPUTS - 1) {1'b0}};
        end else begin
          copy_reg <= {(OUTPUTS - 1) {chain_reg[STAGES-2]}};
        end
      end

      assign rst_n_out[OUTPUTS-1:1] = copy_reg;
    end
  endgenerate

endmodule
