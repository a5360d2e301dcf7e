// Assertions for cpg_fifo_sync
module cpg_fifo_sync_chk #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    input               clk,
    input               rst_n,
    input               s_valid,
    input               s_ready,
    input [  WIDTH-1:0] s_data,
    input               m_valid,
    input               m_ready,
    input [  WIDTH-1:0] m_data,
    input [COUNT_W-1:0] count
);

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  s_stall_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && s_valid && !s_ready |=> s_valid && $stable(
      s_data
  ))
  else $error("s_valid dropped or s_data changed while stalled");

  m_stall_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ))
  else $error("m_valid dropped or m_data changed while stalled");

  push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> int'(count) < DEPTH)
  else $error("write into a full FIFO");

  pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count > 0)
  else $error("read from an empty FIFO");

  count_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH)
  else $error("count %0d over the depth", count);

  flags_match_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid == (count != 0) && s_ready == (int'(count) < DEPTH))
  else $error("m_valid or s_ready disagrees with count %0d", count);

  count_step :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> count == $past(
      count
  ) + $past(
      push
  ) - $past(
      pop
  ))
  else $error("count does not follow pushes and pops");

  // Reference queue, twice the depth so its indices never line up with the
  // FIFO's own pointers
  localparam REF_DEPTH = 2 * DEPTH;

  logic   [WIDTH-1:0] ref_data  [0:REF_DEPTH-1];
  integer             ref_wr;
  integer             ref_rd;
  integer             ref_level;

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_wr    <= 0;
      ref_rd    <= 0;
      ref_level <= 0;
    end else begin
      if (push) begin
        ref_data[ref_wr] <= s_data;
        ref_wr <= (ref_wr + 1) % REF_DEPTH;
      end
      if (pop) ref_rd <= (ref_rd + 1) % REF_DEPTH;
      ref_level <= ref_level + push - pop;
    end
  end

  // every word leaves once, in order, with the data it came in with
  level_matches_model :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == ref_level)
  else $error("count %0d, but %0d words were written and not read", count, ref_level);

  data_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> m_data == ref_data[ref_rd])
  else $error("m_data is not the oldest word written and not yet read");

endmodule

bind cpg_fifo_sync cpg_fifo_sync_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_cpg_fifo_sync_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
