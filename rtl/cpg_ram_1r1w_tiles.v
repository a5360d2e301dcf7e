// Two-port RAM tiled from the platform's register-file macros
// The macros have a bit write mask, so a narrow array packs several words
// (lanes) into one macro word and writes only its own lane. The macro size
// and packing are picked by the same cost as the one-port tiles. Rows of
// macros split the depth and columns split the width. A read and a write of
// one address in one cycle return the old word, as the flop array does.
// With RD_COPIES copies of the read address, macro row r is read with copy
// r * RD_COPIES / ROWS, so each copy drives its own group of adjacent rows.
module cpg_ram_1r1w_tiles #(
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

  // Macro table
  localparam KINDS = 3;
  localparam WRITE_MASK = 1;

  function integer macro_depth(input integer kind);
    case (kind)
      0: macro_depth = 32;
      1: macro_depth = 64;
      default: macro_depth = 128;
    endcase
  endfunction

  function integer macro_width(input integer kind);
    case (kind)
      0: macro_width = 46;
      default: macro_width = 64;
    endcase
  endfunction

  // Outline in nm, from the platform's LEF
  function integer macro_x_nm(input integer kind);
    case (kind)
      0: macro_x_nm = 6080;
      default: macro_x_nm = 8360;
    endcase
  endfunction

  function integer macro_y_nm(input integer kind);
    case (kind)
      0: macro_y_nm = 16800;
      1: macro_y_nm = 28000;
      default: macro_y_nm = 33600;
    endcase
  endfunction

  `include "cpg_ram_tiling.vh"

  // Tiling
  localparam KIND = pick_kind(WIDTH, DEPTH);
  localparam LANES = pick_lanes(KIND, WIDTH);
  localparam LANE_W = $clog2(LANES);
  localparam MACRO_DEPTH = macro_depth(KIND);
  localparam MACRO_W = macro_width(KIND);
  localparam MACRO_AW = $clog2(MACRO_DEPTH);
  localparam ROWS = ceil_div(ceil_div(DEPTH, LANES), MACRO_DEPTH);
  localparam COLS = ceil_div(LANES * WIDTH, MACRO_W);
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam LOW_W = LANE_W + MACRO_AW;
  localparam WORD_AW = (ADDR_W > LOW_W + ROW_W) ? ADDR_W : LOW_W + ROW_W;
  localparam LINE_W = COLS * MACRO_W;
  localparam ROW_SLOTS = 1 << (WORD_AW - LOW_W);

  wire [WORD_AW-1:0] wr_word;
  wire [RD_COPIES*WORD_AW-1:0] rd_words;
  wire [LINE_W-1:0] line_wdata;
  wire [LINE_W-1:0] line_mask;
  wire [MACRO_AW-1:0] wr_macro_addr;
  wire [WORD_AW-LOW_W-1:0] wr_row;
  wire [WORD_AW-LOW_W-1:0] rd_row;
  reg [WORD_AW-LOW_W-1:0] rd_row_reg;
  wire [ROWS*LINE_W-1:0] macro_rdata;
  reg [ROW_SLOTS*LINE_W-1:0] slot_rdata;
  wire [LINE_W-1:0] line_rdata;

  genvar copy;
  generate
    if (WORD_AW > ADDR_W) begin : g_addr_pad
      assign wr_word = {{(WORD_AW - ADDR_W) {1'b0}}, wr_addr};
      for (copy = 0; copy < RD_COPIES; copy = copy + 1) begin : g_copy
        assign rd_words[copy*WORD_AW+:WORD_AW] = {
          {(WORD_AW - ADDR_W) {1'b0}}, rd_addr[copy*ADDR_W+:ADDR_W]
        };
      end
    end else begin : g_addr
      assign wr_word  = wr_addr;
      assign rd_words = rd_addr;
    end
  endgenerate

  // Copy 0 also gives the row and lane of the last read
  assign wr_macro_addr = wr_word[LOW_W-1:LANE_W];
  assign wr_row = wr_word[WORD_AW-1:LOW_W];
  assign rd_row = rd_words[WORD_AW-1:LOW_W];

  // The lane bits of the other copies and any copy without a row are left over
  // verilator lint_off UNUSEDSIGNAL
  wire unused_copies = ^rd_words;
  // verilator lint_on UNUSEDSIGNAL

  // Row of the last read
  always @(posedge clk) begin
    if (rd_en) begin
      rd_row_reg <= rd_row;
    end
  end

  // Lanes
  genvar lane;
  generate
    if (LANES > 1) begin : g_lanes
      wire [LANE_W-1:0] wr_lane = wr_word[LANE_W-1:0];
      reg  [LANE_W-1:0] rd_lane_reg;

      always @(posedge clk) begin
        if (rd_en) begin
          rd_lane_reg <= rd_words[LANE_W-1:0];
        end
      end

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        assign line_wdata[lane*WIDTH+:WIDTH] = wr_data;
        assign line_mask[lane*WIDTH+:WIDTH]  = {WIDTH{wr_lane == lane}};
      end

      assign rd_data = line_rdata[rd_lane_reg*WIDTH+:WIDTH];
    end else begin : g_one_lane
      assign line_wdata[WIDTH-1:0] = wr_data;
      assign line_mask[WIDTH-1:0] = {WIDTH{1'b1}};
      assign rd_data = line_rdata[WIDTH-1:0];
    end

    if (LINE_W > LANES * WIDTH) begin : g_line_pad
      assign line_wdata[LINE_W-1:LANES*WIDTH] = {(LINE_W - LANES * WIDTH) {1'b0}};
      assign line_mask[LINE_W-1:LANES*WIDTH]  = {(LINE_W - LANES * WIDTH) {1'b0}};
    end
  endgenerate

  // Macros
  genvar row_index;
  genvar col_index;
  generate
    for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
      localparam COPY = row_index * RD_COPIES / ROWS;
      wire [WORD_AW-LOW_W-1:0] row_rd_row = rd_words[COPY*WORD_AW+LOW_W+:WORD_AW-LOW_W];
      wire [MACRO_AW-1:0] row_rd_addr = rd_words[COPY*WORD_AW+LANE_W+:MACRO_AW];
      wire row_wr_en = wr_en && (wr_row == row_index);
      wire row_rd_en = rd_en && (row_rd_row == row_index);
      wire [LINE_W-1:0] row_mask;

      // A lane mask of its own per row, because one mask net shared by
      // every row reaches a lane's width of pins in each macro of the array
      if (LANES > 1) begin : g_row_mask
        assign row_mask = line_mask & {LINE_W{wr_row == row_index}};
      end else begin : g_full_mask
        assign row_mask = line_mask;
      end

      for (col_index = 0; col_index < COLS; col_index = col_index + 1) begin : g_col
        cpg_ram_1r1w_macro #(
            .KIND  (KIND),
            .WIDTH (MACRO_W),
            .ADDR_W(MACRO_AW)
        ) u_macro (
            .clk    (clk),
            .wr_en  (row_wr_en),
            .wr_addr(wr_macro_addr),
            .wr_data(line_wdata[col_index*MACRO_W+:MACRO_W]),
            .wr_mask(row_mask[col_index*MACRO_W+:MACRO_W]),
            .rd_en  (row_rd_en),
            .rd_addr(row_rd_addr),
            .rd_data(macro_rdata[(row_index*COLS+col_index)*MACRO_W+:MACRO_W])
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

  assign line_rdata = slot_rdata[rd_row_reg*LINE_W+:LINE_W];

endmodule
