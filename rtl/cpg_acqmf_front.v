// Front end of a search slot: sample intake, wipe-off, decimation, buffers.
//
// From the first sample of block S every tracking sample of the band is wiped
// with the engine's carrier index, D of them are summed and the sum is
// requantized to 4 bits. Pairs of decimated samples go into a buffer of two
// milliseconds and the replica bits into a ring of 64-bit words. A millisecond
// is offered to the matched filter once both its samples and its replica are
// in, and its sample bank is free again when the filter is done with it.
`include "cpg_defs.vh"
`include "cpg_acq_defs.vh"

module cpg_acqmf_front #(
    parameter L5_SLOT     = 0,
    parameter SAMP_COPIES = 1
) (
    input clk,
    input rst_n,

    // search
    input        band_l5,
    input [ 3:0] fe_shift,
    input [63:0] start_index,
    input [31:0] total_samples,
    input        clear,
    input        waiting,
    input        sampling,
    input        finishing,
    input        stopping,

    // band stream
    input        stream_valid,
    input [63:0] stream_index,
    input [ 5:0] stream_i,
    input [ 5:0] stream_q,
    input        stream_ok,

    // carrier indices and replica bits of the engine
    input        car_valid,
    input  [5:0] car_index,
    output       car_pop,
    input        rep_bit_valid,
    input        rep_bit,

    // intake status
    output first_sample,
    output sample_error,
    output carrier_late,
    output buffer_error,
    output all_taken,

    // matched filter
    output                      ms_ready,
    input                       ms_done,
    input                       samp_rd_en,
    input  [SAMP_COPIES*15-1:0] samp_rd_addr,
    output [              15:0] samp_rd_data,
    input                       rep_rd_en,
    input  [               9:0] rep_rd_addr,
    output [              63:0] rep_rd_data
);

  localparam SAMP_DEPTH = L5_SLOT ? 2 * `CPG_AL5_MS_PAIRS : 2 * `CPG_AL1_MS_PAIRS;
  localparam SAMP_AW = L5_SLOT ? 15 : 11;
  localparam REP_DEPTH = L5_SLOT ? `CPG_AREP_WORDS_LARGE : `CPG_AREP_WORDS_SMALL;
  localparam REP_AW = L5_SLOT ? 10 : 7;

  reg ms_free_bank_reg;

  // ---------------------------------------------------------------------------
  // front end: accept, wipe, decimate, requantize, pack
  // ---------------------------------------------------------------------------
  reg [63:0] expect_reg;
  reg [31:0] taken_reg;
  reg [1:0] take_pipe_reg;
  reg [3:0] decim_reg;
  reg [16:0] sum_i_reg;
  reg [16:0] sum_q_reg;
  reg dec_valid_reg;
  reg [16:0] dec_i_reg;
  reg [16:0] dec_q_reg;
  reg [3:0] code_i_reg;
  reg [3:0] code_q_reg;
  reg code_valid_reg;
  reg pair_half_reg;
  reg [7:0] pair_low_reg;
  reg [14:0] pair_index_reg;
  reg bank_reg;
  reg [1:0] bank_busy_reg;
  reg samp_we_reg;
  reg [SAMP_AW-1:0] samp_wa_reg;
  reg [15:0] samp_wd_reg;
  reg samp_ms_reg;
  reg [12:0] samp_ms_count_reg;

  wire in_sample = sampling;
  assign first_sample = waiting && stream_valid && (stream_index == start_index) && stream_ok &&
      car_valid;
  wire sample_in = (in_sample && stream_valid && (taken_reg != total_samples)) || first_sample;
  wire sample_bad = sample_in && (!stream_ok || (in_sample && (stream_index != expect_reg)) ||
      !car_valid);
  assign car_pop = sample_in && car_valid;

  wire [12:0] wiped_i;
  wire [12:0] wiped_q;

  cpg_corr_wipe #(
      .SAMPLE_W(6)
  ) u_wipe (
      .clk     (clk),
      .index   (car_index),
      .sample_i(stream_i),
      .sample_q(stream_q),
      .wiped_i (wiped_i),
      .wiped_q (wiped_q)
  );

  wire [ 3:0] last_decim = band_l5 ? (`CPG_AL5_DECIM - 1) : (`CPG_AL1_DECIM - 1);
  wire [14:0] last_pair = band_l5 ? (`CPG_AL5_MS_PAIRS - 1) : (`CPG_AL1_MS_PAIRS - 1);
  wire [16:0] wiped_i_wide = {{4{wiped_i[12]}}, wiped_i};
  wire [16:0] wiped_q_wide = {{4{wiped_q[12]}}, wiped_q};
  wire [16:0] total_i = sum_i_reg + wiped_i_wide;
  wire [16:0] total_q = sum_q_reg + wiped_q_wide;
  wire [16:0] shifted_i = $signed(dec_i_reg) >>> fe_shift;
  wire [16:0] shifted_q = $signed(dec_q_reg) >>> fe_shift;

  function [3:0] clamp4;
    input [16:0] value;
    begin
      if (!value[16] && (value[15:3] != 13'd0)) begin
        clamp4 = 4'd7;
      end else if (value[16] && (value[15:3] != 13'h1fff)) begin
        clamp4 = 4'd8;
      end else begin
        clamp4 = value[3:0];
      end
    end
  endfunction

  wire samp_base_high = bank_reg;
  wire [14:0] bank_base = samp_base_high ? (band_l5 ? `CPG_AL5_MS_PAIRS : `CPG_AL1_MS_PAIRS) :
      15'd0;
  wire [14:0] samp_address = bank_base + pair_index_reg;
  wire bank_clash = code_valid_reg && pair_half_reg && (pair_index_reg == 15'd0) &&
      bank_busy_reg[bank_reg];

  always @(posedge clk) begin
    if (!rst_n || !(in_sample || first_sample)) begin
      take_pipe_reg  <= 2'd0;
      dec_valid_reg  <= 1'b0;
      code_valid_reg <= 1'b0;
      samp_we_reg    <= 1'b0;
      samp_ms_reg    <= 1'b0;
      decim_reg      <= 4'd0;
      pair_half_reg  <= 1'b0;
      pair_index_reg <= 15'd0;
      bank_reg       <= 1'b0;
      taken_reg      <= 32'd0;
      expect_reg     <= start_index;
      sum_i_reg      <= 17'd0;
      sum_q_reg      <= 17'd0;
    end else begin
      take_pipe_reg <= {take_pipe_reg[0], sample_in && !sample_bad};
      if (sample_in) begin
        taken_reg  <= taken_reg + 1'b1;
        expect_reg <= expect_reg + 1'b1;
      end

      // decimation sums
      dec_valid_reg <= 1'b0;
      if (take_pipe_reg[1]) begin
        if (decim_reg == last_decim) begin
          decim_reg     <= 4'd0;
          sum_i_reg     <= 17'd0;
          sum_q_reg     <= 17'd0;
          dec_valid_reg <= 1'b1;
          dec_i_reg     <= total_i;
          dec_q_reg     <= total_q;
        end else begin
          decim_reg <= decim_reg + 1'b1;
          sum_i_reg <= total_i;
          sum_q_reg <= total_q;
        end
      end

      // requantization
      code_valid_reg <= dec_valid_reg;
      code_i_reg     <= clamp4(shifted_i);
      code_q_reg     <= clamp4(shifted_q);

      // pairs into the sample buffer
      samp_we_reg    <= 1'b0;
      samp_ms_reg    <= 1'b0;
      if (code_valid_reg) begin
        pair_half_reg <= ~pair_half_reg;
        if (!pair_half_reg) begin
          pair_low_reg <= {code_q_reg, code_i_reg};
        end else begin
          samp_we_reg <= 1'b1;
          samp_wa_reg <= samp_address[SAMP_AW-1:0];
          samp_wd_reg <= {code_q_reg, code_i_reg, pair_low_reg};
          if (pair_index_reg == last_pair) begin
            pair_index_reg <= 15'd0;
            bank_reg       <= ~bank_reg;
            samp_ms_reg    <= 1'b1;
          end else begin
            pair_index_reg <= pair_index_reg + 1'b1;
          end
        end
      end
    end
  end

  // banks are busy from their millisecond's end until the matched filter frees them
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      bank_busy_reg     <= 2'd0;
      samp_ms_count_reg <= 13'd0;
    end else begin
      if (samp_ms_reg) begin
        samp_ms_count_reg <= samp_ms_count_reg + 1'b1;
      end
      if (samp_ms_reg) begin
        bank_busy_reg[~bank_reg] <= 1'b1;
      end
      if (ms_done) begin
        bank_busy_reg[ms_free_bank_reg] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      ms_free_bank_reg <= 1'b0;
    end else if (ms_done) begin
      ms_free_bank_reg <= ~ms_free_bank_reg;
    end
  end

  wire [15:0] samp_rd_data_raw;
  wire [SAMP_COPIES*SAMP_AW-1:0] samp_rd_words;

  genvar copy;
  generate
    for (copy = 0; copy < SAMP_COPIES; copy = copy + 1) begin : g_samp_copy
      assign samp_rd_words[copy*SAMP_AW+:SAMP_AW] = samp_rd_addr[copy*15+:SAMP_AW];
    end
  endgenerate

  cpg_ram_1r1w #(
      .WIDTH    (16),
      .DEPTH    (SAMP_DEPTH),
      .ADDR_W   (SAMP_AW),
      .RD_COPIES(SAMP_COPIES)
  ) u_samples (
      .clk    (clk),
      .wr_en  (samp_we_reg),
      .wr_addr(samp_wa_reg),
      .wr_data(samp_wd_reg),
      .rd_en  (samp_rd_en),
      .rd_addr(samp_rd_words),
      .rd_data(samp_rd_data_raw)
  );

  assign samp_rd_data = samp_rd_data_raw;

  // ---------------------------------------------------------------------------
  // replica ring
  // ---------------------------------------------------------------------------
  reg [63:0] rep_word_reg;
  reg [29:0] rep_index_reg;
  reg [14:0] rep_in_ms_reg;
  reg rep_we_reg;
  reg [REP_AW-1:0] rep_wa_reg;
  reg [63:0] rep_wd_reg;
  reg rep_ms_reg;
  reg [12:0] rep_ms_count_reg;
  reg [12:0] handed_reg;

  wire [14:0] last_rep = band_l5 ? (`CPG_AL5_MS_PAIRS * 2 - 1) : (`CPG_AL1_MS_PAIRS * 2 - 1);
  wire [63:0] rep_word_next = rep_word_reg | ({63'd0, rep_bit} << rep_index_reg[5:0]);

  always @(posedge clk) begin
    if (!rst_n || clear || stopping) begin
      rep_index_reg    <= 30'd0;
      rep_in_ms_reg    <= 15'd0;
      rep_word_reg     <= 64'd0;
      rep_we_reg       <= 1'b0;
      rep_ms_reg       <= 1'b0;
      rep_ms_count_reg <= 13'd0;
    end else begin
      rep_we_reg <= 1'b0;
      rep_ms_reg <= 1'b0;
      if (rep_ms_reg) begin
        rep_ms_count_reg <= rep_ms_count_reg + 1'b1;
      end
      if (rep_bit_valid) begin
        rep_index_reg <= rep_index_reg + 1'b1;
        rep_word_reg  <= (rep_index_reg[5:0] == 6'd63) ? 64'd0 : rep_word_next;
        rep_in_ms_reg <= (rep_in_ms_reg == last_rep) ? 15'd0 : rep_in_ms_reg + 1'b1;
        if ((rep_index_reg[5:0] == 6'd63) || (rep_in_ms_reg == last_rep)) begin
          rep_we_reg <= 1'b1;
          rep_wa_reg <= rep_index_reg[REP_AW+5:6];
          rep_wd_reg <= rep_word_next;
        end
        rep_ms_reg <= (rep_in_ms_reg == last_rep);
      end
    end
  end

  cpg_ram_1r1w #(
      .WIDTH (64),
      .DEPTH (REP_DEPTH),
      .ADDR_W(REP_AW)
  ) u_replica (
      .clk    (clk),
      .wr_en  (rep_we_reg),
      .wr_addr(rep_wa_reg),
      .wr_data(rep_wd_reg),
      .rd_en  (rep_rd_en),
      .rd_addr(rep_rd_addr[REP_AW-1:0]),
      .rd_data(rep_rd_data)
  );

  // a millisecond goes to the matched filter when its samples and replica are in
  wire [12:0] ms_complete = (samp_ms_count_reg < rep_ms_count_reg) ? samp_ms_count_reg :
      rep_ms_count_reg;
  reg ms_ready_reg;

  always @(posedge clk) begin
    if (!rst_n || !(sampling || finishing)) begin
      handed_reg   <= 13'd0;
      ms_ready_reg <= 1'b0;
    end else begin
      ms_ready_reg <= 1'b0;
      if ((ms_complete != handed_reg) && !ms_ready_reg) begin
        handed_reg   <= handed_reg + 1'b1;
        ms_ready_reg <= 1'b1;
      end
    end
  end

  assign sample_error = in_sample && sample_bad;
  assign carrier_late = in_sample && sample_in && !car_valid;
  assign buffer_error = in_sample && bank_clash;
  assign all_taken = in_sample && (taken_reg == total_samples) && (take_pipe_reg == 2'd0) &&
      !dec_valid_reg && !code_valid_reg && !samp_we_reg && !samp_ms_reg;
  assign ms_ready = ms_ready_reg;

  // A slot that can't search L5 has the small buffers and uses the low address
  // bits only
  // verilator lint_off UNUSEDSIGNAL
  wire unused_bits = ^{samp_rd_addr, rep_rd_addr, samp_address, rep_index_reg[29:REP_AW+6]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
