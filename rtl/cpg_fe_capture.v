// Band capture in the fe_clk domain.
//
// Once the synchronized capture enable has been seen, every fe_clk edge takes
// one sample of each band and gives it the next receiver count. The entry is
// offered to the crossing FIFO on the following edge and dropped (and counted)
// if the FIFO cannot take it, so the count never waits for the core.
`include "cpg_defs.vh"
`include "cpg_fe_defs.vh"

module cpg_fe_capture #(
    parameter L5_EN = 0
) (
    input fe_clk,
    input fe_rst_n,

    input capture_enable,

    input                        l1_valid,
    input [`CPG_FE_SAMPLE_W-1:0] l1_i,
    input [`CPG_FE_SAMPLE_W-1:0] l1_q,
    input                        l5_valid,
    input [`CPG_FE_SAMPLE_W-1:0] l5_i,
    input [`CPG_FE_SAMPLE_W-1:0] l5_q,

    output                       fifo_valid,
    input                        fifo_ready,
    output [`CPG_FE_ENTRY_W-1:0] fifo_data,

    output                    capturing,
    output [`CPG_COUNT_W-1:0] next_count,
    output [            31:0] dropped_gray
);

  localparam SW = `CPG_FE_SAMPLE_W;

  wire                    enable_synced;
  reg                     capture_on_reg;

  reg  [`CPG_COUNT_W-1:0] count_reg;
  reg                     entry_valid_reg;
  reg  [`CPG_COUNT_W-1:0] entry_count_reg;
  reg                     entry_l1_valid_reg;
  reg  [          SW-1:0] entry_l1_i_reg;
  reg  [          SW-1:0] entry_l1_q_reg;
  reg                     entry_l5_valid_reg;
  reg  [          SW-1:0] entry_l5_i_reg;
  reg  [          SW-1:0] entry_l5_q_reg;
  reg                     restart_pending_reg;

  reg  [            31:0] dropped_reg;
  reg  [            31:0] dropped_gray_reg;
  wire [            31:0] dropped_next;
  wire                    push;
  wire                    drop;

  // capture enable
  cpg_sync u_enable_sync (
      .clk  (fe_clk),
      .rst_n(fe_rst_n),
      .d    (capture_enable),
      .q    (enable_synced)
  );

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      capture_on_reg <= 1'b0;
    end else if (enable_synced) begin
      capture_on_reg <= 1'b1;
    end
  end

  // sample and count
  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      count_reg       <= {`CPG_COUNT_W{1'b0}};
      entry_valid_reg <= 1'b0;
    end else begin
      entry_valid_reg <= capture_on_reg;
      if (capture_on_reg) begin
        count_reg <= count_reg + 1'b1;
      end
    end
  end

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      entry_l1_valid_reg <= 1'b0;
      entry_l5_valid_reg <= 1'b0;
    end else if (capture_on_reg) begin
      entry_l1_valid_reg <= l1_valid;
      entry_l5_valid_reg <= (L5_EN != 0) & l5_valid;
    end
  end

  always @(posedge fe_clk) begin
    if (capture_on_reg) begin
      entry_count_reg <= count_reg;
      entry_l1_i_reg  <= l1_i;
      entry_l1_q_reg  <= l1_q;
      entry_l5_i_reg  <= (L5_EN != 0) ? l5_i : {SW{1'b0}};
      entry_l5_q_reg  <= (L5_EN != 0) ? l5_q : {SW{1'b0}};
    end
  end

  // FIFO write, dropped rather than held
  assign fifo_valid                    = entry_valid_reg & fifo_ready;
  assign push                          = fifo_valid;
  assign drop                          = entry_valid_reg & !fifo_ready;

  assign fifo_data[`CPG_FE_E_COUNT]    = entry_count_reg;
  assign fifo_data[`CPG_FE_E_L1_VALID] = entry_l1_valid_reg;
  assign fifo_data[`CPG_FE_E_L1_I]     = entry_l1_i_reg;
  assign fifo_data[`CPG_FE_E_L1_Q]     = entry_l1_q_reg;
  assign fifo_data[`CPG_FE_E_L5_VALID] = entry_l5_valid_reg;
  assign fifo_data[`CPG_FE_E_L5_I]     = entry_l5_i_reg;
  assign fifo_data[`CPG_FE_E_L5_Q]     = entry_l5_q_reg;
  assign fifo_data[`CPG_FE_E_RESTART]  = restart_pending_reg;

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      restart_pending_reg <= 1'b1;
    end else if (push) begin
      restart_pending_reg <= 1'b0;
    end
  end

  // drop counter, read by the core in Gray code
  assign dropped_next = dropped_reg + 1'b1;

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      dropped_reg      <= 32'd0;
      dropped_gray_reg <= 32'd0;
    end else if (drop) begin
      dropped_reg      <= dropped_next;
      dropped_gray_reg <= dropped_next ^ (dropped_next >> 1);
    end
  end

  assign capturing    = capture_on_reg;
  assign next_count   = count_reg;
  assign dropped_gray = dropped_gray_reg;

endmodule
