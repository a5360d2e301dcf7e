// Single-port RAM wrapper
// An array above the flop limit is tiled from the platform's macros when
// CPG_RAM_MACROS is defined, as synthesis does, and is built from flops
// otherwise. Both give the read data one cycle after the read.
`include "cpg_ram_defs.vh"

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

  localparam USE_MACROS = `CPG_RAM_USE_MACROS(WIDTH, DEPTH);

  generate
    if (USE_MACROS) begin : g_macros
`ifdef CPG_RAM_MACROS
      cpg_ram_sp_tiles #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_tiles (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
`endif
    end else begin : g_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // A write leaves the read register alone, as the macros do
      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem_reg[addr] <= wdata;
          end else begin
            // A read past the last word gives zeros, never an index past the array
            rdata_reg <= ({1'b0, addr} < DEPTH[ADDR_W:0]) ? mem_reg[addr] : {WIDTH{1'b0}};
          end
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
