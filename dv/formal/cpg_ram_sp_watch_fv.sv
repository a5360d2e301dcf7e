// Formal stand-in for cpg_ram_sp that keeps one word, at an address chosen
// freely at the start, and reads every other address as a free value
module cpg_ram_sp #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 256,
    parameter ADDR_W = 8
) (
    input               clk,
    input               en,
    input               we,
    input  [ADDR_W-1:0] addr,
    input  [ WIDTH-1:0] wdata,
    output [ WIDTH-1:0] rdata
);

  // The watched address has no reset and never changes, so the solver picks
  // it. The other words are left undriven and become free inputs.
  reg  [ADDR_W-1:0] watch_reg;
  reg  [ WIDTH-1:0] word_reg;
  reg  [ WIDTH-1:0] rdata_reg;
  wire [ WIDTH-1:0] other_word;

  always @(posedge clk) begin
    watch_reg <= watch_reg;
    if (en) begin
      if (we) begin
        if (addr == watch_reg) word_reg <= wdata;
      end else begin
        rdata_reg <= (addr == watch_reg) ? word_reg : other_word;
      end
    end
  end

  assign rdata = rdata_reg;

endmodule
