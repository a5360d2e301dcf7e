// Core-side stream builder.
//
// We read crossing entries into a holding register and compare each entry's
// count with the count we expect next. A higher count is a gap, which we fill
// with missing samples at one per cycle before the entry, so every count leaves
// exactly once. Each count then yields an L5 sample at once and, on its odd
// half, an L1 pair sum.
`include "cpg_defs.vh"
`include "cpg_fe_defs.vh"

module cpg_fe_stream #(
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,

    input                        fifo_valid,
    output                       fifo_ready,
    input  [`CPG_FE_ENTRY_W-1:0] fifo_data,

    output                        l1_stream_valid,
    output [    `CPG_INDEX_W-1:0] l1_stream_index,
    output [`CPG_L1_SAMPLE_W-1:0] l1_stream_i,
    output [`CPG_L1_SAMPLE_W-1:0] l1_stream_q,
    output                        l1_stream_ok,
    output                        l5_stream_valid,
    output [    `CPG_INDEX_W-1:0] l5_stream_index,
    output [`CPG_L5_SAMPLE_W-1:0] l5_stream_i,
    output [`CPG_L5_SAMPLE_W-1:0] l5_stream_q,
    output                        l5_stream_ok,

    // L1 level of each count, for the statistics
    output                        l1_band_ok,
    output [`CPG_L5_SAMPLE_W-1:0] l1_band_i,
    output [`CPG_L5_SAMPLE_W-1:0] l1_band_q,

    output                    count_valid,
    output [`CPG_COUNT_W-1:0] count,
    output                    count_known,
    output                    fe_restart,

    output missing_l1,
    output missing_l5,
    output gap_fill
);

  localparam LW = `CPG_L5_SAMPLE_W;
  localparam PW = `CPG_L1_SAMPLE_W;

  // holding register
  reg                        hold_valid_reg;
  reg  [`CPG_FE_ENTRY_W-1:0] hold_reg;

  // expected count
  reg                        known_reg;
  reg  [   `CPG_COUNT_W-1:0] expected_reg;
  reg                        last_valid_reg;

  // band sample stage
  reg                        band_valid_reg;
  reg  [   `CPG_COUNT_W-1:0] band_count_reg;
  reg                        band_restart_reg;
  reg                        band_l1_ok_reg;
  reg  [             LW-1:0] band_l1_i_reg;
  reg  [             LW-1:0] band_l1_q_reg;
  reg                        band_l5_ok_reg;
  reg  [             LW-1:0] band_l5_i_reg;
  reg  [             LW-1:0] band_l5_q_reg;
  reg                        missing_l1_reg;
  reg                        missing_l5_reg;
  reg                        gap_fill_reg;

  // L1 pairing
  reg                        half_valid_reg;
  reg                        half_ok_reg;
  reg  [             LW-1:0] half_i_reg;
  reg  [             LW-1:0] half_q_reg;
  reg                        l1_valid_reg;
  reg  [   `CPG_INDEX_W-1:0] l1_index_reg;
  reg                        l1_ok_reg;
  reg  [             PW-1:0] l1_i_reg;
  reg  [             PW-1:0] l1_q_reg;

  wire [   `CPG_COUNT_W-1:0] hold_count;
  wire                       hold_restart;
  wire                       hold_l1_valid;
  wire                       hold_l5_valid;
  wire                       take;
  wire                       fill;
  wire                       pair_ok;
  wire [             PW-1:0] pair_i;
  wire [             PW-1:0] pair_q;

  assign hold_count = hold_reg[`CPG_FE_E_COUNT];
  assign hold_restart = hold_reg[`CPG_FE_E_RESTART];
  assign hold_l1_valid = hold_reg[`CPG_FE_E_L1_VALID];
  assign hold_l5_valid = (L5_EN != 0) & hold_reg[`CPG_FE_E_L5_VALID];

  // A restart entry or the first entry after our own reset sets the count.
  // Counts only ever increase between restarts, so inequality means a gap.
  assign take = hold_valid_reg & (!known_reg | hold_restart | (hold_count == expected_reg));
  assign fill = hold_valid_reg & !take;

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

  // one band sample per count
  always @(posedge clk) begin
    if (!rst_n) begin
      band_valid_reg   <= 1'b0;
      band_count_reg   <= {`CPG_COUNT_W{1'b0}};
      band_restart_reg <= 1'b0;
      missing_l1_reg   <= 1'b0;
      missing_l5_reg   <= 1'b0;
      gap_fill_reg     <= 1'b0;
    end else begin
      band_valid_reg   <= take | fill;
      band_restart_reg <= take & hold_restart & known_reg;
      missing_l1_reg   <= take & !hold_l1_valid;
      missing_l5_reg   <= take & (L5_EN != 0) & !hold_l5_valid;
      gap_fill_reg     <= fill;
      if (take) begin
        band_count_reg <= hold_count;
      end else if (fill) begin
        band_count_reg <= expected_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (take | fill) begin
      band_l1_ok_reg <= take & hold_l1_valid;
      band_l5_ok_reg <= take & hold_l5_valid;
      band_l1_i_reg  <= (take & hold_l1_valid) ? {hold_reg[`CPG_FE_E_L1_I], 1'b1} : {LW{1'b0}};
      band_l1_q_reg  <= (take & hold_l1_valid) ? {hold_reg[`CPG_FE_E_L1_Q], 1'b1} : {LW{1'b0}};
      band_l5_i_reg  <= (take & hold_l5_valid) ? {hold_reg[`CPG_FE_E_L5_I], 1'b1} : {LW{1'b0}};
      band_l5_q_reg  <= (take & hold_l5_valid) ? {hold_reg[`CPG_FE_E_L5_Q], 1'b1} : {LW{1'b0}};
    end
  end

  // band_count_reg keeps the latest count between samples
  always @(posedge clk) begin
    if (!rst_n) begin
      last_valid_reg <= 1'b0;
    end else if (band_valid_reg) begin
      last_valid_reg <= 1'b1;
    end
  end

  // L1 pair sums, even count first
  assign pair_ok = half_valid_reg & !band_restart_reg & half_ok_reg & band_l1_ok_reg;
  assign pair_i  = {half_i_reg[LW-1], half_i_reg} + {band_l1_i_reg[LW-1], band_l1_i_reg};
  assign pair_q  = {half_q_reg[LW-1], half_q_reg} + {band_l1_q_reg[LW-1], band_l1_q_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      half_valid_reg <= 1'b0;
      l1_valid_reg   <= 1'b0;
    end else begin
      l1_valid_reg <= band_valid_reg & band_count_reg[0];
      if (band_valid_reg) begin
        half_valid_reg <= !band_count_reg[0];
      end
    end
  end

  always @(posedge clk) begin
    if (band_valid_reg & !band_count_reg[0]) begin
      half_ok_reg <= band_l1_ok_reg;
      half_i_reg  <= band_l1_i_reg;
      half_q_reg  <= band_l1_q_reg;
    end
  end

  always @(posedge clk) begin
    if (band_valid_reg & band_count_reg[0]) begin
      l1_index_reg <= band_count_reg >> 1;
      l1_ok_reg    <= pair_ok;
      l1_i_reg     <= pair_ok ? pair_i : {PW{1'b0}};
      l1_q_reg     <= pair_ok ? pair_q : {PW{1'b0}};
    end
  end

  assign l1_stream_valid = l1_valid_reg;
  assign l1_stream_index = l1_index_reg;
  assign l1_stream_i     = l1_i_reg;
  assign l1_stream_q     = l1_q_reg;
  assign l1_stream_ok    = l1_ok_reg;

  generate
    if (L5_EN != 0) begin : g_l5
      assign l5_stream_valid = band_valid_reg;
      assign l5_stream_index = band_count_reg;
      assign l5_stream_i     = band_l5_i_reg;
      assign l5_stream_q     = band_l5_q_reg;
      assign l5_stream_ok    = band_l5_ok_reg;
    end else begin : g_no_l5
      // The L5 stage is kept in the L1 build and removed by synthesis
      /* verilator lint_off UNUSEDSIGNAL */
      wire [2*LW:0] unused_l5 = {band_l5_ok_reg, band_l5_i_reg, band_l5_q_reg};
      /* verilator lint_on UNUSEDSIGNAL */
      assign l5_stream_valid = 1'b0;
      assign l5_stream_index = {`CPG_INDEX_W{1'b0}};
      assign l5_stream_i     = {LW{1'b0}};
      assign l5_stream_q     = {LW{1'b0}};
      assign l5_stream_ok    = 1'b0;
    end
  endgenerate

  assign l1_band_ok  = band_l1_ok_reg;
  assign l1_band_i   = band_l1_i_reg;
  assign l1_band_q   = band_l1_q_reg;

  assign count_valid = band_valid_reg;
  assign count       = band_count_reg;
  assign count_known = last_valid_reg;
  assign fe_restart  = band_valid_reg & band_restart_reg;
  assign missing_l1  = missing_l1_reg;
  assign missing_l5  = missing_l5_reg;
  assign gap_fill    = gap_fill_reg;

endmodule
