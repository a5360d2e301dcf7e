// Channel state machines, run and sequence numbers, and loop commands.
//
// Every channel's state, lock count, run and sequence number live in flops
// here. Two writers meet on them: the loop's status words, judged one per cycle
// a cycle after they arrive, and the command engine's commits. The engine only
// commits in a cycle without a status word, so each cycle has at most one
// writer and at most one loop command. A time break overrides both. A channel
// in HANDOVER ignores status words and leaves it only by a commit or a break.
// A loss reported by an aided integration is not acted on. A new sequence number
// skips the one the channel's lane last acted on, and a new run number skips 0
// and the lane's run, so no entry is taken for an old one after a wrap.
`include "cpg_defs.vh"
`include "cpg_chan_defs.vh"

module cpg_chan_state #(
    parameter NUM_CH = 24
) (
    input clk,
    input rst_n,
    input time_break,

    // lock thresholds
    input [7:0] fll_count,
    input [7:0] pll_count,
    input [7:0] unlock_count,

    // loop status
    input                    lstat_valid,
    input [   `CPG_CH_W-1:0] lstat_channel,
    input [`CPG_LSTAT_W-1:0] lstat_data,

    // commits from the command engine
    output                          commit_ready,
    input                           commit_valid,
    input  [         `CPG_CH_W-1:0] commit_channel,
    input  [`CPG_CHAN_COMMIT_W-1:0] commit_kind,
    input  [       `CPG_MODE_W-1:0] commit_mode,
    input  [        `CPG_AID_W-1:0] commit_aiding,
    output [        `CPG_RUN_W-1:0] commit_run_next,
    output [        `CPG_SEQ_W-1:0] commit_seq_next,

    // each channel's lane: last acted sequence number and run
    input [NUM_CH*`CPG_RUN_W-1:0] lane_run,
    input [NUM_CH*`CPG_SEQ_W-1:0] lane_seq,

    // per-channel view
    output [   NUM_CH*`CPG_CH_STATE_W-1:0] state,
    output [NUM_CH*`CPG_CHAN_REASON_W-1:0] reason,
    output [        NUM_CH*`CPG_RUN_W-1:0] run,
    output [        NUM_CH*`CPG_SEQ_W-1:0] seq,
    output [                   NUM_CH-1:0] enable,
    output [                   NUM_CH-1:0] loss_pending,

    // loop commands
    output                   loop_cmd_valid,
    output [  `CPG_CH_W-1:0] loop_cmd_channel,
    output [ `CPG_RUN_W-1:0] loop_cmd_run,
    output [            1:0] loop_cmd_kind,
    output [`CPG_MODE_W-1:0] loop_cmd_mode,
    output [ `CPG_AID_W-1:0] loop_cmd_aiding,

    // events and counters
    output        state_event,
    output [31:0] losses,
    output [31:0] breaks
);

  localparam INDEX_W = $clog2(NUM_CH);
  localparam [31:0] LAST_CH_WORD = NUM_CH - 1;
  localparam [`CPG_CH_W-1:0] LAST_CH = LAST_CH_WORD[`CPG_CH_W-1:0];
  localparam [INDEX_W-1:0] LAST_INDEX = LAST_CH_WORD[INDEX_W-1:0];
  localparam [`CPG_SEQ_W-1:0] SEQ_TWO = 2;
  localparam [`CPG_RUN_W-1:0] RUN_TWO = 2;
  localparam [`CPG_RUN_W-1:0] RUN_THREE = 3;

  reg [`CPG_CH_STATE_W-1:0] state_reg[0:NUM_CH-1];
  reg [`CPG_CHAN_REASON_W-1:0] reason_reg[0:NUM_CH-1];
  reg [`CPG_RUN_W-1:0] run_reg[0:NUM_CH-1];
  reg [`CPG_SEQ_W-1:0] seq_reg[0:NUM_CH-1];
  reg [7:0] count_reg[0:NUM_CH-1];
  reg [NUM_CH-1:0] enable_reg;
  reg [NUM_CH-1:0] loss_pending_reg;
  reg [`CPG_RUN_W-1:0] lane_run_reg[0:NUM_CH-1];
  reg [`CPG_SEQ_W-1:0] lane_seq_reg[0:NUM_CH-1];

  reg status_valid_reg;
  reg [`CPG_CH_W-1:0] status_channel_reg;
  reg status_lost_reg;
  reg status_aided_reg;
  reg status_freq_lock_reg;
  reg status_phase_lock_reg;

  reg loop_cmd_valid_reg;
  reg [`CPG_CH_W-1:0] loop_cmd_channel_reg;
  reg [`CPG_RUN_W-1:0] loop_cmd_run_reg;
  reg [1:0] loop_cmd_kind_reg;
  reg [`CPG_MODE_W-1:0] loop_cmd_mode_reg;
  reg [`CPG_AID_W-1:0] loop_cmd_aiding_reg;
  reg state_event_reg;
  reg [31:0] losses_reg;
  reg [31:0] breaks_reg;

  integer ch;

  // status word judgement
  wire judge;
  wire [`CPG_CH_STATE_W-1:0] judge_state;
  wire [7:0] judge_count;
  wire [`CPG_RUN_W-1:0] judge_run;
  wire [7:0] judge_count_next;
  wire judge_active;
  wire judge_lost;
  reg judge_condition;
  reg [7:0] judge_threshold;
  reg [`CPG_CH_STATE_W-1:0] judge_next_state;
  reg [`CPG_MODE_W-1:0] judge_next_mode;
  reg [`CPG_CHAN_REASON_W-1:0] judge_next_reason;
  wire judge_move;

  wire [INDEX_W-1:0] judge_index = status_channel_reg[INDEX_W-1:0];
  wire [INDEX_W-1:0] commit_index = commit_channel[INDEX_W-1:0];

  // Reads by index are guarded, so no read passes the end of the arrays
  wire [`CPG_RUN_W-1:0] commit_run =
      (commit_index <= LAST_INDEX) ? run_reg[commit_index] : {`CPG_RUN_W{1'b0}};
  wire [`CPG_SEQ_W-1:0] commit_seq =
      (commit_index <= LAST_INDEX) ? seq_reg[commit_index] : {`CPG_SEQ_W{1'b0}};
  wire [`CPG_RUN_W-1:0] commit_lane_run =
      (commit_index <= LAST_INDEX) ? lane_run_reg[commit_index] : {`CPG_RUN_W{1'b0}};
  wire [`CPG_SEQ_W-1:0] commit_lane_seq =
      (commit_index <= LAST_INDEX) ? lane_seq_reg[commit_index] : {`CPG_SEQ_W{1'b0}};

  // next sequence number, by two where one would give the lane's own
  wire [`CPG_SEQ_W-1:0] seq_step_one = commit_seq + 1'b1;
  wire [`CPG_SEQ_W-1:0] seq_step_two = commit_seq + SEQ_TWO;
  assign commit_seq_next = (seq_step_one == commit_lane_seq) ? seq_step_two : seq_step_one;

  // next run number, never 0 and never the lane's run
  wire [`CPG_RUN_W-1:0] run_step_one = commit_run + 1'b1;
  wire [`CPG_RUN_W-1:0] run_step_two = commit_run + RUN_TWO;
  wire [`CPG_RUN_W-1:0] run_step_three = commit_run + RUN_THREE;
  wire run_one_free = (run_step_one != {`CPG_RUN_W{1'b0}}) && (run_step_one != commit_lane_run);
  wire run_two_free = (run_step_two != {`CPG_RUN_W{1'b0}}) && (run_step_two != commit_lane_run);
  assign commit_run_next = run_one_free ? run_step_one :
      (run_two_free ? run_step_two : run_step_three);

  assign judge = status_valid_reg && (status_channel_reg <= LAST_CH) && !time_break;
  assign judge_state =
      (judge_index <= LAST_INDEX) ? state_reg[judge_index] : {`CPG_CH_STATE_W{1'b0}};
  assign judge_run = (judge_index <= LAST_INDEX) ? run_reg[judge_index] : {`CPG_RUN_W{1'b0}};
  assign judge_count = (judge_index <= LAST_INDEX) ? count_reg[judge_index] : 8'd0;
  assign judge_count_next = judge_count + 8'd1;
  assign judge_active = (judge_state == `CPG_CH_PULL_IN) || (judge_state == `CPG_CH_PLL_LOCK) ||
      (judge_state == `CPG_CH_TRACKING);
  assign judge_lost = status_lost_reg && !status_aided_reg;

  always @* begin
    judge_condition   = 1'b0;
    judge_threshold   = fll_count;
    judge_next_state  = `CPG_CH_PLL_LOCK;
    judge_next_mode   = `CPG_MODE_FLL_PLL;
    judge_next_reason = `CPG_CHAN_REASON_LOCK;
    case (judge_state)
      `CPG_CH_PULL_IN: begin
        judge_condition = status_freq_lock_reg;
      end
      `CPG_CH_PLL_LOCK: begin
        judge_condition  = status_phase_lock_reg;
        judge_threshold  = pll_count;
        judge_next_state = `CPG_CH_TRACKING;
        judge_next_mode  = `CPG_MODE_PLL;
      end
      `CPG_CH_TRACKING: begin
        judge_condition   = !status_phase_lock_reg;
        judge_threshold   = unlock_count;
        judge_next_reason = `CPG_CHAN_REASON_UNLOCK;
      end
      default: begin
        judge_condition = 1'b0;
      end
    endcase
  end

  assign judge_move   = judge_condition && (judge_count_next >= judge_threshold);

  // engine commits only between status words
  assign commit_ready = !status_valid_reg;

  wire do_commit = commit_valid && !status_valid_reg && !time_break;
  wire [`CPG_CH_STATE_W-1:0] commit_old_state =
      (commit_index <= LAST_INDEX) ? state_reg[commit_index] : {`CPG_CH_STATE_W{1'b0}};
  reg [`CPG_CH_STATE_W-1:0] start_state;

  always @* begin
    case (commit_mode)
      `CPG_MODE_FLL: start_state = `CPG_CH_PULL_IN;
      `CPG_MODE_FLL_PLL: start_state = `CPG_CH_PLL_LOCK;
      default: start_state = `CPG_CH_TRACKING;
    endcase
  end

  // status word stage
  always @(posedge clk) begin
    if (!rst_n) begin
      status_valid_reg      <= 1'b0;
      status_channel_reg    <= {`CPG_CH_W{1'b0}};
      status_lost_reg       <= 1'b0;
      status_aided_reg      <= 1'b0;
      status_freq_lock_reg  <= 1'b0;
      status_phase_lock_reg <= 1'b0;
    end else begin
      status_valid_reg      <= lstat_valid;
      status_channel_reg    <= lstat_channel;
      status_lost_reg       <= lstat_data[`CPG_LSTAT_LOST];
      status_aided_reg      <= lstat_data[`CPG_LSTAT_AIDED];
      status_freq_lock_reg  <= lstat_data[`CPG_LSTAT_FREQ_LOCK];
      status_phase_lock_reg <= lstat_data[`CPG_LSTAT_PHASE_LOCK];
    end
  end

  // The lane numbers are registered at the port for timing. A copy a cycle old can
  // lag only by an entry just written, which the next number never reaches.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        lane_run_reg[ch] <= {`CPG_RUN_W{1'b0}};
        lane_seq_reg[ch] <= {`CPG_SEQ_W{1'b0}};
      end
    end else begin
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        lane_run_reg[ch] <= lane_run[ch*`CPG_RUN_W+:`CPG_RUN_W];
        lane_seq_reg[ch] <= lane_seq[ch*`CPG_SEQ_W+:`CPG_SEQ_W];
      end
    end
  end

  // per-channel state
  always @(posedge clk) begin
    if (!rst_n) begin
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        state_reg[ch]  <= `CPG_CH_IDLE;
        reason_reg[ch] <= `CPG_CHAN_REASON_NONE;
        run_reg[ch]    <= {`CPG_RUN_W{1'b0}};
        seq_reg[ch]    <= {`CPG_SEQ_W{1'b0}};
        count_reg[ch]  <= 8'd0;
      end
      enable_reg       <= {NUM_CH{1'b0}};
      loss_pending_reg <= {NUM_CH{1'b0}};
    end else if (time_break) begin
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        state_reg[ch]  <= `CPG_CH_IDLE;
        reason_reg[ch] <= `CPG_CHAN_REASON_TIME_BREAK;
        count_reg[ch]  <= 8'd0;
      end
      enable_reg       <= {NUM_CH{1'b0}};
      loss_pending_reg <= {NUM_CH{1'b0}};
    end else if (judge) begin
      if (judge_active && judge_lost) begin
        state_reg[judge_index]        <= `CPG_CH_LOST;
        reason_reg[judge_index]       <= `CPG_CHAN_REASON_LOST;
        count_reg[judge_index]        <= 8'd0;
        enable_reg[judge_index]       <= 1'b0;
        loss_pending_reg[judge_index] <= 1'b1;
      end else if (judge_active && judge_move) begin
        state_reg[judge_index]  <= judge_next_state;
        reason_reg[judge_index] <= judge_next_reason;
        count_reg[judge_index]  <= 8'd0;
      end else if (judge_active) begin
        count_reg[judge_index] <= judge_condition ? judge_count_next : 8'd0;
      end
    end else if (do_commit) begin
      case (commit_kind)
        `CPG_CHAN_COMMIT_START: begin
          state_reg[commit_index]        <= start_state;
          reason_reg[commit_index]       <= `CPG_CHAN_REASON_COMMAND;
          run_reg[commit_index]          <= commit_run_next;
          seq_reg[commit_index]          <= commit_seq_next;
          count_reg[commit_index]        <= 8'd0;
          enable_reg[commit_index]       <= 1'b1;
          loss_pending_reg[commit_index] <= 1'b0;
        end
        `CPG_CHAN_COMMIT_STOP: begin
          state_reg[commit_index]        <= `CPG_CH_IDLE;
          reason_reg[commit_index]       <= `CPG_CHAN_REASON_COMMAND;
          seq_reg[commit_index]          <= commit_seq_next;
          count_reg[commit_index]        <= 8'd0;
          enable_reg[commit_index]       <= 1'b0;
          loss_pending_reg[commit_index] <= 1'b0;
        end
        `CPG_CHAN_COMMIT_LOSS: begin
          seq_reg[commit_index]          <= commit_seq_next;
          loss_pending_reg[commit_index] <= 1'b0;
        end
        `CPG_CHAN_COMMIT_HANDOVER: begin
          state_reg[commit_index]        <= `CPG_CH_HANDOVER;
          reason_reg[commit_index]       <= `CPG_CHAN_REASON_COMMAND;
          count_reg[commit_index]        <= 8'd0;
          enable_reg[commit_index]       <= 1'b1;
          loss_pending_reg[commit_index] <= 1'b0;
        end
        `CPG_CHAN_COMMIT_DROP: begin
          state_reg[commit_index]  <= `CPG_CH_IDLE;
          reason_reg[commit_index] <= `CPG_CHAN_REASON_COMMAND;
          count_reg[commit_index]  <= 8'd0;
          enable_reg[commit_index] <= 1'b0;
        end
        default: ;
      endcase
    end
  end

  // loop commands, state events and counters
  always @(posedge clk) begin
    if (!rst_n) begin
      loop_cmd_valid_reg   <= 1'b0;
      loop_cmd_channel_reg <= {`CPG_CH_W{1'b0}};
      loop_cmd_run_reg     <= {`CPG_RUN_W{1'b0}};
      loop_cmd_kind_reg    <= `CPG_CMD_NONE;
      loop_cmd_mode_reg    <= `CPG_MODE_OFF;
      loop_cmd_aiding_reg  <= {`CPG_AID_W{1'b0}};
      state_event_reg      <= 1'b0;
      losses_reg           <= 32'd0;
      breaks_reg           <= 32'd0;
    end else begin
      loop_cmd_valid_reg  <= 1'b0;
      loop_cmd_aiding_reg <= {`CPG_AID_W{1'b0}};
      state_event_reg     <= 1'b0;
      if (time_break) begin
        breaks_reg <= breaks_reg + 1'b1;
        for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
          if (state_reg[ch] != `CPG_CH_IDLE) begin
            state_event_reg <= 1'b1;
          end
        end
      end else if (judge) begin
        if (judge_active && judge_lost) begin
          loop_cmd_valid_reg   <= 1'b1;
          loop_cmd_channel_reg <= status_channel_reg;
          loop_cmd_run_reg     <= judge_run;
          loop_cmd_kind_reg    <= `CPG_CMD_STOP;
          loop_cmd_mode_reg    <= `CPG_MODE_OFF;
          state_event_reg      <= 1'b1;
          losses_reg           <= losses_reg + 1'b1;
        end else if (judge_active && judge_move) begin
          loop_cmd_valid_reg   <= 1'b1;
          loop_cmd_channel_reg <= status_channel_reg;
          loop_cmd_run_reg     <= judge_run;
          loop_cmd_kind_reg    <= `CPG_LOOP_CMD_MODE;
          loop_cmd_mode_reg    <= judge_next_mode;
          state_event_reg      <= 1'b1;
        end
      end else if (do_commit) begin
        if (commit_kind == `CPG_CHAN_COMMIT_START) begin
          loop_cmd_valid_reg   <= 1'b1;
          loop_cmd_channel_reg <= commit_channel;
          loop_cmd_run_reg     <= commit_run_next;
          loop_cmd_kind_reg    <= `CPG_CMD_START;
          loop_cmd_mode_reg    <= commit_mode;
          loop_cmd_aiding_reg  <= commit_aiding;
          state_event_reg      <= (commit_old_state != start_state);
        end else if (commit_kind == `CPG_CHAN_COMMIT_STOP) begin
          loop_cmd_valid_reg   <= 1'b1;
          loop_cmd_channel_reg <= commit_channel;
          loop_cmd_run_reg     <= commit_run;
          loop_cmd_kind_reg    <= `CPG_CMD_STOP;
          loop_cmd_mode_reg    <= `CPG_MODE_OFF;
          state_event_reg      <= (commit_old_state != `CPG_CH_IDLE);
        end else if (commit_kind == `CPG_CHAN_COMMIT_HANDOVER) begin
          state_event_reg <= (commit_old_state != `CPG_CH_HANDOVER);
        end else if (commit_kind == `CPG_CHAN_COMMIT_DROP) begin
          state_event_reg <= (commit_old_state != `CPG_CH_IDLE);
        end
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // Only the lock and loss bits drive the state machines. C/N0 and the other
  // bits are for the measurement records.
  wire unused_status = &{1'b0, lstat_data};
  // verilator lint_on UNUSEDSIGNAL

  // flattened views
  genvar g;
  generate
    for (g = 0; g < NUM_CH; g = g + 1) begin : g_view
      assign state[g*`CPG_CH_STATE_W+:`CPG_CH_STATE_W]        = state_reg[g];
      assign reason[g*`CPG_CHAN_REASON_W+:`CPG_CHAN_REASON_W] = reason_reg[g];
      assign run[g*`CPG_RUN_W+:`CPG_RUN_W]                    = run_reg[g];
      assign seq[g*`CPG_SEQ_W+:`CPG_SEQ_W]                    = seq_reg[g];
    end
  endgenerate

  assign enable           = enable_reg;
  assign loss_pending     = loss_pending_reg;
  assign loop_cmd_valid   = loop_cmd_valid_reg;
  assign loop_cmd_channel = loop_cmd_channel_reg;
  assign loop_cmd_run     = loop_cmd_run_reg;
  assign loop_cmd_kind    = loop_cmd_kind_reg;
  assign loop_cmd_mode    = loop_cmd_mode_reg;
  assign loop_cmd_aiding  = loop_cmd_aiding_reg;
  assign state_event      = state_event_reg;
  assign losses           = losses_reg;
  assign breaks           = breaks_reg;

endmodule
