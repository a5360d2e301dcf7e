// Per-sample datapath of a correlator lane for one channel turn.
//
// The NCOs generate one sample per cycle and the replica and carrier index of each
// sample go into a history 64 deep, so the correlation point trails the generated
// sample by 31 samples and the early taps see replicas up to 31 samples ahead. The
// histories, accumulators, noise LFSR and a dump not yet closed are loaded at the start
// of a turn and saved at its end, so taps and dumps run on across turns. A dump closes
// when the correlation point reaches the code epoch recorded by the code NCO.
`include "cpg_defs.vh"
`include "cpg_corr_defs.vh"

module cpg_corr_lane_dp #(
    parameter L5_BAND  = 0,
    parameter SAMPLE_W = 6
) (
    input clk,
    input rst_n,

    // turn setup, held from load to done
    input                            load,
    input                            go,
    input [         `CPG_CTXB_W-1:0] load_ctx,
    input [         `CPG_FREQ_W-1:0] load_freq,
    input [         `CPG_FREQ_W-1:0] load_rate,
    input [    `CPG_CODE_RATE_W-1:0] load_code_rate,
    input [         `CPG_FREQ_W-1:0] load_freq_o,
    input [         `CPG_FREQ_W-1:0] load_rate_o,
    input [    `CPG_CODE_CORR_W-1:0] load_code_dll,
    input                            gen_enable,
    input                            skip_first,
    input [    `CPG_CORR_TURN_W-1:0] turn_len,
    input                            switch_mid,
    input [     `CPG_BLOCK_LOG2-1:0] switch_offset,
    input [         `CPG_FREQ_W-1:0] switch_freq,
    input [         `CPG_FREQ_W-1:0] switch_rate,
    input [    `CPG_CODE_RATE_W-1:0] switch_code_rate,
    input [         `CPG_CHIP_W-1:0] code_len,
    input [      `CPG_SEC_INDEX_W:0] sec_len,
    input                            boc,
    input [      `CPG_SPACING_W-1:0] spacing1,
    input [      `CPG_SPACING_W-1:0] spacing2,
    input [`CPG_CORR_BLOCK_ID_W-1:0] block,
    input [`CPG_CORR_BLOCK_ID_W-1:0] block_next,
    input                            prev_invalid,
    input                            cur_invalid,
    input                            late_corr,
    input                            seg_late,
    input                            epoch_present,
    input [     `CPG_BLOCK_LOG2-1:0] epoch_offset,
    input [           `CPG_CH_W-1:0] channel,
    input [          `CPG_RUN_W-1:0] run,
    input                            overrun,

    // code window
    input                         chip_prev,
    input                         chip_cur,
    input                         chip_next,
    output                        chip_step,
    input  [`CPG_CODE_WORD_W-1:0] sec_word,

    // samples at the correlation point
    input                 sample_avail,
    input  [SAMPLE_W-1:0] sample_i,
    input  [SAMPLE_W-1:0] sample_q,
    output                sample_pop,

    // dump to the lane FIFO
    output                   dump_valid,
    output [`CPG_DUMP_W-1:0] dump_data,

    // snapshot fields, valid from snap_done to the next load
    output        snap_done,
    output [31:0] snap_period,
    output [15:0] snap_chip,
    output [31:0] snap_frac,
    output [31:0] snap_cycles,
    output [31:0] snap_carrier_frac,
    output [31:0] snap_freq,
    output [31:0] snap_rate,

    // end of turn
    output                   busy,
    output                   done,
    output [`CPG_CTXB_W-1:0] save_ctx,
    output                   sample_underrun
);

  localparam LAG = `CPG_CORR_LAG;
  localparam TW = `CPG_CORR_TURN_W;
  localparam OW = `CPG_BLOCK_LOG2;
  localparam RW = `CPG_REPLICA_W;
  localparam KW = `CPG_CARRIER_INDEX_W;
  localparam AW = `CPG_ACC_W;
  localparam XW = `CPG_WIPE_W;
  localparam PRW = XW + RW;
  localparam NT = `CPG_NUM_TAPS;
  localparam HN = `CPG_CORR_HIST;
  localparam DRAIN = 10;

  // ---------------------------------------------------------------------------
  // Turn sequencing
  // ---------------------------------------------------------------------------
  reg running_reg;
  reg [TW-1:0] gen_count_reg;
  reg [3:0] drain_reg;
  reg done_reg;
  reg [8:1] stage_valid_reg;
  reg [9*TW-1:0] stage_count_reg;

  wire step = running_reg;
  wire last_step = running_reg && (gen_count_reg == turn_len - 1'b1);
  wire advance = step && gen_enable;
  wire switch_now = advance && switch_mid && (gen_count_reg[OW-1:0] == switch_offset - 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg     <= 1'b0;
      drain_reg       <= 4'd0;
      done_reg        <= 1'b0;
      stage_valid_reg <= 8'd0;
    end else begin
      done_reg <= 1'b0;
      if (go) begin
        running_reg <= 1'b1;
      end else if (last_step) begin
        running_reg <= 1'b0;
        drain_reg   <= DRAIN;
      end else if (drain_reg != 4'd0) begin
        drain_reg <= drain_reg - 1'b1;
        done_reg  <= (drain_reg == 4'd1);
      end
      stage_valid_reg <= {stage_valid_reg[7:1], step};
    end
  end

  always @(posedge clk) begin
    if (load) begin
      gen_count_reg <= {TW{1'b0}};
    end else if (step) begin
      gen_count_reg <= gen_count_reg + 1'b1;
    end
    stage_count_reg <= {stage_count_reg[8*TW-1:0], gen_count_reg};
  end

  // ---------------------------------------------------------------------------
  // NCOs and replica
  // ---------------------------------------------------------------------------
  wire [`CPG_CARRIER_INDEX_W-1:0] carrier_index;
  wire [        `CPG_PHASE_W-1:0] nco_phase;
  wire [         `CPG_FREQ_W-1:0] nco_freq;
  wire [    `CPG_CODE_FRAC_W-1:0] code_frac;
  wire [    `CPG_CODE_RATE_W-1:0] code_rate;
  wire [         `CPG_CHIP_W-1:0] code_chip_unused;
  wire                            code_epoch;
  wire [       `CPG_PERIOD_W-1:0] epoch_period;
  // the secondary word of the running period was fetched at the start of the turn
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    `CPG_SEC_INDEX_W-1:0] epoch_sec;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    `CPG_CODE_FRAC_W-1:0] state_frac;
  wire [         `CPG_CHIP_W-1:0] state_chip;
  wire [       `CPG_PERIOD_W-1:0] state_period;
  wire [    `CPG_SEC_INDEX_W-1:0] state_sec;
  wire [    `CPG_CODE_RATE_W-1:0] state_rate;
  wire [                  RW-1:0] replica;

  cpg_gen_carrier_nco u_carrier (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (load),
      .load_phase  (load_ctx[`CPG_CTXB_PHASE]),
      .load_freq   (load_freq),
      .load_rate   (load_rate),
      .advance     (advance),
      .switch_valid(switch_now),
      .switch_freq (switch_freq),
      .switch_rate (switch_rate),
      .index       (carrier_index),
      .phase       (nco_phase),
      .freq        (nco_freq)
  );

  cpg_gen_code_nco u_code (
      .clk         (clk),
      .rst_n       (rst_n),
      .code_len    (code_len),
      .sec_len     (sec_len),
      .load        (load),
      .load_frac   (load_ctx[`CPG_CTXB_CODE_FRAC]),
      .load_chip   (load_ctx[`CPG_CTXB_CODE_CHIP]),
      .load_period (load_ctx[`CPG_CTXB_CODE_PERIOD]),
      .load_sec    (load_ctx[`CPG_CTXB_SEC_INDEX]),
      .load_rate   (load_code_rate),
      .advance     (advance),
      .switch_valid(switch_now),
      .switch_rate (switch_code_rate),
      .frac        (code_frac),
      .rate        (code_rate),
      .chip        (code_chip_unused),
      .chip_step   (chip_step),
      .epoch       (code_epoch),
      .epoch_period(epoch_period),
      .epoch_sec   (epoch_sec),
      .state_frac  (state_frac),
      .state_chip  (state_chip),
      .state_period(state_period),
      .state_sec   (state_sec),
      .state_rate  (state_rate)
  );

  cpg_gen_replica #(
      .L5_BAND(L5_BAND)
  ) u_replica (
      .clk      (clk),
      .boc      (boc),
      .frac     (code_frac),
      .rate     (code_rate),
      .chip_prev(chip_prev),
      .chip_cur (chip_cur),
      .chip_next(chip_next),
      .replica  (replica)
  );

  // carrier index from one cycle after slice 0 to the replica's stage
  reg [KW-1:0] index2_reg;
  reg [KW-1:0] index3_reg;
  reg [KW-1:0] index4_reg;

  always @(posedge clk) begin
    index2_reg <= carrier_index;
    index3_reg <= index2_reg;
    index4_reg <= index3_reg;
  end

  // ---------------------------------------------------------------------------
  // Offset part of the carrier frequency
  // ---------------------------------------------------------------------------
  // F_o steps by R_o >>> 8 in two skewed 32-bit slices, like the carrier NCO. R_o
  // and G_dll only change at a block start, so they hold for the turn.
  localparam FW = `CPG_FREQ_W;
  localparam FSW = FW / 2;

  reg [FSW-1:0] freq_o_low_reg;
  reg [FSW-1:0] freq_o_high_reg;
  reg [FSW-1:0] freq_o_low_d1_reg;
  reg freq_o_carry_reg;
  reg freq_o_advance1_reg;
  reg [FW-1:0] rate_o_reg;
  reg [`CPG_CODE_CORR_W-1:0] code_dll_reg;

  wire [FW-1:0] rate_o_step = {
    {`CPG_RATE_SHIFT{rate_o_reg[FW-1]}}, rate_o_reg[FW-1:`CPG_RATE_SHIFT]
  };
  wire [FSW:0] freq_o_low_sum = {1'b0, freq_o_low_reg} + {1'b0, rate_o_step[FSW-1:0]};
  wire [             FSW-1:0] freq_o_high_sum = freq_o_high_reg + rate_o_step[FW-1:FSW] +
      {{(FSW - 1) {1'b0}}, freq_o_carry_reg};
  // F_o of the sample the code NCO flags as an epoch in this cycle
  wire [FW-1:0] epoch_freq_o = {freq_o_high_reg, freq_o_low_d1_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      freq_o_advance1_reg <= 1'b0;
    end else begin
      freq_o_advance1_reg <= advance & ~load;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      freq_o_low_reg   <= load_freq_o[FSW-1:0];
      freq_o_high_reg  <= load_freq_o[FW-1:FSW];
      freq_o_carry_reg <= 1'b0;
      rate_o_reg       <= load_rate_o;
      code_dll_reg     <= load_code_dll;
    end else begin
      if (advance) begin
        freq_o_low_reg   <= freq_o_low_sum[FSW-1:0];
        freq_o_carry_reg <= freq_o_low_sum[FSW];
      end
      if (freq_o_advance1_reg) begin
        freq_o_high_reg <= freq_o_high_sum;
      end
    end
    freq_o_low_d1_reg <= freq_o_low_reg;
  end

  // ---------------------------------------------------------------------------
  // Replica and carrier history
  // ---------------------------------------------------------------------------
  reg [RW-1:0] rhist_reg[0:HN-1];
  reg [KW-1:0] khist_reg[0:LAG];
  wire [RW-1:0] replica_in = gen_enable ? replica : {RW{1'b0}};

  integer entry;

  always @(posedge clk) begin
    if (load) begin
      for (entry = 0; entry < HN; entry = entry + 1) begin
        if (entry < `CPG_CORR_HIST_SAVE) begin
          rhist_reg[entry] <= load_ctx[`CPG_CTXB_RHIST_LSB+entry*RW+:RW];
        end else begin
          rhist_reg[entry] <= {RW{1'b0}};
        end
      end
      for (entry = 0; entry < LAG; entry = entry + 1) begin
        khist_reg[entry] <= load_ctx[`CPG_CTXB_KHIST_LSB+entry*KW+:KW];
      end
      khist_reg[LAG] <= {KW{1'b0}};
    end else if (stage_valid_reg[4]) begin
      rhist_reg[0] <= replica_in;
      for (entry = 1; entry < HN; entry = entry + 1) begin
        rhist_reg[entry] <= rhist_reg[entry-1];
      end
      khist_reg[0] <= index4_reg;
      for (entry = 1; entry <= LAG; entry = entry + 1) begin
        khist_reg[entry] <= khist_reg[entry-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Correlation point: taps, noise and sample
  // ---------------------------------------------------------------------------
  reg  [`CPG_PN_W-1:0] pn_reg;
  wire [       TW-1:0] point5 = stage_count_reg[4*TW+:TW];
  wire                 active5 = stage_valid_reg[5] && !(skip_first && point5 < LAG);
  wire [          5:0] early2 = LAG - {1'b0, spacing2};
  wire [          5:0] early1 = LAG - {1'b0, spacing1};
  wire [          5:0] late1 = LAG + {1'b0, spacing1};
  wire [          5:0] late2 = LAG + {1'b0, spacing2};
  wire [       RW-1:0] noise = pn_reg[`CPG_PN_W-1] ? 7'h60 : 7'h20;

  reg  [    NT*RW-1:0] taps6_reg;
  reg  [ SAMPLE_W-1:0] sample_i6_reg;
  reg  [ SAMPLE_W-1:0] sample_q6_reg;
  reg  [       KW-1:0] index6_reg;
  reg                  active6_reg;

  always @(posedge clk) begin
    if (load) begin
      pn_reg <= load_ctx[`CPG_CTXB_PN];
    end else if (active5) begin
      pn_reg <= {pn_reg[`CPG_PN_W-2:0], pn_reg[`CPG_PN_W-1] ^ pn_reg[`CPG_PN_W-6]};
    end
    taps6_reg <= {
      noise,
      rhist_reg[late2],
      rhist_reg[late1],
      rhist_reg[LAG],
      rhist_reg[early1],
      rhist_reg[early2]
    };
    index6_reg <= khist_reg[LAG];
    sample_i6_reg <= sample_i;
    sample_q6_reg <= sample_q;
    active6_reg <= active5;
  end

  assign sample_pop      = stage_valid_reg[5];
  assign sample_underrun = stage_valid_reg[5] && !sample_avail;

  // ---------------------------------------------------------------------------
  // Wipe-off and tap products
  // ---------------------------------------------------------------------------
  wire [   XW-1:0] wiped_i;
  wire [   XW-1:0] wiped_q;
  reg  [NT*RW-1:0] taps7_reg;
  reg  [NT*RW-1:0] taps8_reg;
  reg              active7_reg;
  reg              active8_reg;

  cpg_corr_wipe #(
      .SAMPLE_W(SAMPLE_W)
  ) u_wipe (
      .clk     (clk),
      .index   (index6_reg),
      .sample_i(sample_i6_reg),
      .sample_q(sample_q6_reg),
      .wiped_i (wiped_i),
      .wiped_q (wiped_q)
  );

  always @(posedge clk) begin
    taps7_reg   <= taps6_reg;
    taps8_reg   <= taps7_reg;
    active7_reg <= active6_reg;
    active8_reg <= active7_reg;
  end

  reg [2*NT*PRW-1:0] products9_reg;
  reg                active9_reg;

  genvar tap;
  generate
    for (tap = 0; tap < NT; tap = tap + 1) begin : g_product
      wire signed [ RW-1:0] tap_value = taps8_reg[tap*RW+:RW];
      wire signed [PRW-1:0] product_i = $signed(wiped_i) * tap_value;
      wire signed [PRW-1:0] product_q = $signed(wiped_q) * tap_value;
      always @(posedge clk) begin
        products9_reg[2*tap*PRW+:PRW]     <= active8_reg ? product_i : {PRW{1'b0}};
        products9_reg[(2*tap+1)*PRW+:PRW] <= active8_reg ? product_q : {PRW{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    active9_reg <= active8_reg;
  end

  // ---------------------------------------------------------------------------
  // Pending dump from the code epoch
  // ---------------------------------------------------------------------------
  reg pend_valid_reg;
  reg [TW-1:0] pend_turn_reg;
  reg [`CPG_INDEX_W-1:0] pend_index_reg;
  reg [`CPG_PERIOD_W-1:0] pend_period_reg;
  reg pend_sec_reg;
  reg [FW-1:0] pend_freq_o_reg;
  reg [FW-1:0] pend_rate_o_reg;
  reg [`CPG_CODE_CORR_W-1:0] pend_code_dll_reg;

  wire [TW-1:0] epoch_count = stage_count_reg[1*TW+:TW];
  wire epoch_wraps = (epoch_count[OW-1:0] == {OW{1'b1}});
  wire [         `CPG_INDEX_W-1:0] epoch_index = epoch_wraps ? {block_next, {OW{1'b0}}} :
      {block, epoch_count[OW-1:0] + 1'b1};
  wire epoch_sec_chip = (sec_len != {(`CPG_SEC_INDEX_W + 1) {1'b0}}) && sec_word[epoch_sec[5:0]];
  wire [TW-1:0] point9 = stage_count_reg[8*TW+:TW];
  // A saved dump whose close is LAG samples into the turn has its epoch on the block's
  // first sample. Its offset part is the state after this block's correction or START,
  // which the turn before could not know, so it is taken from the plan at the load.
  wire load_pend_at_start = (load_ctx[`CPG_CTXB_PEND_TURN] == LAG);
  // The close is decided a stage early, because it steers every accumulator. The
  // dump record cannot change in between, as epochs are far more than a stage apart.
  reg close9_reg;
  wire close9 = close9_reg;

  always @(posedge clk) begin
    if (!rst_n || load) begin
      close9_reg <= 1'b0;
    end else begin
      close9_reg <= stage_valid_reg[8] && pend_valid_reg &&
          (stage_count_reg[7*TW+:TW] == pend_turn_reg) && !close9_reg;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      pend_valid_reg  <= load_ctx[`CPG_CTXB_PEND_VALID];
      pend_turn_reg   <= {{(TW - `CPG_CTXB_PEND_TURN_W) {1'b0}}, load_ctx[`CPG_CTXB_PEND_TURN]};
      pend_index_reg  <= load_ctx[`CPG_CTXB_PEND_INDEX];
      pend_period_reg <= load_ctx[`CPG_CTXB_PEND_PERIOD];
      pend_sec_reg    <= load_ctx[`CPG_CTXB_PEND_SEC];
    end else if (code_epoch) begin
      pend_valid_reg  <= 1'b1;
      pend_turn_reg   <= epoch_count + LAG + 1;
      pend_index_reg  <= epoch_index;
      pend_period_reg <= epoch_period;
      pend_sec_reg    <= epoch_sec_chip;
    end else if (close9) begin
      pend_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      if (load_pend_at_start) begin
        pend_freq_o_reg   <= load_freq_o;
        pend_rate_o_reg   <= load_rate_o;
        pend_code_dll_reg <= load_code_dll;
      end else begin
        pend_freq_o_reg   <= load_ctx[`CPG_CTXB_PEND_FREQ_O];
        pend_rate_o_reg   <= load_ctx[`CPG_CTXB_PEND_RATE_O];
        pend_code_dll_reg <= load_ctx[`CPG_CTXB_PEND_CODE_DLL];
      end
    end else if (code_epoch) begin
      pend_freq_o_reg   <= epoch_freq_o;
      pend_rate_o_reg   <= rate_o_reg;
      pend_code_dll_reg <= code_dll_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulators, flags and dump
  // ---------------------------------------------------------------------------
  wire [2*NT*AW-1:0] acc_reg;
  reg                flag_invalid_reg;
  reg                flag_overrun_reg;
  reg                flag_late_corr_reg;
  reg                flag_seg_late_reg;
  reg                flag_partial_reg;

  wire               point_prev = (point9 < LAG);
  wire               point_first = (point9 == LAG);
  wire               point_invalid = (point_prev ? prev_invalid : cur_invalid) || overrun;
  wire               point_late_corr = point_first && late_corr;
  wire               point_seg_late = point_first && seg_late;

  // Each accumulator adds its low half in stage 9 and its high half, with the
  // registered carry, in stage 10, so no add is wider than 18 bits.
  localparam HW = AW / 2;

  reg close10_reg;
  reg active10_reg;

  always @(posedge clk) begin
    if (!rst_n || load) begin
      close10_reg  <= 1'b0;
      active10_reg <= 1'b0;
    end else begin
      close10_reg  <= close9;
      active10_reg <= active9_reg;
    end
  end

  genvar sum;
  generate
    for (sum = 0; sum < 2 * NT; sum = sum + 1) begin : g_acc
      wire [AW-1:0] addend = {
        {(AW - PRW) {products9_reg[sum*PRW+PRW-1]}}, products9_reg[sum*PRW+:PRW]
      };
      reg [HW-1:0] low_reg;
      reg [HW-1:0] high_reg;
      reg [HW-1:0] addend_high_reg;
      reg carry_reg;
      wire [HW:0] low_sum = {1'b0, close9 ? {HW{1'b0}} : low_reg} + {1'b0, addend[HW-1:0]};
      wire [HW-1:0] high_sum = (close10_reg ? {HW{1'b0}} : high_reg) + addend_high_reg +
          {{(HW - 1) {1'b0}}, carry_reg};

      always @(posedge clk) begin
        if (load) begin
          low_reg   <= load_ctx[`CPG_CTXB_ACC_LSB+sum*AW+:HW];
          carry_reg <= 1'b0;
        end else if (active9_reg) begin
          low_reg   <= low_sum[HW-1:0];
          carry_reg <= low_sum[HW];
        end else begin
          carry_reg <= 1'b0;
        end
        addend_high_reg <= addend[AW-1:HW];
        if (load) begin
          high_reg <= load_ctx[`CPG_CTXB_ACC_LSB+sum*AW+HW+:HW];
        end else if (active10_reg) begin
          high_reg <= high_sum;
        end
      end

      assign acc_reg[sum*AW+:AW] = {high_reg, low_reg};
    end
  endgenerate

  always @(posedge clk) begin
    if (load) begin
      flag_invalid_reg   <= load_ctx[`CPG_CTXB_FLAG_INVALID];
      flag_overrun_reg   <= load_ctx[`CPG_CTXB_FLAG_OVERRUN];
      flag_late_corr_reg <= load_ctx[`CPG_CTXB_FLAG_LATE_CORR];
      flag_seg_late_reg  <= load_ctx[`CPG_CTXB_FLAG_SEG_LATE];
      flag_partial_reg   <= load_ctx[`CPG_CTXB_FLAG_PARTIAL];
    end else if (close9) begin
      flag_invalid_reg   <= point_invalid;
      flag_overrun_reg   <= overrun;
      flag_late_corr_reg <= point_late_corr;
      flag_seg_late_reg  <= point_seg_late;
      flag_partial_reg   <= 1'b0;
    end else if (active9_reg) begin
      flag_invalid_reg   <= flag_invalid_reg | point_invalid;
      flag_overrun_reg   <= flag_overrun_reg | overrun;
      flag_late_corr_reg <= flag_late_corr_reg | point_late_corr;
      flag_seg_late_reg  <= flag_seg_late_reg | point_seg_late;
    end
  end

  // Dump: capture at the epoch, then apply the secondary chip
  localparam OFFSET_W = 2 * FW + `CPG_CODE_CORR_W;
  localparam INFO_W = `CPG_DUMP_W - `CPG_DUMP_ACC_W - OFFSET_W;

  reg                              capture_valid_reg;
  reg [               2*NT*AW-1:0] capture_acc_reg;
  reg [                INFO_W-1:0] capture_info_reg;
  reg                              capture_sec_reg;
  reg                              dump_valid_reg;
  reg [`CPG_DUMP_ACC_W+INFO_W-1:0] dump_data_reg;
  reg [                      17:0] dump_flags;
  reg [           `CPG_DUMP_W-1:0] dump_word;

  always @(*) begin
    dump_flags                       = 18'd0;
    dump_flags[`CPG_DFLAG_INVALID]   = flag_invalid_reg;
    dump_flags[`CPG_DFLAG_PARTIAL]   = flag_partial_reg;
    dump_flags[`CPG_DFLAG_OVERRUN]   = flag_overrun_reg;
    dump_flags[`CPG_DFLAG_LATE_CORR] = flag_late_corr_reg;
    dump_flags[`CPG_DFLAG_SEG_LATE]  = flag_seg_late_reg;
    dump_flags[`CPG_DFLAG_SEC_CHIP]  = pend_sec_reg;
    dump_flags[`CPG_DFLAG_BAND]      = (L5_BAND != 0);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      capture_valid_reg <= 1'b0;
      dump_valid_reg    <= 1'b0;
    end else begin
      capture_valid_reg <= close10_reg;
      dump_valid_reg    <= capture_valid_reg;
    end
  end

  // the low halves are complete at the close, the high halves one cycle later
  integer half;

  always @(posedge clk) begin
    for (half = 0; half < 2 * NT; half = half + 1) begin
      if (close9) begin
        capture_acc_reg[half*AW+:HW] <= acc_reg[half*AW+:HW];
      end
      if (close10_reg) begin
        capture_acc_reg[half*AW+HW+:HW] <= acc_reg[half*AW+HW+:HW];
      end
    end
    if (close9) begin
      capture_sec_reg <= pend_sec_reg;
      capture_info_reg <= {
        dump_flags,
        pend_index_reg[OW+`CPG_BLOCK_W-1:OW],
        pend_index_reg,
        pend_period_reg,
        run,
        channel
      };
    end
  end

  generate
    for (sum = 0; sum < 2 * NT; sum = sum + 1) begin : g_dump
      always @(posedge clk) begin
        dump_data_reg[sum*AW+:AW] <= capture_sec_reg ? (~capture_acc_reg[sum*AW+:AW] + 1'b1) :
            capture_acc_reg[sum*AW+:AW];
      end
    end
  endgenerate

  always @(posedge clk) begin
    dump_data_reg[`CPG_DUMP_ACC_W+INFO_W-1:`CPG_DUMP_ACC_W] <= capture_info_reg;
  end

  // The offset part goes to the FIFO straight from the pending record, which holds
  // until the next code epoch or load, both far beyond the push, so it needs no copy.
  always @(*) begin
    dump_word                             = {`CPG_DUMP_W{1'b0}};
    dump_word[`CPG_DUMP_ACC_W+INFO_W-1:0] = dump_data_reg;
    dump_word[`CPG_DUMP_FREQ_O]           = pend_freq_o_reg;
    dump_word[`CPG_DUMP_RATE_O]           = pend_rate_o_reg;
    dump_word[`CPG_DUMP_CODE_DLL]         = pend_code_dll_reg;
  end

  assign dump_valid = dump_valid_reg;
  assign dump_data  = dump_word;

  // ---------------------------------------------------------------------------
  // Measurement snapshot
  // ---------------------------------------------------------------------------
  wire snap_capture = stage_valid_reg[2] && gen_enable && epoch_present &&
      (epoch_count[OW-1:0] == epoch_offset) && !epoch_count[TW-1];

  cpg_corr_snap #(
      .L5_BAND(L5_BAND)
  ) u_snap (
      .clk             (clk),
      .rst_n           (rst_n),
      .capture         (snap_capture),
      .code_len        (code_len),
      .phase           (nco_phase),
      .freq            (nco_freq),
      .code_frac       (state_frac),
      .code_chip       (state_chip),
      .code_period     (state_period),
      .code_rate       (state_rate),
      .done            (snap_done),
      .period_out      (snap_period),
      .chip_out        (snap_chip),
      .frac_out        (snap_frac),
      .cycles_out      (snap_cycles),
      .carrier_frac_out(snap_carrier_frac),
      .freq_out        (snap_freq),
      .rate_out        (snap_rate)
  );

  // ---------------------------------------------------------------------------
  // Saved context
  // ---------------------------------------------------------------------------
  // The integer cycles come out of a subtract, and the context RAM wants its data
  // early, so they are registered; they settle well before the end of the drain.
  reg [`CPG_PHASE_W-65:0] phase_save_reg;

  always @(posedge clk) begin
    phase_save_reg <= nco_phase[`CPG_PHASE_W-1:64];
  end

  reg [`CPG_CTXB_W-1:0] save_bits;
  // an open dump closes early in the next turn, so its count fits the saved field
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TW-1:0] pend_turn_left = pend_turn_reg - `CPG_BLOCK_LEN;
  /* verilator lint_on UNUSEDSIGNAL */
  integer i;

  always @(*) begin
    save_bits                        = {`CPG_CTXB_W{1'b0}};
    save_bits[`CPG_CTXB_PHASE]       = {phase_save_reg, nco_phase[63:0]};
    save_bits[`CPG_CTXB_CODE_FRAC]   = state_frac;
    save_bits[`CPG_CTXB_CODE_CHIP]   = state_chip;
    save_bits[`CPG_CTXB_CODE_PERIOD] = state_period;
    save_bits[`CPG_CTXB_SEC_INDEX]   = state_sec;
    save_bits[`CPG_CTXB_PN]          = pn_reg;
    save_bits[`CPG_CTXB_ACC]         = acc_reg;
    for (i = 0; i < `CPG_CORR_HIST_SAVE; i = i + 1) begin
      save_bits[`CPG_CTXB_RHIST_LSB+i*RW+:RW] = rhist_reg[i];
    end
    for (i = 0; i < LAG; i = i + 1) begin
      save_bits[`CPG_CTXB_KHIST_LSB+i*KW+:KW] = khist_reg[i];
    end
    save_bits[`CPG_CTXB_PEND_VALID]     = pend_valid_reg;
    save_bits[`CPG_CTXB_PEND_TURN]      = pend_turn_left[`CPG_CTXB_PEND_TURN_W-1:0];
    save_bits[`CPG_CTXB_PEND_INDEX]     = pend_index_reg;
    save_bits[`CPG_CTXB_PEND_PERIOD]    = pend_period_reg;
    save_bits[`CPG_CTXB_PEND_SEC]       = pend_sec_reg;
    save_bits[`CPG_CTXB_FLAG_INVALID]   = flag_invalid_reg;
    save_bits[`CPG_CTXB_FLAG_OVERRUN]   = flag_overrun_reg;
    save_bits[`CPG_CTXB_FLAG_LATE_CORR] = flag_late_corr_reg;
    save_bits[`CPG_CTXB_FLAG_SEG_LATE]  = flag_seg_late_reg;
    save_bits[`CPG_CTXB_FLAG_PARTIAL]   = flag_partial_reg;
    save_bits[`CPG_CTXB_PEND_FREQ_O]    = pend_freq_o_reg;
    save_bits[`CPG_CTXB_PEND_RATE_O]    = pend_rate_o_reg;
    save_bits[`CPG_CTXB_PEND_CODE_DLL]  = pend_code_dll_reg;
  end

  assign save_ctx = save_bits;
  assign busy     = running_reg || (drain_reg != 4'd0);
  assign done     = done_reg;

endmodule
