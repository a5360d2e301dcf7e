// Round-robin arbiter with a one-hot grant
module cpg_gen_arbiter #(
    parameter N = 8
) (
    input          clk,
    input          rst_n,
    input  [N-1:0] request,
    input          enable,
    output [N-1:0] grant
);

  reg  [N-1:0] mask_reg;

  wire [N-1:0] masked = request & mask_reg;
  wire [N-1:0] pick_masked = masked & (~masked + 1'b1);
  wire [N-1:0] pick_all = request & (~request + 1'b1);
  wire [N-1:0] pick = (|masked) ? pick_masked : pick_all;

  // Nothing is granted while the unit is in reset
  assign grant = (enable && rst_n) ? pick : {N{1'b0}};

  // The requester after the last grant goes first next time
  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b1}};
    end else if (|grant) begin
      mask_reg <= ~((grant << 1) - 1'b1);
    end
  end

endmodule
