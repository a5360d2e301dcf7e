// Dump intake. One dump at a time is taken from the lane FIFOs, checked against
// the channel's run, placed in its integration by three small dividers, wiped
// with the assistance sign, summed into the channel's accumulators and fed to the
// bit-sync histogram. A dump that closes a complete integration leaves as a
// record for the integration stage. A channel with a record in that stage is not
// taken, so every dump sees the results of the integrations before it.
`include "cpg_defs.vh"
`include "cpg_loop_defs.vh"

module cpg_loop_intake #(
    parameter NUM_CH = 24
) (
    input clk,
    input rst_n,

    // dumps
    input [`CPG_MAX_LANES-1:0] dump_valid,
    output [`CPG_MAX_LANES-1:0] dump_ready,
    input [`CPG_MAX_LANES*`CPG_DUMP_W-1:0] dump_data,

    // channel state and settings
    input [                NUM_CH-1:0] active,
    input [     `CPG_RUN_W*NUM_CH-1:0] run,
    input [                NUM_CH-1:0] pending,
    input [                NUM_CH-1:0] fallback,
    input [                NUM_CH-1:0] assist_en,
    input [`CPG_LOOP_LEN_W*NUM_CH-1:0] int_len,
    input [`CPG_LOOP_LEN_W*NUM_CH-1:0] sym_len,
    input [             32*NUM_CH-1:0] assist_start,
    input [                       7:0] bs_thresh,

    // starts and stops
    input                 start_valid,
    input                 stop_valid,
    input [`CPG_CH_W-1:0] command_channel,
    input                 time_break,

    // assistance lookups
    output                       lookup_valid,
    output [      `CPG_CH_W-1:0] lookup_channel,
    output [`CPG_LOOP_SYM_W-1:0] lookup_symbol,
    input                        lookup_done,
    input                        lookup_found,
    input                        lookup_bit,
    output                       seen_valid,

    // records to the integration stage
    output                       record_valid,
    input                        record_ready,
    output [`CPG_LOOP_REC_W-1:0] record_data,

    // events and counts
    output                 underrun_valid,
    output                 wiped_valid,
    output [`CPG_CH_W-1:0] event_channel,
    output                 count_dump,
    output                 count_invalid,
    output                 count_stale,
    output                 count_partial,
    output                 count_discard,
    output                 count_underrun,

    // bit sync read-back
    output [  NUM_CH-1:0] bit_sync,
    output [5*NUM_CH-1:0] bit_edge
);

  localparam NL = `CPG_MAX_LANES;
  localparam CW = `CPG_CH_W;
  localparam SW = `CPG_LOOP_SUM_W;
  localparam AW = `CPG_ACC_W;
  localparam LW = `CPG_LOOP_LEN_W;
  localparam BINS = `CPG_LOOP_HIST_BINS;
  localparam HW = `CPG_LOOP_HIST_W;
  localparam IDX_W = $clog2(NUM_CH);
  localparam [31:0] LAST_CH_WORD = NUM_CH - 1;
  localparam [IDX_W-1:0] LAST_INDEX = LAST_CH_WORD[IDX_W-1:0];

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CHECK = 3'd1;
  localparam [2:0] ST_DIVIDE = 3'd2;
  localparam [2:0] ST_LOOKUP = 3'd3;
  localparam [2:0] ST_WAIT = 3'd4;
  localparam [2:0] ST_SUM = 3'd5;
  localparam [2:0] ST_WRITE = 3'd6;
  localparam [2:0] ST_EMIT = 3'd7;

  reg [2:0] state_reg;

  // Lane choice, round-robin over lanes whose channel has no record waiting.
  // The interlock is looked up a cycle ahead and registered per lane, so no
  // dump field reaches dump_ready in the same cycle. A lane is granted only if
  // its dump was offered, not taken and clear in the previous cycle. That
  // look-up counts a record being handed over, the only event that sets pending.
  reg [NL-1:0] lane_pending;
  reg [NL-1:0] cleared_reg;
  reg [NL-1:0] grant;
  reg [1:0] pointer_reg;
  reg [1:0] lane;
  // Only the channel field of each offered dump is looked at here
  // verilator lint_off UNUSEDSIGNAL
  reg [`CPG_DUMP_W-1:0] lane_dump;
  // verilator lint_on UNUSEDSIGNAL
  reg [CW-1:0] lane_channel;
  reg [CW-1:0] channel_reg;
  wire handover = record_valid && record_ready;
  integer k;

  always @(*) begin
    for (k = 0; k < NL; k = k + 1) begin
      lane_dump = dump_data[k*`CPG_DUMP_W+:`CPG_DUMP_W];
      lane_channel = lane_dump[`CPG_DUMP_CHANNEL];
      lane_pending[k] = (lane_channel < NUM_CH) &&
          (pending[lane_channel[IDX_W-1:0]] || (handover && lane_channel == channel_reg));
    end
    grant = {NL{1'b0}};
    for (k = 1; k <= NL; k = k + 1) begin
      lane = pointer_reg + k[1:0];
      if (dump_valid[lane] && cleared_reg[lane] && grant == {NL{1'b0}}) begin
        grant[lane] = 1'b1;
      end
    end
    if (!rst_n || state_reg != ST_IDLE) begin
      grant = {NL{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cleared_reg <= {NL{1'b0}};
    end else begin
      cleared_reg <= dump_valid & ~grant & ~lane_pending;
    end
  end

  assign dump_ready = grant;

  // The loop has no use for the other flags
  // verilator lint_off UNUSEDSIGNAL
  reg [`CPG_DUMP_W-1:0] dump_mux;
  wire [17:0] dump_flags = dump_mux[`CPG_DUMP_FLAGS];
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin
    dump_mux = {`CPG_DUMP_W{1'b0}};
    for (k = 0; k < NL; k = k + 1) begin
      if (grant[k]) begin
        dump_mux = dump_data[k*`CPG_DUMP_W+:`CPG_DUMP_W];
      end
    end
  end

  // Dump fields
  reg [`CPG_DUMP_ACC_W-1:0] sums_reg;
  reg [`CPG_RUN_W-1:0] run_reg;
  reg [31:0] period_reg;
  reg [`CPG_BLOCK_W-1:0] block_reg;
  reg [2:0] flags_reg;
  reg killed_reg;
  wire [IDX_W-1:0] index = channel_reg[IDX_W-1:0];

  // Closing epoch and offset part, passed on for the discriminator record
  reg [63:0] epoch_reg;
  reg band_reg;
  reg [63:0] freq_offset_reg;
  reg [63:0] rate_offset_reg;
  reg [31:0] code_offset_reg;
  wire [63:0] epoch_count = band_reg ? epoch_reg : {epoch_reg[62:0], 1'b0};

  // Channel inputs and flags padded with zeros to every index, so that no read
  // by index passes their end
  localparam SPAN = 1 << IDX_W;
  localparam PAD = SPAN - NUM_CH;
  wire [32*SPAN-1:0] assist_start_by_index = {{(32 * PAD) {1'b0}}, assist_start};
  wire [SPAN-1:0] assist_en_by_index = {{PAD{1'b0}}, assist_en};
  wire [LW*SPAN-1:0] int_len_by_index = {{(LW * PAD) {1'b0}}, int_len};
  wire [LW*SPAN-1:0] sym_len_by_index = {{(LW * PAD) {1'b0}}, sym_len};
  wire [SPAN-1:0] active_by_index = {{PAD{1'b0}}, active};
  wire [`CPG_RUN_W*SPAN-1:0] run_by_index = {{(`CPG_RUN_W * PAD) {1'b0}}, run};
  wire [SPAN-1:0] fallback_by_index = {{PAD{1'b0}}, fallback};

  wire [31:0] assist_start_ch = assist_start_by_index[index*32+:32];
  wire channel_ok = (channel_reg < NUM_CH);
  wire current;
  wire                     good = current && !flags_reg[`CPG_DFLAG_PARTIAL] &&
      !flags_reg[`CPG_DFLAG_INVALID] && !flags_reg[`CPG_DFLAG_OVERRUN];
  wire hit = (start_valid || stop_valid) && command_channel == channel_reg;

  // Lengths, 0 taken as 1 and anything above 20 as 20
  function [LW-1:0] clamp_length;
    input [LW-1:0] value;
    begin
      if (value == {LW{1'b0}}) begin
        clamp_length = {{(LW - 1) {1'b0}}, 1'b1};
      end else if (value > 5'd20) begin
        clamp_length = 5'd20;
      end else begin
        clamp_length = value;
      end
    end
  endfunction

  wire [    LW-1:0] int_length = clamp_length(int_len_by_index[index*LW+:LW]);
  wire [    LW-1:0] sym_length = clamp_length(sym_len_by_index[index*LW+:LW]);

  // Per-channel flags kept in flops
  reg  [NUM_CH-1:0] fresh_reg;
  reg  [NUM_CH-1:0] bit_sync_reg;
  wire              index_synced = (index <= LAST_INDEX) ? bit_sync_reg[index] : 1'b0;
  reg  [       4:0] edge_reg                                                          [0:NUM_CH-1];
  wire [       4:0] index_edge = (index <= LAST_INDEX) ? edge_reg[index] : 5'd0;

  // Channel settings taken in the check, for the dividers that start a cycle
  // later, so no read by index comes before a subtraction
  reg  [      31:0] start_sel_reg;
  reg               assist_en_sel_reg;
  reg               synced_sel_reg;
  reg  [       4:0] edge_sel_reg;
  reg  [    LW-1:0] sym_length_reg;
  reg  [    LW-1:0] length_reg;
  reg               divide_start_reg;
  wire              assisted = assist_en_sel_reg && (period_reg >= start_sel_reg);
  wire [      31:0] since_start = period_reg - start_sel_reg;

  // Dividers: symbol of the stream, position in the integration, histogram bin
  reg  [      32:0] reference;
  wire              divide_done;
  // Each divider serves for its quotient or its remainder only, and symbol numbers
  // stay below 2^32 because that dividend is a 32-bit difference
  // verilator lint_off UNUSEDSIGNAL
  wire [      32:0] symbol_quotient;
  wire [       4:0] symbol_remainder;
  wire [      32:0] position_quotient;
  wire [      32:0] bin_quotient;
  // verilator lint_on UNUSEDSIGNAL
  wire              position_done;
  wire [       4:0] position;
  wire              bin_done;
  wire [       4:0] bin;

  always @(*) begin
    if (assisted) begin
      reference = {1'b0, since_start};
    end else if (synced_sel_reg) begin
      reference = {1'b0, period_reg} + 33'd20 - {28'd0, edge_sel_reg};
    end else begin
      reference = {1'b0, period_reg};
    end
  end

  cpg_loop_divmod u_symbol_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (divide_start_reg),
      .dividend ({1'b0, since_start}),
      .divisor  (sym_length_reg),
      .done     (divide_done),
      .quotient (symbol_quotient),
      .remainder(symbol_remainder)
  );

  cpg_loop_divmod u_position_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (divide_start_reg),
      .dividend (reference),
      .divisor  (length_reg),
      .done     (position_done),
      .quotient (position_quotient),
      .remainder(position)
  );

  cpg_loop_divmod u_bin_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (divide_start_reg),
      .dividend ({1'b0, period_reg}),
      .divisor  (5'd20),
      .done     (bin_done),
      .quotient (bin_quotient),
      .remainder(bin)
  );

  // Values captured when the dump is judged
  reg                        assisted_reg;
  reg                        fallback_reg;
  reg                        fresh_used_reg;
  reg                        found_reg;
  reg                        sign_bit_reg;

  // State RAM
  wire [`CPG_LOOP_IST_W-1:0] state_read;
  reg  [`CPG_LOOP_IST_W-1:0] state_next_reg;
  wire [`CPG_LOOP_IST_W-1:0] state_now = fresh_used_reg ? {`CPG_LOOP_IST_W{1'b0}} : state_read;

  cpg_ram_sp #(
      .WIDTH (`CPG_LOOP_IST_W),
      .DEPTH (NUM_CH),
      .ADDR_W(IDX_W)
  ) u_state (
      .clk  (clk),
      .en   ((state_reg == ST_CHECK && good) || (state_reg == ST_WRITE && !killed_reg)),
      .we   (state_reg == ST_WRITE),
      .addr (index),
      .wdata(state_next_reg),
      .rdata(state_read)
  );

  // Sums of this dump, wiped, in tap order E, P, L, N
  wire wiped = assisted_reg && found_reg && !fallback_reg;
  wire underrun = assisted_reg && !found_reg && !fallback_reg;
  wire negate = wiped && sign_bit_reg;
  reg [AW-1:0] tap_value;
  reg [SW-1:0] tap_wide;
  reg [SW-1:0] acc_base;
  reg [SW-1:0] operand;
  reg flip;
  reg [21:0] low_sum;
  reg [19:0] high_sum_0;
  reg [19:0] high_sum_1;

  // Integration update
  wire [8*SW-1:0] acc_now = state_now[`CPG_LOOP_IST_ACC];
  wire [LW-1:0] count_now = state_now[`CPG_LOOP_IST_COUNT];
  wire restart = (position == 5'd0);
  wire closing = (position == length_reg - 5'd1);
  reg [8*SW-1:0] acc_new;
  wire [LW-1:0] count_new = restart ? 5'd1 : count_now + 5'd1;
  wire wiped_new = restart ? wiped : (state_now[`CPG_LOOP_IST_WIPED] && wiped);
  wire underrun_new = restart ? underrun : (state_now[`CPG_LOOP_IST_UNDERRUN] || underrun);
  wire complete = closing && (count_new == length_reg);

  // A wiped tap is negated as an inverted operand with a carry in, so the late
  // lookup answer reaches only the operand and not a second adder. The upper
  // 20 bits are formed for both carries out of the lower 21.
  always @(*) begin
    for (k = 0; k < 8; k = k + 1) begin
      tap_value = (k < 6) ? sums_reg[(k+2)*AW+:AW] : sums_reg[(k+4)*AW+:AW];
      tap_wide = {{(SW - AW) {tap_value[AW-1]}}, tap_value};
      flip = (k < 6) && negate;
      acc_base = restart ? {SW{1'b0}} : acc_now[k*SW+:SW];
      operand = tap_wide ^ {SW{flip}};
      low_sum = {1'b0, acc_base[20:0]} + {1'b0, operand[20:0]} + {21'd0, flip};
      high_sum_0 = acc_base[SW-1:21] + operand[SW-1:21];
      high_sum_1 = acc_base[SW-1:21] + operand[SW-1:21] + 20'd1;
      acc_new[k*SW+:SW] = {low_sum[21] ? high_sum_1 : high_sum_0, low_sum[20:0]};
    end
  end

  // Bit sync on the raw prompt
  wire [HW*BINS-1:0] hist_now = state_now[`CPG_LOOP_IST_HIST];
  wire sign_now = sums_reg[`CPG_TAP_P*2*AW+AW-1];
  wire               sign_change = state_now[`CPG_LOOP_IST_SIGN_VALID] &&
      (state_now[`CPG_LOOP_IST_SIGN_PERIOD] == period_reg - 32'd1) &&
      (state_now[`CPG_LOOP_IST_SIGN] != sign_now);
  wire [HW-1:0] threshold = (bs_thresh == 8'd0) ? 8'd1 : bs_thresh;
  wire [HW*32-1:0] hist_by_bin = {{(HW * (32 - BINS)) {1'b0}}, hist_now};
  wire searching = !index_synced;
  reg [HW*BINS-1:0] hist_new;
  reg others_low;
  reg declare;
  reg [HW-1:0] bin_count;

  always @(*) begin
    hist_new   = hist_now;
    others_low = 1'b1;
    declare    = 1'b0;
    bin_count  = hist_by_bin[bin*HW+:HW] + 8'd1;
    for (k = 0; k < BINS; k = k + 1) begin
      if (k[4:0] != bin && hist_now[k*HW+:HW] > (threshold >> 1)) begin
        others_low = 1'b0;
      end
    end
    if (searching && sign_change) begin
      hist_new[bin*HW+:HW] = bin_count;
      if (bin_count >= threshold) begin
        if (others_low) begin
          declare = 1'b1;
        end else begin
          hist_new = {HW * BINS{1'b0}};
        end
      end
    end
  end

  reg [`CPG_LOOP_IST_W-1:0] state_new;

  always @(*) begin
    state_new                         = state_now;
    state_new[`CPG_LOOP_IST_ACC]      = acc_new;
    state_new[`CPG_LOOP_IST_COUNT]    = closing ? 5'd0 : count_new;
    state_new[`CPG_LOOP_IST_WIPED]    = wiped_new;
    state_new[`CPG_LOOP_IST_UNDERRUN] = underrun_new;
    state_new[`CPG_LOOP_IST_SPARE]    = 1'b0;
    if (searching) begin
      state_new[`CPG_LOOP_IST_HIST]        = hist_new;
      state_new[`CPG_LOOP_IST_SIGN]        = sign_now;
      state_new[`CPG_LOOP_IST_SIGN_VALID]  = 1'b1;
      state_new[`CPG_LOOP_IST_SIGN_PERIOD] = period_reg;
    end
  end

  // Record and events, held from the sum cycle to the write
  reg                       emit_reg;
  reg                       discard_reg;
  reg                       underrun_reg;
  reg                       wiped_reg;
  reg                       declare_reg;
  reg [                4:0] bin_reg;
  reg [`CPG_LOOP_REC_W-1:0] record_reg;

  // Sequencer
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg   <= ST_IDLE;
      pointer_reg <= 2'd0;
      killed_reg  <= 1'b0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (grant != {NL{1'b0}}) begin
            state_reg <= ST_CHECK;
            for (k = 0; k < NL; k = k + 1) begin
              if (grant[k]) begin
                pointer_reg <= k[1:0];
              end
            end
          end
          killed_reg <= 1'b0;
        end
        ST_CHECK: begin
          state_reg <= good ? ST_DIVIDE : ST_IDLE;
        end
        ST_DIVIDE: begin
          if (divide_done && position_done && bin_done) begin
            state_reg <= assisted_reg ? ST_LOOKUP : ST_SUM;
          end
        end
        ST_LOOKUP: begin
          state_reg <= ST_WAIT;
        end
        ST_WAIT: begin
          if (lookup_done) begin
            state_reg <= ST_SUM;
          end
        end
        ST_SUM: begin
          state_reg <= ST_WRITE;
        end
        ST_WRITE: begin
          state_reg <= (emit_reg && !killed_reg) ? ST_EMIT : ST_IDLE;
        end
        default: begin
          if (record_ready || killed_reg) begin
            state_reg <= ST_IDLE;
          end
        end
      endcase
      if (state_reg != ST_IDLE && (hit || time_break)) begin
        killed_reg <= 1'b1;
      end
    end
  end

  // Datapath registers
  always @(posedge clk) begin
    if (state_reg == ST_IDLE) begin
      sums_reg        <= dump_mux[`CPG_DUMP_ACC];
      channel_reg     <= dump_mux[`CPG_DUMP_CHANNEL];
      run_reg         <= dump_mux[`CPG_DUMP_RUN];
      period_reg      <= dump_mux[`CPG_DUMP_PERIOD];
      block_reg       <= dump_mux[`CPG_DUMP_BLOCK];
      flags_reg       <= dump_flags[`CPG_DFLAG_OVERRUN:`CPG_DFLAG_INVALID];
      epoch_reg       <= dump_mux[`CPG_DUMP_EPOCH_INDEX];
      band_reg        <= dump_flags[`CPG_DFLAG_BAND];
      freq_offset_reg <= dump_mux[`CPG_DUMP_FREQ_O];
      rate_offset_reg <= dump_mux[`CPG_DUMP_RATE_O];
      code_offset_reg <= dump_mux[`CPG_DUMP_CODE_DLL];
    end
    if (state_reg == ST_CHECK) begin
      start_sel_reg     <= assist_start_ch;
      assist_en_sel_reg <= assist_en_by_index[index];
      synced_sel_reg    <= index_synced;
      edge_sel_reg      <= index_edge;
      sym_length_reg    <= sym_length;
      fallback_reg      <= fallback_by_index[index];
      length_reg        <= int_length;
      fresh_used_reg    <= (index <= LAST_INDEX) ? fresh_reg[index] : 1'b0;
      found_reg         <= 1'b0;
      sign_bit_reg      <= 1'b0;
    end
    if (state_reg == ST_WAIT && lookup_done) begin
      found_reg    <= lookup_found;
      sign_bit_reg <= lookup_bit;
    end
    if (state_reg == ST_SUM) begin
      state_next_reg <= state_new;
      emit_reg <= complete;
      discard_reg <= closing && !complete;
      underrun_reg <= underrun;
      wiped_reg <= wiped;
      declare_reg <= searching && declare;
      bin_reg <= bin;
      record_reg <= {
        code_offset_reg,
        rate_offset_reg,
        freq_offset_reg,
        epoch_count,
        block_reg,
        index_synced || declare,
        underrun_new,
        wiped_new,
        block_reg + 32'd2,
        period_reg,
        length_reg,
        run_reg,
        channel_reg,
        acc_new
      };
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      divide_start_reg <= 1'b0;
    end else begin
      divide_start_reg <= (state_reg == ST_CHECK) && good;
    end
    if (divide_start_reg) begin
      assisted_reg <= assisted;
    end
  end

  // Fresh flags and bit sync flops
  integer c;

  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg    <= {NUM_CH{1'b1}};
      bit_sync_reg <= {NUM_CH{1'b0}};
      for (c = 0; c < NUM_CH; c = c + 1) begin
        edge_reg[c] <= 5'd0;
      end
    end else begin
      for (c = 0; c < NUM_CH; c = c + 1) begin
        if (state_reg == ST_CHECK && good && channel_reg == c[CW-1:0]) begin
          fresh_reg[c] <= 1'b0;
        end
        if (state_reg == ST_WRITE && !killed_reg && declare_reg && channel_reg == c[CW-1:0]) begin
          bit_sync_reg[c] <= 1'b1;
          edge_reg[c]     <= bin_reg;
        end
        if (start_valid && command_channel == c[CW-1:0]) begin
          fresh_reg[c]    <= 1'b1;
          bit_sync_reg[c] <= 1'b0;
          edge_reg[c]     <= 5'd0;
        end
      end
    end
  end

  // Outputs
  assign lookup_valid = (state_reg == ST_LOOKUP);
  assign lookup_channel = channel_reg;
  assign lookup_symbol = symbol_quotient[`CPG_LOOP_SYM_W-1:0];
  assign seen_valid = (state_reg == ST_WRITE) && !killed_reg;

  assign record_valid = (state_reg == ST_EMIT) && !killed_reg;
  assign record_data = record_reg;

  assign underrun_valid = (state_reg == ST_WRITE) && !killed_reg && underrun_reg;
  assign wiped_valid = (state_reg == ST_WRITE) && !killed_reg && wiped_reg;
  assign event_channel = channel_reg;

  // Counter events
  assign current = channel_ok && active_by_index[index] &&
      (run_by_index[index*`CPG_RUN_W+:`CPG_RUN_W] == run_reg);

  // Every grant moves the sequencer to the check, so the dump is counted there
  assign count_dump = (state_reg == ST_CHECK);
  assign count_stale = (state_reg == ST_CHECK) && !current;
  assign count_partial = (state_reg == ST_CHECK) && current && flags_reg[`CPG_DFLAG_PARTIAL];
  assign count_invalid = (state_reg == ST_CHECK) && current && !flags_reg[`CPG_DFLAG_PARTIAL] &&
      (flags_reg[`CPG_DFLAG_INVALID] || flags_reg[`CPG_DFLAG_OVERRUN]);
  assign count_discard = (state_reg == ST_WRITE) && !killed_reg && discard_reg;
  assign count_underrun = (state_reg == ST_WRITE) && !killed_reg && underrun_reg;

  genvar g;
  generate
    for (g = 0; g < NUM_CH; g = g + 1) begin : g_edge
      assign bit_edge[g*5+:5] = edge_reg[g];
    end
  endgenerate

  assign bit_sync = bit_sync_reg;

endmodule
