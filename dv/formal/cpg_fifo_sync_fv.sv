// Formal harness of cpg_fifo_sync: one write picked at random is followed
// through the FIFO and must come out once, in its place, with its data
module cpg_fifo_sync_fv #(
    parameter WIDTH   = 4,
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    input             clk,
    input             rst_n,
    input             s_valid,
    input [WIDTH-1:0] s_data,
    input             m_ready,
    input             pick
);

  wire               s_ready;
  wire               m_valid;
  wire [  WIDTH-1:0] m_data;
  wire [COUNT_W-1:0] count;

  cpg_fifo_sync #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .COUNT_W(COUNT_W)
  ) u_dut (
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

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // first cycle in reset
  reg  started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @(*) begin
    if (!started_reg) assume (!rst_n);
  end

  // occupancy kept by the harness
  reg [COUNT_W:0] level_reg;

  always @(posedge clk) begin
    if (!rst_n) level_reg <= 0;
    else level_reg <= level_reg + push - pop;
  end

  // the followed write: state, data and the number of words ahead of it
  reg              tracking_reg;
  reg              done_reg;
  reg  [WIDTH-1:0] tracked_data_reg;
  reg  [COUNT_W:0] ahead_reg;

  wire             start = push && pick && !tracking_reg && !done_reg;
  wire [COUNT_W:0] ahead_at_start = level_reg - pop;

  always @(posedge clk) begin
    if (!rst_n) begin
      tracking_reg <= 1'b0;
      done_reg     <= 1'b0;
    end else if (start) begin
      tracking_reg     <= 1'b1;
      tracked_data_reg <= s_data;
      ahead_reg        <= ahead_at_start;
    end else if (tracking_reg && pop) begin
      if (ahead_reg == 0) begin
        tracking_reg <= 1'b0;
        done_reg     <= 1'b1;
      end else begin
        ahead_reg <= ahead_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (started_reg && rst_n) begin
      // flags and count
      assert (count == level_reg);
      assert (level_reg <= DEPTH);
      assert (m_valid == (level_reg != 0));
      assert (s_ready == (level_reg != DEPTH));

      // the followed word leaves in its place with its data
      if (tracking_reg) assert (ahead_reg < level_reg);
      if (tracking_reg && pop && ahead_reg == 0) assert (m_data == tracked_data_reg);
    end
  end

endmodule
