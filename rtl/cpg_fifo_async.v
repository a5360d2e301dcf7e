// Dual-clock FIFO with Gray-coded pointers and a flop array, reset as one unit.
// A side in reset raises a request, and the other side holds and clears its
// pointer while it sees it. The side in reset keeps the request up until a ping
// bit has made HANDSHAKE_ROUNDS round trips through the other domain, then
// clears its own pointer and drops the request. Requests and pings cross
// through synchronizers without reset, so no reset can erase or fake an answer
// that is still on its way.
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

  // A round trip ends only after the far echo changes, which happens on a far
  // edge, so five round trips after a reset span at least four far edges. The
  // far side needs three to see the request and clear its pointer, and the
  // fourth covers a first sample that goes metastable.
  localparam ROUND_W = 3;
  localparam [ROUND_W-1:0] HANDSHAKE_ROUNDS = 3'd5;
  localparam [ROUND_W-1:0] LAST_ROUND = HANDSHAKE_ROUNDS - 3'd1;

  reg  [  WIDTH-1:0] mem_reg        [0:DEPTH-1];

  // Write side
  reg  [  PTR_W-1:0] s_wr_bin_reg;
  reg  [  PTR_W-1:0] s_wr_gray_reg;
  reg                s_req_reg;
  reg                s_ping_reg;
  reg  [ROUND_W-1:0] s_round_reg;
  wire [  PTR_W-1:0] s_wr_bin_next;
  wire [  PTR_W-1:0] s_wr_gray_next;
  wire [  PTR_W-1:0] s_rd_gray;
  wire               s_peer_req;
  wire               s_peer_ping;
  wire               s_pong;
  wire               s_round_done;
  wire               s_release;
  wire               s_hold;
  wire               s_clear;
  wire               s_full;
  wire               s_push;

  // Read side
  reg  [  PTR_W-1:0] m_rd_bin_reg;
  reg  [  PTR_W-1:0] m_rd_gray_reg;
  reg                m_req_reg;
  reg                m_ping_reg;
  reg  [ROUND_W-1:0] m_round_reg;
  wire [  PTR_W-1:0] m_rd_bin_next;
  wire [  PTR_W-1:0] m_rd_gray_next;
  wire [  PTR_W-1:0] m_wr_gray;
  wire               m_peer_req;
  wire               m_peer_ping;
  wire               m_pong;
  wire               m_round_done;
  wire               m_release;
  wire               m_hold;
  wire               m_clear;
  wire               m_empty;
  wire               m_pop;

  // Write side reset handshake

  // These synchronizers have no reset, so they always show what the read
  // side drove a few edges ago, whatever either reset did in between
  cpg_sync #(
      .WIDTH(2)
  ) u_s_peer_sync (
      .clk  (s_clk),
      .rst_n(1'b1),
      .d    ({m_req_reg, m_ping_reg}),
      .q    ({s_peer_req, s_peer_ping})
  );

  // The pong chain is filled with the opposite of the reset ping, so a count
  // can only start from a value sampled after this reset
  cpg_sync #(
      .RESET_VALUE(1'b1)
  ) u_s_pong_sync (
      .clk  (s_clk),
      .rst_n(s_rst_n),
      .d    (m_peer_ping),
      .q    (s_pong)
  );

  assign s_round_done = s_req_reg & (s_pong == s_ping_reg);
  assign s_release    = s_round_done & (s_round_reg == LAST_ROUND);

  always @(posedge s_clk) begin
    if (!s_rst_n) begin
      s_req_reg   <= 1'b1;
      s_ping_reg  <= 1'b0;
      s_round_reg <= {ROUND_W{1'b0}};
    end else if (s_round_done) begin
      s_ping_reg  <= !s_ping_reg;
      s_round_reg <= s_round_reg + 1'b1;
      if (s_release) begin
        s_req_reg <= 1'b0;
      end
    end
  end

  // A far request still seen after the far side dropped it only clears a
  // pointer that is already zero, because this side has been held since the
  // request first arrived
  assign s_hold  = !s_rst_n | s_req_reg | s_peer_req;
  assign s_clear = s_release | s_peer_req;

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
  cpg_sync #(
      .WIDTH(2)
  ) u_m_peer_sync (
      .clk  (m_clk),
      .rst_n(1'b1),
      .d    ({s_req_reg, s_ping_reg}),
      .q    ({m_peer_req, m_peer_ping})
  );

  cpg_sync #(
      .RESET_VALUE(1'b1)
  ) u_m_pong_sync (
      .clk  (m_clk),
      .rst_n(m_rst_n),
      .d    (s_peer_ping),
      .q    (m_pong)
  );

  assign m_round_done = m_req_reg & (m_pong == m_ping_reg);
  assign m_release    = m_round_done & (m_round_reg == LAST_ROUND);

  always @(posedge m_clk) begin
    if (!m_rst_n) begin
      m_req_reg   <= 1'b1;
      m_ping_reg  <= 1'b0;
      m_round_reg <= {ROUND_W{1'b0}};
    end else if (m_round_done) begin
      m_ping_reg  <= !m_ping_reg;
      m_round_reg <= m_round_reg + 1'b1;
      if (m_release) begin
        m_req_reg <= 1'b0;
      end
    end
  end

  assign m_hold  = !m_rst_n | m_req_reg | m_peer_req;
  assign m_clear = m_release | m_peer_req;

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
