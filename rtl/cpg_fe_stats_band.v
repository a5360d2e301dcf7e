// Statistics of one band: window accumulation, read bank, hold bit and lost
// counter.
//
// Each count's band sample becomes its terms (levels, squares, the I*Q product
// and the histogram bins) in the first stage, next to the window flags from
// cpg_fe_stats, and the second stage accumulates. On the edge after the last
// addition the sums are complete, and we copy them into the bank unless
// software still holds it, in which case the window is lost. A release written
// on that same edge frees the bank in time for the copy.
`include "cpg_defs.vh"
`include "cpg_fe_defs.vh"

module cpg_fe_stats_band (
    input clk,
    input rst_n,

    // band sample, one per count
    input                        sample_valid,
    input                        sample_ok,
    input [`CPG_L5_SAMPLE_W-1:0] sample_i,
    input [`CPG_L5_SAMPLE_W-1:0] sample_q,

    // window flags, one cycle after the sample
    input win_valid,
    input win_first,
    input win_last,

    // tag of the latest completed window
    input [`CPG_FE_STATS_SEQ_W-1:0] done_seq,
    input [       `CPG_COUNT_W-1:0] done_start,

    input         release_bank,
    output        held,
    output [31:0] lost,
    output        copied,

    // bank read, one cycle
    input  [`CPG_FE_BANK_WORD_W-1:0] read_word,
    output [                   31:0] read_data,
    output                           read_mapped
);

  localparam LW = `CPG_L5_SAMPLE_W;
  localparam TW = `CPG_FE_STATS_TALLY_W;
  localparam SW = `CPG_FE_STATS_SUM_W;
  localparam QW = `CPG_FE_STATS_SQUARE_W;
  localparam XW = `CPG_FE_STATS_CROSS_W;
  localparam NB = `CPG_FE_STATS_BINS;
  localparam BW = 4;
  localparam PW = 2 * LW - 1;

  // terms
  reg                                   term_ok_reg;
  reg         [                 LW-1:0] term_i_reg;
  reg         [                 LW-1:0] term_q_reg;
  reg         [                 PW-1:0] term_ii_reg;
  reg         [                 PW-1:0] term_qq_reg;
  reg         [                 PW-1:0] term_iq_reg;

  // accumulation
  reg         [                 TW-1:0] present_reg;
  reg         [                 TW-1:0] missing_reg;
  reg         [                 TW-1:0] hist_i_reg       [0:NB-1];
  reg         [                 TW-1:0] hist_q_reg       [0:NB-1];
  reg                                   ready_reg;

  // bank
  reg                                   held_reg;
  reg         [                   31:0] lost_reg;
  reg                                   lose_reg;
  reg                                   copied_reg;
  reg         [`CPG_FE_STATS_SEQ_W-1:0] bank_seq_reg;
  reg         [       `CPG_COUNT_W-1:0] bank_start_reg;
  reg         [                 TW-1:0] bank_present_reg;
  reg         [                 TW-1:0] bank_missing_reg;
  reg         [                 SW-1:0] bank_sum_i_reg;
  reg         [                 SW-1:0] bank_sum_q_reg;
  reg         [                 QW-1:0] bank_sum_ii_reg;
  reg         [                 QW-1:0] bank_sum_qq_reg;
  reg         [                 XW-1:0] bank_sum_iq_reg;
  reg         [                 TW-1:0] bank_hist_i_reg  [0:NB-1];
  reg         [                 TW-1:0] bank_hist_q_reg  [0:NB-1];

  // read
  reg         [                   31:0] read_data_reg;
  reg                                   read_mapped_reg;
  reg         [                   31:0] read_value;
  reg                                   read_hit;

  wire signed [                 LW-1:0] level_i;
  wire signed [                 LW-1:0] level_q;
  wire signed [                 PW-1:0] product_ii;
  wire signed [                 PW-1:0] product_qq;
  wire signed [                 PW-1:0] product_iq;
  wire        [                 BW-1:0] bin_i;
  wire        [                 BW-1:0] bin_q;
  wire        [                 SW-1:0] sum_i;
  wire        [                 SW-1:0] sum_q;
  wire        [                 QW-1:0] sum_ii;
  wire        [                 QW-1:0] sum_qq;
  wire        [                 XW-1:0] sum_iq;
  wire                                  keep;
  wire                                  lose;

  // Products of levels up to 15 fit in 9 bits signed, and squares are positive
  assign level_i    = sample_i;
  assign level_q    = sample_q;
  assign product_ii = level_i * level_i;
  assign product_qq = level_q * level_q;
  assign product_iq = level_i * level_q;

  always @(posedge clk) begin
    if (sample_valid) begin
      term_ok_reg <= sample_ok;
      term_i_reg  <= sample_i;
      term_q_reg  <= sample_q;
      term_ii_reg <= product_ii;
      term_qq_reg <= product_qq;
      term_iq_reg <= product_iq;
    end
  end

  // The code c of level 2c + 1 is the level's upper bits, and bin c + 8
  assign bin_i = {~term_i_reg[LW-1], term_i_reg[LW-2:1]};
  assign bin_q = {~term_q_reg[LW-1], term_q_reg[LW-2:1]};

  // sample counts and histogram
  integer j;

  always @(posedge clk) begin
    if (win_valid) begin
      present_reg <= (win_first ? {TW{1'b0}} : present_reg) + {{(TW - 1) {1'b0}}, term_ok_reg};
      missing_reg <= (win_first ? {TW{1'b0}} : missing_reg) + {{(TW - 1) {1'b0}}, !term_ok_reg};
      for (j = 0; j < NB; j = j + 1) begin
        hist_i_reg[j] <= (win_first ? {TW{1'b0}} : hist_i_reg[j]) +
            {{(TW - 1) {1'b0}}, term_ok_reg & (bin_i == j[BW-1:0])};
        hist_q_reg[j] <= (win_first ? {TW{1'b0}} : hist_q_reg[j]) +
            {{(TW - 1) {1'b0}}, term_ok_reg & (bin_q == j[BW-1:0])};
      end
    end
  end

  // sums, split for timing
  cpg_fe_stats_acc #(
      .WIDTH (SW),
      .LOW_W (16),
      .ADD_W (LW),
      .SIGNED(1)
  ) u_sum_i (
      .clk      (clk),
      .rst_n    (rst_n),
      .add_valid(win_valid),
      .add_first(win_first),
      .addend   (term_i_reg),
      .sum_final(sum_i)
  );

  cpg_fe_stats_acc #(
      .WIDTH (SW),
      .LOW_W (16),
      .ADD_W (LW),
      .SIGNED(1)
  ) u_sum_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .add_valid(win_valid),
      .add_first(win_first),
      .addend   (term_q_reg),
      .sum_final(sum_q)
  );

  cpg_fe_stats_acc #(
      .WIDTH (QW),
      .LOW_W (16),
      .ADD_W (PW),
      .SIGNED(0)
  ) u_sum_ii (
      .clk      (clk),
      .rst_n    (rst_n),
      .add_valid(win_valid),
      .add_first(win_first),
      .addend   (term_ii_reg),
      .sum_final(sum_ii)
  );

  cpg_fe_stats_acc #(
      .WIDTH (QW),
      .LOW_W (16),
      .ADD_W (PW),
      .SIGNED(0)
  ) u_sum_qq (
      .clk      (clk),
      .rst_n    (rst_n),
      .add_valid(win_valid),
      .add_first(win_first),
      .addend   (term_qq_reg),
      .sum_final(sum_qq)
  );

  cpg_fe_stats_acc #(
      .WIDTH (XW),
      .LOW_W (16),
      .ADD_W (PW),
      .SIGNED(1)
  ) u_sum_iq (
      .clk      (clk),
      .rst_n    (rst_n),
      .add_valid(win_valid),
      .add_first(win_first),
      .addend   (term_iq_reg),
      .sum_final(sum_iq)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= 1'b0;
    end else begin
      ready_reg <= win_valid & win_last;
    end
  end

  // hold, copy or lose
  assign keep = ready_reg & (!held_reg | release_bank);
  assign lose = ready_reg & held_reg & !release_bank;

  // The lost counter moves one cycle after the decision, which keeps the
  // release decode off its carry chain.
  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg   <= 1'b0;
      lost_reg   <= 32'd0;
      lose_reg   <= 1'b0;
      copied_reg <= 1'b0;
    end else begin
      held_reg   <= keep | (held_reg & !release_bank);
      copied_reg <= keep;
      lose_reg   <= lose;
      if (lose_reg) begin
        lost_reg <= lost_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_seq_reg     <= {`CPG_FE_STATS_SEQ_W{1'b0}};
      bank_start_reg   <= {`CPG_COUNT_W{1'b0}};
      bank_present_reg <= {TW{1'b0}};
      bank_missing_reg <= {TW{1'b0}};
      bank_sum_i_reg   <= {SW{1'b0}};
      bank_sum_q_reg   <= {SW{1'b0}};
      bank_sum_ii_reg  <= {QW{1'b0}};
      bank_sum_qq_reg  <= {QW{1'b0}};
      bank_sum_iq_reg  <= {XW{1'b0}};
      for (j = 0; j < NB; j = j + 1) begin
        bank_hist_i_reg[j] <= {TW{1'b0}};
        bank_hist_q_reg[j] <= {TW{1'b0}};
      end
    end else if (keep) begin
      bank_seq_reg     <= done_seq;
      bank_start_reg   <= done_start;
      bank_present_reg <= present_reg;
      bank_missing_reg <= missing_reg;
      bank_sum_i_reg   <= sum_i;
      bank_sum_q_reg   <= sum_q;
      bank_sum_ii_reg  <= sum_ii;
      bank_sum_qq_reg  <= sum_qq;
      bank_sum_iq_reg  <= sum_iq;
      for (j = 0; j < NB; j = j + 1) begin
        bank_hist_i_reg[j] <= hist_i_reg[j];
        bank_hist_q_reg[j] <= hist_q_reg[j];
      end
    end
  end

  // bank read
  always @(*) begin
    read_value = 32'd0;
    read_hit   = 1'b1;
    case (read_word[`CPG_FE_BANK_WORD_W-1:BW])
      `CPG_FE_B_GROUP_HIST_I: read_value = {{(32 - TW) {1'b0}}, bank_hist_i_reg[read_word[BW-1:0]]};
      `CPG_FE_B_GROUP_HIST_Q: read_value = {{(32 - TW) {1'b0}}, bank_hist_q_reg[read_word[BW-1:0]]};
      default: begin
        case (read_word)
          `CPG_FE_B_SEQ: read_value = bank_seq_reg;
          `CPG_FE_B_START_LO: read_value = bank_start_reg[31:0];
          `CPG_FE_B_START_HI: read_value = bank_start_reg[63:32];
          `CPG_FE_B_PRESENT: read_value = {{(32 - TW) {1'b0}}, bank_present_reg};
          `CPG_FE_B_MISSING: read_value = {{(32 - TW) {1'b0}}, bank_missing_reg};
          `CPG_FE_B_SUM_I: read_value = {{(32 - SW) {bank_sum_i_reg[SW-1]}}, bank_sum_i_reg};
          `CPG_FE_B_SUM_Q: read_value = {{(32 - SW) {bank_sum_q_reg[SW-1]}}, bank_sum_q_reg};
          `CPG_FE_B_SUM_II: read_value = bank_sum_ii_reg;
          `CPG_FE_B_SUM_QQ: read_value = bank_sum_qq_reg;
          `CPG_FE_B_SUM_IQ_LO: read_value = bank_sum_iq_reg[31:0];
          `CPG_FE_B_SUM_IQ_HI: read_value = {32{bank_sum_iq_reg[XW-1]}};
          default: read_hit = 1'b0;
        endcase
      end
    endcase
  end

  always @(posedge clk) begin
    read_data_reg   <= read_hit ? read_value : 32'd0;
    read_mapped_reg <= read_hit;
  end

  assign held        = held_reg;
  assign lost        = lost_reg;
  assign copied      = copied_reg;
  assign read_data   = read_data_reg;
  assign read_mapped = read_mapped_reg;

endmodule
