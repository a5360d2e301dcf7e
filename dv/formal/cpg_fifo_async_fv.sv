// Formal harness of cpg_fifo_async with free-running clocks of any ratio.
// Both sides are reset at the start and then run. One write picked at random
// is followed across the crossing and must be read once, in its place.
module cpg_fifo_async_fv #(
    parameter WIDTH      = 3,
    parameter DEPTH_LOG2 = 2
) (
    input             s_clk,
    input             s_rst_n,
    input             s_valid,
    input [WIDTH-1:0] s_data,
    input             m_clk,
    input             m_rst_n,
    input             m_ready,
    input             pick
);

  localparam DEPTH = 1 << DEPTH_LOG2;
  localparam CW = DEPTH_LOG2 + 1;

  wire             s_ready;
  wire             m_valid;
  wire [WIDTH-1:0] m_data;
  wire             s_reset_active;
  wire             m_reset_active;

  cpg_fifo_async #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_dut (
      .s_clk         (s_clk),
      .s_rst_n       (s_rst_n),
      .s_valid       (s_valid),
      .s_ready       (s_ready),
      .s_data        (s_data),
      .m_clk         (m_clk),
      .m_rst_n       (m_rst_n),
      .m_valid       (m_valid),
      .m_ready       (m_ready),
      .m_data        (m_data),
      .s_reset_active(s_reset_active),
      .m_reset_active(m_reset_active)
  );

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // each side is held in reset for two of its own edges, then runs
  reg [1:0] s_reset_edges_reg = 2'd0;
  reg [1:0] m_reset_edges_reg = 2'd0;

  always @(posedge s_clk) begin
    if (!s_rst_n && s_reset_edges_reg != 2'd2) s_reset_edges_reg <= s_reset_edges_reg + 2'd1;
  end

  always @(posedge m_clk) begin
    if (!m_rst_n && m_reset_edges_reg != 2'd2) m_reset_edges_reg <= m_reset_edges_reg + 2'd1;
  end

  always @(*) begin
    assume (s_rst_n == (s_reset_edges_reg == 2'd2));
    assume (m_rst_n == (m_reset_edges_reg == 2'd2));
  end

  // write and read counts, and the followed write
  reg [CW-1:0] wr_count_reg;
  reg [CW-1:0] rd_count_reg;
  reg tracking_reg;
  reg read_done_reg;
  reg [CW-1:0] tracked_index_reg;
  reg [WIDTH-1:0] tracked_data_reg;

  wire [CW-1:0] level = wr_count_reg - rd_count_reg;
  wire tracked_out = tracking_reg && !read_done_reg && pop && (rd_count_reg == tracked_index_reg);

  always @(posedge s_clk) begin
    if (!s_rst_n) begin
      wr_count_reg <= {CW{1'b0}};
      tracking_reg <= 1'b0;
    end else begin
      if (push) wr_count_reg <= wr_count_reg + 1'b1;
      if (push && pick && !tracking_reg) begin
        tracking_reg      <= 1'b1;
        tracked_index_reg <= wr_count_reg;
        tracked_data_reg  <= s_data;
      end
    end
  end

  always @(posedge m_clk) begin
    if (!m_rst_n) begin
      rd_count_reg  <= {CW{1'b0}};
      read_done_reg <= 1'b0;
    end else begin
      if (pop) rd_count_reg <= rd_count_reg + 1'b1;
      if (tracked_out) read_done_reg <= 1'b1;
    end
  end

  wire running = s_rst_n && m_rst_n;
  wire waiting = running && tracking_reg && !read_done_reg;

  // nothing read that was not written, nothing written past the depth
  always @(*) begin
    if (running) begin
      assert (level <= DEPTH);
      if (pop) assert (level != 0);
      if (push) assert (level != DEPTH);
      if (waiting) assert (tracked_index_reg - rd_count_reg < level);
    end
  end

  // the followed write is read in its place with its data
  always @(posedge m_clk) begin
    if (waiting && tracked_out) assert (m_data == tracked_data_reg);
  end

endmodule
