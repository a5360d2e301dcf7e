// Formal harness of the reset handshake of cpg_fifo_async. After a first reset
// of both sides, either side may be reset at any time for any length. A side
// may clear a pointer that the other side samples only while that other side
// is held, and a held side never offers a transfer.
module cpg_fifo_async_reset_fv #(
    parameter DEPTH_LOG2 = 2
) (
    input s_clk,
    input s_rst_n,
    input s_valid,
    input m_clk,
    input m_rst_n,
    input m_ready
);

  localparam PTR_W = DEPTH_LOG2 + 1;

  wire s_ready;
  wire m_valid;
  wire m_data;
  wire s_reset_active;
  wire m_reset_active;

  cpg_fifo_async #(
      .WIDTH     (1),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_dut (
      .s_clk         (s_clk),
      .s_rst_n       (s_rst_n),
      .s_valid       (s_valid),
      .s_ready       (s_ready),
      .s_data        (1'b0),
      .m_clk         (m_clk),
      .m_rst_n       (m_rst_n),
      .m_valid       (m_valid),
      .m_ready       (m_ready),
      .m_data        (m_data),
      .s_reset_active(s_reset_active),
      .m_reset_active(m_reset_active)
  );

  // each side sees its reset on at least one of its own edges first
  reg s_reset_seen_reg = 1'b0;
  reg m_reset_seen_reg = 1'b0;

  always @(posedge s_clk) begin
    if (!s_rst_n) s_reset_seen_reg <= 1'b1;
  end

  always @(posedge m_clk) begin
    if (!m_rst_n) m_reset_seen_reg <= 1'b1;
  end

  always @(*) begin
    if (!s_reset_seen_reg) assume (!s_rst_n);
    if (!m_reset_seen_reg) assume (!m_rst_n);
  end

  wire             both_seen = s_reset_seen_reg && m_reset_seen_reg;
  wire [PTR_W-1:0] s_wr_gray = u_dut.s_wr_gray_reg;
  wire [PTR_W-1:0] m_rd_gray = u_dut.m_rd_gray_reg;

  // a pointer the other side samples is cleared only while that side is held
  always @(posedge s_clk) begin
    if (both_seen && u_dut.s_clear && s_wr_gray != 0) assert (m_reset_active);
  end

  always @(posedge m_clk) begin
    if (both_seen && u_dut.m_clear && m_rd_gray != 0) assert (s_reset_active);
  end

  // a held side offers nothing
  always @(*) begin
    if (both_seen && s_reset_active) assert (!s_ready);
    if (both_seen && m_reset_active) assert (!m_valid);
  end

endmodule
