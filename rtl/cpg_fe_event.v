// Event input: synchronized and tagged in the fe_clk domain, then carried to
// the core through a small crossing FIFO. The tag is the count of the sample
// captured on the edge that first saw the input high, which is the count two
// captures back from the edge that detects the rise.
`include "cpg_defs.vh"
`include "cpg_fe_defs.vh"

module cpg_fe_event (
    input fe_clk,
    input fe_rst_n,
    input event_in,
    input capturing,
    input [`CPG_COUNT_W-1:0] next_count,

    input                     clk,
    input                     rst_n,
    output                    event_valid,
    output [`CPG_COUNT_W-1:0] event_count
);

  localparam STAGES = `CPG_FE_EVENT_SYNC_STAGES;
  localparam [`CPG_COUNT_W-1:0] LATENCY = STAGES;

  wire                    event_synced;
  reg                     event_prev_reg;
  wire                    rise;
  wire                    tag_ok;
  wire                    fifo_s_valid;
  wire                    fifo_s_ready;
  wire                    fifo_m_valid;
  wire [`CPG_COUNT_W-1:0] fifo_m_data;
  wire                    unused_s_reset_active;
  wire                    unused_m_reset_active;

  reg                     valid_reg;
  reg  [`CPG_COUNT_W-1:0] count_reg;

  cpg_sync #(
      .STAGES(STAGES)
  ) u_event_sync (
      .clk  (fe_clk),
      .rst_n(fe_rst_n),
      .d    (event_in),
      .q    (event_synced)
  );

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      event_prev_reg <= 1'b0;
    end else begin
      event_prev_reg <= event_synced;
    end
  end

  // the sample that saw the rise must itself have been captured
  assign rise         = event_synced & !event_prev_reg;
  assign tag_ok       = capturing & (next_count >= LATENCY);
  assign fifo_s_valid = rise & tag_ok & fifo_s_ready;

  cpg_fifo_async #(
      .WIDTH     (`CPG_COUNT_W),
      .DEPTH_LOG2(2)
  ) u_event_fifo (
      .s_clk         (fe_clk),
      .s_rst_n       (fe_rst_n),
      .s_valid       (fifo_s_valid),
      .s_ready       (fifo_s_ready),
      .s_data        (next_count - LATENCY),
      .m_clk         (clk),
      .m_rst_n       (rst_n),
      .m_valid       (fifo_m_valid),
      .m_ready       (1'b1),
      .m_data        (fifo_m_data),
      .s_reset_active(unused_s_reset_active),
      .m_reset_active(unused_m_reset_active)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= fifo_m_valid;
    end
  end

  always @(posedge clk) begin
    if (fifo_m_valid) begin
      count_reg <= fifo_m_data;
    end
  end

  assign event_valid = valid_reg;
  assign event_count = count_reg;

endmodule
