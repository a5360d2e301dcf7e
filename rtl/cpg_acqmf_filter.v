// Matched filter shared by both search slots: 32 lanes, one pass at a time.
//
// A pass reads one millisecond of a slot's decimated samples, two per cycle,
// and broadcasts them to all lanes. The replica window holds 33 consecutive
// replica values taken from two 64-value words by a shift, so lane l sees the
// replica delayed by 32 n + l samples in pass n. The words of the next pass are
// read into staging registers while the current pass runs, so passes follow
// each other without a gap. At the end of a pass the 32 sums are captured and
// leave one per cycle, scaled and saturated, as partial sums for acqpost.
// The sample read address is kept in SAMP_COPIES equal counters, so that each
// drives only a few macro rows of the sample buffers.
`include "cpg_defs.vh"
`include "cpg_acq_defs.vh"

module cpg_acqmf_filter #(
    parameter SAMP_COPIES = 1
) (
    input clk,
    input rst_n,

    // per slot
    input  [1:0] search_start,
    input  [1:0] ms_ready,
    output [1:0] ms_done,
    input  [1:0] flush,
    output [1:0] busy,
    input  [1:0] search_l5,
    input  [7:0] mf_shift,
    input  [1:0] ps_free,

    // sample buffers, one pair per read, data one cycle later
    output [               1:0] samp_rd_en,
    output [SAMP_COPIES*15-1:0] samp_rd_addr,
    input  [              31:0] samp_rd_data,

    // replica rings, 64 values per word, data one cycle later
    output [  1:0] rep_rd_en,
    output [ 19:0] rep_rd_addr,
    input  [127:0] rep_rd_data,

    // partial sums
    output                   ps_valid,
    output                   ps_slot,
    output [`CPG_AHYP_W-1:0] ps_hyp,
    output [           31:0] ps_data,

    output [63:0] sat_count,
    output [ 1:0] sat_first,
    output [31:0] busy_cycles,
    output [31:0] pass_count
);

  localparam NL = `CPG_AMF_LANES;
  localparam AW = `CPG_AMF_ACC_W;
  localparam BW = 31;

  // ---------------------------------------------------------------------------
  // per-slot work
  // ---------------------------------------------------------------------------
  reg [1:0] pending_reg[0:1];
  reg [1:0] credit_reg[0:1];
  reg [1:0] in_ms_reg;
  reg [3:0] pass_next_reg[0:1];
  reg [29:0] base_reg[0:1];
  reg [1:0] bank_reg;
  reg [1:0] ms_done_reg;
  reg rr_reg;

  // staged (next) pass
  reg next_valid_reg;
  reg next_slot_reg;
  reg [3:0] next_pass_reg;
  reg next_bank_reg;
  reg [BW-1:0] next_b_reg;
  reg [63:0] next_word_reg[0:2];
  reg [2:0] next_ok_reg;
  reg [2:0] next_asked_reg;
  reg next_last_reg;

  // issue stage
  reg cur_valid_reg;
  reg cur_slot_reg;
  reg [3:0] cur_pass_reg;
  reg [13:0] cur_count_reg;
  reg [13:0] cur_last_reg;
  reg cur_ms_last_reg;

  wire [13:0] pairs_l5 = `CPG_AL5_MS_PAIRS;
  wire [13:0] pairs_l1 = `CPG_AL1_MS_PAIRS;
  wire [1:0] has_work;
  wire [1:0] can_open;

  genvar s;
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_work
      assign can_open[s] = !in_ms_reg[s] && (pending_reg[s] != 2'd0) &&
          (credit_reg[s] != 2'd0) && !flush[s];
      assign has_work[s] = !flush[s] && (can_open[s] || in_ms_reg[s]);
    end
  endgenerate

  // slot of the next pass, round-robin between slots with work
  wire pick_valid = has_work[0] || has_work[1];
  wire pick_slot = has_work[rr_reg] ? rr_reg : ~rr_reg;
  wire take_pick = !next_valid_reg && pick_valid;
  wire pick_opens = !in_ms_reg[pick_slot];
  wire [3:0] pick_pass = pick_opens ? 4'd0 : pass_next_reg[pick_slot];
  wire [29:0] pick_base = base_reg[pick_slot];

  // Replica index of the first lane's first tap: b0 = ms start - 32 n
  wire [BW-1:0] pick_b = {1'b0, pick_base} - {{(BW - 9) {1'b0}}, pick_pass, 5'd0};

  wire cur_end = cur_valid_reg && (cur_count_reg == cur_last_reg);
  wire next_ready = next_valid_reg && (next_ok_reg == 3'b111) && !flush[next_slot_reg];
  wire start_cur = next_ready && (!cur_valid_reg || cur_end);

  integer k;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < 2; k = k + 1) begin
        pending_reg[k]   <= 2'd0;
        credit_reg[k]    <= 2'd0;
        pass_next_reg[k] <= 4'd0;
      end
      in_ms_reg      <= 2'd0;
      bank_reg       <= 2'd0;
      rr_reg         <= 1'b0;
      next_valid_reg <= 1'b0;
    end else begin
      for (k = 0; k < 2; k = k + 1) begin
        if (search_start[k] || flush[k]) begin
          pending_reg[k]   <= 2'd0;
          credit_reg[k]    <= 2'd2;
          in_ms_reg[k]     <= 1'b0;
          pass_next_reg[k] <= 4'd0;
          bank_reg[k]      <= 1'b0;
          if (search_start[k]) begin
            base_reg[k] <= 30'd0;
          end
        end else begin
          pending_reg[k] <= pending_reg[k] + {1'b0, ms_ready[k]} -
              {1'b0, take_pick && (pick_slot == k[0]) && pick_opens};
          credit_reg[k] <= credit_reg[k] + {1'b0, ps_free[k]} -
              {1'b0, take_pick && (pick_slot == k[0]) && pick_opens};
        end
      end

      if (take_pick && !flush[pick_slot]) begin
        next_valid_reg           <= 1'b1;
        next_slot_reg            <= pick_slot;
        next_pass_reg            <= pick_pass;
        next_bank_reg            <= bank_reg[pick_slot];
        next_b_reg               <= pick_b;
        next_last_reg            <= (pick_pass == 4'd15);
        rr_reg                   <= ~pick_slot;
        in_ms_reg[pick_slot]     <= (pick_pass != 4'd15);
        pass_next_reg[pick_slot] <= pick_pass + 1'b1;
        if (pick_pass == 4'd15) begin
          bank_reg[pick_slot] <= ~bank_reg[pick_slot];
          base_reg[pick_slot] <= base_reg[pick_slot] + (search_l5[pick_slot] ?
              {15'd0, pairs_l5, 1'b0} : {15'd0, pairs_l1, 1'b0});
        end
      end else if (next_valid_reg && flush[next_slot_reg]) begin
        next_valid_reg <= 1'b0;
      end else if (start_cur) begin
        next_valid_reg <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // replica words of the staged pass
  // ---------------------------------------------------------------------------
  wire [9:0] next_word_index = next_b_reg[15:6];
  reg  [1:0] live_ask;
  reg  [9:0] live_ask_addr;
  reg  [1:0] stage_ask;
  reg  [1:0] stage_which;
  reg  [9:0] stage_ask_addr;
  reg  [1:0] read_live_reg;
  reg  [1:0] read_stage_reg;
  reg  [1:0] read_which_reg;

  // ---------------------------------------------------------------------------
  // issue stage
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      cur_valid_reg <= 1'b0;
    end else if (start_cur) begin
      cur_valid_reg <= 1'b1;
      cur_slot_reg <= next_slot_reg;
      cur_pass_reg <= next_pass_reg;
      cur_count_reg <= 14'd0;
      cur_last_reg <= (search_l5[next_slot_reg] ? pairs_l5 : pairs_l1) - 1'b1;
      cur_ms_last_reg <= next_last_reg;
    end else if (cur_end) begin
      cur_valid_reg <= 1'b0;
    end else if (cur_valid_reg) begin
      cur_count_reg <= cur_count_reg + 1'b1;
    end
  end

  // Sample read address, the bank base of the pass plus cur_count_reg. Each
  // copy counts on its own, so that it can sit by the macro rows it drives.
  // The reset only makes the copies start equal.
  wire [14:0] samp_base = next_bank_reg ? {1'b0, search_l5[next_slot_reg] ? pairs_l5 : pairs_l1} :
      15'd0;
  wire samp_step = cur_valid_reg && !cur_end;

  genvar c;
  generate
    for (c = 0; c < SAMP_COPIES; c = c + 1) begin : g_samp_addr
      // Kept, because synthesis joins registers that are equal from reset on
      (* keep *) reg [14:0] samp_addr_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          samp_addr_reg <= 15'd0;
        end else if (start_cur) begin
          samp_addr_reg <= samp_base;
        end else if (samp_step) begin
          samp_addr_reg <= samp_addr_reg + 1'b1;
        end
      end

      assign samp_rd_addr[c*15+:15] = samp_addr_reg;
    end
  endgenerate

  assign samp_rd_en = {cur_valid_reg && cur_slot_reg, cur_valid_reg && !cur_slot_reg};

  // stage R and stage L
  reg r_valid_reg;
  reg r_first_reg;
  reg r_last_reg;
  reg r_slot_reg;
  reg [3:0] r_pass_reg;
  reg r_ms_last_reg;
  reg l_valid_reg;
  reg l_first_reg;
  reg l_last_reg;
  reg l_slot_reg;
  reg [3:0] l_pass_reg;
  reg l_ms_last_reg;
  reg [15:0] l_pair_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
      l_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= cur_valid_reg;
      l_valid_reg <= r_valid_reg;
    end
    r_first_reg   <= cur_valid_reg && (cur_count_reg == 14'd0);
    r_last_reg    <= cur_end;
    r_slot_reg    <= cur_slot_reg;
    r_pass_reg    <= cur_pass_reg;
    r_ms_last_reg <= cur_ms_last_reg;
    l_first_reg   <= r_first_reg;
    l_last_reg    <= r_last_reg;
    l_slot_reg    <= r_slot_reg;
    l_pass_reg    <= r_pass_reg;
    l_ms_last_reg <= r_ms_last_reg;
    l_pair_reg    <= r_slot_reg ? samp_rd_data[31:16] : samp_rd_data[15:0];
  end

  // ---------------------------------------------------------------------------
  // live replica window, one stage ahead of the lanes
  // ---------------------------------------------------------------------------
  reg [63:0] live_lo_reg;
  reg [63:0] live_hi_reg;
  reg [63:0] live_ahead_reg;
  reg [BW-1:0] live_b_reg;

  // the staged words move to the live window in the first cycle of a pass
  reg [63:0] take_lo_reg;
  reg [63:0] take_hi_reg;
  reg [63:0] take_ahead_reg;
  reg [BW-1:0] take_b_reg;

  wire [63:0] use_lo = r_first_reg ? take_lo_reg : live_lo_reg;
  wire [63:0] use_hi = r_first_reg ? take_hi_reg : live_hi_reg;
  wire [63:0] use_ahead = r_first_reg ? take_ahead_reg : live_ahead_reg;
  wire [BW-1:0] use_b = r_first_reg ? take_b_reg : live_b_reg;
  wire [5:0] use_offset = use_b[5:0];
  wire [127:0] window_words = {use_hi, use_lo};
  wire [32:0] window_shifted = window_words[7'd33+{1'b0, use_b[5:1], 1'b0}+:33];
  wire [32:0] window_bits_next;
  wire [32:0] window_valid_next;
  wire b_negative = use_b[BW-1];
  wire b_large = !b_negative && (use_b[BW-2:5] != {(BW - 6) {1'b0}});

  genvar i;
  generate
    for (i = 0; i <= 32; i = i + 1) begin : g_window
      // window bit i is replica index b + 1 - i
      assign window_bits_next[i] = window_shifted[32-i];
      if (i == 0) begin : g_first
        assign window_valid_next[i] = !b_negative;
      end else begin : g_rest
        assign window_valid_next[i] = !b_negative && (b_large || ({1'b0, use_b[4:0]} + 6'd1 >= i));
      end
    end
  endgenerate

  wire live_shift = r_valid_reg && (use_offset == 6'd62);

  // The ahead word is read right after each shift, 32 cycles before it is
  // used. A read still in flight when a new pass starts belongs to the old
  // pass, so each read carries the pass generation and a stale one is dropped.
  wire [9:0] ahead_word = use_b[15:6] + 10'd2;
  reg live_gen_reg;
  reg ask_gen_reg;
  reg read_gen_reg;
  wire live_gen = r_first_reg ? ~live_gen_reg : live_gen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_ask     <= 2'd0;
      live_gen_reg <= 1'b0;
    end else begin
      live_ask <= 2'd0;
      if (r_valid_reg) begin
        live_gen_reg <= live_gen;
      end
      if (live_shift) begin
        live_ask[r_slot_reg] <= 1'b1;
        live_ask_addr        <= ahead_word;
        ask_gen_reg          <= live_gen;
      end
    end
    read_gen_reg <= ask_gen_reg;
    if (r_valid_reg) begin
      live_b_reg     <= use_b + {{(BW - 2) {1'b0}}, 2'd2};
      live_ahead_reg <= use_ahead;
      if (live_shift) begin
        live_lo_reg <= use_hi;
        live_hi_reg <= use_ahead;
      end else begin
        live_lo_reg <= use_lo;
        live_hi_reg <= use_hi;
      end
    end
    if ((|read_live_reg) && (read_gen_reg == (r_valid_reg ? live_gen : live_gen_reg))) begin
      live_ahead_reg <= read_live_reg[1] ? rep_rd_data[127:64] : rep_rd_data[63:0];
    end
  end

  // staging reads: lo, hi and ahead of the next pass, when the ring is free
  always @(*) begin
    stage_ask      = 2'd0;
    stage_which    = 2'd0;
    stage_ask_addr = 10'd0;
    if (next_valid_reg && (next_asked_reg != 3'b111) && !live_ask[next_slot_reg]) begin
      stage_ask[next_slot_reg] = 1'b1;
      if (!next_asked_reg[0]) begin
        stage_which    = 2'd0;
        stage_ask_addr = next_word_index - 1'b1;
      end else if (!next_asked_reg[1]) begin
        stage_which    = 2'd1;
        stage_ask_addr = next_word_index;
      end else begin
        stage_which    = 2'd2;
        stage_ask_addr = next_word_index + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_live_reg  <= 2'd0;
      read_stage_reg <= 2'd0;
      next_asked_reg <= 3'd0;
      next_ok_reg    <= 3'd0;
    end else begin
      read_live_reg  <= live_ask;
      read_stage_reg <= stage_ask;
      read_which_reg <= stage_which;
      if (take_pick || start_cur || (next_valid_reg && flush[next_slot_reg])) begin
        next_asked_reg <= 3'd0;
        next_ok_reg    <= 3'd0;
      end else begin
        if (|stage_ask) begin
          next_asked_reg[stage_which] <= 1'b1;
        end
        if (|read_stage_reg) begin
          next_ok_reg[read_which_reg] <= 1'b1;
        end
      end
    end
    if (|read_stage_reg) begin
      next_word_reg[read_which_reg] <= read_stage_reg[1] ? rep_rd_data[127:64] : rep_rd_data[63:0];
    end
    if (start_cur) begin
      take_lo_reg    <= next_word_reg[0];
      take_hi_reg    <= next_word_reg[1];
      take_ahead_reg <= next_word_reg[2];
      take_b_reg     <= next_b_reg;
    end
  end

  // the staged words wait two cycles in the take registers for stage L
  assign rep_rd_en = live_ask | stage_ask;
  assign rep_rd_addr = {
    live_ask[1] ? live_ask_addr : stage_ask_addr, live_ask[0] ? live_ask_addr : stage_ask_addr
  };

  // The taps are formed a stage ahead of the lanes and registered, so the
  // lanes' adds start from flops.
  reg [32:0] window_bits;
  reg [32:0] window_valid;

  always @(posedge clk) begin
    window_bits  <= window_bits_next;
    window_valid <= window_valid_next;
  end

  // ---------------------------------------------------------------------------
  // lanes
  // ---------------------------------------------------------------------------
  wire [3:0] code_i0 = l_pair_reg[3:0];
  wire [3:0] code_q0 = l_pair_reg[7:4];
  wire [3:0] code_i1 = l_pair_reg[11:8];
  wire [3:0] code_q1 = l_pair_reg[15:12];
  wire [4:0] level_i0 = {code_i0, 1'b1};
  wire [4:0] level_q0 = {code_q0, 1'b1};
  wire [4:0] level_i1 = {code_i1, 1'b1};
  wire [4:0] level_q1 = {code_q1, 1'b1};

  // a tap of value v on a level: 0, the level or its negative
  function [AW-1:0] tap_term;
    input [4:0] level;
    input valid;
    input negate;
    begin
      if (!valid) begin
        tap_term = {AW{1'b0}};
      end else if (negate) begin
        tap_term = -{{(AW - 5) {level[4]}}, level};
      end else begin
        tap_term = {{(AW - 5) {level[4]}}, level};
      end
    end
  endfunction

  reg [AW-1:0] acc_i_reg [0:NL-1];
  reg [AW-1:0] acc_q_reg [0:NL-1];
  reg [AW-1:0] dump_i_reg[0:NL-1];
  reg [AW-1:0] dump_q_reg[0:NL-1];

  generate
    for (i = 0; i < NL; i = i + 1) begin : g_lane
      wire [AW-1:0] base_i = l_first_reg ? {AW{1'b0}} : acc_i_reg[i];
      wire [AW-1:0] base_q = l_first_reg ? {AW{1'b0}} : acc_q_reg[i];
      wire [AW-1:0] sum_i = base_i + tap_term(
          level_i0, window_valid[i+1], window_bits[i+1]
      ) + tap_term(
          level_i1, window_valid[i], window_bits[i]
      );
      wire [AW-1:0] sum_q = base_q + tap_term(
          level_q0, window_valid[i+1], window_bits[i+1]
      ) + tap_term(
          level_q1, window_valid[i], window_bits[i]
      );

      always @(posedge clk) begin
        if (l_valid_reg) begin
          acc_i_reg[i] <= sum_i;
          acc_q_reg[i] <= sum_q;
        end
        if (l_valid_reg && l_last_reg) begin
          dump_i_reg[i] <= sum_i;
          dump_q_reg[i] <= sum_q;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // dump serializer: scale, saturate, send
  // ---------------------------------------------------------------------------
  reg dump_busy_reg;
  reg [4:0] dump_lane_reg;
  reg dump_slot_reg;
  reg [3:0] dump_pass_reg;
  reg dump_drop_reg;
  reg out_valid_reg;
  reg out_slot_reg;
  reg [8:0] out_hyp_reg;
  reg [31:0] out_data_reg;
  reg [1:0] out_sat_reg;
  reg [31:0] sat_count_reg[0:1];
  reg [1:0] sat_seen_reg;
  reg [1:0] sat_first_reg;
  reg [31:0] busy_cycles_reg;
  reg [31:0] pass_count_reg;

  wire [3:0] dump_shift = dump_slot_reg ? mf_shift[7:4] : mf_shift[3:0];
  wire [AW-1:0] dump_i = dump_i_reg[dump_lane_reg];
  wire [AW-1:0] dump_q = dump_q_reg[dump_lane_reg];

  function [16:0] scale;
    input [AW-1:0] value;
    input [3:0] shift;
    reg [AW:0] rounded;
    reg [AW:0] shifted;
    begin
      rounded = {value[AW-1], value};
      if (shift != 4'd0) begin
        rounded = rounded + ({{AW{1'b0}}, 1'b1} << (shift - 1'b1));
      end
      shifted = $signed(rounded) >>> shift;
      if (!shifted[AW] && (shifted[AW-1:15] != {(AW - 15) {1'b0}})) begin
        scale = {1'b1, 16'h7fff};
      end else if (shifted[AW] && (shifted[AW-1:15] != {(AW - 15) {1'b1}})) begin
        scale = {1'b1, 16'h8000};
      end else begin
        scale = {1'b0, shifted[15:0]};
      end
    end
  endfunction

  wire [16:0] scaled_i = scale(dump_i, dump_shift);
  wire [16:0] scaled_q = scale(dump_q, dump_shift);

  always @(posedge clk) begin
    if (!rst_n) begin
      dump_busy_reg   <= 1'b0;
      out_valid_reg   <= 1'b0;
      out_sat_reg     <= 2'd0;
      sat_seen_reg    <= 2'd0;
      sat_first_reg   <= 2'd0;
      busy_cycles_reg <= 32'd0;
      pass_count_reg  <= 32'd0;
      ms_done_reg     <= 2'd0;
      for (k = 0; k < 2; k = k + 1) begin
        sat_count_reg[k] <= 32'd0;
      end
    end else begin
      ms_done_reg   <= 2'd0;
      sat_first_reg <= 2'd0;
      if (l_valid_reg) begin
        busy_cycles_reg <= busy_cycles_reg + 1'b1;
      end
      if (l_valid_reg && l_last_reg) begin
        pass_count_reg          <= pass_count_reg + 1'b1;
        dump_busy_reg           <= 1'b1;
        dump_lane_reg           <= 5'd0;
        dump_slot_reg           <= l_slot_reg;
        dump_pass_reg           <= l_pass_reg;
        dump_drop_reg           <= flush[l_slot_reg];
        ms_done_reg[l_slot_reg] <= l_ms_last_reg;
      end else if (dump_busy_reg) begin
        dump_lane_reg <= dump_lane_reg + 1'b1;
        if (dump_lane_reg == 5'd31) begin
          dump_busy_reg <= 1'b0;
        end
      end

      out_valid_reg <= dump_busy_reg && !dump_drop_reg && !flush[dump_slot_reg];
      out_sat_reg   <= {scaled_q[16], scaled_i[16]};
      for (k = 0; k < 2; k = k + 1) begin
        if (search_start[k]) begin
          sat_count_reg[k] <= 32'd0;
          sat_seen_reg[k]  <= 1'b0;
        end else if (out_valid_reg && (out_slot_reg == k[0]) && (|out_sat_reg)) begin
          sat_count_reg[k] <= sat_count_reg[k] + {31'd0, out_sat_reg[0]} + {31'd0, out_sat_reg[1]};
          sat_seen_reg[k]  <= 1'b1;
          sat_first_reg[k] <= !sat_seen_reg[k];
        end
      end
    end
    out_slot_reg <= dump_slot_reg;
    out_hyp_reg  <= {dump_pass_reg, dump_lane_reg};
    out_data_reg <= {scaled_q[15:0], scaled_i[15:0]};
  end

  assign ms_done     = ms_done_reg;
  assign ps_valid    = out_valid_reg;
  assign ps_slot     = out_slot_reg;
  assign ps_hyp      = out_hyp_reg;
  assign ps_data     = out_data_reg;
  assign sat_count   = {sat_count_reg[1], sat_count_reg[0]};
  assign sat_first   = sat_first_reg;
  assign busy_cycles = busy_cycles_reg;
  assign pass_count  = pass_count_reg;

  generate
    for (s = 0; s < 2; s = s + 1) begin : g_busy
      assign busy[s] = (next_valid_reg && (next_slot_reg == s[0])) ||
          (cur_valid_reg && (cur_slot_reg == s[0])) || (r_valid_reg && (r_slot_reg == s[0])) ||
          (l_valid_reg && (l_slot_reg == s[0])) || (dump_busy_reg && (dump_slot_reg == s[0])) ||
          (out_valid_reg && (out_slot_reg == s[0]));
    end
  endgenerate

endmodule
