// Small synchronous FIFO, first-word fall-through
module cpg_fifo_sync #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    input                clk,
    input                rst_n,
    input                s_valid,
    output               s_ready,
    input  [  WIDTH-1:0] s_data,
    output               m_valid,
    input                m_ready,
    output [  WIDTH-1:0] m_data,
    output [COUNT_W-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [31:0] LAST_INDEX_WORD = DEPTH - 1;
  localparam [31:0] FULL_COUNT_WORD = DEPTH;
  localparam [PTR_W-1:0] LAST_INDEX = LAST_INDEX_WORD[PTR_W-1:0];
  localparam [COUNT_W-1:0] FULL_COUNT = FULL_COUNT_WORD[COUNT_W-1:0];

  reg  [  WIDTH-1:0] mem_reg    [0:DEPTH-1];
  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [COUNT_W-1:0] count_reg;

  wire               push;
  wire               pop;

  assign s_ready = (count_reg != FULL_COUNT);
  assign m_valid = (count_reg != {COUNT_W{1'b0}});
  assign push    = s_valid & s_ready;
  assign pop     = m_valid & m_ready;

  // Pointers and count
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= (wr_ptr_reg == LAST_INDEX) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= (rd_ptr_reg == LAST_INDEX) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      if (push && !pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop && !push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // Storage
  always @(posedge clk) begin
    if (push) begin
      mem_reg[wr_ptr_reg] <= s_data;
    end
  end

  assign m_data = mem_reg[rd_ptr_reg];
  assign count  = count_reg;

endmodule
