// I/Q statistics and amplitude histogram of the band samples.
//
// We look at every count leaving the stream builder and decide whether it
// opens, continues or closes a window. Counts are gapless between restarts, so
// the low k bits of the count find the window edges without a wide compare.
// The flags go to one cpg_fe_stats_band per band, and the sequence number and
// start count of each completed window are latched here for the copy.
`include "cpg_defs.vh"
`include "cpg_fe_defs.vh"

module cpg_fe_stats #(
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,

    // per-count band samples
    input                        count_valid,
    input [    `CPG_COUNT_W-1:0] count,
    input                        fe_restart,
    input                        l1_ok,
    input [`CPG_L5_SAMPLE_W-1:0] l1_i,
    input [`CPG_L5_SAMPLE_W-1:0] l1_q,
    input                        l5_ok,
    input [`CPG_L5_SAMPLE_W-1:0] l5_i,
    input [`CPG_L5_SAMPLE_W-1:0] l5_q,

    // control from FE_STATS_CTRL and FE_STATS_HELD
    input                             stats_enable,
    input  [`CPG_FE_STATS_LOG2_W-1:0] stats_log2,
    input                             stats_restart,
    input  [ `CPG_FE_STATS_BANDS-1:0] stats_release,
    output [ `CPG_FE_STATS_BANDS-1:0] stats_held,
    output [                    31:0] stats_lost_l1,
    output [                    31:0] stats_lost_l5,
    output                            stats_irq,

    // bank registers
    input                            bank_req_valid,
    input                            bank_req_write,
    input                            bank_req_band,
    input  [`CPG_FE_BANK_WORD_W-1:0] bank_req_word,
    output                           bank_rsp_valid,
    output [                   31:0] bank_rsp_rdata,
    output                           bank_rsp_error
);

  localparam NBANDS = `CPG_FE_STATS_BANDS;
  localparam MASK_W = 24;

  // window control
  reg                                active_reg;
  reg                                win_valid_reg;
  reg                                win_first_reg;
  reg                                win_last_reg;
  reg  [    `CPG_FE_STATS_SEQ_W-1:0] seq_reg;
  reg  [           `CPG_COUNT_W-1:0] start_reg;
  reg  [    `CPG_FE_STATS_SEQ_W-1:0] done_seq_reg;
  reg  [           `CPG_COUNT_W-1:0] done_start_reg;

  // read pipeline
  reg                                read_valid_reg;
  reg                                read_write_reg;
  reg                                read_band_reg;
  reg  [    `CPG_FE_BANK_WORD_W-1:0] read_word_reg;
  reg                                pick_valid_reg;
  reg                                pick_write_reg;
  reg                                pick_band_reg;
  reg                                rsp_valid_reg;
  reg  [                       31:0] rsp_rdata_reg;
  reg                                rsp_error_reg;

  wire [                 MASK_W-1:0] window_mask;
  wire                               at_start;
  wire                               at_end;
  wire                               take;
  wire                               continuing;
  wire                               in_window;
  wire                               opening;
  wire                               closing;

  wire [                 NBANDS-1:0] band_ok;
  wire [NBANDS*`CPG_L5_SAMPLE_W-1:0] band_i;
  wire [NBANDS*`CPG_L5_SAMPLE_W-1:0] band_q;
  wire [                 NBANDS-1:0] held;
  wire [              NBANDS*32-1:0] lost;
  wire [                 NBANDS-1:0] copied;
  wire [              NBANDS*32-1:0] read_data;
  wire [                 NBANDS-1:0] read_mapped;
  wire                               band_present;
  wire                               pick_error;

  // The bank word and the upper count bits are decoded by the caller
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    `CPG_COUNT_W-MASK_W-1:0] unused_count = count[`CPG_COUNT_W-1:MASK_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // window edges in the low k bits of the count
  genvar b;
  generate
    for (b = 0; b < MASK_W; b = b + 1) begin : g_mask
      localparam [`CPG_FE_STATS_LOG2_W-1:0] MASK_BIT = b;
      assign window_mask[b] = (stats_log2 > MASK_BIT);
    end
  endgenerate

  assign at_start   = ~|(count[MASK_W-1:0] & window_mask);
  assign at_end     = &(count[MASK_W-1:0] | ~window_mask);

  // A control write on the same edge wins over the count, so the count is
  // neither accumulated nor completes a window.
  assign take       = count_valid & stats_enable & !stats_restart;
  assign continuing = active_reg & !fe_restart;
  assign opening    = !continuing & at_start;
  assign in_window  = continuing | opening;
  assign closing    = take & in_window & at_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg    <= 1'b0;
      win_valid_reg <= 1'b0;
      win_first_reg <= 1'b0;
      win_last_reg  <= 1'b0;
      seq_reg       <= {`CPG_FE_STATS_SEQ_W{1'b0}};
    end else begin
      win_valid_reg <= take & in_window;
      win_first_reg <= take & opening;
      win_last_reg  <= closing;
      if (stats_restart | !stats_enable) begin
        active_reg <= 1'b0;
      end else if (count_valid) begin
        active_reg <= in_window & !at_end;
      end
      if (stats_restart) begin
        seq_reg <= {`CPG_FE_STATS_SEQ_W{1'b0}};
      end else if (closing) begin
        seq_reg <= seq_reg + 1'b1;
      end
    end
  end

  // The next window may open on the very next count, so the tag of a
  // completed window is latched apart from the running start count.
  always @(posedge clk) begin
    if (take & opening) begin
      start_reg <= count;
    end
    if (closing) begin
      done_seq_reg   <= seq_reg;
      done_start_reg <= start_reg;
    end
  end

  // bands
  assign band_ok[0] = l1_ok;
  assign band_i[0+:`CPG_L5_SAMPLE_W] = l1_i;
  assign band_q[0+:`CPG_L5_SAMPLE_W] = l1_q;
  assign band_ok[1] = l5_ok;
  assign band_i[`CPG_L5_SAMPLE_W+:`CPG_L5_SAMPLE_W] = l5_i;
  assign band_q[`CPG_L5_SAMPLE_W+:`CPG_L5_SAMPLE_W] = l5_q;

  generate
    for (b = 0; b < NBANDS; b = b + 1) begin : g_band
      if (b == 0 || L5_EN != 0) begin : g_on
        cpg_fe_stats_band u_band (
            .clk         (clk),
            .rst_n       (rst_n),
            .sample_valid(count_valid),
            .sample_ok   (band_ok[b]),
            .sample_i    (band_i[b*`CPG_L5_SAMPLE_W+:`CPG_L5_SAMPLE_W]),
            .sample_q    (band_q[b*`CPG_L5_SAMPLE_W+:`CPG_L5_SAMPLE_W]),
            .win_valid   (win_valid_reg),
            .win_first   (win_first_reg),
            .win_last    (win_last_reg),
            .done_seq    (done_seq_reg),
            .done_start  (done_start_reg),
            .release_bank(stats_release[b]),
            .held        (held[b]),
            .lost        (lost[b*32+:32]),
            .copied      (copied[b]),
            .read_word   (read_word_reg),
            .read_data   (read_data[b*32+:32]),
            .read_mapped (read_mapped[b])
        );
      end else begin : g_off
        // The L5 samples and release bit are tied off by the caller
        /* verilator lint_off UNUSEDSIGNAL */
        wire [2*`CPG_L5_SAMPLE_W:0] unused_band = {
          band_ok[b],
          band_i[b*`CPG_L5_SAMPLE_W+:`CPG_L5_SAMPLE_W],
          band_q[b*`CPG_L5_SAMPLE_W+:`CPG_L5_SAMPLE_W]
        };
        wire unused_release = stats_release[b];
        /* verilator lint_on UNUSEDSIGNAL */
        assign held[b]             = 1'b0;
        assign lost[b*32+:32]      = 32'd0;
        assign copied[b]           = 1'b0;
        assign read_data[b*32+:32] = 32'd0;
        assign read_mapped[b]      = 1'b0;
      end
    end
  endgenerate

  // bank read: request, word pick in the band, band pick
  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
      pick_valid_reg <= 1'b0;
      rsp_valid_reg  <= 1'b0;
      rsp_rdata_reg  <= 32'd0;
      rsp_error_reg  <= 1'b0;
    end else begin
      read_valid_reg <= bank_req_valid;
      pick_valid_reg <= read_valid_reg;
      rsp_valid_reg  <= pick_valid_reg;
      if (pick_valid_reg) begin
        rsp_error_reg <= pick_error;
        rsp_rdata_reg <= pick_error ? 32'd0 : read_data[pick_band_reg*32+:32];
      end
    end
  end

  always @(posedge clk) begin
    if (bank_req_valid) begin
      read_write_reg <= bank_req_write;
      read_band_reg  <= bank_req_band;
      read_word_reg  <= bank_req_word;
    end
    if (read_valid_reg) begin
      pick_write_reg <= read_write_reg;
      pick_band_reg  <= read_band_reg;
    end
  end

  // The L5 bank of the L1 build reads as unmapped, because g_off has no words
  assign band_present   = (pick_band_reg == 1'b0) | (L5_EN != 0);
  assign pick_error     = pick_write_reg | !band_present | !read_mapped[pick_band_reg];

  assign stats_held     = held;
  assign stats_lost_l1  = lost[0+:32];
  assign stats_lost_l5  = lost[32+:32];
  assign stats_irq      = |copied;

  assign bank_rsp_valid = rsp_valid_reg;
  assign bank_rsp_rdata = rsp_rdata_reg;
  assign bank_rsp_error = rsp_error_reg;

endmodule
