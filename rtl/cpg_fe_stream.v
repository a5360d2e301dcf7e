// Core-side stream builder after the mitigation chain.
//
// Each count that leaves the chain yields an L5 sample at once and, on its odd
// half, an L1 pair sum. A blanked sample enters both as level 0 and still
// counts as present. The statistics get their own copy of each band sample,
// from the raw or the mitigated codes as FE_STATS_CTRL selects.
`include "cpg_defs.vh"
`include "cpg_fe_defs.vh"
`include "cpg_fe_mit_defs.vh"

module cpg_fe_stream #(
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,

    // counts leaving the chain
    input                          s_valid,
    input [      `CPG_COUNT_W-1:0] s_count,
    input                          s_restart,
    input                          s_l1_present,
    input                          s_l1_blanked,
    input [  `CPG_FE_SAMPLE_W-1:0] s_l1_i,
    input [  `CPG_FE_SAMPLE_W-1:0] s_l1_q,
    input [  `CPG_FE_SAMPLE_W-1:0] s_l1_raw_i,
    input [  `CPG_FE_SAMPLE_W-1:0] s_l1_raw_q,
    input                          s_l5_present,
    input                          s_l5_blanked,
    input [  `CPG_FE_SAMPLE_W-1:0] s_l5_i,
    input [  `CPG_FE_SAMPLE_W-1:0] s_l5_q,
    input [  `CPG_FE_SAMPLE_W-1:0] s_l5_raw_i,
    input [  `CPG_FE_SAMPLE_W-1:0] s_l5_raw_q,
    input                          s_l1_summary_valid,
    input [`CPG_MIT_SUMMARY_W-1:0] s_l1_summary,
    input                          s_l5_summary_valid,
    input [`CPG_MIT_SUMMARY_W-1:0] s_l5_summary,

    // statistics source per band, 1 for the chain's output
    input [`CPG_FE_STATS_BANDS-1:0] stats_source,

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

    // level of each count, for the statistics
    output                        l1_band_ok,
    output [`CPG_L5_SAMPLE_W-1:0] l1_band_i,
    output [`CPG_L5_SAMPLE_W-1:0] l1_band_q,
    output                        l5_band_ok,
    output [`CPG_L5_SAMPLE_W-1:0] l5_band_i,
    output [`CPG_L5_SAMPLE_W-1:0] l5_band_q,

    output                          l1_summary_valid,
    output [`CPG_MIT_SUMMARY_W-1:0] l1_summary,
    output                          l5_summary_valid,
    output [`CPG_MIT_SUMMARY_W-1:0] l5_summary,

    output                    count_valid,
    output [`CPG_COUNT_W-1:0] count,
    output                    count_known,
    output                    fe_restart
);

  localparam LW = `CPG_L5_SAMPLE_W;
  localparam PW = `CPG_L1_SAMPLE_W;
  localparam SW = `CPG_MIT_SUMMARY_W;

  // band sample stage
  reg                     band_valid_reg;
  reg  [`CPG_COUNT_W-1:0] band_count_reg;
  reg                     band_restart_reg;
  reg                     band_l1_ok_reg;
  reg  [          LW-1:0] band_l1_i_reg;
  reg  [          LW-1:0] band_l1_q_reg;
  reg                     band_l5_ok_reg;
  reg  [          LW-1:0] band_l5_i_reg;
  reg  [          LW-1:0] band_l5_q_reg;
  reg                     stat_l1_ok_reg;
  reg  [          LW-1:0] stat_l1_i_reg;
  reg  [          LW-1:0] stat_l1_q_reg;
  reg                     stat_l5_ok_reg;
  reg  [          LW-1:0] stat_l5_i_reg;
  reg  [          LW-1:0] stat_l5_q_reg;
  reg                     l1_summary_valid_reg;
  reg  [          SW-1:0] l1_summary_reg;
  reg                     l5_summary_valid_reg;
  reg  [          SW-1:0] l5_summary_reg;
  reg                     last_valid_reg;

  // L1 pairing
  reg                     half_valid_reg;
  reg                     half_ok_reg;
  reg  [          LW-1:0] half_i_reg;
  reg  [          LW-1:0] half_q_reg;
  reg                     l1_valid_reg;
  reg  [`CPG_INDEX_W-1:0] l1_index_reg;
  reg                     l1_ok_reg;
  reg  [          PW-1:0] l1_i_reg;
  reg  [          PW-1:0] l1_q_reg;

  wire                    l1_level_on;
  wire                    l5_level_on;
  wire                    l1_stat_ok;
  wire                    l5_stat_ok;
  wire [          LW-1:0] l1_stat_i;
  wire [          LW-1:0] l1_stat_q;
  wire [          LW-1:0] l5_stat_i;
  wire [          LW-1:0] l5_stat_q;
  wire                    pair_ok;
  wire [          PW-1:0] pair_i;
  wire [          PW-1:0] pair_q;

  // A blanked sample keeps ok but carries no level
  assign l1_level_on = s_l1_present & !s_l1_blanked;
  assign l5_level_on = (L5_EN != 0) & s_l5_present & !s_l5_blanked;

  // With the chain as source a blanked sample is missing
  assign l1_stat_ok  = stats_source[0] ? l1_level_on : s_l1_present;
  assign l1_stat_i   = stats_source[0] ? {s_l1_i, 1'b1} : {s_l1_raw_i, 1'b1};
  assign l1_stat_q   = stats_source[0] ? {s_l1_q, 1'b1} : {s_l1_raw_q, 1'b1};
  assign l5_stat_ok  = (L5_EN != 0) & (stats_source[1] ? l5_level_on : s_l5_present);
  assign l5_stat_i   = stats_source[1] ? {s_l5_i, 1'b1} : {s_l5_raw_i, 1'b1};
  assign l5_stat_q   = stats_source[1] ? {s_l5_q, 1'b1} : {s_l5_raw_q, 1'b1};

  // one band sample per count
  always @(posedge clk) begin
    if (!rst_n) begin
      band_valid_reg       <= 1'b0;
      band_count_reg       <= {`CPG_COUNT_W{1'b0}};
      band_restart_reg     <= 1'b0;
      l1_summary_valid_reg <= 1'b0;
      l5_summary_valid_reg <= 1'b0;
    end else begin
      band_valid_reg       <= s_valid;
      band_restart_reg     <= s_valid & s_restart;
      l1_summary_valid_reg <= s_valid & s_l1_summary_valid;
      l5_summary_valid_reg <= s_valid & (L5_EN != 0) & s_l5_summary_valid;
      if (s_valid) begin
        band_count_reg <= s_count;
      end
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      band_l1_ok_reg <= s_l1_present;
      band_l5_ok_reg <= (L5_EN != 0) & s_l5_present;
      band_l1_i_reg  <= l1_level_on ? {s_l1_i, 1'b1} : {LW{1'b0}};
      band_l1_q_reg  <= l1_level_on ? {s_l1_q, 1'b1} : {LW{1'b0}};
      band_l5_i_reg  <= l5_level_on ? {s_l5_i, 1'b1} : {LW{1'b0}};
      band_l5_q_reg  <= l5_level_on ? {s_l5_q, 1'b1} : {LW{1'b0}};
      stat_l1_ok_reg <= l1_stat_ok;
      stat_l1_i_reg  <= l1_stat_ok ? l1_stat_i : {LW{1'b0}};
      stat_l1_q_reg  <= l1_stat_ok ? l1_stat_q : {LW{1'b0}};
      stat_l5_ok_reg <= l5_stat_ok;
      stat_l5_i_reg  <= l5_stat_ok ? l5_stat_i : {LW{1'b0}};
      stat_l5_q_reg  <= l5_stat_ok ? l5_stat_q : {LW{1'b0}};
      l1_summary_reg <= s_l1_summary;
      l5_summary_reg <= s_l5_summary;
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

  assign l1_band_ok       = stat_l1_ok_reg;
  assign l1_band_i        = stat_l1_i_reg;
  assign l1_band_q        = stat_l1_q_reg;
  assign l5_band_ok       = stat_l5_ok_reg;
  assign l5_band_i        = stat_l5_i_reg;
  assign l5_band_q        = stat_l5_q_reg;

  assign l1_summary_valid = l1_summary_valid_reg;
  assign l1_summary       = l1_summary_reg;
  assign l5_summary_valid = l5_summary_valid_reg;
  assign l5_summary       = l5_summary_reg;

  assign count_valid      = band_valid_reg;
  assign count            = band_count_reg;
  assign count_known      = last_valid_reg;
  assign fe_restart       = band_valid_reg & band_restart_reg;

endmodule
