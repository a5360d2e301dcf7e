// Formal harness of the reset handshake of cpg_fifo_async. CHECK picks the
// properties: 0 pointer clears and holds, 1 words across resets, 2 the end
// of the hold.
module cpg_fifo_async_reset_fv #(
    parameter DEPTH_LOG2  = 2,
    parameter CHECK       = 0,
    parameter TRIP_ROUNDS = 5,
    parameter VIEW_ROUNDS = 3
) (
    input s_clk,
    input s_rst_n_in,
    input s_valid_in,
    input s_data_in,
    input m_clk,
    input m_rst_n_in,
    input m_ready_in,
    input quiet
);

  localparam PTR_W = DEPTH_LOG2 + 1;
  localparam DEPTH = 1 << DEPTH_LOG2;

  // Every input comes out of a flop of its own domain, as the reset
  // synchronizers and the users do, so it only changes right after an edge
  reg s_rst_n;
  reg s_valid;
  reg s_data;
  reg m_rst_n;
  reg m_ready;

  always @(posedge s_clk) begin
    s_rst_n <= s_rst_n_in;
    s_valid <= s_valid_in;
    s_data  <= s_data_in;
  end

  always @(posedge m_clk) begin
    m_rst_n <= m_rst_n_in;
    m_ready <= m_ready_in;
  end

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
      .s_data        (s_data),
      .m_clk         (m_clk),
      .m_rst_n       (m_rst_n),
      .m_valid       (m_valid),
      .m_ready       (m_ready),
      .m_data        (m_data),
      .s_reset_active(s_reset_active),
      .m_reset_active(m_reset_active)
  );

  // Each side sees its reset on at least one of its own edges first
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
  wire [PTR_W-1:0] s_wr_bin = u_dut.s_wr_bin_reg;
  wire [PTR_W-1:0] m_rd_bin = u_dut.m_rd_bin_reg;
  wire             push = s_valid && s_ready;
  wire             pop = m_valid && m_ready;

  // A pointer that moves by more than one bit finds the other side held, and
  // that side stays held up to its next edge because its hold only changes
  // on its own edges. Both sides are held while either clears its pointer.
  always @(posedge s_clk) begin
    if (CHECK == 0 && both_seen && u_dut.s_clear && s_wr_gray != 0) begin
      assert (s_reset_active);
      assert (m_reset_active);
    end
    if (CHECK == 0 && both_seen && !s_reset_active)
      assert (s_wr_gray == (s_wr_bin ^ (s_wr_bin >> 1)));
  end

  always @(posedge m_clk) begin
    if (CHECK == 0 && both_seen && u_dut.m_clear && m_rd_gray != 0) begin
      assert (m_reset_active);
      assert (s_reset_active);
    end
    if (CHECK == 0 && both_seen && !m_reset_active)
      assert (m_rd_gray == (m_rd_bin ^ (m_rd_bin >> 1)));
  end

  // A held side offers nothing
  always @(*) begin
    if (CHECK == 0 && both_seen && s_reset_active) assert (!s_ready);
    if (CHECK == 0 && both_seen && m_reset_active) assert (!m_valid);
  end

  // One word is written with data 1 and all others with 0. A read-side reset
  // after the word is written, or one under way when it is written, dooms the
  // word at once. A write-side reset after it dooms it from the third
  // read-side edge on, since the read side cannot know of that reset sooner.
  // A doomed word is never read. A word written while neither side is held,
  // and never doomed, stays in the FIFO in its place until it is read. A word
  // written while only the read side is held may be dropped with the rest,
  // but is never read twice or out of place.
  reg             tracking_reg = 1'b0;
  reg             s_doomed_reg = 1'b0;
  reg             m_doomed_reg = 1'b0;
  reg             kept_reg = 1'b0;
  reg             read_reg = 1'b0;
  reg [PTR_W-1:0] tracked_index_reg;
  reg [      1:0] s_doom_edges_reg = 2'd0;

  always @(*) begin
    if (tracking_reg || !both_seen) assume (!s_data);
  end

  always @(posedge s_clk) begin
    if (both_seen && push && s_data) begin
      tracking_reg      <= 1'b1;
      tracked_index_reg <= s_wr_bin;
      kept_reg          <= !m_reset_active;
    end
    if (tracking_reg && !s_rst_n) s_doomed_reg <= 1'b1;
  end

  always @(posedge m_clk) begin
    if (!m_rst_n && (tracking_reg || (both_seen && push && s_data))) m_doomed_reg <= 1'b1;
    if (s_doomed_reg && s_doom_edges_reg != 2'd3) s_doom_edges_reg <= s_doom_edges_reg + 2'd1;
    if (pop && m_data) read_reg <= 1'b1;
  end

  wire doomed = m_doomed_reg || (s_doomed_reg && s_doom_edges_reg >= 2'd2);
  wire waiting = tracking_reg && !s_doomed_reg && !m_doomed_reg && !read_reg;

  always @(posedge m_clk) begin
    if (CHECK == 1 && both_seen && pop && m_data) begin
      assert (tracking_reg && !read_reg && !doomed);
      assert (m_rd_bin == tracked_index_reg);
    end
  end

  // Occupancy as each running side sees it never exceeds the depth, and
  // neither view runs ahead of the far pointer
  function automatic [PTR_W-1:0] gray_to_bin(input [PTR_W-1:0] gray);
    integer i;
    begin
      gray_to_bin[PTR_W-1] = gray[PTR_W-1];
      for (i = PTR_W - 2; i >= 0; i = i - 1) gray_to_bin[i] = gray_to_bin[i+1] ^ gray[i];
    end
  endfunction

  wire [PTR_W-1:0] s_rd_seen = gray_to_bin(u_dut.s_rd_gray);
  wire [PTR_W-1:0] m_wr_seen = gray_to_bin(u_dut.m_wr_gray);

  always @(*) begin
    if (CHECK == 1 && both_seen && !s_reset_active) begin
      assert (PTR_W'(s_wr_bin - s_rd_seen) <= DEPTH);
      assert (PTR_W'(m_rd_bin - s_rd_seen) <= PTR_W'(s_wr_bin - s_rd_seen));
    end
    if (CHECK == 1 && both_seen && !m_reset_active) begin
      assert (PTR_W'(m_wr_seen - m_rd_bin) <= DEPTH);
      assert (PTR_W'(m_wr_seen - m_rd_bin) <= PTR_W'(s_wr_bin - m_rd_bin));
    end
  end

  always @(*) begin
    if (CHECK == 1 && both_seen && waiting && kept_reg) begin
      assert (PTR_W'(tracked_index_reg - m_rd_bin) < PTR_W'(s_wr_bin - m_rd_bin));
      assert (u_dut.mem_reg[tracked_index_reg[DEPTH_LOG2-1:0]]);
    end
  end

  // Liveness, as a bound in rounds, where a round is counted at each
  // write-side edge that follows at least one read-side edge. The solver picks
  // a point after which neither reset is applied again. Once both resets are
  // released, each ping round trip ends within TRIP_ROUNDS rounds and a side
  // drops its request at its fifth round trip. A dropped request leaves the
  // far side's view within VIEW_ROUNDS rounds. Both sides therefore leave
  // their hold within 5 * TRIP_ROUNDS + VIEW_ROUNDS rounds of the later
  // release.
  reg quiet_reg = 1'b0;
  reg m_tick_reg;
  reg s_tick_seen_reg;

  always @(posedge s_clk) begin
    if (quiet) quiet_reg <= 1'b1;
  end

  always @(*) begin
    if (CHECK == 2 && quiet_reg) assume (s_rst_n_in && m_rst_n_in);
  end

  always @(posedge m_clk) begin
    if (m_tick_reg == s_tick_seen_reg) m_tick_reg <= !m_tick_reg;
  end

  always @(posedge s_clk) begin
    s_tick_seen_reg <= m_tick_reg;
  end

  wire       running = quiet_reg && s_rst_n && m_rst_n;
  wire       round_tick = m_tick_reg != s_tick_seen_reg;
  reg  [2:0] s_trip_reg = 3'd0;
  reg  [2:0] m_trip_reg = 3'd0;
  reg  [2:0] s_view_reg = 3'd0;
  reg  [2:0] m_view_reg = 3'd0;
  reg  [2:0] m_round_seen_reg;

  always @(posedge s_clk) begin
    m_round_seen_reg <= u_dut.m_round_reg;

    if (!running || !u_dut.s_req_reg || u_dut.s_round_done) s_trip_reg <= 3'd0;
    else if (round_tick && s_trip_reg != 3'd7) s_trip_reg <= s_trip_reg + 3'd1;

    if (!running || !u_dut.m_req_reg || u_dut.m_round_reg != m_round_seen_reg) m_trip_reg <= 3'd0;
    else if (round_tick && m_trip_reg != 3'd7) m_trip_reg <= m_trip_reg + 3'd1;

    if (!running || u_dut.s_req_reg || !u_dut.m_peer_req) s_view_reg <= 3'd0;
    else if (round_tick && s_view_reg != 3'd7) s_view_reg <= s_view_reg + 3'd1;

    if (!running || u_dut.m_req_reg || !u_dut.s_peer_req) m_view_reg <= 3'd0;
    else if (round_tick && m_view_reg != 3'd7) m_view_reg <= m_view_reg + 3'd1;
  end

  always @(*) begin
    if (CHECK == 2) begin
      assert (s_trip_reg < TRIP_ROUNDS);
      assert (m_trip_reg < TRIP_ROUNDS);
      assert (s_view_reg < VIEW_ROUNDS);
      assert (m_view_reg < VIEW_ROUNDS);
    end
    if (CHECK == 2 && both_seen) begin
      assert (!u_dut.s_req_reg || u_dut.s_round_reg < 3'd5);
      assert (!u_dut.m_req_reg || u_dut.m_round_reg < 3'd5);
      assert (s_reset_active == (!s_rst_n || u_dut.s_req_reg || u_dut.s_peer_req));
      assert (m_reset_active == (!m_rst_n || u_dut.m_req_reg || u_dut.m_peer_req));
    end
  end

endmodule
