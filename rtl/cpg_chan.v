// Channel control: registers, command engine, state machines and mailbox.
//
// A serial command engine serves the register port and the pending loss stops.
// It reads a START's staged words from the staging RAM, checks the block
// against the band's current block, and commits in one cycle: mailbox entry,
// run and sequence numbers, channel state and the loop command. The register
// write of a command is answered only after its commit or refusal. A HANDOVER
// commits in two steps: the channel enters HANDOVER and the request goes to the
// fast-forward engine, and the engine's answer comes back through this engine
// as a START at the armed block, or as a drop back to IDLE. An AIDING changes
// no channel state. It hands the staged aiding word and its block to the loop,
// and with FLUSH it holds the register answer until cpg_pred has moved the ring.
`include "cpg_defs.vh"
`include "cpg_chan_defs.vh"

module cpg_chan #(
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,

    // register port
    input                        reg_req_valid,
    input                        reg_req_write,
    input  [`CPG_REG_ADDR_W-1:0] reg_req_addr,
    input  [`CPG_REG_DATA_W-1:0] reg_req_wdata,
    output                       reg_rsp_valid,
    output [`CPG_REG_DATA_W-1:0] reg_rsp_rdata,
    output                       reg_rsp_error,
    output [     `CPG_IRQ_W-1:0] irq_event,

    input time_break,

    // band streams, for the current block
    input                    l1_stream_valid,
    input [`CPG_INDEX_W-1:0] l1_stream_index,
    input                    l5_stream_valid,
    input [`CPG_INDEX_W-1:0] l5_stream_index,

    // mailbox lookups by the lanes
    input  [           `CPG_MAX_LANES-1:0] mbox_req_valid,
    output [           `CPG_MAX_LANES-1:0] mbox_req_ready,
    input  [ `CPG_MAX_LANES*`CPG_CH_W-1:0] mbox_req_channel,
    output [           `CPG_MAX_LANES-1:0] mbox_rsp_valid,
    output [`CPG_MAX_LANES*`CPG_CMD_W-1:0] mbox_rsp_data,

    input  [           `CPG_MAX_CH-1:0] chan_running,
    input  [`CPG_MAX_CH*`CPG_RUN_W-1:0] chan_run,
    input  [`CPG_MAX_CH*`CPG_SEQ_W-1:0] chan_cmd_seq,
    output [           `CPG_MAX_CH-1:0] chan_enable,

    // loop commands and status
    output                    loop_cmd_valid,
    output [   `CPG_CH_W-1:0] loop_cmd_channel,
    output [  `CPG_RUN_W-1:0] loop_cmd_run,
    output [             1:0] loop_cmd_kind,
    output [ `CPG_MODE_W-1:0] loop_cmd_mode,
    output [  `CPG_AID_W-1:0] loop_cmd_aiding,
    input                     lstat_valid,
    input  [   `CPG_CH_W-1:0] lstat_channel,
    input  [`CPG_LSTAT_W-1:0] lstat_data,

    // aiding changes to the loop
    output                    loop_aid_valid,
    output [   `CPG_CH_W-1:0] loop_aid_channel,
    output [  `CPG_AID_W-1:0] loop_aid_word,
    output [`CPG_BLOCK_W-1:0] loop_aid_block,

    // prediction flush
    output                     flush_valid,
    output [`CPG_TARGET_W-1:0] flush_target,
    output [ `CPG_BLOCK_W-1:0] flush_block,
    input                      flush_done,

    // handover result lookup
    output                   ho_req_valid,
    input                    ho_req_ready,
    output [           15:0] ho_req_result,
    output [            2:0] ho_req_peak,
    input                    ho_rsp_valid,
    input                    ho_rsp_ok,
    input  [`CPG_SEED_W-1:0] ho_rsp_seed,

    // target configuration lookup
    output                     tcfg_req_valid,
    input                      tcfg_req_ready,
    output [`CPG_TARGET_W-1:0] tcfg_req_target,
    input                      tcfg_rsp_valid,
    input  [  `CPG_TCFG_W-1:0] tcfg_rsp_data,

    // segment lookups of the handover engine
    output                     seg_req_valid,
    input                      seg_req_ready,
    output [`CPG_TARGET_W-1:0] seg_req_target,
    input                      seg_rsp_valid,
    input                      seg_rsp_present,
    input  [   `CPG_SEG_W-1:0] seg_rsp_data,
    output                     seg_pop_valid,
    output [`CPG_TARGET_W-1:0] seg_pop_target,

    // DMA read client
    output                       rd_req_valid,
    input                        rd_req_ready,
    output [    `CPG_RING_W-1:0] rd_req_ring,
    output [`CPG_RD_COUNT_W-1:0] rd_req_count,
    input                        rd_data_valid,
    input  [`CPG_AXI_DATA_W-1:0] rd_data,
    input                        rd_data_last,
    input                        rd_done_valid,
    input  [`CPG_RD_COUNT_W-1:0] rd_done_count,
    input                        rd_done_error
);

  localparam NUM_CH = L5_EN ? (`CPG_NUM_L1_CH + `CPG_NUM_L5_CH) : `CPG_NUM_L1_CH;
  localparam INDEX_W = $clog2(NUM_CH);
  localparam [31:0] LAST_CH_WORD = NUM_CH - 1;
  localparam [`CPG_CH_W-1:0] LAST_CH = LAST_CH_WORD[`CPG_CH_W-1:0];
  localparam [INDEX_W-1:0] LAST_INDEX = LAST_CH_WORD[INDEX_W-1:0];
  localparam CH_SPAN = 1 << `CPG_CH_W;
  localparam CH_PAD = CH_SPAN - NUM_CH;
  localparam [31:0] FIRST_L5_CH_WORD = `CPG_NUM_L1_CH;
  localparam [`CPG_CH_W-1:0] FIRST_L5_CH = FIRST_L5_CH_WORD[`CPG_CH_W-1:0];
  localparam STAGE_DEPTH = NUM_CH * `CPG_CHAN_STAGE_WORDS;
  localparam STAGE_ADDR_W = 10;
  localparam STATE_WORDS = 20;
  localparam [4:0] START_READS = 5'd22;
  localparam [4:0] STOP_READS = 5'd1;

  // engine states
  localparam [3:0] E_IDLE = 4'd0;
  localparam [3:0] E_REQUEST = 4'd1;
  localparam [3:0] E_RAM_DATA = 4'd2;
  localparam [3:0] E_CMD_READ = 4'd3;
  localparam [3:0] E_CMD_LAST = 4'd4;
  localparam [3:0] E_CMD_CHECK = 4'd5;
  localparam [3:0] E_CMD_COMMIT = 4'd6;
  localparam [3:0] E_LOSS = 4'd7;
  localparam [3:0] E_HANDOVER = 4'd8;
  localparam [3:0] E_FLUSH = 4'd9;
  localparam [4:0] HANDOVER_READS = 5'd24;
  localparam [4:0] AIDING_READS = 5'd1;
  localparam [1:0] CARRIER_RESERVED = 2'd3;

  // A flush that cpg_pred has not finished by this age of the request is
  // answered anyway, so that the register port keeps its 64-cycle limit.
  localparam [5:0] FLUSH_ANSWER_AGE = 6'd56;

  // Register the time break before it fans out to every channel and into the
  // mailbox grant, which the lanes see combinationally.
  reg break_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      break_reg <= 1'b0;
    end else begin
      break_reg <= time_break;
    end
  end

  // ---------------------------------------------------------------------
  // Current blocks of the bands
  // ---------------------------------------------------------------------
  reg [`CPG_BLOCK_W-1:0] l1_block_reg;
  reg [`CPG_BLOCK_W-1:0] l1_block_next_reg;
  reg [`CPG_BLOCK_W-1:0] l5_block_reg;
  reg [`CPG_BLOCK_W-1:0] l5_block_next_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      l1_block_reg      <= {`CPG_BLOCK_W{1'b0}};
      l1_block_next_reg <= 32'd2;
      l5_block_reg      <= {`CPG_BLOCK_W{1'b0}};
      l5_block_next_reg <= 32'd2;
    end else begin
      if (l1_stream_valid) begin
        l1_block_reg      <= l1_stream_index[`CPG_BLOCK_LOG2+:`CPG_BLOCK_W];
        l1_block_next_reg <= l1_stream_index[`CPG_BLOCK_LOG2+:`CPG_BLOCK_W] + 32'd2;
      end
      if (L5_EN != 0 && l5_stream_valid) begin
        l5_block_reg      <= l5_stream_index[`CPG_BLOCK_LOG2+:`CPG_BLOCK_W];
        l5_block_next_reg <= l5_stream_index[`CPG_BLOCK_LOG2+:`CPG_BLOCK_W] + 32'd2;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Register request decode
  // ---------------------------------------------------------------------
  reg req_pending_reg;
  reg req_write_reg;
  reg [`CPG_REG_ADDR_W-1:0] req_addr_reg;
  reg [`CPG_REG_DATA_W-1:0] req_wdata_reg;

  wire req_global = (req_addr_reg[15:10] == 6'b000011);
  wire req_channel_region = (req_addr_reg[15:13] == 3'b010);
  wire [`CPG_CH_W-1:0] req_ch = req_addr_reg[12:7];
  wire [4:0] req_word = req_addr_reg[6:2];
  wire [7:0] req_global_word = req_addr_reg[9:2];
  wire req_ch_ok = req_channel_region && (req_ch <= LAST_CH);
  wire [INDEX_W-1:0] req_index = req_ch[INDEX_W-1:0];

  // per-channel word classes
  wire word_cmd = (req_word == `CPG_CHREG_CMD);
  wire word_status = (req_word == `CPG_CHREG_STATUS);
  wire word_result = (req_word == `CPG_CHREG_RESULT);
  wire word_last_block = (req_word == `CPG_CHREG_LAST_BLOCK);
  wire word_aiding = (req_word == `CPG_CHREG_AIDING);
  wire word_staged = (req_word == `CPG_CHREG_BLOCK) || (req_word == `CPG_CHREG_MODE) ||
      (req_word == `CPG_CHREG_HANDOVER) ||
      ((req_word >= `CPG_CHREG_STATE_FIRST) && (req_word <= `CPG_CHREG_STATE_LAST));
  wire word_mapped = word_cmd || word_status || word_result || word_last_block || word_staged ||
      word_aiding;
  wire word_read_only = word_status || word_result || word_last_block;

  // staging RAM word of a register
  reg [4:0] req_stage_index;
  reg [31:0] req_write_mask;

  always @* begin
    if (req_word == `CPG_CHREG_BLOCK) begin
      req_stage_index = `CPG_CHAN_STAGE_BLOCK;
    end else if (req_word == `CPG_CHREG_MODE) begin
      req_stage_index = `CPG_CHAN_STAGE_MODE;
    end else if (req_word == `CPG_CHREG_LAST_BLOCK) begin
      req_stage_index = `CPG_CHAN_STAGE_LAST_BLOCK;
    end else if (req_word == `CPG_CHREG_HANDOVER) begin
      req_stage_index = `CPG_CHAN_STAGE_HANDOVER;
    end else begin
      req_stage_index = req_word - 5'd2;
    end
    case (req_word)
      `CPG_CHREG_MODE: req_write_mask = 32'h0000_0003;
      `CPG_CHREG_CODE_CHIP: req_write_mask = 32'h0000_3fff;
      `CPG_CHREG_CODE_FRAC1: req_write_mask = 32'h0000_00ff;
      `CPG_CHREG_SEC_INDEX: req_write_mask = 32'h0000_07ff;
      `CPG_CHREG_PN_SEED: req_write_mask = 32'h007f_ffff;
      `CPG_CHREG_HANDOVER: req_write_mask = 32'h0007_ffff;
      default: req_write_mask = 32'hffff_ffff;
    endcase
  end

  // global word classes
  wire global_lock_config = (req_global_word == `CPG_CHG_LOCK_CONFIG);
  reg  global_mapped;

  always @* begin
    case (req_global_word)
      `CPG_CHG_STATE0, 8'h01, 8'h02, 8'h03, `CPG_CHG_STATE4, `CPG_CHG_ACTIVE_LO,
          `CPG_CHG_ACTIVE_HI, `CPG_CHG_ENABLE_LO, `CPG_CHG_ENABLE_HI, `CPG_CHG_RUNNING_LO,
          `CPG_CHG_RUNNING_HI, `CPG_CHG_BLOCK_L1, `CPG_CHG_BLOCK_L5, `CPG_CHG_ACCEPTED,
          `CPG_CHG_REFUSED, `CPG_CHG_LOSSES, `CPG_CHG_BREAKS, `CPG_CHG_LOCK_CONFIG:
      global_mapped = 1'b1;
      default: global_mapped = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------
  // Channel state
  // ---------------------------------------------------------------------
  wire [   NUM_CH*`CPG_CH_STATE_W-1:0] ch_state;
  wire [NUM_CH*`CPG_CHAN_REASON_W-1:0] ch_reason;
  wire [        NUM_CH*`CPG_RUN_W-1:0] ch_run;
  wire [        NUM_CH*`CPG_SEQ_W-1:0] ch_seq;
  wire [                   NUM_CH-1:0] ch_enable;
  wire [                   NUM_CH-1:0] ch_loss_pending;
  wire                                 commit_ready;
  reg                                  commit_valid;
  reg  [                `CPG_CH_W-1:0] commit_channel;
  reg  [       `CPG_CHAN_COMMIT_W-1:0] commit_kind;
  wire [              `CPG_MODE_W-1:0] commit_mode;
  wire [               `CPG_AID_W-1:0] commit_aiding;
  wire [               `CPG_RUN_W-1:0] commit_run_next;
  wire [               `CPG_SEQ_W-1:0] commit_seq_next;
  wire                                 state_event;
  wire [                         31:0] losses;
  wire [                         31:0] breaks;
  reg  [                          7:0] fll_count_reg;
  reg  [                          7:0] pll_count_reg;
  reg  [                          7:0] unlock_count_reg;
  reg  [              `CPG_MODE_W-1:0] cmd_mode_reg;

  cpg_chan_state #(
      .NUM_CH(NUM_CH)
  ) u_state (
      .clk             (clk),
      .rst_n           (rst_n),
      .time_break      (break_reg),
      .fll_count       (fll_count_reg),
      .pll_count       (pll_count_reg),
      .unlock_count    (unlock_count_reg),
      .lstat_valid     (lstat_valid),
      .lstat_channel   (lstat_channel),
      .lstat_data      (lstat_data),
      .commit_ready    (commit_ready),
      .commit_valid    (commit_valid),
      .commit_channel  (commit_channel),
      .commit_kind     (commit_kind),
      .commit_mode     (commit_mode),
      .commit_aiding   (commit_aiding),
      .commit_run_next (commit_run_next),
      .commit_seq_next (commit_seq_next),
      .lane_run        (chan_run[NUM_CH*`CPG_RUN_W-1:0]),
      .lane_seq        (chan_cmd_seq[NUM_CH*`CPG_SEQ_W-1:0]),
      .state           (ch_state),
      .reason          (ch_reason),
      .run             (ch_run),
      .seq             (ch_seq),
      .enable          (ch_enable),
      .loss_pending    (ch_loss_pending),
      .loop_cmd_valid  (loop_cmd_valid),
      .loop_cmd_channel(loop_cmd_channel),
      .loop_cmd_run    (loop_cmd_run),
      .loop_cmd_kind   (loop_cmd_kind),
      .loop_cmd_mode   (loop_cmd_mode),
      .loop_cmd_aiding (loop_cmd_aiding),
      .state_event     (state_event),
      .losses          (losses),
      .breaks          (breaks)
  );

  // ---------------------------------------------------------------------
  // Command engine
  // ---------------------------------------------------------------------
  reg [3:0] engine_reg;
  reg [3:0] engine_next;
  reg prefer_loss_reg;
  reg break_seen_reg;
  reg [`CPG_CH_W-1:0] engine_ch_reg;
  reg [`CPG_CHAN_CMD_W-1:0] cmd_kind_reg;
  reg cmd_next_reg;
  reg cmd_flush_reg;
  reg [4:0] read_index_reg;
  reg [4:0] read_count_reg;
  reg capture_valid_reg;
  reg [4:0] capture_index_reg;
  reg [`CPG_BLOCK_W-1:0] cmd_block_reg;
  reg [STATE_WORDS*32-1:0] stage_words_reg;
  reg [`CPG_BLOCK_W-1:0] block_used_reg;
  reg [`CPG_CHAN_REFUSE_W-1:0] refuse_reg;
  reg [`CPG_CHAN_RESULT_W-1:0] result_reg[0:NUM_CH-1];
  reg [NUM_CH-1:0] last_block_valid_reg;
  reg [31:0] accepted_reg;
  reg [31:0] refused_reg;
  reg cmd_event_reg;
  reg [`CPG_CHAN_HO_W-1:0] handover_word_reg;
  reg ho_active_reg;
  reg ho_request_reg;
  reg ho_done_reg;
  reg [`CPG_CH_W-1:0] ho_channel_reg;
  reg [15:0] ho_result_reg;
  reg [2:0] ho_peak_reg;
  reg rsp_valid_reg;
  reg [`CPG_REG_DATA_W-1:0] rsp_rdata_reg;
  reg rsp_error_reg;
  reg [5:0] req_age_reg;
  reg [`CPG_AID_W-1:0] aid_stage_reg[0:NUM_CH-1];
  reg flush_wait_reg;
  reg loop_aid_valid_reg;
  reg [`CPG_CH_W-1:0] loop_aid_channel_reg;
  reg [`CPG_AID_W-1:0] loop_aid_word_reg;
  reg [`CPG_BLOCK_W-1:0] loop_aid_block_reg;
  reg flush_valid_reg;
  reg [`CPG_TARGET_W-1:0] flush_target_reg;
  reg [`CPG_BLOCK_W-1:0] flush_block_reg;

  wire [INDEX_W-1:0] engine_index = engine_ch_reg[INDEX_W-1:0];
  wire engine_loss_pending = (engine_index <= LAST_INDEX) ? ch_loss_pending[engine_index] : 1'b0;
  wire engine_last_block_valid =
      (engine_index <= LAST_INDEX) ? last_block_valid_reg[engine_index] : 1'b0;

  // lowest channel with a pending loss stop
  reg [`CPG_CH_W-1:0] loss_ch;
  reg loss_any;
  integer scan;

  always @* begin
    loss_any = 1'b0;
    loss_ch  = {`CPG_CH_W{1'b0}};
    for (scan = NUM_CH - 1; scan >= 0; scan = scan - 1) begin
      if (ch_loss_pending[scan]) begin
        loss_any = 1'b1;
        loss_ch  = scan[`CPG_CH_W-1:0];
      end
    end
  end

  // band of the engine's channel
  wire engine_l5 = (L5_EN != 0) && (engine_ch_reg >= FIRST_L5_CH);
  wire [`CPG_BLOCK_W-1:0] engine_block_next = engine_l5 ? l5_block_next_reg : l1_block_next_reg;
  // verilator lint_off UNUSEDSIGNAL
  // Only the sign of the difference decides lateness.
  wire [`CPG_BLOCK_W-1:0] block_margin = cmd_block_reg - engine_block_next;
  // verilator lint_on UNUSEDSIGNAL
  wire block_late = block_margin[`CPG_BLOCK_W-1];

  // Channel fields padded with zeros to every channel number, so that no read
  // by number passes their end
  wire [CH_SPAN*`CPG_RUN_W-1:0] run_by_ch = {{(CH_PAD * `CPG_RUN_W) {1'b0}}, ch_run};
  wire [CH_SPAN*`CPG_SEQ_W-1:0] seq_by_ch = {{(CH_PAD * `CPG_SEQ_W) {1'b0}}, ch_seq};
  wire [CH_SPAN*`CPG_CH_STATE_W-1:0] state_by_ch = {{(CH_PAD * `CPG_CH_STATE_W) {1'b0}}, ch_state};
  wire [CH_SPAN*`CPG_CHAN_REASON_W-1:0] reason_by_ch = {
    {(CH_PAD * `CPG_CHAN_REASON_W) {1'b0}}, ch_reason
  };
  wire [CH_SPAN-1:0] running_by_ch = {{(CH_SPAN - `CPG_MAX_CH) {1'b0}}, chan_running};

  // run and state of the engine's channel
  wire [`CPG_RUN_W-1:0] engine_run = run_by_ch[engine_ch_reg*`CPG_RUN_W+:`CPG_RUN_W];
  wire [`CPG_CH_STATE_W-1:0] engine_state =
      state_by_ch[engine_ch_reg*`CPG_CH_STATE_W+:`CPG_CH_STATE_W];
  wire engine_running = running_by_ch[engine_ch_reg];
  wire commit_fire;
  wire commit_start = (commit_kind == `CPG_CHAN_COMMIT_START);
  wire command_handover = (cmd_kind_reg == `CPG_CHAN_CMD_HANDOVER);
  wire command_aiding = (cmd_kind_reg == `CPG_CHAN_CMD_AIDING);
  wire command_known = (cmd_kind_reg != `CPG_CHAN_CMD_NONE) &&
      (cmd_kind_reg <= `CPG_CHAN_CMD_AIDING);
  wire engine_active = (engine_state == `CPG_CH_PULL_IN) ||
      (engine_state == `CPG_CH_PLL_LOCK) || (engine_state == `CPG_CH_TRACKING);
  wire [`CPG_AID_W-1:0] engine_aiding =
      (engine_index <= LAST_INDEX) ? aid_stage_reg[engine_index] : {`CPG_AID_W{1'b0}};

  // The state can leave the running ones between the check and the commit,
  // when a status word reports a loss, so an AIDING looks at it again there.
  wire aiding_commit = (engine_reg == E_CMD_COMMIT) && command_aiding;
  wire aiding_lapsed = aiding_commit && !engine_active;

  // handover engine
  wire ff_req_ready;
  wire ff_done_valid;
  wire [`CPG_CH_W-1:0] ff_done_channel;
  wire ff_done_ok;
  wire [3:0] ff_done_reason;
  wire [`CPG_BLOCK_W-1:0] ff_done_block;
  wire [`CPG_NCO_STATE_W-1:0] ff_done_state;
  wire [31:0] ff_done_cycles;
  wire handover_busy = ho_active_reg || !ff_req_ready;
  wire handover_held = (engine_reg == E_HANDOVER) && (engine_state == `CPG_CH_HANDOVER);

  cpg_chan_ff #(
      .L5_EN(L5_EN)
  ) u_ff (
      .clk            (clk),
      .rst_n          (rst_n),
      .time_break     (break_reg),
      .ff_req_valid   (ho_request_reg),
      .ff_req_ready   (ff_req_ready),
      .ff_req_channel (ho_channel_reg),
      .ff_req_result  (ho_result_reg),
      .ff_req_peak    (ho_peak_reg),
      .ff_done_valid  (ff_done_valid),
      .ff_done_channel(ff_done_channel),
      .ff_done_ok     (ff_done_ok),
      .ff_done_reason (ff_done_reason),
      .ff_done_block  (ff_done_block),
      .ff_done_state  (ff_done_state),
      .ff_done_cycles (ff_done_cycles),
      .l1_stream_valid(l1_stream_valid),
      .l1_stream_index(l1_stream_index),
      .l5_stream_valid(l5_stream_valid),
      .l5_stream_index(l5_stream_index),
      .ho_req_valid   (ho_req_valid),
      .ho_req_ready   (ho_req_ready),
      .ho_req_result  (ho_req_result),
      .ho_req_peak    (ho_req_peak),
      .ho_rsp_valid   (ho_rsp_valid),
      .ho_rsp_ok      (ho_rsp_ok),
      .ho_rsp_seed    (ho_rsp_seed),
      .tcfg_req_valid (tcfg_req_valid),
      .tcfg_req_ready (tcfg_req_ready),
      .tcfg_req_target(tcfg_req_target),
      .tcfg_rsp_valid (tcfg_rsp_valid),
      .tcfg_rsp_data  (tcfg_rsp_data),
      .seg_req_valid  (seg_req_valid),
      .seg_req_ready  (seg_req_ready),
      .seg_req_target (seg_req_target),
      .seg_rsp_valid  (seg_rsp_valid),
      .seg_rsp_present(seg_rsp_present),
      .seg_rsp_data   (seg_rsp_data),
      .seg_pop_valid  (seg_pop_valid),
      .seg_pop_target (seg_pop_target)
  );

  // LAST_BLOCK follows every commit that writes a START or STOP entry, and
  // every accepted AIDING
  wire last_block_write = commit_fire && !aiding_lapsed &&
      (((engine_reg == E_CMD_COMMIT) && !command_handover) ||
      ((engine_reg == E_HANDOVER) && ff_done_ok));

  // staging RAM
  reg stage_en;
  reg stage_we;
  reg [STAGE_ADDR_W-1:0] stage_addr;
  reg [31:0] stage_wdata;
  wire [31:0] stage_rdata;
  wire [STAGE_ADDR_W-1:0] req_stage_base = {req_ch, 4'b0000} + {1'b0, req_ch, 3'b000};
  wire [STAGE_ADDR_W-1:0] engine_stage_base = {engine_ch_reg, 4'b0000} +
      {1'b0, engine_ch_reg, 3'b000};

  always @* begin
    stage_en    = 1'b0;
    stage_we    = 1'b0;
    stage_addr  = req_stage_base + {5'd0, req_stage_index};
    stage_wdata = req_wdata_reg & req_write_mask;
    if (engine_reg == E_REQUEST && req_ch_ok &&
        (word_staged || (word_last_block && !req_write_reg))) begin
      stage_en = 1'b1;
      stage_we = req_write_reg;
    end else if (engine_reg == E_CMD_READ) begin
      stage_en   = 1'b1;
      stage_addr = engine_stage_base + {5'd0, read_index_reg};
    end else if (last_block_write) begin
      stage_en    = 1'b1;
      stage_we    = 1'b1;
      stage_addr  = engine_stage_base + {5'd0, `CPG_CHAN_STAGE_LAST_BLOCK};
      stage_wdata = (engine_reg == E_HANDOVER) ? ff_done_block : block_used_reg;
    end
  end

  cpg_ram_sp #(
      .WIDTH (32),
      .DEPTH (STAGE_DEPTH),
      .ADDR_W(STAGE_ADDR_W)
  ) u_stage_ram (
      .clk  (clk),
      .en   (stage_en),
      .we   (stage_we),
      .addr (stage_addr),
      .wdata(stage_wdata),
      .rdata(stage_rdata)
  );

  // commit gate: the state machines must be free and no time break pending
  wire commit_wanted = ((engine_reg == E_CMD_COMMIT) && (refuse_reg == `CPG_CHAN_REFUSE_NONE)) ||
      ((engine_reg == E_LOSS) && engine_loss_pending) || handover_held;
  assign commit_fire = commit_wanted && commit_ready && !break_reg && !break_seen_reg;

  // an AIDING commits to the loop only, never to the channel state
  wire aid_fire = commit_fire && aiding_commit && !aiding_lapsed;
  wire flush_fire = aid_fire && cmd_flush_reg;

  always @* begin
    commit_valid   = commit_fire && !aiding_commit;
    commit_channel = engine_ch_reg;
    if (engine_reg == E_LOSS) begin
      commit_kind = `CPG_CHAN_COMMIT_LOSS;
    end else if (engine_reg == E_HANDOVER) begin
      commit_kind = ff_done_ok ? `CPG_CHAN_COMMIT_START : `CPG_CHAN_COMMIT_DROP;
    end else if (cmd_kind_reg == `CPG_CHAN_CMD_START) begin
      commit_kind = `CPG_CHAN_COMMIT_START;
    end else if (command_handover) begin
      commit_kind = `CPG_CHAN_COMMIT_HANDOVER;
    end else begin
      commit_kind = `CPG_CHAN_COMMIT_STOP;
    end
  end

  // a handed-over channel starts in pull-in
  assign commit_mode   = (engine_reg == E_HANDOVER) ? `CPG_MODE_FLL : cmd_mode_reg;
  assign commit_aiding = engine_aiding;

  // mailbox entry of a commit
  wire entry_write = commit_valid && (commit_kind != `CPG_CHAN_COMMIT_HANDOVER) &&
      (commit_kind != `CPG_CHAN_COMMIT_DROP);
  wire [`CPG_NCO_STATE_W-1:0] start_state;
  wire [`CPG_NCO_STATE_W-1:0] entry_start_state = (engine_reg == E_HANDOVER) ? ff_done_state :
      start_state;
  wire [`CPG_NCO_STATE_W-1:0] entry_state = commit_start ? entry_start_state :
      {`CPG_NCO_STATE_W{1'b0}};
  reg [`CPG_BLOCK_W-1:0] entry_block;

  always @* begin
    if (engine_reg == E_LOSS) begin
      entry_block = engine_block_next;
    end else if (engine_reg == E_HANDOVER) begin
      entry_block = ff_done_block;
    end else begin
      entry_block = block_used_reg;
    end
  end

  wire [1:0] entry_kind = commit_start ? `CPG_CMD_START : `CPG_CMD_STOP;
  wire [`CPG_RUN_W-1:0] entry_run = commit_start ? commit_run_next : engine_run;
  wire [`CPG_SEQ_W-1:0] entry_seq = commit_seq_next;
  wire [`CPG_CMD_W-1:0] entry = {entry_state, entry_block, entry_kind, entry_run, entry_seq};

  assign start_state[447:0]                = stage_words_reg[447:0];
  assign start_state[`CPG_NCO_CODE_PERIOD] = stage_words_reg[14*32+:32];
  assign start_state[`CPG_NCO_CODE_CHIP]   = stage_words_reg[15*32+:14];
  assign start_state[479:448]              = stage_words_reg[16*32+:32];
  assign start_state[487:480]              = stage_words_reg[17*32+:8];
  assign start_state[`CPG_NCO_SEC_INDEX]   = stage_words_reg[18*32+:11];
  assign start_state[`CPG_NCO_PN]          = stage_words_reg[19*32+:23];
  assign start_state[`CPG_NCO_SPARE]       = {22{1'b0}};

  cpg_chan_mbox #(
      .NUM_CH(NUM_CH)
  ) u_mbox (
      .clk             (clk),
      .rst_n           (rst_n),
      .time_break      (break_reg),
      .wr_valid        (entry_write),
      .wr_index        (engine_index),
      .wr_data         (entry),
      .mbox_req_valid  (mbox_req_valid),
      .mbox_req_ready  (mbox_req_ready),
      .mbox_req_channel(mbox_req_channel),
      .mbox_rsp_valid  (mbox_rsp_valid),
      .mbox_rsp_data   (mbox_rsp_data)
  );

  // register read data of flop registers
  wire [NUM_CH*4-1:0] state_nibbles;
  wire [       255:0] state_words;
  wire [        63:0] active_bits;
  wire [        63:0] enable_bits;
  wire [        63:0] running_bits;
  reg  [        31:0] flop_rdata;

  genvar g;
  generate
    for (g = 0; g < NUM_CH; g = g + 1) begin : g_summary
      assign state_nibbles[g*4+:4] = {1'b0, ch_state[g*`CPG_CH_STATE_W+:`CPG_CH_STATE_W]};
      assign active_bits[g] = (ch_state[g*`CPG_CH_STATE_W+:`CPG_CH_STATE_W] != `CPG_CH_IDLE);
      assign running_bits[g] = chan_running[g];
    end
    for (g = NUM_CH; g < 64; g = g + 1) begin : g_summary_pad
      assign active_bits[g]  = 1'b0;
      assign running_bits[g] = 1'b0;
    end
  endgenerate

  assign state_words = {{(256 - NUM_CH * 4) {1'b0}}, state_nibbles};
  assign enable_bits = {{(64 - NUM_CH) {1'b0}}, ch_enable};

  wire [`CPG_CH_STATE_W-1:0] req_state = state_by_ch[req_ch*`CPG_CH_STATE_W+:`CPG_CH_STATE_W];
  wire [`CPG_CHAN_REASON_W-1:0] req_reason =
      reason_by_ch[req_ch*`CPG_CHAN_REASON_W+:`CPG_CHAN_REASON_W];
  wire [`CPG_RUN_W-1:0] req_run = run_by_ch[req_ch*`CPG_RUN_W+:`CPG_RUN_W];
  wire [`CPG_SEQ_W-1:0] req_seq = seq_by_ch[req_ch*`CPG_SEQ_W+:`CPG_SEQ_W];
  wire [31:0] req_status = {
    6'd0,
    running_bits[req_ch],
    (req_index <= LAST_INDEX) ? ch_enable[req_index] : 1'b0,
    req_seq,
    req_run,
    1'b0,
    req_reason,
    1'b0,
    req_state
  };

  always @* begin
    flop_rdata = 32'd0;
    if (req_global) begin
      case (req_global_word)
        8'h00, 8'h01, 8'h02, 8'h03, 8'h04: flop_rdata = state_words[req_global_word[2:0]*32+:32];
        `CPG_CHG_ACTIVE_LO: flop_rdata = active_bits[31:0];
        `CPG_CHG_ACTIVE_HI: flop_rdata = active_bits[63:32];
        `CPG_CHG_ENABLE_LO: flop_rdata = enable_bits[31:0];
        `CPG_CHG_ENABLE_HI: flop_rdata = enable_bits[63:32];
        `CPG_CHG_RUNNING_LO: flop_rdata = running_bits[31:0];
        `CPG_CHG_RUNNING_HI: flop_rdata = running_bits[63:32];
        `CPG_CHG_BLOCK_L1: flop_rdata = l1_block_reg;
        `CPG_CHG_BLOCK_L5: flop_rdata = l5_block_reg;
        `CPG_CHG_ACCEPTED: flop_rdata = accepted_reg;
        `CPG_CHG_REFUSED: flop_rdata = refused_reg;
        `CPG_CHG_LOSSES: flop_rdata = losses;
        `CPG_CHG_BREAKS: flop_rdata = breaks;
        `CPG_CHG_LOCK_CONFIG: flop_rdata = {8'd0, unlock_count_reg, pll_count_reg, fll_count_reg};
        default: flop_rdata = 32'd0;
      endcase
    end else if (word_status) begin
      flop_rdata = req_status;
    end else if (word_result) begin
      flop_rdata = {
        {(32 - `CPG_CHAN_RESULT_W) {1'b0}},
        (req_index <= LAST_INDEX) ? result_reg[req_index] : {`CPG_CHAN_RESULT_W{1'b0}}
      };
    end else if (word_aiding) begin
      flop_rdata = {
        {(32 - `CPG_AID_W) {1'b0}},
        (req_index <= LAST_INDEX) ? aid_stage_reg[req_index] : {`CPG_AID_W{1'b0}}
      };
    end
  end

  // request outcome in E_REQUEST
  wire aiding_reserved = word_aiding && req_write_reg &&
      (req_wdata_reg[`CPG_AID_CARRIER] == CARRIER_RESERVED);
  wire req_error = req_global ? (!global_mapped || (req_write_reg && !global_lock_config)) :
      (!req_ch_ok || !word_mapped || (req_write_reg && word_read_only) || aiding_reserved);
  wire req_ram_read = !req_global && !req_write_reg && (word_staged || word_last_block);
  wire req_command = !req_global && req_write_reg && word_cmd;

  // engine sequence
  always @* begin
    engine_next = engine_reg;
    case (engine_reg)
      E_IDLE: begin
        if (ho_done_reg) begin
          engine_next = E_HANDOVER;
        end else if (loss_any && (prefer_loss_reg || !req_pending_reg)) begin
          engine_next = E_LOSS;
        end else if (req_pending_reg) begin
          engine_next = E_REQUEST;
        end
      end
      E_REQUEST: begin
        if (req_error) begin
          engine_next = E_IDLE;
        end else if (req_ram_read) begin
          engine_next = E_RAM_DATA;
        end else if (req_command) begin
          engine_next = E_CMD_READ;
        end else begin
          engine_next = E_IDLE;
        end
      end
      E_RAM_DATA: engine_next = E_IDLE;
      E_CMD_READ: begin
        if (read_count_reg == 5'd0) begin
          engine_next = E_CMD_CHECK;
        end else if (read_index_reg == read_count_reg - 5'd1) begin
          engine_next = E_CMD_LAST;
        end
      end
      E_CMD_LAST: engine_next = E_CMD_CHECK;
      E_CMD_CHECK: engine_next = E_CMD_COMMIT;
      E_CMD_COMMIT: begin
        if (flush_fire) begin
          engine_next = E_FLUSH;
        end else if (refuse_reg != `CPG_CHAN_REFUSE_NONE || break_seen_reg || break_reg ||
                     commit_fire) begin
          engine_next = E_IDLE;
        end
      end
      E_FLUSH: begin
        if (flush_done || req_age_reg >= FLUSH_ANSWER_AGE) begin
          engine_next = E_IDLE;
        end
      end
      E_LOSS: begin
        if (commit_fire || break_reg || break_seen_reg || !engine_loss_pending) begin
          engine_next = E_IDLE;
        end
      end
      E_HANDOVER: begin
        if (commit_fire || break_reg || break_seen_reg || !handover_held) begin
          engine_next = E_IDLE;
        end
      end
      default: engine_next = E_IDLE;
    endcase
  end

  wire [`CPG_CHAN_CMD_W-1:0] req_kind = req_wdata_reg[`CPG_CHAN_CMD_KIND];
  wire command_done = (engine_reg == E_CMD_COMMIT) && (engine_next != E_CMD_COMMIT);
  wire command_answer = (command_done && (engine_next == E_IDLE)) ||
      ((engine_reg == E_FLUSH) && (engine_next == E_IDLE));
  reg [`CPG_CHAN_REFUSE_W-1:0] final_refuse;

  always @* begin
    if (refuse_reg != `CPG_CHAN_REFUSE_NONE) begin
      final_refuse = refuse_reg;
    end else if (!commit_fire) begin
      final_refuse = `CPG_CHAN_REFUSE_TIME_BREAK;
    end else if (aiding_lapsed) begin
      final_refuse = `CPG_CHAN_REFUSE_NOT_RUNNING;
    end else begin
      final_refuse = `CPG_CHAN_REFUSE_NONE;
    end
  end

  wire handover_done = (engine_reg == E_HANDOVER) && (engine_next == E_IDLE);
  wire handover_kept = commit_fire && ff_done_ok;
  wire [3:0] handover_code = commit_fire ? ff_done_reason : `CPG_CHAN_REFUSE_TIME_BREAK;
  integer ch;

  always @(posedge clk) begin
    if (!rst_n) begin
      engine_reg           <= E_IDLE;
      prefer_loss_reg      <= 1'b0;
      break_seen_reg       <= 1'b0;
      engine_ch_reg        <= {`CPG_CH_W{1'b0}};
      cmd_kind_reg         <= `CPG_CHAN_CMD_NONE;
      cmd_next_reg         <= 1'b0;
      cmd_flush_reg        <= 1'b0;
      cmd_mode_reg         <= `CPG_MODE_OFF;
      read_index_reg       <= 5'd0;
      read_count_reg       <= 5'd0;
      capture_valid_reg    <= 1'b0;
      capture_index_reg    <= 5'd0;
      cmd_block_reg        <= {`CPG_BLOCK_W{1'b0}};
      block_used_reg       <= {`CPG_BLOCK_W{1'b0}};
      refuse_reg           <= `CPG_CHAN_REFUSE_NONE;
      last_block_valid_reg <= {NUM_CH{1'b0}};
      accepted_reg         <= 32'd0;
      refused_reg          <= 32'd0;
      cmd_event_reg        <= 1'b0;
      req_pending_reg      <= 1'b0;
      req_write_reg        <= 1'b0;
      req_addr_reg         <= {`CPG_REG_ADDR_W{1'b0}};
      req_wdata_reg        <= {`CPG_REG_DATA_W{1'b0}};
      rsp_valid_reg        <= 1'b0;
      rsp_rdata_reg        <= {`CPG_REG_DATA_W{1'b0}};
      rsp_error_reg        <= 1'b0;
      handover_word_reg    <= {`CPG_CHAN_HO_W{1'b0}};
      ho_active_reg        <= 1'b0;
      ho_request_reg       <= 1'b0;
      ho_done_reg          <= 1'b0;
      ho_channel_reg       <= {`CPG_CH_W{1'b0}};
      ho_result_reg        <= 16'd0;
      ho_peak_reg          <= 3'd0;
      fll_count_reg        <= `CPG_CHAN_FLL_COUNT_RESET;
      pll_count_reg        <= `CPG_CHAN_PLL_COUNT_RESET;
      unlock_count_reg     <= `CPG_CHAN_UNLOCK_COUNT_RESET;
      req_age_reg          <= 6'd0;
      flush_wait_reg       <= 1'b0;
      loop_aid_valid_reg   <= 1'b0;
      loop_aid_channel_reg <= {`CPG_CH_W{1'b0}};
      loop_aid_word_reg    <= {`CPG_AID_W{1'b0}};
      loop_aid_block_reg   <= {`CPG_BLOCK_W{1'b0}};
      flush_valid_reg      <= 1'b0;
      flush_target_reg     <= {`CPG_TARGET_W{1'b0}};
      flush_block_reg      <= {`CPG_BLOCK_W{1'b0}};
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        result_reg[ch]    <= {`CPG_CHAN_RESULT_W{1'b0}};
        aid_stage_reg[ch] <= {`CPG_AID_W{1'b0}};
      end
    end else begin
      engine_reg        <= engine_next;
      rsp_valid_reg     <= 1'b0;
      rsp_error_reg     <= 1'b0;
      cmd_event_reg     <= 1'b0;
      capture_valid_reg <= (engine_reg == E_CMD_READ) && (read_count_reg != 5'd0);
      capture_index_reg <= read_index_reg;

      // request latch and age
      if (reg_req_valid) begin
        req_pending_reg <= 1'b1;
        req_write_reg   <= reg_req_write;
        req_addr_reg    <= reg_req_addr;
        req_wdata_reg   <= reg_req_wdata;
        req_age_reg     <= 6'd0;
      end else if (req_pending_reg && req_age_reg != 6'h3f) begin
        req_age_reg <= req_age_reg + 6'd1;
      end

      // aiding change and flush pulses
      loop_aid_valid_reg <= aid_fire;
      flush_valid_reg    <= flush_fire;
      if (aid_fire) begin
        loop_aid_channel_reg <= engine_ch_reg;
        loop_aid_word_reg    <= engine_aiding;
        loop_aid_block_reg   <= block_used_reg;
      end
      if (flush_fire) begin
        flush_target_reg <= engine_ch_reg;
        flush_block_reg  <= block_used_reg;
      end
      if (flush_fire) begin
        flush_wait_reg <= 1'b1;
      end else if (flush_done) begin
        flush_wait_reg <= 1'b0;
      end

      // time break seen by a command in progress
      if (engine_next == E_IDLE) begin
        break_seen_reg <= 1'b0;
      end else if (break_reg && engine_reg != E_IDLE) begin
        break_seen_reg <= 1'b1;
      end

      // handover engine handshake
      if (ho_request_reg && ff_req_ready) begin
        ho_request_reg <= 1'b0;
      end
      if (ff_done_valid && ho_active_reg) begin
        ho_done_reg <= 1'b1;
      end

      case (engine_reg)
        E_IDLE: begin
          if (ho_done_reg) begin
            engine_ch_reg <= ff_done_channel;
          end else if (loss_any && (prefer_loss_reg || !req_pending_reg)) begin
            engine_ch_reg   <= loss_ch;
            prefer_loss_reg <= 1'b0;
          end else if (req_pending_reg) begin
            prefer_loss_reg <= 1'b1;
          end
        end
        E_REQUEST: begin
          engine_ch_reg <= req_ch;
          if (req_error) begin
            rsp_valid_reg   <= 1'b1;
            rsp_error_reg   <= 1'b1;
            rsp_rdata_reg   <= 32'd0;
            req_pending_reg <= 1'b0;
          end else if (req_command) begin
            cmd_kind_reg   <= req_kind;
            cmd_next_reg   <= req_wdata_reg[`CPG_CHAN_CMD_NEXT];
            cmd_flush_reg  <= req_wdata_reg[`CPG_CHAN_CMD_FLUSH];
            read_index_reg <= 5'd0;
            if (req_kind == `CPG_CHAN_CMD_START) begin
              read_count_reg <= START_READS;
            end else if (req_kind == `CPG_CHAN_CMD_STOP) begin
              read_count_reg <= STOP_READS;
            end else if (req_kind == `CPG_CHAN_CMD_HANDOVER) begin
              read_index_reg <= `CPG_CHAN_STAGE_HANDOVER;
              read_count_reg <= HANDOVER_READS;
            end else if (req_kind == `CPG_CHAN_CMD_AIDING) begin
              read_count_reg <= AIDING_READS;
            end else begin
              read_count_reg <= 5'd0;
            end
          end else if (!req_ram_read) begin
            rsp_valid_reg   <= 1'b1;
            rsp_rdata_reg   <= req_write_reg ? 32'd0 : flop_rdata;
            req_pending_reg <= 1'b0;
            if (req_global && global_lock_config && req_write_reg) begin
              fll_count_reg    <= req_wdata_reg[7:0];
              pll_count_reg    <= req_wdata_reg[15:8];
              unlock_count_reg <= req_wdata_reg[23:16];
            end
            if (!req_global && word_aiding && req_write_reg) begin
              aid_stage_reg[req_index] <= req_wdata_reg[`CPG_AID_W-1:0];
            end
          end
        end
        E_RAM_DATA: begin
          rsp_valid_reg   <= 1'b1;
          rsp_rdata_reg   <= stage_rdata;
          req_pending_reg <= 1'b0;
          if (word_last_block && !engine_last_block_valid) begin
            rsp_rdata_reg <= 32'd0;
          end
        end
        E_CMD_READ: begin
          read_index_reg <= read_index_reg + 5'd1;
        end
        E_CMD_CHECK: begin
          block_used_reg <= cmd_block_reg;
          refuse_reg     <= `CPG_CHAN_REFUSE_NONE;
          if (command_known && engine_state == `CPG_CH_HANDOVER) begin
            refuse_reg <= `CPG_CHAN_REFUSE_BUSY;
          end else if (cmd_kind_reg == `CPG_CHAN_CMD_START) begin
            if (cmd_mode_reg == `CPG_MODE_OFF) begin
              refuse_reg <= `CPG_CHAN_REFUSE_BAD_MODE;
            end else if (cmd_next_reg) begin
              block_used_reg <= engine_block_next;
            end else if (block_late) begin
              refuse_reg <= `CPG_CHAN_REFUSE_LATE;
            end
          end else if (cmd_kind_reg == `CPG_CHAN_CMD_STOP) begin
            if (cmd_next_reg || block_late) begin
              block_used_reg <= engine_block_next;
            end
          end else if (command_aiding) begin
            if (cmd_next_reg) begin
              block_used_reg <= engine_block_next;
            end
            if (!engine_active) begin
              refuse_reg <= `CPG_CHAN_REFUSE_NOT_RUNNING;
            end else if (!cmd_next_reg && block_late) begin
              refuse_reg <= `CPG_CHAN_REFUSE_LATE;
            end else if (cmd_flush_reg && flush_wait_reg) begin
              refuse_reg <= `CPG_CHAN_REFUSE_BUSY;
            end
          end else if (command_handover) begin
            if (handover_busy) begin
              refuse_reg <= `CPG_CHAN_REFUSE_BUSY;
            end else if (engine_state != `CPG_CH_IDLE || engine_running) begin
              refuse_reg <= `CPG_CHAN_REFUSE_ACTIVE;
            end
          end else begin
            refuse_reg <= `CPG_CHAN_REFUSE_BAD_COMMAND;
          end
        end
        E_CMD_COMMIT: begin
          if (command_done) begin
            if (command_answer) begin
              rsp_valid_reg   <= 1'b1;
              rsp_rdata_reg   <= 32'd0;
              req_pending_reg <= 1'b0;
            end
            if (final_refuse == `CPG_CHAN_REFUSE_NONE && command_handover) begin
              result_reg[engine_index] <= {
                1'b0, `CPG_CHAN_REFUSE_NONE, `CPG_CHAN_OUTCOME_PENDING, cmd_kind_reg[1:0]
              };
              ho_active_reg <= 1'b1;
              ho_request_reg <= 1'b1;
              ho_channel_reg <= engine_ch_reg;
              ho_result_reg <= handover_word_reg[`CPG_CHAN_HO_RESULT];
              ho_peak_reg <= handover_word_reg[`CPG_CHAN_HO_PEAK];
            end else if (final_refuse == `CPG_CHAN_REFUSE_NONE) begin
              result_reg[engine_index] <= {
                command_aiding, `CPG_CHAN_REFUSE_NONE, `CPG_CHAN_OUTCOME_ACCEPTED, cmd_kind_reg[1:0]
              };
              last_block_valid_reg[engine_index] <= 1'b1;
              accepted_reg <= accepted_reg + 1'b1;
            end else begin
              result_reg[engine_index] <= {
                command_aiding, final_refuse, `CPG_CHAN_OUTCOME_REFUSED, cmd_kind_reg[1:0]
              };
              refused_reg <= refused_reg + 1'b1;
              cmd_event_reg <= 1'b1;
            end
          end
        end
        E_FLUSH: begin
          if (command_answer) begin
            rsp_valid_reg   <= 1'b1;
            rsp_rdata_reg   <= 32'd0;
            req_pending_reg <= 1'b0;
          end
        end
        E_HANDOVER: begin
          if (handover_done) begin
            ho_active_reg <= 1'b0;
            ho_done_reg   <= 1'b0;
            if (handover_kept) begin
              result_reg[engine_index] <= {
                1'b0, handover_code, `CPG_CHAN_OUTCOME_ACCEPTED, `CPG_CHAN_CMD_HANDOVER_LOW
              };
              last_block_valid_reg[engine_index] <= 1'b1;
              accepted_reg <= accepted_reg + 1'b1;
            end else begin
              result_reg[engine_index] <= {
                1'b0, handover_code, `CPG_CHAN_OUTCOME_REFUSED, `CPG_CHAN_CMD_HANDOVER_LOW
              };
              refused_reg <= refused_reg + 1'b1;
              cmd_event_reg <= 1'b1;
            end
          end
        end
        default: ;
      endcase

      // staged words of a command
      if (capture_valid_reg) begin
        if (capture_index_reg == `CPG_CHAN_STAGE_BLOCK) begin
          cmd_block_reg <= stage_rdata;
        end else if (capture_index_reg == `CPG_CHAN_STAGE_MODE) begin
          cmd_mode_reg <= stage_rdata[`CPG_MODE_W-1:0];
        end else if (capture_index_reg == `CPG_CHAN_STAGE_HANDOVER) begin
          handover_word_reg <= stage_rdata[`CPG_CHAN_HO_W-1:0];
        end else begin
          stage_words_reg <= {stage_rdata, stage_words_reg[STATE_WORDS*32-1:32]};
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------
  reg [`CPG_IRQ_W-1:0] irq_event_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_event_reg <= {`CPG_IRQ_W{1'b0}};
    end else begin
      irq_event_reg                      <= {`CPG_IRQ_W{1'b0}};
      irq_event_reg[`CPG_IRQ_CHAN_STATE] <= state_event;
      irq_event_reg[`CPG_IRQ_CHAN_CMD]   <= cmd_event_reg;
    end
  end

  assign reg_rsp_valid    = rsp_valid_reg;
  assign reg_rsp_rdata    = rsp_rdata_reg;
  assign reg_rsp_error    = rsp_error_reg;
  assign irq_event        = irq_event_reg;
  assign chan_enable      = {{(`CPG_MAX_CH - NUM_CH) {1'b0}}, ch_enable};

  // The engine reads segments through its own lookup port, so the DMA read
  // client stays idle.
  assign rd_req_valid     = 1'b0;
  assign rd_req_ring      = {`CPG_RING_W{1'b0}};
  assign rd_req_count     = {`CPG_RD_COUNT_W{1'b0}};

  assign loop_aid_valid   = loop_aid_valid_reg;
  assign loop_aid_channel = loop_aid_channel_reg;
  assign loop_aid_word    = loop_aid_word_reg;
  assign loop_aid_block   = loop_aid_block_reg;
  assign flush_valid      = flush_valid_reg;
  assign flush_target     = flush_target_reg;
  assign flush_block      = flush_block_reg;

  // verilator lint_off UNUSEDSIGNAL
  // The DMA read client is idle. The stream index bits outside the block
  // number, the running flags and lane numbers of absent channels, the byte
  // offset of a word-aligned address and the engine's cycle count are not needed.
  wire unused_inputs = &{
    1'b0,
    ff_done_cycles,
    rd_req_ready,
    rd_data_valid,
    rd_data,
    rd_data_last,
    rd_done_valid,
    rd_done_count,
    rd_done_error,
    l1_stream_index,
    l5_stream_index,
    chan_running,
    chan_run,
    chan_cmd_seq,
    req_addr_reg[1:0]
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
