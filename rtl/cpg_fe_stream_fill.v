// Gap fill between the crossing FIFO and the mitigation chain.
//
// We read crossing entries into a holding register and compare each entry's
// count with the count we expect next. A higher count is a gap, which we fill
// with missing counts at one per cycle before the entry, so every count goes
// to the chain exactly once. The output register waits for the chain's ready.
`include "cpg_defs.vh"
`include "cpg_fe_defs.vh"

module cpg_fe_stream_fill #(
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,

    input                        fifo_valid,
    output                       fifo_ready,
    input  [`CPG_FE_ENTRY_W-1:0] fifo_data,

    output                        m_valid,
    input                         m_ready,
    output [    `CPG_COUNT_W-1:0] m_count,
    output                        m_restart,
    output                        m_gap,
    output                        m_l1_present,
    output [`CPG_FE_SAMPLE_W-1:0] m_l1_i,
    output [`CPG_FE_SAMPLE_W-1:0] m_l1_q,
    output                        m_l5_present,
    output [`CPG_FE_SAMPLE_W-1:0] m_l5_i,
    output [`CPG_FE_SAMPLE_W-1:0] m_l5_q,

    output missing_l1,
    output missing_l5,
    output gap_fill
);

  localparam CW = `CPG_FE_SAMPLE_W;

  // holding register
  reg                        hold_valid_reg;
  reg  [`CPG_FE_ENTRY_W-1:0] hold_reg;

  // expected count
  reg                        known_reg;
  reg  [   `CPG_COUNT_W-1:0] expected_reg;

  // output to the chain
  reg                        out_valid_reg;
  reg  [   `CPG_COUNT_W-1:0] out_count_reg;
  reg                        out_restart_reg;
  reg                        out_gap_reg;
  reg                        out_l1_present_reg;
  reg  [             CW-1:0] out_l1_i_reg;
  reg  [             CW-1:0] out_l1_q_reg;
  reg                        out_l5_present_reg;
  reg  [             CW-1:0] out_l5_i_reg;
  reg  [             CW-1:0] out_l5_q_reg;

  // loss pulses
  reg                        missing_l1_reg;
  reg                        missing_l5_reg;
  reg                        gap_fill_reg;

  wire [   `CPG_COUNT_W-1:0] hold_count;
  wire                       hold_restart;
  wire                       hold_l1_valid;
  wire                       hold_l5_valid;
  wire                       advance;
  wire                       in_order;
  wire                       take;
  wire                       fill;

  assign hold_count = hold_reg[`CPG_FE_E_COUNT];
  assign hold_restart = hold_reg[`CPG_FE_E_RESTART];
  assign hold_l1_valid = hold_reg[`CPG_FE_E_L1_VALID];
  assign hold_l5_valid = (L5_EN != 0) & hold_reg[`CPG_FE_E_L5_VALID];

  // A restart entry or the first entry after our own reset sets the count.
  // Counts only ever increase between restarts, so inequality means a gap.
  assign advance = !out_valid_reg | m_ready;
  assign in_order = !known_reg | hold_restart | (hold_count == expected_reg);
  assign take = advance & hold_valid_reg & in_order;
  assign fill = advance & hold_valid_reg & !in_order;

  assign fifo_ready = !hold_valid_reg | take;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
    end else if (fifo_ready) begin
      hold_valid_reg <= fifo_valid;
    end
  end

  always @(posedge clk) begin
    if (fifo_ready & fifo_valid) begin
      hold_reg <= fifo_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      known_reg <= 1'b0;
    end else if (take) begin
      known_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      expected_reg <= hold_count + 1'b1;
    end else if (fill) begin
      expected_reg <= expected_reg + 1'b1;
    end
  end

  // one count per cycle at most
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg      <= 1'b0;
      out_restart_reg    <= 1'b0;
      out_gap_reg        <= 1'b0;
      out_l1_present_reg <= 1'b0;
      out_l5_present_reg <= 1'b0;
    end else if (advance) begin
      out_valid_reg      <= take | fill;
      out_restart_reg    <= take & hold_restart & known_reg;
      out_gap_reg        <= fill;
      out_l1_present_reg <= take & hold_l1_valid;
      out_l5_present_reg <= take & hold_l5_valid;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      out_count_reg <= hold_count;
      out_l1_i_reg  <= hold_reg[`CPG_FE_E_L1_I];
      out_l1_q_reg  <= hold_reg[`CPG_FE_E_L1_Q];
      out_l5_i_reg  <= hold_reg[`CPG_FE_E_L5_I];
      out_l5_q_reg  <= hold_reg[`CPG_FE_E_L5_Q];
    end else if (fill) begin
      out_count_reg <= expected_reg;
      out_l1_i_reg  <= {CW{1'b0}};
      out_l1_q_reg  <= {CW{1'b0}};
      out_l5_i_reg  <= {CW{1'b0}};
      out_l5_q_reg  <= {CW{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      missing_l1_reg <= 1'b0;
      missing_l5_reg <= 1'b0;
      gap_fill_reg   <= 1'b0;
    end else begin
      missing_l1_reg <= take & !hold_l1_valid;
      missing_l5_reg <= take & (L5_EN != 0) & !hold_l5_valid;
      gap_fill_reg   <= fill;
    end
  end

  assign m_valid      = out_valid_reg;
  assign m_count      = out_count_reg;
  assign m_restart    = out_restart_reg;
  assign m_gap        = out_gap_reg;
  assign m_l1_present = out_l1_present_reg;
  assign m_l1_i       = out_l1_i_reg;
  assign m_l1_q       = out_l1_q_reg;
  assign m_l5_present = out_l5_present_reg;
  assign m_l5_i       = out_l5_i_reg;
  assign m_l5_q       = out_l5_q_reg;
  assign missing_l1   = missing_l1_reg;
  assign missing_l5   = missing_l5_reg;
  assign gap_fill     = gap_fill_reg;

endmodule
