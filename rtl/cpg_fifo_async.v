// Dual-clock FIFO with Gray-coded pointers and a flop array.
// The FIFO resets as one unit. A side in reset raises a request that stays up
// until the other side acknowledges it, so a reset pulse of any length reaches
// the other domain, and both sides are held while any request or acknowledge
// is in flight. A pointer is cleared only while the other side is known to be
// held, so neither side ever samples a pointer that jumps by more than one bit.
module cpg_fifo_async #(
    parameter WIDTH      = 8,
    parameter DEPTH_LOG2 = 4
) (
    input              s_clk,
    input              s_rst_n,
    input              s_valid,
    output             s_ready,
    input  [WIDTH-1:0] s_data,
    input              m_clk,
    input              m_rst_n,
    output             m_valid,
    input              m_ready,
    output [WIDTH-1:0] m_data,
    output             s_reset_active,
    output             m_reset_active
);

  localparam DEPTH = 1 << DEPTH_LOG2;
  localparam PTR_W = DEPTH_LOG2 + 1;
  localparam [31:0] FULL_MASK_WORD = 3 << (PTR_W - 2);
  localparam [PTR_W-1:0] FULL_MASK = FULL_MASK_WORD[PTR_W-1:0];

  reg  [WIDTH-1:0] mem_reg        [0:DEPTH-1];

  // Write side
  reg  [PTR_W-1:0] s_wr_bin_reg;
  reg  [PTR_W-1:0] s_wr_gray_reg;
  reg              s_req_reg;
  wire [PTR_W-1:0] s_wr_bin_next;
  wire [PTR_W-1:0] s_wr_gray_next;
  wire [PTR_W-1:0] s_rd_gray;
  wire             s_peer_req;
  wire             s_peer_ack;
  wire             s_hold;
  wire             s_clear;
  wire             s_full;
  wire             s_push;

  // Read side
  reg  [PTR_W-1:0] m_rd_bin_reg;
  reg  [PTR_W-1:0] m_rd_gray_reg;
  reg              m_req_reg;
  wire [PTR_W-1:0] m_rd_bin_next;
  wire [PTR_W-1:0] m_rd_gray_next;
  wire [PTR_W-1:0] m_wr_gray;
  wire             m_peer_req;
  wire             m_peer_ack;
  wire             m_hold;
  wire             m_clear;
  wire             m_empty;
  wire             m_pop;

  // Write side reset handshake
  cpg_sync u_s_peer_req_sync (
      .clk  (s_clk),
      .rst_n(s_rst_n),
      .d    (m_req_reg),
      .q    (s_peer_req)
  );

  // The synchronized far request goes back as the acknowledge
  cpg_sync u_s_peer_ack_sync (
      .clk  (s_clk),
      .rst_n(s_rst_n),
      .d    (m_peer_req),
      .q    (s_peer_ack)
  );

  always @(posedge s_clk) begin
    if (!s_rst_n) begin
      s_req_reg <= 1'b1;
    end else if (s_peer_ack) begin
      s_req_reg <= 1'b0;
    end
  end

  assign s_hold  = !s_rst_n | s_req_reg | s_peer_req | s_peer_ack;
  assign s_clear = (s_req_reg & s_peer_ack) | s_peer_req;

  // Write pointer
  cpg_sync #(
      .WIDTH(PTR_W)
  ) u_s_rd_ptr_sync (
      .clk  (s_clk),
      .rst_n(!s_hold),
      .d    (m_rd_gray_reg),
      .q    (s_rd_gray)
  );

  assign s_full         = (s_wr_gray_reg == (s_rd_gray ^ FULL_MASK));
  assign s_ready        = !s_hold & !s_full;
  assign s_push         = s_valid & s_ready;
  assign s_wr_bin_next  = s_wr_bin_reg + 1'b1;
  assign s_wr_gray_next = s_wr_bin_next ^ (s_wr_bin_next >> 1);

  // The pointer is left alone by the reset itself and cleared by the handshake
  always @(posedge s_clk) begin
    if (s_clear) begin
      s_wr_bin_reg  <= {PTR_W{1'b0}};
      s_wr_gray_reg <= {PTR_W{1'b0}};
    end else if (s_push) begin
      s_wr_bin_reg  <= s_wr_bin_next;
      s_wr_gray_reg <= s_wr_gray_next;
    end
  end

  always @(posedge s_clk) begin
    if (s_push) begin
      mem_reg[s_wr_bin_reg[DEPTH_LOG2-1:0]] <= s_data;
    end
  end

  assign s_reset_active = s_hold;

  // Read side reset handshake
  cpg_sync u_m_peer_req_sync (
      .clk  (m_clk),
      .rst_n(m_rst_n),
      .d    (s_req_reg),
      .q    (m_peer_req)
  );

  cpg_sync u_m_peer_ack_sync (
      .clk  (m_clk),
      .rst_n(m_rst_n),
      .d    (s_peer_req),
      .q    (m_peer_ack)
  );

  always @(posedge m_clk) begin
    if (!m_rst_n) begin
      m_req_reg <= 1'b1;
    end else if (m_peer_ack) begin
      m_req_reg <= 1'b0;
    end
  end

  assign m_hold  = !m_rst_n | m_req_reg | m_peer_req | m_peer_ack;
  assign m_clear = (m_req_reg & m_peer_ack) | m_peer_req;

  // Read pointer
  cpg_sync #(
      .WIDTH(PTR_W)
  ) u_m_wr_ptr_sync (
      .clk  (m_clk),
      .rst_n(!m_hold),
      .d    (s_wr_gray_reg),
      .q    (m_wr_gray)
  );

  assign m_empty        = (m_rd_gray_reg == m_wr_gray);
  assign m_valid        = !m_hold & !m_empty;
  assign m_pop          = m_valid & m_ready;
  assign m_rd_bin_next  = m_rd_bin_reg + 1'b1;
  assign m_rd_gray_next = m_rd_bin_next ^ (m_rd_bin_next >> 1);

  always @(posedge m_clk) begin
    if (m_clear) begin
      m_rd_bin_reg  <= {PTR_W{1'b0}};
      m_rd_gray_reg <= {PTR_W{1'b0}};
    end else if (m_pop) begin
      m_rd_bin_reg  <= m_rd_bin_next;
      m_rd_gray_reg <= m_rd_gray_next;
    end
  end

  assign m_data         = mem_reg[m_rd_bin_reg[DEPTH_LOG2-1:0]];
  assign m_reset_active = m_hold;

endmodule
