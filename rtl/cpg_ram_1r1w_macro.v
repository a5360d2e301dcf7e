// One platform macro of the two-port RAM tiles, picked by KIND
module cpg_ram_1r1w_macro #(
    parameter KIND   = 0,
    parameter WIDTH  = 46,
    parameter ADDR_W = 5
) (
    input               clk,
    input               wr_en,
    input  [ADDR_W-1:0] wr_addr,
    input  [ WIDTH-1:0] wr_data,
    input  [ WIDTH-1:0] wr_mask,
    input               rd_en,
    input  [ADDR_W-1:0] rd_addr,
    output [ WIDTH-1:0] rd_data
);

  generate
    case (KIND)
      0: begin : g_32x46
        fakeregfile_32x46 u_macro (
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (wr_addr),
            .wdata_in (wr_data),
            .wmask_in (wr_mask),
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr),
            .rdata_out(rd_data)
        );
      end
      1: begin : g_64x64
        fakeregfile_64x64 u_macro (
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (wr_addr),
            .wdata_in (wr_data),
            .wmask_in (wr_mask),
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr),
            .rdata_out(rd_data)
        );
      end
      default:
      begin : g_128x64
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (wr_addr),
            .wdata_in (wr_data),
            .wmask_in (wr_mask),
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr),
            .rdata_out(rd_data)
        );
      end
    endcase
  endgenerate

endmodule
