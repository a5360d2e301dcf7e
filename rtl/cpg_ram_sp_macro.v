// One platform macro of the one-port RAM tiles, picked by KIND
module cpg_ram_sp_macro #(
    parameter KIND   = 0,
    parameter WIDTH  = 21,
    parameter ADDR_W = 6
) (
    input               clk,
    input               en,
    input               we,
    input  [ADDR_W-1:0] addr,
    input  [ WIDTH-1:0] wdata,
    output [ WIDTH-1:0] rdata
);

  generate
    case (KIND)
      0: begin : g_64x21
        fakeram7_64x21 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      1: begin : g_64x25
        fakeram7_64x25 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      2: begin : g_64x28
        fakeram7_64x28 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      3: begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      4: begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      5: begin : g_256x34
        fakeram7_256x34 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      6: begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      7: begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      default:
      begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
    endcase
  endgenerate

endmodule
