// Multi-flop bit synchronizer
module cpg_sync #(
    parameter             WIDTH       = 1,
    parameter             STAGES      = 2,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input              clk,
    input              rst_n,
    input  [WIDTH-1:0] d,
    output [WIDTH-1:0] q
);

  localparam CHAIN_W = WIDTH * STAGES;

  reg [CHAIN_W-1:0] chain_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      chain_reg <= {STAGES{RESET_VALUE}};
    end else begin
      chain_reg <= {chain_reg[CHAIN_W-WIDTH-1:0], d};
    end
  end

  assign q = chain_reg[CHAIN_W-1-:WIDTH];

endmodule
