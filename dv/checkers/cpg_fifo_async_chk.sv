// Assertions for cpg_fifo_async
module cpg_fifo_async_chk #(
    parameter WIDTH      = 8,
    parameter DEPTH_LOG2 = 4
) (
    input                s_clk,
    input                s_rst_n,
    input                s_valid,
    input                s_ready,
    input [   WIDTH-1:0] s_data,
    input                s_reset_active,
    input                s_clear,
    input [DEPTH_LOG2:0] s_wr_bin_reg,
    input [DEPTH_LOG2:0] s_wr_gray_reg,
    input [DEPTH_LOG2:0] s_rd_gray,
    input                m_clk,
    input                m_rst_n,
    input                m_valid,
    input                m_ready,
    input [   WIDTH-1:0] m_data,
    input                m_reset_active,
    input                m_clear,
    input [DEPTH_LOG2:0] m_rd_bin_reg,
    input [DEPTH_LOG2:0] m_rd_gray_reg,
    input [DEPTH_LOG2:0] m_wr_gray
);

  localparam PTR_W = DEPTH_LOG2 + 1;
  localparam DEPTH = 1 << DEPTH_LOG2;

  function automatic [PTR_W-1:0] gray_to_bin(input [PTR_W-1:0] gray);
    integer i;
    begin
      gray_to_bin[PTR_W-1] = gray[PTR_W-1];
      for (i = PTR_W - 2; i >= 0; i = i - 1) begin
        gray_to_bin[i] = gray_to_bin[i+1] ^ gray[i];
      end
    end
  endfunction

  function automatic [PTR_W-1:0] bin_to_gray(input [PTR_W-1:0] bin);
    bin_to_gray = bin ^ (bin >> 1);
  endfunction

  // $past has no history on the first edge
  reg s_past_valid = 1'b0;
  reg m_past_valid = 1'b0;

  always @(posedge s_clk) s_past_valid <= 1'b1;
  always @(posedge m_clk) m_past_valid <= 1'b1;

  // Occupancy as each side sees it
  wire [PTR_W-1:0] s_used = s_wr_bin_reg - gray_to_bin(s_rd_gray);
  wire [PTR_W-1:0] m_used = gray_to_bin(m_wr_gray) - m_rd_bin_reg;

  // Write side
  s_stall_held :
  assert property (@(posedge s_clk)
      s_valid && !s_ready && !s_reset_active |=> s_reset_active || (s_valid && $stable(
      s_data
  )))
  else $error("s_valid dropped or s_data changed while stalled");

  s_ready_in_reset :
  assert property (@(posedge s_clk) s_reset_active |-> !s_ready)
  else $error("s_ready while the FIFO is held in reset");

  s_push_not_full :
  assert property (@(posedge s_clk) s_valid && s_ready |-> s_used < DEPTH)
  else $error("write into a full FIFO");

  s_used_range :
  assert property (@(posedge s_clk) !s_reset_active |-> s_used <= DEPTH)
  else $error("write side occupancy %0d over the depth", s_used);

  s_gray_code :
  assert property (@(posedge s_clk) !s_reset_active |-> s_wr_gray_reg == bin_to_gray(s_wr_bin_reg))
  else $error("write pointer Gray and binary forms disagree");

  s_gray_step :
  assert property (@(posedge s_clk) s_past_valid && !$isunknown(
      $past(s_wr_gray_reg)
  ) && !$past(
      s_clear
  ) |-> $countones(
      s_wr_gray_reg ^ $past(s_wr_gray_reg)
  ) <= 1)
  else $error("write pointer changed more than one bit");

  // A clear that moves a pointer must find the other side held, or that side
  // could sample a multi-bit jump. Both sides are held while it happens.
  s_clear_safe :
  assert property (@(posedge s_clk) s_clear && s_wr_gray_reg != 0 |-> s_reset_active && m_reset_active)
  else $error("write pointer cleared while the read side runs");

  // Read side
  m_stall_held :
  assert property (@(posedge m_clk) m_valid && !m_ready |=> m_reset_active || (m_valid && $stable(
      m_data
  )))
  else $error("m_valid dropped or m_data changed while stalled");

  m_valid_in_reset :
  assert property (@(posedge m_clk) m_reset_active |-> !m_valid)
  else $error("m_valid while the FIFO is held in reset");

  m_pop_not_empty :
  assert property (@(posedge m_clk) m_valid && m_ready |-> m_used > 0)
  else $error("read from an empty FIFO");

  m_used_range :
  assert property (@(posedge m_clk) !m_reset_active |-> m_used <= DEPTH)
  else $error("read side occupancy %0d over the depth", m_used);

  m_gray_code :
  assert property (@(posedge m_clk) !m_reset_active |-> m_rd_gray_reg == bin_to_gray(m_rd_bin_reg))
  else $error("read pointer Gray and binary forms disagree");

  m_gray_step :
  assert property (@(posedge m_clk) m_past_valid && !$isunknown(
      $past(m_rd_gray_reg)
  ) && !$past(
      m_clear
  ) |-> $countones(
      m_rd_gray_reg ^ $past(m_rd_gray_reg)
  ) <= 1)
  else $error("read pointer changed more than one bit");

  m_clear_safe :
  assert property (@(posedge m_clk) m_clear && m_rd_gray_reg != 0 |-> m_reset_active && s_reset_active)
  else $error("read pointer cleared while the write side runs");

  // Reference queue across the crossing, twice the depth so its indices
  // never line up with the FIFO's own pointers. Each side's index is cleared
  // with that side's pointer. Every word also carries the number of times
  // both sides were held together before it was written. That only happens
  // in a reset, which must drop every word written before it.
  localparam REF_DEPTH = 2 * DEPTH;

  logic   [WIDTH-1:0] ref_data                                     [0:REF_DEPTH-1];
  integer             ref_epoch                                    [0:REF_DEPTH-1];
  integer             ref_wr = 0;
  integer             ref_rd = 0;
  integer             epoch = 0;

  wire                both_held = s_reset_active && m_reset_active;

  always @(posedge both_held) epoch = epoch + 1;

  always @(posedge s_clk) begin
    if (s_clear) begin
      ref_wr <= 0;
    end else if (s_valid && s_ready) begin
      ref_data[ref_wr]  <= s_data;
      ref_epoch[ref_wr] <= epoch;
      ref_wr            <= (ref_wr + 1) % REF_DEPTH;
    end
  end

  always @(posedge m_clk) begin
    if (m_clear) ref_rd <= 0;
    else if (m_valid && m_ready) ref_rd <= (ref_rd + 1) % REF_DEPTH;
  end

  // every word crosses once, in order, with the data it came in with
  m_data_in_order :
  assert property (@(posedge m_clk) m_valid |-> m_data == ref_data[ref_rd])
  else $error("m_data is not the oldest word written and not yet read");

  // no word written before a reset is read after both sides were held for it
  m_data_fresh :
  assert property (@(posedge m_clk) m_valid && m_ready |-> ref_epoch[ref_rd] == epoch)
  else $error("word written before the last reset read");

  // A reset while the side is still held after an earlier one
  s_reset_in_handshake :
  cover property (@(posedge s_clk) s_rst_n && s_reset_active ##1 !s_rst_n);

  m_reset_in_handshake :
  cover property (@(posedge m_clk) m_rst_n && m_reset_active ##1 !m_rst_n);

  // Once both resets are released, both sides leave their hold within
  // SETTLE_ROUNDS rounds, a round being a write-side edge that follows at
  // least one read-side edge. The reset proof of the FIFO gives the figure.
  localparam SETTLE_ROUNDS = 28;

  integer m_ticks = 0;
  integer m_resets = 0;
  integer s_seen_ticks = 0;
  integer s_seen_resets = 0;
  integer rounds = 0;

  always @(posedge m_clk) begin
    m_ticks <= m_ticks + 1;
    if (!m_rst_n) m_resets <= m_resets + 1;
  end

  always @(posedge s_clk) begin
    s_seen_ticks  <= m_ticks;
    s_seen_resets <= m_resets;
    if (!s_rst_n || !m_rst_n || m_resets != s_seen_resets) begin
      rounds <= 0;
    end else if (m_ticks != s_seen_ticks && rounds < SETTLE_ROUNDS) begin
      rounds <= rounds + 1;
    end
  end

  wire settled = rounds >= SETTLE_ROUNDS && s_rst_n && m_rst_n && m_resets == s_seen_resets;

  hold_ends :
  assert property (@(posedge s_clk) settled |-> !s_reset_active && !m_reset_active)
  else $error("still held %0d rounds after the last reset", rounds);

endmodule

bind cpg_fifo_async cpg_fifo_async_chk #(
    .WIDTH     (WIDTH),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_cpg_fifo_async_chk (
    .s_clk         (s_clk),
    .s_rst_n       (s_rst_n),
    .s_valid       (s_valid),
    .s_ready       (s_ready),
    .s_data        (s_data),
    .s_reset_active(s_reset_active),
    .s_clear       (s_clear),
    .s_wr_bin_reg  (s_wr_bin_reg),
    .s_wr_gray_reg (s_wr_gray_reg),
    .s_rd_gray     (s_rd_gray),
    .m_clk         (m_clk),
    .m_rst_n       (m_rst_n),
    .m_valid       (m_valid),
    .m_ready       (m_ready),
    .m_data        (m_data),
    .m_reset_active(m_reset_active),
    .m_clear       (m_clear),
    .m_rd_bin_reg  (m_rd_bin_reg),
    .m_rd_gray_reg (m_rd_gray_reg),
    .m_wr_gray     (m_wr_gray)
);
