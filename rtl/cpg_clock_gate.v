// Integrated clock gate model
module cpg_clock_gate (
    input  clk,
    input  enable,
    input  test_enable,
    output gated_clk
);

  reg enable_latch;

  // Transparent while the clock is low, so the gate opens only on whole pulses
  always @(clk or enable or test_enable) begin
    if (!clk) begin
      enable_latch = enable | test_enable;
    end
  end

  assign gated_clk = clk & enable_latch;

endmodule
