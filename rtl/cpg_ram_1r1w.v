// Two-port RAM wrapper, one read and one write port
// An array above the flop limit is tiled from the platform's register-file
// macros when CPG_RAM_MACROS is defined, as synthesis does, and is built from
// flops otherwise. Both give the read data one cycle after the read.
// A user can hand in RD_COPIES equal copies of the read address, so that the
// tiles give each copy a few macro rows to drive. The flops read copy 0.
`include "cpg_ram_defs.vh"

module cpg_ram_1r1w #(
    parameter WIDTH     = 32,
    parameter DEPTH     = 256,
    parameter ADDR_W    = 8,
    parameter RD_COPIES = 1
) (
    input                         clk,
    input                         wr_en,
    input  [          ADDR_W-1:0] wr_addr,
    input  [           WIDTH-1:0] wr_data,
    input                         rd_en,
    input  [RD_COPIES*ADDR_W-1:0] rd_addr,
    output [           WIDTH-1:0] rd_data
);

  localparam USE_MACROS = `CPG_RAM_USE_MACROS(WIDTH, DEPTH);

  generate
    if (USE_MACROS) begin : g_macros
`ifdef CPG_RAM_MACROS
      cpg_ram_1r1w_tiles #(
          .WIDTH    (WIDTH),
          .DEPTH    (DEPTH),
          .ADDR_W   (ADDR_W),
          .RD_COPIES(RD_COPIES)
      ) u_tiles (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data)
      );
`endif
    end else begin : g_flops
      reg  [ WIDTH-1:0] mem_reg                       [0:DEPTH-1];
      reg  [ WIDTH-1:0] rd_data_reg;
      wire [ADDR_W-1:0] rd_word = rd_addr[ADDR_W-1:0];

      // Read before write on a shared address
      always @(posedge clk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          // A read past the last word gives zeros, never an index past the array
          rd_data_reg <= ({1'b0, rd_word} < DEPTH[ADDR_W:0]) ? mem_reg[rd_word] : {WIDTH{1'b0}};
        end
      end

      assign rd_data = rd_data_reg;

      if (RD_COPIES > 1) begin : g_copies
        // verilator lint_off UNUSEDSIGNAL
        wire unused_copies = ^rd_addr[RD_COPIES*ADDR_W-1:ADDR_W];
        // verilator lint_on UNUSEDSIGNAL
      end
    end
  endgenerate

endmodule
