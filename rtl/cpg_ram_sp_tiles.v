// One-port RAM tiled from the platform's one-port macros
// We pick the macro size with the lowest cost over all the tiles it takes.
// Rows of macros split the depth and columns split the width. Only the
// addressed row is enabled, and the row of the last read picks the read data.
module cpg_ram_sp_tiles #(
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

  // Macro table
  localparam KINDS = 9;
  localparam WRITE_MASK = 0;

  function integer macro_depth(input integer kind);
    case (kind)
      3: macro_depth = 128;
      4, 5, 6: macro_depth = 256;
      8: macro_depth = 2048;
      default: macro_depth = 64;
    endcase
  endfunction

  function integer macro_width(input integer kind);
    case (kind)
      0: macro_width = 21;
      1: macro_width = 25;
      2: macro_width = 28;
      3: macro_width = 64;
      4: macro_width = 32;
      5: macro_width = 34;
      8: macro_width = 39;
      default: macro_width = 256;
    endcase
  endfunction

  // Outline in nm, from the platform's LEF
  function integer macro_x_nm(input integer kind);
    case (kind)
      0: macro_x_nm = 5510;
      1: macro_x_nm = 13110;
      2: macro_x_nm = 14630;
      3: macro_x_nm = 16720;
      4: macro_x_nm = 8360;
      5: macro_x_nm = 8930;
      8: macro_x_nm = 20330;
      default: macro_x_nm = 33250;
    endcase
  endfunction

  function integer macro_y_nm(input integer kind);
    case (kind)
      0: macro_y_nm = 11200;
      1, 2: macro_y_nm = 6000;
      3: macro_y_nm = 21600;
      4, 5: macro_y_nm = 42000;
      6: macro_y_nm = 84000;
      7: macro_y_nm = 46800;
      default: macro_y_nm = 166600;
    endcase
  endfunction

  `include "cpg_ram_tiling.vh"

  // Tiling
  localparam KIND = pick_kind(WIDTH, DEPTH);
  localparam MACRO_DEPTH = macro_depth(KIND);
  localparam MACRO_W = macro_width(KIND);
  localparam MACRO_AW = $clog2(MACRO_DEPTH);
  localparam ROWS = ceil_div(DEPTH, MACRO_DEPTH);
  localparam COLS = ceil_div(WIDTH, MACRO_W);
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam WORD_AW = (ADDR_W > MACRO_AW + ROW_W) ? ADDR_W : MACRO_AW + ROW_W;
  localparam LINE_W = COLS * MACRO_W;
  localparam ROW_SLOTS = 1 << (WORD_AW - MACRO_AW);

  wire [WORD_AW-1:0] word_addr;
  wire [LINE_W-1:0] line_wdata;
  wire [MACRO_AW-1:0] macro_addr;
  wire [WORD_AW-MACRO_AW-1:0] row;
  reg [WORD_AW-MACRO_AW-1:0] row_reg;
  wire [ROWS*LINE_W-1:0] macro_rdata;
  reg [ROW_SLOTS*LINE_W-1:0] slot_rdata;

  generate
    if (WORD_AW > ADDR_W) begin : g_addr_pad
      assign word_addr = {{(WORD_AW - ADDR_W) {1'b0}}, addr};
    end else begin : g_addr
      assign word_addr = addr;
    end

    if (LINE_W > WIDTH) begin : g_data_pad
      assign line_wdata = {{(LINE_W - WIDTH) {1'b0}}, wdata};
    end else begin : g_data
      assign line_wdata = wdata;
    end
  endgenerate

  assign macro_addr = word_addr[MACRO_AW-1:0];
  assign row = word_addr[WORD_AW-1:MACRO_AW];

  // Row of the last read
  always @(posedge clk) begin
    if (en && !we) begin
      row_reg <= row;
    end
  end

  // Macros
  genvar row_index;
  genvar col_index;
  generate
    for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
      wire row_en = en && (row == row_index);

      for (col_index = 0; col_index < COLS; col_index = col_index + 1) begin : g_col
        cpg_ram_sp_macro #(
            .KIND  (KIND),
            .WIDTH (MACRO_W),
            .ADDR_W(MACRO_AW)
        ) u_macro (
            .clk  (clk),
            .en   (row_en),
            .we   (we),
            .addr (macro_addr),
            .wdata(line_wdata[col_index*MACRO_W+:MACRO_W]),
            .rdata(macro_rdata[(row_index*COLS+col_index)*MACRO_W+:MACRO_W])
        );
      end
    end
  endgenerate

  // Every value of the row field has a slot, and the slots past the last row
  // read as zeros, so the select never passes the end of the read lines
  always @(*) begin
    slot_rdata = {(ROW_SLOTS * LINE_W) {1'b0}};
    slot_rdata[ROWS*LINE_W-1:0] = macro_rdata;
  end

  assign rdata = slot_rdata[row_reg*LINE_W+:WIDTH];

endmodule
