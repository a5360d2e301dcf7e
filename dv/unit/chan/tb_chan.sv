// Testbench for cpg_chan
`timescale 1ns / 1ps
`include "cpg_defs.vh"

// compare any two integral values as 64 bits
`define CHECK_EQ(what, got, want) compare(what, 64'(got), 64'(want))

module tb_chan #(
    parameter L5_EN = 0
);

  localparam NUM_CH = L5_EN ? 36 : 24;
  localparam NL = `CPG_MAX_LANES;
  localparam CMD_W = `CPG_CMD_W;

  // register offsets
  localparam [15:0] CH_BASE = 16'h4000;
  localparam [15:0] GLOBAL_BASE = 16'h0c00;
  localparam [7:0] CMD = 8'h00;
  localparam [7:0] BLOCK = 8'h04;
  localparam [7:0] MODE = 8'h08;
  localparam [7:0] STATUS = 8'h0c;
  localparam [7:0] RESULT = 8'h60;
  localparam [7:0] LAST_BLOCK = 8'h64;
  localparam [7:0] HANDOVER_WORD = 8'h68;
  localparam [7:0] AIDING_WORD = 8'h6c;

  // command codes and results
  localparam [31:0] START = 32'h1;
  localparam [31:0] STOP = 32'h2;
  localparam [31:0] HANDOVER = 32'h3;
  localparam [31:0] AIDING = 32'h4;
  localparam [31:0] NEXT = 32'h10;
  localparam [31:0] FLUSH = 32'h20;
  localparam [3:0] LATE = 4'd1;
  localparam [3:0] BUSY = 4'd2;
  localparam [3:0] BAD_MODE = 4'd3;
  localparam [3:0] BAD_COMMAND = 4'd4;
  localparam [3:0] BROKEN = 4'd5;
  localparam [3:0] NOT_HELD = 4'd6;
  localparam [3:0] ACTIVE = 4'd11;
  localparam [3:0] NOT_RUNNING = 4'd12;
  localparam [1:0] PENDING = 2'd3;
  localparam [2:0] PEAK = 3'd2;
  localparam [2:0] BY_COMMAND = 3'd1;
  localparam [2:0] BY_LOCK = 3'd2;
  localparam [2:0] BY_UNLOCK = 3'd3;
  localparam [2:0] BY_LOST = 3'd4;
  localparam [2:0] BY_BREAK = 3'd5;

  string test_name;
  integer max_cycles;
  integer cycles;
  integer errors;
  integer checks;
  reg clk;
  reg rst_n;

  // DUT ports
  reg reg_req_valid;
  reg reg_req_write;
  reg [`CPG_REG_ADDR_W-1:0] reg_req_addr;
  reg [`CPG_REG_DATA_W-1:0] reg_req_wdata;
  wire reg_rsp_valid;
  wire [`CPG_REG_DATA_W-1:0] reg_rsp_rdata;
  wire reg_rsp_error;
  wire [`CPG_IRQ_W-1:0] irq_event;
  reg time_break;
  reg l1_stream_valid;
  reg [`CPG_INDEX_W-1:0] l1_stream_index;
  reg l5_stream_valid;
  reg [`CPG_INDEX_W-1:0] l5_stream_index;
  reg [NL-1:0] mbox_req_valid;
  wire [NL-1:0] mbox_req_ready;
  reg [NL*`CPG_CH_W-1:0] mbox_req_channel;
  wire [NL-1:0] mbox_rsp_valid;
  wire [NL*CMD_W-1:0] mbox_rsp_data;
  reg [`CPG_MAX_CH-1:0] chan_running;
  logic [`CPG_MAX_CH*`CPG_RUN_W-1:0] chan_run;
  logic [`CPG_MAX_CH*`CPG_SEQ_W-1:0] chan_cmd_seq;
  wire [`CPG_MAX_CH-1:0] chan_enable;
  wire loop_cmd_valid;
  wire [`CPG_CH_W-1:0] loop_cmd_channel;
  wire [`CPG_RUN_W-1:0] loop_cmd_run;
  wire [1:0] loop_cmd_kind;
  wire [`CPG_MODE_W-1:0] loop_cmd_mode;
  wire [`CPG_AID_W-1:0] loop_cmd_aiding;
  wire loop_aid_valid;
  wire [`CPG_CH_W-1:0] loop_aid_channel;
  wire [`CPG_AID_W-1:0] loop_aid_word;
  wire [`CPG_BLOCK_W-1:0] loop_aid_block;
  wire flush_valid;
  wire [`CPG_TARGET_W-1:0] flush_target;
  wire [`CPG_BLOCK_W-1:0] flush_block;
  reg flush_done;
  reg lstat_valid;
  reg [`CPG_CH_W-1:0] lstat_channel;
  reg [`CPG_LSTAT_W-1:0] lstat_data;
  wire ho_req_valid;
  reg ho_req_ready;
  wire [15:0] ho_req_result;
  wire [2:0] ho_req_peak;
  reg ho_rsp_valid;
  reg ho_rsp_ok;
  reg [`CPG_SEED_W-1:0] ho_rsp_seed;
  wire tcfg_req_valid;
  reg tcfg_req_ready;
  wire [`CPG_TARGET_W-1:0] tcfg_req_target;
  reg tcfg_rsp_valid;
  reg [`CPG_TCFG_W-1:0] tcfg_rsp_data;
  wire seg_req_valid;
  reg seg_req_ready;
  wire [`CPG_TARGET_W-1:0] seg_req_target;
  reg seg_rsp_valid;
  reg seg_rsp_present;
  reg [`CPG_SEG_W-1:0] seg_rsp_data;
  wire seg_pop_valid;
  wire [`CPG_TARGET_W-1:0] seg_pop_target;
  wire rd_req_valid;
  wire [`CPG_RING_W-1:0] rd_req_ring;
  wire [`CPG_RD_COUNT_W-1:0] rd_req_count;

  cpg_chan #(
      .L5_EN(L5_EN)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_req_valid   (reg_req_valid),
      .reg_req_write   (reg_req_write),
      .reg_req_addr    (reg_req_addr),
      .reg_req_wdata   (reg_req_wdata),
      .reg_rsp_valid   (reg_rsp_valid),
      .reg_rsp_rdata   (reg_rsp_rdata),
      .reg_rsp_error   (reg_rsp_error),
      .irq_event       (irq_event),
      .time_break      (time_break),
      .l1_stream_valid (l1_stream_valid),
      .l1_stream_index (l1_stream_index),
      .l5_stream_valid (l5_stream_valid),
      .l5_stream_index (l5_stream_index),
      .mbox_req_valid  (mbox_req_valid),
      .mbox_req_ready  (mbox_req_ready),
      .mbox_req_channel(mbox_req_channel),
      .mbox_rsp_valid  (mbox_rsp_valid),
      .mbox_rsp_data   (mbox_rsp_data),
      .chan_running    (chan_running),
      .chan_run        (chan_run),
      .chan_cmd_seq    (chan_cmd_seq),
      .chan_enable     (chan_enable),
      .loop_cmd_valid  (loop_cmd_valid),
      .loop_cmd_channel(loop_cmd_channel),
      .loop_cmd_run    (loop_cmd_run),
      .loop_cmd_kind   (loop_cmd_kind),
      .loop_cmd_mode   (loop_cmd_mode),
      .loop_cmd_aiding (loop_cmd_aiding),
      .lstat_valid     (lstat_valid),
      .lstat_channel   (lstat_channel),
      .lstat_data      (lstat_data),
      .loop_aid_valid  (loop_aid_valid),
      .loop_aid_channel(loop_aid_channel),
      .loop_aid_word   (loop_aid_word),
      .loop_aid_block  (loop_aid_block),
      .flush_valid     (flush_valid),
      .flush_target    (flush_target),
      .flush_block     (flush_block),
      .flush_done      (flush_done),
      .ho_req_valid    (ho_req_valid),
      .ho_req_ready    (ho_req_ready),
      .ho_req_result   (ho_req_result),
      .ho_req_peak     (ho_req_peak),
      .ho_rsp_valid    (ho_rsp_valid),
      .ho_rsp_ok       (ho_rsp_ok),
      .ho_rsp_seed     (ho_rsp_seed),
      .tcfg_req_valid  (tcfg_req_valid),
      .tcfg_req_ready  (tcfg_req_ready),
      .tcfg_req_target (tcfg_req_target),
      .tcfg_rsp_valid  (tcfg_rsp_valid),
      .tcfg_rsp_data   (tcfg_rsp_data),
      .seg_req_valid   (seg_req_valid),
      .seg_req_ready   (seg_req_ready),
      .seg_req_target  (seg_req_target),
      .seg_rsp_valid   (seg_rsp_valid),
      .seg_rsp_present (seg_rsp_present),
      .seg_rsp_data    (seg_rsp_data),
      .seg_pop_valid   (seg_pop_valid),
      .seg_pop_target  (seg_pop_target),
      .rd_req_valid    (rd_req_valid),
      .rd_req_ready    (1'b0),
      .rd_req_ring     (rd_req_ring),
      .rd_req_count    (rd_req_count),
      .rd_data_valid   (1'b0),
      .rd_data         ({`CPG_AXI_DATA_W{1'b0}}),
      .rd_data_last    (1'b0),
      .rd_done_valid   (1'b0),
      .rd_done_count   ({`CPG_RD_COUNT_W{1'b0}}),
      .rd_done_error   (1'b0)
  );

  // ---------------------------------------------------------------------
  // Clock, watchdog, monitors
  // ---------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1.389 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > max_cycles) begin
      $display("RESULT: FAIL");
      $fatal(1, "watchdog after %0d cycles", cycles);
    end
  end

  typedef struct packed {
    logic [5:0] channel;
    logic [7:0] run;
    logic [1:0] kind;
    logic [1:0] mode;
    logic [3:0] aiding;
  } loop_cmd_t;

  loop_cmd_t loop_seen[$];
  integer state_irqs;
  integer cmd_irqs;

  // aiding and flush pulses with the cycles they came in
  typedef struct packed {
    logic [5:0]  channel;
    logic [3:0]  word;
    logic [31:0] block;
  } aid_t;

  typedef struct packed {
    logic [5:0]  target;
    logic [31:0] block;
  } flush_t;

  aid_t aid_seen[$];
  flush_t flush_seen[$];
  integer aid_cycle;
  integer flush_cycle;
  integer done_cycle;
  integer req_cycle;
  integer rsp_cycle;

  always @(posedge clk) begin
    if (rst_n) begin
      if (loop_aid_valid) begin
        aid_seen.push_back({loop_aid_channel, loop_aid_word, loop_aid_block});
        aid_cycle = cycles;
      end
      if (flush_valid) begin
        flush_seen.push_back({flush_target, flush_block});
        flush_cycle = cycles;
      end
      if (flush_done) done_cycle = cycles;
      if (reg_req_valid) req_cycle = cycles;
      if (reg_rsp_valid) rsp_cycle = cycles;
    end
  end

  // Prediction flush stub: flush_done a set number of cycles after the flush,
  // at once in a time break, or never when flush_delay is 0
  integer flush_delay;
  integer flush_timer;
  bit flush_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_done <= 1'b0;
      flush_open  = 1'b0;
      flush_timer = 0;
    end else begin
      flush_done <= 1'b0;
      if (flush_valid) begin
        if (flush_open) fail("flush while another is outstanding");
        flush_open  = 1'b1;
        flush_timer = flush_delay;
      end else if (flush_open) begin
        if (time_break || flush_timer == 1) begin
          flush_done <= 1'b1;
          flush_open = 1'b0;
        end else if (flush_timer > 1) begin
          flush_timer = flush_timer - 1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (loop_cmd_valid) begin
        loop_seen.push_back(
            {loop_cmd_channel, loop_cmd_run, loop_cmd_kind, loop_cmd_mode, loop_cmd_aiding});
      end
      if (irq_event[`CPG_IRQ_CHAN_STATE]) state_irqs = state_irqs + 1;
      if (irq_event[`CPG_IRQ_CHAN_CMD]) cmd_irqs = cmd_irqs + 1;
    end
  end

  // ---------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------
  `include "reg_tasks.svh"

  task automatic expect_error(input bit write, input [15:0] addr);
    logic [31:0] data;
    bit error;
    reg_access(write, addr, 32'h5a5a_5a5a, data, error);
    checks = checks + 1;
    if (!error) fail($sformatf("%s 0x%04h should answer SLVERR", write ? "write" : "read", addr));
  endtask

  function automatic [15:0] ch_addr(input integer ch, input [7:0] offset);
    ch_addr = CH_BASE + 16'(ch * 128) + {8'd0, offset};
  endfunction

  // ---------------------------------------------------------------------
  // Reference of the channels, built from the documented rules
  // ---------------------------------------------------------------------
  logic [31:0] stage_word[NUM_CH][32];
  logic [CMD_W-1:0] want_entry[NUM_CH];
  logic [CMD_W-1:0] old_entry[NUM_CH];
  bit changing[NUM_CH];
  logic [2:0] want_state[NUM_CH];
  logic [2:0] want_reason[NUM_CH];
  logic [7:0] want_run[NUM_CH];
  logic [7:0] want_seq[NUM_CH];
  bit want_enable[NUM_CH];
  logic [7:0] want_count[NUM_CH];
  logic [31:0] l1_block;
  logic [31:0] l5_block;
  logic [7:0] fll_count;
  logic [7:0] pll_count;
  logic [7:0] unlock_count;
  integer accepted;
  integer refused;
  loop_cmd_t loop_want[$];
  bit ho_busy;
  logic [3:0] aid_stage[NUM_CH];

  // lane model: last SEQ acted on and run of the last START applied
  logic [7:0] lane_seq[NUM_CH];
  logic [7:0] lane_run[NUM_CH];

  always_comb begin
    chan_run     = '0;
    chan_cmd_seq = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      chan_run[ch*`CPG_RUN_W+:`CPG_RUN_W]     = lane_run[ch];
      chan_cmd_seq[ch*`CPG_SEQ_W+:`CPG_SEQ_W] = lane_seq[ch];
    end
  end

  task automatic reset_reference();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      want_entry[ch]  = '0;
      old_entry[ch]   = '0;
      changing[ch]    = 1'b0;
      want_state[ch]  = `CPG_CH_IDLE;
      want_reason[ch] = 3'd0;
      want_run[ch]    = 8'd0;
      want_seq[ch]    = 8'd0;
      want_enable[ch] = 1'b0;
      want_count[ch]  = 8'd0;
      aid_stage[ch]   = 4'd0;
      lane_seq[ch]    = 8'd0;
      lane_run[ch]    = 8'd0;
    end
    fll_count    = 8'd4;
    pll_count    = 8'd4;
    unlock_count = 8'd8;
    accepted     = 0;
    refused      = 0;
    l1_block     = 32'd0;
    l5_block     = 32'd0;
    loop_want.delete();
  endtask

  function automatic bit is_l5(input integer ch);
    is_l5 = (L5_EN != 0) && (ch >= 24);
  endfunction

  function automatic [31:0] band_block(input integer ch);
    band_block = is_l5(ch) ? l5_block : l1_block;
  endfunction

  function automatic bit running(input integer ch);
    running = want_state[ch] == `CPG_CH_PULL_IN || want_state[ch] == `CPG_CH_PLL_LOCK ||
        want_state[ch] == `CPG_CH_TRACKING;
  endfunction

  // Write a channel's AIDING register, refused with SLVERR for CARRIER = 3
  task automatic set_aiding(input integer ch, input [31:0] word);
    logic [31:0] rdata;
    bit error;
    reg_access(1'b1, ch_addr(ch, AIDING_WORD), word, rdata, error);
    `CHECK_EQ($sformatf("channel %0d AIDING write error", ch), error, word[2:1] == 2'd3);
    if (word[2:1] != 2'd3) aid_stage[ch] = word[3:0];
    expect_reg(ch_addr(ch, AIDING_WORD), {28'd0, aid_stage[ch]});
  endtask

  // The pulses of one command: an accepted AIDING gives one loop_aid pulse in
  // the cycle of its answer, and with FLUSH one flush pulse in the same cycle
  // and the answer one cycle after flush_done. Nothing else gives either.
  task automatic check_aid(input integer ch, input bit accepted, input bit flush,
                           input [31:0] block);
    aid_t   aid;
    flush_t flush_pulse;
    if (!accepted) begin
      `CHECK_EQ("loop_aid pulses of a command not an accepted AIDING", aid_seen.size(), 0);
      `CHECK_EQ("flush pulses of a command not an accepted AIDING", flush_seen.size(), 0);
    end else begin
      `CHECK_EQ($sformatf("channel %0d loop_aid pulses", ch), aid_seen.size(), 1);
      `CHECK_EQ($sformatf("channel %0d flush pulses", ch), flush_seen.size(), flush);
      if (aid_seen.size() != 0) begin
        aid = aid_seen[0];
        `CHECK_EQ("loop_aid_channel", aid.channel, ch);
        `CHECK_EQ("loop_aid_word", aid.word, aid_stage[ch]);
        `CHECK_EQ("loop_aid_block", aid.block, block);
      end
      if (flush && flush_seen.size() != 0) begin
        flush_pulse = flush_seen[0];
        `CHECK_EQ("flush_target", flush_pulse.target, ch);
        `CHECK_EQ("flush_block", flush_pulse.block, block);
        `CHECK_EQ("flush pulse cycle", flush_cycle, aid_cycle);
        if (flush_delay != 0) begin
          `CHECK_EQ("answer after flush_done", rsp_cycle, done_cycle + 1);
          checks = checks + 1;
          if (done_cycle <= flush_cycle) fail("flush_done before the flush");
        end
      end else if (!flush) begin
        `CHECK_EQ("answer in the cycle of the loop_aid pulse", rsp_cycle, aid_cycle);
      end
      checks = checks + 1;
      if (rsp_cycle - req_cycle > 63)
        fail($sformatf("answer %0d cycles after the request", rsp_cycle - req_cycle));
    end
    aid_seen.delete();
    flush_seen.delete();
  endtask

  // staged NCO state in the mailbox layout
  function automatic [`CPG_NCO_STATE_W-1:0] staged_state(input integer ch);
    logic [`CPG_NCO_STATE_W-1:0] state;
    state = '0;
    state[`CPG_NCO_PHASE] = {stage_word[ch][6], stage_word[ch][5], stage_word[ch][4]};
    state[`CPG_NCO_FREQ_P] = {stage_word[ch][8], stage_word[ch][7]};
    state[`CPG_NCO_FREQ_O] = {stage_word[ch][10], stage_word[ch][9]};
    state[`CPG_NCO_RATE_P] = {stage_word[ch][12], stage_word[ch][11]};
    state[`CPG_NCO_RATE_O] = {stage_word[ch][14], stage_word[ch][13]};
    state[`CPG_NCO_JERK] = stage_word[ch][15];
    state[`CPG_NCO_CODE_SEG] = stage_word[ch][16];
    state[`CPG_NCO_CODE_DLL] = stage_word[ch][17];
    state[`CPG_NCO_CODE_PERIOD] = stage_word[ch][18];
    state[`CPG_NCO_CODE_CHIP] = stage_word[ch][19][13:0];
    state[`CPG_NCO_CODE_FRAC] = {stage_word[ch][21][7:0], stage_word[ch][20]};
    state[`CPG_NCO_SEC_INDEX] = stage_word[ch][22][10:0];
    state[`CPG_NCO_PN] = stage_word[ch][23][22:0];
    return state;
  endfunction

  function automatic [CMD_W-1:0] compose_entry(input [`CPG_NCO_STATE_W-1:0] state,
                                               input [31:0] block, input [1:0] kind,
                                               input [7:0] run, input [7:0] seq);
    logic [CMD_W-1:0] entry;
    entry = '0;
    entry[`CPG_CMD_SEQ] = seq;
    entry[`CPG_CMD_RUN] = run;
    entry[`CPG_CMD_KIND] = kind;
    entry[`CPG_CMD_BLOCK] = block;
    entry[`CPG_CMD_STATE] = state;
    return entry;
  endfunction

  function automatic [31:0] field_mask(input integer word);
    case (word)
      2: field_mask = 32'h3;
      19: field_mask = 32'h3fff;
      21: field_mask = 32'hff;
      22: field_mask = 32'h7ff;
      23: field_mask = 32'h7f_ffff;
      default: field_mask = 32'hffff_ffff;
    endcase
  endfunction

  // write every staging word with random values
  task automatic stage_random(input integer ch);
    for (int word = 4; word <= 23; word++) begin
      stage_word[ch][word] = $urandom & field_mask(word);
      write_reg(ch_addr(ch, 8'(word * 4)), $urandom & ~field_mask(word) | stage_word[ch][word]);
    end
  endtask

  task automatic set_block(input bit l5, input [31:0] block);
    logic [`CPG_INDEX_W-1:0] index;
    index = {22'd0, block, 10'd0} + 64'($urandom_range(0, 1023));
    @(negedge clk);
    if (l5) begin
      l5_stream_valid = 1'b1;
      l5_stream_index = index;
      l5_block = block;
    end else begin
      l1_stream_valid = 1'b1;
      l1_stream_index = index;
      l1_block = block;
    end
    @(negedge clk);
    l1_stream_valid = 1'b0;
    l5_stream_valid = 1'b0;
    @(negedge clk);
  endtask

  function automatic [2:0] mode_state(input [1:0] mode);
    case (mode)
      `CPG_MODE_FLL: mode_state = `CPG_CH_PULL_IN;
      `CPG_MODE_FLL_PLL: mode_state = `CPG_CH_PLL_LOCK;
      default: mode_state = `CPG_CH_TRACKING;
    endcase
  endfunction

  function automatic [1:0] state_mode(input [2:0] state);
    case (state)
      `CPG_CH_PULL_IN: state_mode = `CPG_MODE_FLL;
      `CPG_CH_PLL_LOCK: state_mode = `CPG_MODE_FLL_PLL;
      default: state_mode = `CPG_MODE_PLL;
    endcase
  endfunction

  // A new entry's SEQ is one up, or two where one would give the lane's own
  function automatic [7:0] next_seq(input integer ch);
    next_seq = want_seq[ch] + 8'd1;
    if (next_seq == lane_seq[ch]) next_seq = next_seq + 8'd1;
  endfunction

  // A new run is one up, passing over 0 and the lane's run
  function automatic [7:0] next_run(input integer ch);
    next_run = want_run[ch] + 8'd1;
    while (next_run == 8'd0 || next_run == lane_run[ch]) next_run = next_run + 8'd1;
  endfunction

  // Issue a command and check its outcome against the documented rules
  task automatic command(input integer ch, input [31:0] cmd, input [31:0] block, input [1:0] mode);
    logic [31:0] result;
    logic [31:0] used;
    logic [31:0] margin;
    logic [3:0] code;
    logic [2:0] kind;
    integer state_before;
    integer cmd_before;
    bit handover;
    bit aiding;
    kind = cmd[2:0];
    handover = 1'b0;
    aiding = 1'b0;
    write_reg(ch_addr(ch, BLOCK), block);
    write_reg(ch_addr(ch, MODE), {30'd0, mode});
    stage_word[ch][1] = block;
    stage_word[ch][2] = {30'd0, mode};

    used = cmd[4] ? band_block(ch) + 2 : block;
    margin = block - band_block(ch) - 2;
    code = 4'd0;
    if (kind >= 3'd1 && kind <= 3'd4 && want_state[ch] == `CPG_CH_HANDOVER) begin
      code = BUSY;
    end else if (kind == 3'd1) begin
      if (mode == 2'd0) code = BAD_MODE;
      else if (!cmd[4] && margin[31]) code = LATE;
    end else if (kind == 3'd2) begin
      if (!cmd[4] && margin[31]) used = band_block(ch) + 2;
    end else if (kind == 3'd4) begin
      if (!running(ch)) code = NOT_RUNNING;
      else if (!cmd[4] && margin[31]) code = LATE;
      else if (cmd[5] && flush_open) code = BUSY;
      else aiding = 1'b1;
    end else if (kind == 3'd3) begin
      // an idle channel goes to the engine, which finds no result held here
      if (ho_busy) code = BUSY;
      else if (want_state[ch] != `CPG_CH_IDLE || chan_running[ch]) code = ACTIVE;
      else handover = 1'b1;
    end else begin
      code = BAD_COMMAND;
    end

    old_entry[ch] = want_entry[ch];
    changing[ch]  = (code == 0) && !handover && !aiding;
    if (aiding) begin
      state_before = 0;
      accepted = accepted + 1;
    end else if (handover) begin
      state_before = 2;
      code = NOT_HELD;
      want_state[ch] = `CPG_CH_IDLE;
      want_reason[ch] = BY_COMMAND;
      want_enable[ch] = 1'b0;
      want_count[ch] = 8'd0;
      refused = refused + 1;
    end else if (code == 0) begin
      want_seq[ch] = next_seq(ch);
      if (kind == 3'd1) begin
        want_run[ch]   = next_run(ch);
        want_entry[ch] = compose_entry(staged_state(ch), used, 2'd1, want_run[ch], want_seq[ch]);
        loop_want.push_back({6'(ch), want_run[ch], 2'd1, mode, aid_stage[ch]});
        state_before = 32'(want_state[ch] != mode_state(mode));
        want_state[ch] = mode_state(mode);
        want_enable[ch] = 1'b1;
      end else begin
        want_entry[ch] = compose_entry('0, used, 2'd2, want_run[ch], want_seq[ch]);
        loop_want.push_back({6'(ch), want_run[ch], 2'd2, 2'd0, 4'd0});
        state_before = 32'(want_state[ch] != `CPG_CH_IDLE);
        want_state[ch] = `CPG_CH_IDLE;
        want_enable[ch] = 1'b0;
      end
      want_reason[ch] = BY_COMMAND;
      want_count[ch] = 8'd0;
      accepted = accepted + 1;
    end else begin
      state_before = 0;
      refused = refused + 1;
    end

    cmd_before = cmd_irqs;
    begin
      integer irq_before;
      irq_before = state_irqs;
      write_reg(ch_addr(ch, CMD), cmd);
      changing[ch] = 1'b0;
      if (handover) wait_handover();
      repeat (3) @(posedge clk);
      `CHECK_EQ($sformatf("channel %0d state interrupts", ch), state_irqs - irq_before,
                state_before);
    end
    check_aid(ch, aiding, cmd[5], used);
    read_reg(ch_addr(ch, RESULT), result);
    `CHECK_EQ($sformatf("channel %0d result", ch), result, {
              23'd0, kind == 3'd4, code, code == 0 ? 2'd1 : 2'd2, kind[1:0]});
    `CHECK_EQ($sformatf("channel %0d command interrupts", ch), cmd_irqs - cmd_before, code != 0);
    if (code == 0) expect_reg(ch_addr(ch, LAST_BLOCK), used);
  endtask

  // ---------------------------------------------------------------------
  // Lanes and loop status
  // ---------------------------------------------------------------------
  integer lookups;

  task automatic lookup(input integer lane, input integer ch, output [CMD_W-1:0] entry);
    @(negedge clk);
    mbox_req_valid[lane] = 1'b1;
    mbox_req_channel[lane*`CPG_CH_W+:`CPG_CH_W] = 6'(ch);
    do @(posedge clk); while (!mbox_req_ready[lane]);
    @(negedge clk);
    mbox_req_valid[lane] = 1'b0;
    @(posedge clk);
    if (!mbox_rsp_valid[lane]) fail($sformatf("lane %0d: no mailbox response", lane));
    entry   = mbox_rsp_data[lane*CMD_W+:CMD_W];
    lookups = lookups + 1;
  endtask

  // The lane acts on a START or STOP entry whose SEQ differs from its own
  function automatic void lane_act(input integer ch, input [CMD_W-1:0] entry);
    if (ch < NUM_CH && entry[`CPG_CMD_SEQ] != lane_seq[ch] &&
        (entry[`CPG_CMD_KIND] == `CPG_CMD_START || entry[`CPG_CMD_KIND] == `CPG_CMD_STOP)) begin
      lane_seq[ch] = entry[`CPG_CMD_SEQ];
      if (entry[`CPG_CMD_KIND] == `CPG_CMD_START) lane_run[ch] = entry[`CPG_CMD_RUN];
    end
  endfunction

  task automatic check_entry(input integer lane, input integer ch);
    logic [CMD_W-1:0] entry;
    lookup(lane, ch, entry);
    lane_act(ch, entry);
    checks = checks + 1;
    if (entry !== want_entry[ch]) begin
      fail($sformatf(
           "channel %0d mailbox: seq %0d run %0d kind %0d block %0d, want seq %0d run %0d kind %0d block %0d, state %s",
           ch,
           entry[`CPG_CMD_SEQ],
           entry[`CPG_CMD_RUN],
           entry[`CPG_CMD_KIND],
           entry[`CPG_CMD_BLOCK],
           want_entry[ch][`CPG_CMD_SEQ],
           want_entry[ch][`CPG_CMD_RUN],
           want_entry[ch][`CPG_CMD_KIND],
           want_entry[ch][`CPG_CMD_BLOCK],
           entry[`CPG_CMD_STATE] === want_entry[ch][`CPG_CMD_STATE] ? "same" : "differs"
           ));
    end
  endtask

  // background lookups that accept the old or the new entry of a changing channel
  bit lanes_run;

  task automatic lane_traffic(input integer lane);
    logic [CMD_W-1:0] entry;
    integer ch;
    while (lanes_run) begin
      ch = $urandom_range(0, NUM_CH - 1);
      lookup(lane, ch, entry);
      lane_act(ch, entry);
      checks = checks + 1;
      if (entry !== want_entry[ch] && !(changing[ch] && entry === old_entry[ch])) begin
        fail($sformatf(
             "lane %0d: channel %0d entry seq %0d is neither the old nor the new one",
             lane,
             ch,
             entry[`CPG_CMD_SEQ]
             ));
      end
      repeat ($urandom_range(0, 3)) @(posedge clk);
    end
  endtask

  task automatic send_lstat(input integer ch, input [31:0] data);
    logic [2:0] state;
    logic [7:0] threshold;
    bit condition;
    @(negedge clk);
    lstat_valid   = 1'b1;
    lstat_channel = 6'(ch);
    lstat_data    = data;
    @(negedge clk);
    lstat_valid = 1'b0;

    // Reference judgement. A channel that is not built is taken as idle, because the
    // reference arrays read out of range give X in one simulator and a random value in Verilator.
    state = (ch < NUM_CH) ? want_state[ch] : `CPG_CH_IDLE;
    if (state == `CPG_CH_PULL_IN || state == `CPG_CH_PLL_LOCK || state == `CPG_CH_TRACKING) begin
      if (data[`CPG_LSTAT_LOST] && !data[`CPG_LSTAT_AIDED]) begin
        want_state[ch]  = `CPG_CH_LOST;
        want_reason[ch] = BY_LOST;
        want_enable[ch] = 1'b0;
        want_count[ch]  = 8'd0;
        loop_want.push_back({6'(ch), want_run[ch], 2'd2, 2'd0, 4'd0});

        // the mailbox stop follows within a few cycles
        old_entry[ch]  = want_entry[ch];
        changing[ch]   = 1'b1;
        want_seq[ch]   = next_seq(ch);
        want_entry[ch] = compose_entry('0, band_block(ch) + 2, 2'd2, want_run[ch], want_seq[ch]);
      end else begin
        case (state)
          `CPG_CH_PULL_IN: begin
            condition = data[`CPG_LSTAT_FREQ_LOCK];
            threshold = fll_count;
          end
          `CPG_CH_PLL_LOCK: begin
            condition = data[`CPG_LSTAT_PHASE_LOCK];
            threshold = pll_count;
          end
          default: begin
            condition = !data[`CPG_LSTAT_PHASE_LOCK];
            threshold = unlock_count;
          end
        endcase
        if (!condition) begin
          want_count[ch] = 8'd0;
        end else if (want_count[ch] + 8'd1 >= threshold) begin
          want_count[ch] = 8'd0;
          want_state[ch]  = (state == `CPG_CH_PULL_IN) ? `CPG_CH_PLL_LOCK :
              (state == `CPG_CH_PLL_LOCK) ? `CPG_CH_TRACKING : `CPG_CH_PLL_LOCK;
          want_reason[ch] = (state == `CPG_CH_TRACKING) ? BY_UNLOCK : BY_LOCK;
          loop_want.push_back({6'(ch), want_run[ch], 2'd3, state_mode(want_state[ch]), 4'd0});
        end else begin
          want_count[ch] = want_count[ch] + 8'd1;
        end
      end
    end
  endtask

  task automatic settle();
    repeat (12) @(posedge clk);
    for (int ch = 0; ch < NUM_CH; ch++) changing[ch] = 1'b0;
  endtask

  // ---------------------------------------------------------------------
  // Checks against the reference
  // ---------------------------------------------------------------------
  task automatic check_channel(input integer ch);
    logic [31:0] status;
    read_reg(ch_addr(ch, STATUS), status);
    `CHECK_EQ($sformatf("channel %0d state", ch), status[2:0], want_state[ch]);
    `CHECK_EQ($sformatf("channel %0d reason", ch), status[6:4], want_reason[ch]);
    `CHECK_EQ($sformatf("channel %0d run", ch), status[15:8], want_run[ch]);
    `CHECK_EQ($sformatf("channel %0d seq", ch), status[23:16], want_seq[ch]);
    `CHECK_EQ($sformatf("channel %0d enable", ch), status[24], want_enable[ch]);
    `CHECK_EQ($sformatf("channel %0d running", ch), status[25], chan_running[ch]);
    `CHECK_EQ($sformatf("channel %0d chan_enable", ch), chan_enable[ch], want_enable[ch]);
  endtask

  task automatic check_loop();
    repeat (2) @(posedge clk);
    while (loop_want.size() != 0 && loop_seen.size() != 0) begin
      loop_cmd_t want;
      loop_cmd_t got;
      want = loop_want.pop_front();
      got  = loop_seen.pop_front();
      `CHECK_EQ("loop command", got, want);
    end
    `CHECK_EQ("loop commands missing", loop_want.size(), 0);
    `CHECK_EQ("loop commands not expected", loop_seen.size(), 0);
    loop_want.delete();
    loop_seen.delete();
  endtask

  task automatic check_all();
    for (int ch = 0; ch < NUM_CH; ch++) check_channel(ch);
    for (int ch = 0; ch < NUM_CH; ch++) check_entry(ch % NL, ch);
    expect_reg(GLOBAL_BASE + 16'h50, accepted);
    expect_reg(GLOBAL_BASE + 16'h54, refused);
    check_loop();
  endtask

  // ---------------------------------------------------------------------
  // Handover case from the engine's model script
  // ---------------------------------------------------------------------
  localparam integer MAX_SEGMENTS = 8192;
  localparam integer MAX_EXPECTED = 64;

  bit case_loaded;
  integer case_channel;
  bit case_band;
  logic [15:0] case_result;
  logic [3:0] case_reason;
  logic [63:0] case_index;
  logic [`CPG_SEED_W-1:0] case_seed;
  logic [`CPG_TCFG_W-1:0] case_tcfg;
  integer case_segments;
  logic [`CPG_SEG_W-1:0] ring[MAX_SEGMENTS];
  logic [31:0] case_first;
  integer case_expected;
  logic [`CPG_NCO_STATE_W-1:0] expected[MAX_EXPECTED];

  task automatic load_case(input string name);
    string root;
    string path;
    integer file;
    integer count;
    logic [31:0] channel_word;
    logic [31:0] band_word;
    logic [31:0] result_word;
    logic [31:0] reason_word;
    if (!$value$plusargs("root=%s", root)) root = ".";
    path = {name, ".case"};
    if ($system({"python3 ", root, "/dv/unit/handover/handover_case.py ", name, " ", path}) != 0)
      begin
      $display("RESULT: FAIL");
      $fatal(1, "case script failed for %s", name);
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("RESULT: FAIL");
      $fatal(1, "cannot open %s", path);
    end
    count = $fscanf(file, "%h %h %h %h %h\n", channel_word, band_word, result_word, case_index,
                    reason_word);
    case_channel = channel_word;
    case_band = band_word[0];
    case_result = result_word[15:0];
    case_reason = reason_word[3:0];
    count = $fscanf(file, "%h\n", case_seed);
    count = $fscanf(file, "%h\n", case_tcfg);
    count = $fscanf(file, "%h\n", case_segments);
    if (case_segments > MAX_SEGMENTS) begin
      $display("RESULT: FAIL");
      $fatal(1, "%0d segments, more than the testbench holds", case_segments);
    end
    for (int index = 0; index < case_segments; index++) begin
      count = $fscanf(file, "%h\n", ring[index]);
    end
    count = $fscanf(file, "%h %h\n", case_first, case_expected);
    for (int index = 0; index < case_expected; index++) begin
      count = $fscanf(file, "%h\n", expected[index]);
    end
    if (count != 1 || case_expected == 0) begin
      $display("RESULT: FAIL");
      $fatal(1, "case file %s is short", path);
    end
    $fclose(file);
    case_loaded = 1'b1;
    $display("case %s: channel %0d, band %0d, %0d segments, first candidate block %0d", name,
             case_channel, case_band, case_segments, case_first);
  endtask

  // result table stub: the case's result is held while table_holds is set
  bit table_holds;
  integer ho_wait;
  logic [15:0] ho_asked;

  always @(posedge clk) begin
    if (!rst_n) begin
      ho_req_ready <= 1'b0;
      ho_rsp_valid <= 1'b0;
      ho_rsp_ok    <= 1'b0;
      ho_rsp_seed  <= '0;
      ho_wait      <= 0;
    end else begin
      ho_req_ready <= ho_wait == 0 && ($urandom % 3 != 0);
      ho_rsp_valid <= 1'b0;
      if (ho_req_valid && ho_req_ready) begin
        ho_wait  <= 10;
        ho_asked <= ho_req_result;
        if (case_loaded && ho_req_peak != PEAK) fail("handover asked for the wrong peak");
      end else if (ho_wait > 1) begin
        ho_wait <= ho_wait - 1;
      end else if (ho_wait == 1) begin
        ho_wait      <= 0;
        ho_rsp_valid <= 1'b1;
        ho_rsp_ok    <= case_loaded && table_holds && ho_asked === case_result;
        ho_rsp_seed  <= (case_loaded && table_holds && ho_asked === case_result) ? case_seed : '0;
      end
    end
  end

  // target table stub
  logic [1:0] tcfg_pipe;

  always @(posedge clk) begin
    if (!rst_n) begin
      tcfg_req_ready <= 1'b0;
      tcfg_pipe      <= 2'd0;
      tcfg_rsp_valid <= 1'b0;
      tcfg_rsp_data  <= '0;
    end else begin
      tcfg_req_ready <= $urandom % 2 == 0;
      tcfg_pipe      <= {tcfg_pipe[0], tcfg_req_valid && tcfg_req_ready};
      tcfg_rsp_valid <= tcfg_pipe[1];
      tcfg_rsp_data  <= case_tcfg;
      if (case_loaded && tcfg_req_valid && tcfg_req_ready && 32'(tcfg_req_target) != case_channel)
        fail("configuration lookup of the wrong target");
    end
  end

  // prediction stub: the channel's queue of four, empty while chan_enable is low
  integer queue[$];
  integer ring_next;
  integer fetch_timer;
  integer fetch_count;
  integer popped;
  logic seg_pipe_valid;
  logic seg_pipe_present;
  logic [`CPG_SEG_W-1:0] seg_pipe_data;
  wire pred_enable = case_loaded && chan_enable[case_channel];

  always @(posedge clk) begin
    if (!rst_n || !pred_enable || time_break) begin
      queue = {};
      ring_next = 0;
      fetch_timer = 0;
      seg_req_ready <= 1'b0;
      seg_pipe_valid <= 1'b0;
      seg_rsp_valid <= 1'b0;
      seg_rsp_present <= 1'b0;
      seg_rsp_data <= '0;
    end else begin
      if (seg_pop_valid) begin
        if (32'(seg_pop_target) != case_channel) fail("pop of the wrong target");
        if (queue.size() == 0) begin
          fail("pop of an empty queue");
        end else begin
          void'(queue.pop_front());
          popped = popped + 1;
        end
      end
      if (fetch_timer > 1) begin
        fetch_timer = fetch_timer - 1;
      end else if (fetch_timer == 1) begin
        fetch_timer = 0;
        while (fetch_count > 0 && ring_next < case_segments) begin
          queue.push_back(ring_next);
          ring_next = ring_next + 1;
          fetch_count = fetch_count - 1;
        end
      end else if (queue.size() < 4 && ring_next < case_segments) begin
        fetch_count = 4 - queue.size();
        fetch_timer = 24 + $urandom % 40;
      end
      seg_pipe_valid <= seg_req_valid && seg_req_ready;
      if (seg_req_valid && seg_req_ready) begin
        if (32'(seg_req_target) != case_channel) fail("segment lookup of the wrong target");
        seg_pipe_present <= queue.size() != 0;
        seg_pipe_data <= (queue.size() != 0) ? ring[queue[0]] : '0;
      end
      seg_rsp_valid <= seg_pipe_valid;
      seg_rsp_present <= seg_pipe_present;
      seg_rsp_data <= seg_pipe_data;
      seg_req_ready <= $urandom % 4 != 0;
    end
  end

  // the engine's own answers, seen on its ports inside the unit
  integer answers;
  logic answer_ok;
  logic [3:0] answer_reason;
  logic [31:0] answer_block;
  logic [`CPG_NCO_STATE_W-1:0] answer_state;

  always @(posedge clk) begin
    if (rst_n && dut.ff_done_valid) begin
      answers <= answers + 1;
      answer_ok <= dut.ff_done_ok;
      answer_reason <= dut.ff_done_reason;
      answer_block <= dut.ff_done_block;
      answer_state <= dut.ff_done_state;
    end
  end

  task automatic wait_handover();
    integer waited;
    waited = 0;
    while (dut.ho_active_reg && waited < 200000) begin
      @(posedge clk);
      waited = waited + 1;
    end
    if (dut.ho_active_reg) fail("handover did not end");
    ho_busy = 1'b0;
  endtask

  // Write the result and peak and the HANDOVER command, then check the
  // pending result, the state and chan_enable while the engine runs
  task automatic handover_begin(input integer ch, input [15:0] result);
    write_reg(ch_addr(ch, HANDOVER_WORD), {13'h1fff, PEAK, result});
    expect_reg(ch_addr(ch, HANDOVER_WORD), {13'd0, PEAK, result});
    write_reg(ch_addr(ch, CMD), HANDOVER);
    ho_busy         = 1'b1;
    want_state[ch]  = `CPG_CH_HANDOVER;
    want_reason[ch] = BY_COMMAND;
    want_enable[ch] = 1'b1;
    want_count[ch]  = 8'd0;
  endtask

  // Check the outcome of a handover against the engine's answer and the model
  task automatic handover_end(input integer ch, input bit kept, input [3:0] code);
    logic [31:0] data;
    wait_handover();
    repeat (3) @(posedge clk);
    read_reg(ch_addr(ch, RESULT), data);
    `CHECK_EQ($sformatf("channel %0d handover result", ch), data, {
              24'd0, code, kept ? 2'd1 : 2'd2, 2'd3});
    want_count[ch] = 8'd0;
    if (code != BROKEN) want_reason[ch] = BY_COMMAND;
    if (kept) begin
      `CHECK_EQ("engine answer ok", answer_ok, 1);
      `CHECK_EQ("engine answer block", answer_block, case_first);
      checks = checks + 1;
      if (answer_state !== expected[0]) fail("engine answer differs from the model's state");
      want_seq[ch] = next_seq(ch);
      want_run[ch] = next_run(ch);
      want_entry[ch] = compose_entry(answer_state, answer_block, 2'd1, want_run[ch], want_seq[ch]);
      checks = checks + 1;
      if (want_entry[ch][`CPG_CMD_STATE] !== expected[0])
        fail("mailbox state is not the model's state at the armed block");
      loop_want.push_back({6'(ch), want_run[ch], 2'd1, `CPG_MODE_FLL, aid_stage[ch]});
      want_state[ch]  = `CPG_CH_PULL_IN;
      want_enable[ch] = 1'b1;
      accepted = accepted + 1;
      expect_reg(ch_addr(ch, LAST_BLOCK), case_first);
    end else begin
      `CHECK_EQ("engine answer refused", answer_ok, 0);
      if (code != BROKEN) begin
        want_state[ch] = `CPG_CH_IDLE;
      end
      want_enable[ch] = 1'b0;
      refused = refused + 1;
    end
  endtask

  task automatic apply_break();
    @(negedge clk);
    time_break = 1'b1;
    @(negedge clk);
    time_break = 1'b0;
    repeat (4) @(posedge clk);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      want_state[ch]  = `CPG_CH_IDLE;
      want_reason[ch] = BY_BREAK;
      want_enable[ch] = 1'b0;
      want_count[ch]  = 8'd0;
      want_entry[ch]  = '0;
    end
  endtask

  task automatic case_blocks();
    set_block(case_band, case_index[41:10]);
    if (L5_EN != 0) set_block(!case_band, case_band ? 32'd777 : 32'd555);
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------
  task automatic test_start();
    logic [31:0] data;
    set_block(1'b0, 32'd100);
    if (L5_EN != 0) set_block(1'b1, 32'd5000);
    expect_reg(GLOBAL_BASE + 16'h40, 32'd100);
    expect_reg(GLOBAL_BASE + 16'h44, L5_EN != 0 ? 32'd5000 : 32'd0);

    // staging read-back keeps only the field bits
    stage_random(3);
    for (int word = 4; word <= 23; word++) begin
      expect_reg(ch_addr(3, 8'(word * 4)), stage_word[3][word]);
    end
    write_reg(ch_addr(3, MODE), 32'hffff_ffff);
    expect_reg(ch_addr(3, MODE), 32'h3);
    expect_reg(ch_addr(3, CMD), 32'd0);
    expect_reg(ch_addr(3, RESULT), 32'd0);
    expect_reg(ch_addr(3, LAST_BLOCK), 32'd0);

    // exactly two blocks ahead is accepted, one is late
    command(3, START, 32'd102, `CPG_MODE_PLL);
    check_entry(0, 3);
    check_channel(3);
    command(3, START, 32'd101, `CPG_MODE_PLL);
    check_entry(1, 3);

    // lateness wraps at 2^31
    command(3, START, 32'd102 + 32'h8000_0000, `CPG_MODE_PLL);
    stage_random(3);
    command(3, START, 32'd101 + 32'h8000_0000, `CPG_MODE_PLL);
    check_entry(2, 3);

    // refusals
    command(3, START, 32'd200, `CPG_MODE_OFF);
    command(3, HANDOVER, 32'd200, `CPG_MODE_PLL);
    command(3, 32'd0, 32'd200, `CPG_MODE_PLL);
    check_entry(3, 3);

    // next possible block, modes
    stage_random(5);
    command(5, START | NEXT, 32'd7, `CPG_MODE_FLL);
    stage_random(6);
    command(6, START, 32'd150, `CPG_MODE_FLL_PLL);
    stage_random(NUM_CH - 1);
    if (L5_EN != 0) begin
      command(NUM_CH - 1, START, 32'd5001, `CPG_MODE_PLL);
      command(NUM_CH - 1, START, 32'd102, `CPG_MODE_PLL);
      command(NUM_CH - 1, START, 32'd5002, `CPG_MODE_PLL);
    end else begin
      command(NUM_CH - 1, START, 32'd103, `CPG_MODE_PLL);
    end

    // summaries
    @(negedge clk);
    chan_running = 36'h5_0000_0028;
    expect_reg(GLOBAL_BASE + 16'h00, 32'h0320_4000);
    expect_reg(GLOBAL_BASE + 16'h20, 32'h0000_0068 | (L5_EN != 0 ? 32'd0 : 32'h0080_0000));
    expect_reg(GLOBAL_BASE + 16'h24, L5_EN != 0 ? 32'h8 : 32'h0);
    expect_reg(GLOBAL_BASE + 16'h28, 32'h0000_0068 | (L5_EN != 0 ? 32'd0 : 32'h0080_0000));
    expect_reg(GLOBAL_BASE + 16'h2c, L5_EN != 0 ? 32'h8 : 32'h0);
    expect_reg(GLOBAL_BASE + 16'h30, 32'h0000_0028);
    expect_reg(GLOBAL_BASE + 16'h34, L5_EN != 0 ? 32'h5 : 32'h0);
    read_reg(GLOBAL_BASE + 16'h10, data);
    `CHECK_EQ("STATE4", data, L5_EN != 0 ? 32'h0000_4000 : 32'd0);
    check_all();

    // register map errors
    expect_error(1'b0, ch_addr(3, 8'h70));
    expect_error(1'b0, ch_addr(3, 8'h7c));
    expect_error(1'b1, ch_addr(3, STATUS));
    expect_error(1'b1, ch_addr(3, RESULT));
    expect_error(1'b1, ch_addr(3, LAST_BLOCK));
    expect_error(1'b0, ch_addr(NUM_CH, BLOCK));
    expect_error(1'b1, ch_addr(NUM_CH, CMD));
    expect_error(1'b0, ch_addr(63, STATUS));
    expect_error(1'b0, GLOBAL_BASE + 16'h1c);
    expect_error(1'b0, GLOBAL_BASE + 16'h3fc);
    expect_error(1'b1, GLOBAL_BASE + 16'h50);
    expect_error(1'b1, GLOBAL_BASE + 16'h40);
    expect_reg(GLOBAL_BASE + 16'h60, 32'h0008_0404);
    write_reg(GLOBAL_BASE + 16'h60, 32'hff01_0203);
    expect_reg(GLOBAL_BASE + 16'h60, 32'h0001_0203);
    fll_count    = 8'd3;
    pll_count    = 8'd2;
    unlock_count = 8'd1;
    check_all();
  endtask

  task automatic test_stop();
    set_block(1'b0, 32'd40);
    if (L5_EN != 0) set_block(1'b1, 32'd90);
    stage_random(7);
    command(7, START, 32'd45, `CPG_MODE_PLL);
    command(7, STOP, 32'd50, `CPG_MODE_PLL);
    check_entry(0, 7);
    check_channel(7);
    command(7, STOP, 32'd41, `CPG_MODE_PLL);
    command(7, STOP | NEXT, 32'd900, `CPG_MODE_PLL);
    command(9, STOP, 32'd60, `CPG_MODE_OFF);
    stage_random(7);
    command(7, START | NEXT, 32'd0, `CPG_MODE_FLL);
    set_block(1'b0, 32'd41);
    command(7, STOP, 32'd42, `CPG_MODE_FLL);
    if (L5_EN != 0) begin
      stage_random(30);
      command(30, START, 32'd92, `CPG_MODE_PLL);
      command(30, STOP, 32'd91, `CPG_MODE_PLL);
    end
    check_all();
  endtask

  task automatic test_lock();
    set_block(1'b0, 32'd10);
    if (L5_EN != 0) set_block(1'b1, 32'd20);
    stage_random(2);
    command(2, START, 32'd12, `CPG_MODE_FLL);
    check_loop();

    // frequency lock needs four in a row
    repeat (3) send_lstat(2, 32'h0002_0123);
    send_lstat(2, 32'h0000_0123);
    repeat (3) send_lstat(2, 32'h0002_0123);
    check_channel(2);
    send_lstat(2, 32'h0002_0123);
    check_channel(2);
    check_loop();

    // phase lock, then unlock after eight
    repeat (4) send_lstat(2, 32'h0003_0000);
    check_channel(2);
    repeat (7) send_lstat(2, 32'h0002_0000);
    send_lstat(2, 32'h0001_0000);
    repeat (7) send_lstat(2, 32'h0000_0000);
    check_channel(2);
    send_lstat(2, 32'h0000_0000);
    check_channel(2);
    check_loop();

    // thresholds of 0 act as 1
    write_reg(GLOBAL_BASE + 16'h60, 32'h0000_0000);
    fll_count = 0;
    pll_count = 0;
    unlock_count = 0;
    send_lstat(2, 32'h0001_0000);
    check_channel(2);
    send_lstat(2, 32'h0000_0000);
    send_lstat(2, 32'h0001_0000);
    check_channel(2);

    // idle and out-of-range channels ignore status
    send_lstat(11, 32'h00ff_ffff);
    send_lstat(63, 32'h00ff_ffff);
    check_channel(11);
    check_loop();

    // loss: loop stop at once, mailbox stop at the next possible block
    set_block(1'b0, 32'd30);
    send_lstat(2, 32'h0017_0000);
    settle();
    check_channel(2);
    check_entry(0, 2);
    expect_reg(GLOBAL_BASE + 16'h58, 32'd1);
    send_lstat(2, 32'h0003_0000);
    check_channel(2);
    check_loop();

    // a START clears the loss and a later loss does the same again
    stage_random(2);
    command(2, START, 32'd33, `CPG_MODE_PLL);
    send_lstat(2, 32'h0010_0000);
    settle();
    check_entry(1, 2);
    command(2, STOP, 32'd40, `CPG_MODE_PLL);
    check_all();
  endtask

  task automatic test_break();
    logic [31:0] data;
    integer irq_before;
    set_block(1'b0, 32'd500);
    if (L5_EN != 0) set_block(1'b1, 32'd700);
    for (int ch = 0; ch < 6; ch++) stage_random(ch);
    command(1, START, 32'd502, `CPG_MODE_PLL);
    command(4, START, 32'd503, `CPG_MODE_FLL);
    command(0, START, 32'd9000, `CPG_MODE_FLL_PLL);
    command(5, STOP, 32'd600, `CPG_MODE_OFF);
    check_all();

    irq_before = state_irqs;
    @(negedge clk);
    time_break = 1'b1;
    @(negedge clk);
    time_break = 1'b0;
    repeat (4) @(posedge clk);
    `CHECK_EQ("state interrupt at the break", state_irqs - irq_before, 1);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      want_state[ch]  = `CPG_CH_IDLE;
      want_reason[ch] = BY_BREAK;
      want_enable[ch] = 1'b0;
      want_count[ch]  = 8'd0;
      want_entry[ch]  = '0;
    end
    check_all();
    expect_reg(GLOBAL_BASE + 16'h5c, 32'd1);

    // status words after the break are ignored
    send_lstat(1, 32'h0017_0000);
    check_channel(1);

    // restart from block 0, run and sequence go on
    set_block(1'b0, 32'd0);
    command(1, START, 32'd2, `CPG_MODE_PLL);
    command(0, START, 32'd1, `CPG_MODE_PLL);
    check_all();

    // a break while a command is carried out refuses it
    write_reg(ch_addr(4, BLOCK), 32'd10);
    write_reg(ch_addr(4, MODE), 32'd3);
    fork
      begin
        logic [31:0] rdata;
        bit error;
        reg_access(1'b1, ch_addr(4, CMD), START, rdata, error);
      end
      begin
        repeat (8) @(negedge clk);
        time_break = 1'b1;
        @(negedge clk);
        time_break = 1'b0;
      end
    join
    refused = refused + 1;
    read_reg(ch_addr(4, RESULT), data);
    `CHECK_EQ("result of a command hit by a break", data, {24'd0, BROKEN, 2'd2, 2'd1});
    for (int ch = 0; ch < NUM_CH; ch++) begin
      want_state[ch]  = `CPG_CH_IDLE;
      want_reason[ch] = BY_BREAK;
      want_enable[ch] = 1'b0;
      want_entry[ch]  = '0;
    end
    check_all();
  endtask

  // Commands, status words and stream progress against four lanes reading,
  // with AIDING commands and aided status words mixed in when asked
  task automatic test_race(input bit with_aiding);
    integer ch;
    integer choice;
    logic [31:0] block;
    logic [31:0] options;
    logic [31:0] status_mask;
    status_mask = with_aiding ? 32'h0117_ffff : 32'h0017_ffff;
    set_block(1'b0, 32'd1000);
    if (L5_EN != 0) set_block(1'b1, 32'd3000);
    for (int c = 0; c < NUM_CH; c++) stage_random(c);
    lanes_run = 1'b1;
    fork
      lane_traffic(0);
      lane_traffic(1);
      lane_traffic(2);
      lane_traffic(3);
    join_none
    for (int step = 0; step < 300; step++) begin
      ch = $urandom_range(0, NUM_CH - 1);
      choice = $urandom_range(0, 99);
      block = band_block(ch) + 32'($urandom_range(0, 5));
      if (choice < 35) begin
        if ($urandom_range(0, 3) == 0) stage_random(ch);
        command(ch, START | ($urandom_range(0, 4) == 0 ? NEXT : 0), block, 2'($urandom_range(0, 3
                )));
      end else if (choice < 50) begin
        command(ch, STOP | ($urandom_range(0, 4) == 0 ? NEXT : 0), block, 2'd0);
      end else if (choice < 55) begin
        command(ch, 32'($urandom_range(0, with_aiding ? 7 : 3)) | 32'h10, block, 2'($urandom_range(
                0, 3)));
      end else if (with_aiding && choice < 65) begin
        flush_delay = $urandom_range(1, 30);
        if ($urandom_range(0, 3) == 0) set_aiding(ch, $urandom);
        options = ($urandom_range(0, 2) == 0 ? NEXT : 0) | ($urandom_range(0, 1) == 0 ? FLUSH : 0);
        command(ch, AIDING | options, block, 2'($urandom_range(0, 3)));
      end else if (choice < 90) begin
        repeat ($urandom_range(1, 6)) send_lstat(ch, $urandom & status_mask);
        settle();
      end else if (choice < 95) begin
        set_block(is_l5(ch), band_block(ch) + 32'($urandom_range(1, 3)));
      end else begin
        check_channel(ch);
        check_loop();
      end
    end
    lanes_run = 1'b0;
    repeat (20) @(posedge clk);
    check_all();
    if (lookups < 500) fail($sformatf("only %0d lookups", lookups));
  endtask

  // Reset in the middle of commands and lookups, then an access at once
  task automatic test_reset();
    logic [CMD_W-1:0] entry;
    set_block(1'b0, 32'd77);
    for (int c = 0; c < 4; c++) stage_random(c);
    lanes_run = 1'b1;
    fork
      lane_traffic(0);
      lane_traffic(1);
    join_none
    command(0, START, 32'd80, `CPG_MODE_PLL);
    command(1, START, 32'd81, `CPG_MODE_FLL);
    fork
      begin
        logic [31:0] rdata;
        bit error;
        write_reg(ch_addr(2, BLOCK), 32'd90);
        write_reg(ch_addr(2, MODE), 32'd3);
        reg_access(1'b1, ch_addr(2, CMD), START, rdata, error);
      end
      begin
        repeat (10) @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    lanes_run = 1'b0;
    reg_req_valid  = 1'b0;
    mbox_req_valid = '0;
    lstat_valid    = 1'b0;
    repeat (3) @(negedge clk);
    reset_reference();
    loop_seen.delete();

    // first cycle after reset: a register read and a lookup, presented with
    // the release
    fork
      begin
        @(negedge clk);
        rst_n = 1'b1;
      end
      expect_reg(ch_addr(0, STATUS), 32'd0);
      begin
        lookup(3, 0, entry);
        `CHECK_EQ("lookup after reset", entry[63:0], 64'd0);
        checks = checks + 1;
        if (entry !== '0) fail("mailbox entry not zero after reset");
      end
    join
    expect_reg(GLOBAL_BASE + 16'h60, 32'h0008_0404);
    set_block(1'b0, 32'd20);
    stage_random(0);
    command(0, START, 32'd22, `CPG_MODE_PLL);
    check_all();
  endtask

  // A handover to pull-in, with commands to the busy engine and channel
  task automatic test_handover();
    logic [31:0] data;
    integer other;
    integer irq_before;
    load_case(L5_EN != 0 ? "l5" : "switch_error");
    case_blocks();
    table_holds = 1'b1;
    other = case_channel == 1 ? 4 : 1;
    stage_random(other);
    command(other, START | NEXT, 32'd0, `CPG_MODE_PLL);
    stage_random(case_channel);
    irq_before = state_irqs;
    handover_begin(case_channel, case_result);
    read_reg(ch_addr(case_channel, RESULT), data);
    `CHECK_EQ("result while the engine runs", data, {24'd0, 4'd0, PENDING, 2'd3});
    check_channel(case_channel);

    // the channel and the engine are busy
    command(case_channel, START, case_first + 5, `CPG_MODE_PLL);
    command(case_channel, STOP, case_first + 5, `CPG_MODE_OFF);
    command(7, HANDOVER, 32'd0, `CPG_MODE_OFF);
    command(other, HANDOVER, 32'd0, `CPG_MODE_OFF);
    read_reg(ch_addr(case_channel, STATUS), data);
    `CHECK_EQ("state while the engine runs", data[2:0], `CPG_CH_HANDOVER);

    handover_end(case_channel, 1'b1, case_reason);
    `CHECK_EQ("state interrupts of a handover", state_irqs - irq_before, 2);
    `CHECK_EQ("engine answers", answers, 1);
    if (popped == 0) fail("no segment applied");
    check_all();

    // a later START replaces the handed-over state as a restart
    stage_random(case_channel);
    command(case_channel, START, case_first + 3, `CPG_MODE_PLL);
    check_all();
  endtask

  // Refusals: result not held, channel running, then a handover that works
  task automatic test_handover_refused();
    integer cmd_before;
    load_case("refused");
    case_blocks();
    table_holds = 1'b0;
    cmd_before = cmd_irqs;
    handover_begin(case_channel, case_result);
    handover_end(case_channel, 1'b0, NOT_HELD);
    `CHECK_EQ("command interrupt of a refused handover", cmd_irqs - cmd_before, 1);
    `CHECK_EQ("engine answer reason", answer_reason, NOT_HELD);
    `CHECK_EQ("segments popped by a refused handover", popped, 0);
    check_all();

    // channels that run are refused before the engine is asked
    stage_random(3);
    command(3, START | NEXT, 32'd0, `CPG_MODE_FLL);
    command(3, HANDOVER, 32'd0, `CPG_MODE_OFF);
    @(negedge clk);
    chan_running[case_channel] = 1'b1;
    command(case_channel, HANDOVER, 32'd0, `CPG_MODE_OFF);
    @(negedge clk);
    chan_running[case_channel] = 1'b0;
    `CHECK_EQ("engine answers", answers, 1);
    check_all();

    table_holds = 1'b1;
    handover_begin(case_channel, case_result);
    handover_end(case_channel, 1'b1, case_reason);
    check_all();
  endtask

  // A time break in the middle abandons the handover, and the next one works
  task automatic test_handover_break();
    logic [31:0] data;
    load_case("time_break");
    case_blocks();
    table_holds = 1'b1;
    handover_begin(case_channel, case_result);
    repeat (1500) @(posedge clk);
    `CHECK_EQ("engine answers before the break", answers, 0);
    check_channel(case_channel);
    apply_break();
    handover_end(case_channel, 1'b0, BROKEN);
    `CHECK_EQ("engine answer reason", answer_reason, BROKEN);
    check_all();

    // the engine flushes before it takes the next request
    stage_random(0);
    command(0, START | NEXT, 32'd0, `CPG_MODE_PLL);
    handover_begin(case_channel, case_result);
    handover_end(case_channel, 1'b1, case_reason);
    `CHECK_EQ("engine answers", answers, 2);
    check_all();
  endtask

  // ---------------------------------------------------------------------
  // AIDING command
  // ---------------------------------------------------------------------

  // the reference after a time break
  task automatic reference_break();
    repeat (4) @(posedge clk);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      want_state[ch]  = `CPG_CH_IDLE;
      want_reason[ch] = BY_BREAK;
      want_enable[ch] = 1'b0;
      want_count[ch]  = 8'd0;
      want_entry[ch]  = '0;
    end
  endtask

  // Register, checks in order, BLOCK and NEXT, each running state, both bands
  task automatic test_aiding();
    integer ch;
    integer other;
    ch = (L5_EN != 0) ? 31 : 9;
    other = (L5_EN != 0) ? 8 : 20;
    set_block(1'b0, 32'd300);
    if (L5_EN != 0) set_block(1'b1, 32'd800);

    // staged word: reset 0, bits 3:0 only, CARRIER = 3 refused
    expect_reg(ch_addr(ch, AIDING_WORD), 32'd0);
    set_aiding(ch, 32'hffff_fff9);
    set_aiding(ch, 32'h0000_0006);
    set_aiding(ch, 32'h0000_000e);
    set_aiding(ch, 32'h0000_000c);
    expect_reg(ch_addr(other, AIDING_WORD), 32'd0);

    // an idle channel is refused before its block is judged
    command(ch, AIDING, band_block(ch), `CPG_MODE_PLL);
    command(ch, AIDING | NEXT | FLUSH, 32'd0, `CPG_MODE_OFF);

    // START carries the staged word to the loop
    stage_random(ch);
    command(ch, START, band_block(ch) + 2, `CPG_MODE_PLL);
    check_loop();

    // exactly two blocks ahead is accepted, one is late, NEXT takes c + 2
    command(ch, AIDING, band_block(ch) + 2, `CPG_MODE_OFF);
    command(ch, AIDING, band_block(ch) + 1, `CPG_MODE_OFF);
    command(ch, AIDING | NEXT, band_block(ch) - 7, `CPG_MODE_OFF);
    set_aiding(ch, 32'h3);
    command(ch, AIDING, band_block(ch) + 32'h8000_0001, `CPG_MODE_OFF);
    command(ch, AIDING, band_block(ch) + 32'h8000_0002, `CPG_MODE_OFF);
    command(ch, AIDING | FLUSH, band_block(ch) + 5, `CPG_MODE_OFF);
    check_all();

    // the other band's block does not count
    if (L5_EN != 0) command(ch, AIDING, l1_block + 2, `CPG_MODE_OFF);

    // accepted in pull-in and PLL lock too, and FLUSH means nothing to START
    set_aiding(ch, 32'h1);
    stage_random(ch);
    command(ch, START | NEXT | FLUSH, 32'd0, `CPG_MODE_FLL);
    command(ch, AIDING | NEXT, 32'd0, `CPG_MODE_OFF);
    set_aiding(ch, 32'h8);
    stage_random(ch);
    command(ch, START | NEXT, 32'd0, `CPG_MODE_FLL_PLL);
    command(ch, AIDING, band_block(ch) + 3, `CPG_MODE_OFF);
    check_all();

    // STOP carries no word and a stopped channel is refused
    command(ch, STOP | FLUSH, band_block(ch) + 2, `CPG_MODE_OFF);
    command(ch, AIDING | NEXT, 32'd0, `CPG_MODE_OFF);

    // a lost channel is refused
    stage_random(other);
    set_aiding(other, 32'h2);
    command(other, START | NEXT, 32'd0, `CPG_MODE_PLL);
    send_lstat(other, 32'h0010_0000);
    settle();
    command(other, AIDING | NEXT, 32'd0, `CPG_MODE_OFF);

    // kinds 5 to 7 are no commands, and neither is 0
    command(ch, 32'h5, band_block(ch) + 4, `CPG_MODE_PLL);
    command(ch, 32'h6 | NEXT, band_block(ch) + 4, `CPG_MODE_PLL);
    command(ch, 32'h7 | FLUSH, band_block(ch) + 4, `CPG_MODE_PLL);
    command(ch, 32'h0 | FLUSH, band_block(ch) + 4, `CPG_MODE_PLL);
    check_all();
  endtask

  // FLUSH: the answer waits for flush_done, late or cut short by a break
  task automatic test_aiding_flush();
    integer ch;
    integer break_cycle;
    logic [31:0] data;
    ch = (L5_EN != 0) ? 27 : 4;
    set_block(1'b0, 32'd1200);
    if (L5_EN != 0) set_block(1'b1, 32'd4400);
    stage_random(ch);
    set_aiding(ch, 32'hd);
    command(ch, START | NEXT, 32'd0, `CPG_MODE_PLL);

    // flush_done soon and late
    flush_delay = 1;
    command(ch, AIDING | FLUSH, band_block(ch) + 2, `CPG_MODE_OFF);
    flush_delay = 12;
    command(ch, AIDING | FLUSH | NEXT, 32'd0, `CPG_MODE_OFF);
    flush_delay = 35;
    set_aiding(ch, 32'h4);
    command(ch, AIDING | FLUSH, band_block(ch) + 9, `CPG_MODE_OFF);
    check_all();

    // no flush_done: the answer still comes in time, a second FLUSH is
    // refused until the late flush_done, an AIDING alone is not
    flush_delay = 0;
    command(ch, AIDING | FLUSH, band_block(ch) + 2, `CPG_MODE_OFF);
    command(ch, AIDING | FLUSH | NEXT, 32'd0, `CPG_MODE_OFF);
    command(ch, AIDING | FLUSH, band_block(ch) + 1, `CPG_MODE_OFF);
    command(ch, AIDING | NEXT, 32'd0, `CPG_MODE_OFF);
    @(negedge clk);
    flush_timer = 1;
    repeat (4) @(posedge clk);
    `CHECK_EQ("late flush_done taken", flush_open, 0);
    flush_delay = 6;
    command(ch, AIDING | FLUSH, band_block(ch) + 2, `CPG_MODE_OFF);
    check_all();

    // a time break while the flush waits: flush_done at once and the command
    // stays accepted
    flush_delay = 0;
    write_reg(ch_addr(ch, BLOCK), band_block(ch) + 3);
    break_cycle = 0;
    fork
      begin
        logic [31:0] rdata;
        bit error;
        reg_access(1'b1, ch_addr(ch, CMD), AIDING | FLUSH, rdata, error);
        `CHECK_EQ("error of a flush cut by a break", error, 0);
      end
      begin
        do @(posedge clk); while (!flush_valid);
        repeat (5) @(negedge clk);
        break_cycle = cycles;
        time_break = 1'b1;
        @(negedge clk);
        time_break = 1'b0;
      end
    join
    repeat (3) @(posedge clk);
    accepted = accepted + 1;
    stage_word[ch][1] = band_block(ch) + 3;
    check_aid(ch, 1'b1, 1'b1, band_block(ch) + 3);
    checks = checks + 1;
    if (rsp_cycle - break_cycle > 4 || rsp_cycle < break_cycle)
      fail($sformatf("flush answered %0d cycles after the break", rsp_cycle - break_cycle));
    read_reg(ch_addr(ch, RESULT), data);
    `CHECK_EQ("result of a flush cut by a break", data, 32'h104);
    expect_reg(ch_addr(ch, LAST_BLOCK), band_block(ch) + 3);
    reference_break();
    check_all();
    expect_reg(GLOBAL_BASE + 16'h5c, 32'd1);

    // after the break the channel is idle and the next flush is taken again
    flush_delay = 3;
    stage_random(ch);
    command(ch, START | NEXT, 32'd0, `CPG_MODE_FLL);
    command(ch, AIDING | FLUSH | NEXT, 32'd0, `CPG_MODE_OFF);
    check_all();
  endtask

  // LOST with AIDED set is judged by the lock flags, without AIDED as before
  task automatic test_aiding_lost();
    integer ch;
    logic [1:0] outcomes;
    outcomes = 2'b00;
    ch = (L5_EN != 0) ? 33 : 2;
    set_block(1'b0, 32'd50);
    if (L5_EN != 0) set_block(1'b1, 32'd70);
    stage_random(ch);
    set_aiding(ch, 32'h5);
    command(ch, START | NEXT, 32'd0, `CPG_MODE_FLL);
    check_loop();

    // pull-in: aided losses count as frequency lock when it is reported
    send_lstat(ch, 32'h0110_0000);
    repeat (3) send_lstat(ch, 32'h0112_0000);
    check_channel(ch);
    send_lstat(ch, 32'h0112_0000);
    check_channel(ch);
    check_loop();

    // PLL lock and tracking
    repeat (4) send_lstat(ch, 32'h0111_0000);
    check_channel(ch);
    repeat (8) send_lstat(ch, 32'h0110_0000);
    check_channel(ch);
    check_loop();
    expect_reg(GLOBAL_BASE + 16'h58, 32'd0);

    // still running, so an AIDING is taken
    command(ch, AIDING | NEXT, 32'd0, `CPG_MODE_OFF);

    // AIDED alone changes nothing, LOST alone ends the run
    repeat (2) send_lstat(ch, 32'h0100_0000);
    check_channel(ch);
    send_lstat(ch, 32'h0010_0000);
    settle();
    check_channel(ch);
    expect_reg(GLOBAL_BASE + 16'h58, 32'd1);
    send_lstat(ch, 32'h0113_0000);
    check_channel(ch);
    check_all();

    // An AIDING meeting a loss word at every distance: accepted while the
    // channel still runs, or refused with NOT_RUNNING, and never half
    for (int lag = 0; lag < 16; lag++) begin
      logic [31:0] result;
      stage_random(ch);
      command(ch, START | NEXT, 32'd0, `CPG_MODE_PLL);
      fork
        begin
          logic [31:0] rdata;
          bit error;
          reg_access(1'b1, ch_addr(ch, CMD), AIDING | NEXT, rdata, error);
        end
        begin
          repeat (lag) @(negedge clk);
          send_lstat(ch, 32'h0010_0000);
        end
      join
      settle();
      read_reg(ch_addr(ch, RESULT), result);
      if (result == 32'h104) begin
        accepted = accepted + 1;
        check_aid(ch, 1'b1, 1'b0, band_block(ch) + 2);
      end else begin
        `CHECK_EQ("AIDING after a loss", result, 32'h1c8);
        refused = refused + 1;
        check_aid(ch, 1'b0, 1'b0, 32'd0);
      end
      outcomes[result == 32'h104] = 1'b1;
      check_all();
    end
    `CHECK_EQ("both outcomes of an AIDING meeting a loss", outcomes, 2'b11);
  endtask

  // HANDOVER: BUSY first, and the commit takes the staged word of that moment
  task automatic test_aiding_handover();
    load_case(L5_EN != 0 ? "l5" : "switch_error");
    case_blocks();
    table_holds = 1'b1;
    set_aiding(case_channel, 32'h5);
    handover_begin(case_channel, case_result);
    command(case_channel, AIDING, case_first + 5, `CPG_MODE_OFF);
    command(case_channel, AIDING | NEXT | FLUSH, 32'd0, `CPG_MODE_OFF);
    command(case_channel, 32'h5, 32'd0, `CPG_MODE_OFF);
    set_aiding(case_channel, 32'hb);
    handover_end(case_channel, 1'b1, case_reason);
    check_all();

    // the handed-over channel runs and takes an AIDING
    command(case_channel, AIDING | NEXT | FLUSH, 32'd0, `CPG_MODE_OFF);
    check_all();
  endtask

  // Reset while a flush waits, then an AIDING access as the first one
  task automatic test_aiding_reset();
    integer ch;
    logic [31:0] rdata;
    ch = (L5_EN != 0) ? 35 : 1;
    set_block(1'b0, 32'd60);
    if (L5_EN != 0) set_block(1'b1, 32'd90);
    stage_random(ch);
    set_aiding(ch, 32'hd);
    command(ch, START | NEXT, 32'd0, `CPG_MODE_PLL);
    flush_delay = 0;
    write_reg(ch_addr(ch, BLOCK), band_block(ch) + 4);
    fork
      begin
        bit error;
        reg_access(1'b1, ch_addr(ch, CMD), AIDING | FLUSH, rdata, error);
      end
      begin
        do @(posedge clk); while (!flush_valid);
        repeat (3) @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    reg_req_valid = 1'b0;
    repeat (3) @(negedge clk);
    reset_reference();
    loop_seen.delete();
    aid_seen.delete();
    flush_seen.delete();

    // the first access comes with the release
    fork
      begin
        @(negedge clk);
        rst_n = 1'b1;
      end
      expect_reg(ch_addr(ch, AIDING_WORD), 32'd0);
    join
    `CHECK_EQ("flush outstanding after reset", dut.flush_wait_reg, 0);
    command(ch, AIDING | NEXT | FLUSH, 32'd0, `CPG_MODE_OFF);
    expect_reg(ch_addr(ch, RESULT), 32'h1c8);

    // a new run takes flushes again
    flush_delay = 5;
    set_block(1'b0, 32'd20);
    if (L5_EN != 0) set_block(1'b1, 32'd30);
    stage_random(ch);
    set_aiding(ch, 32'h9);
    command(ch, START | NEXT, 32'd0, `CPG_MODE_PLL);
    command(ch, AIDING | FLUSH, band_block(ch) + 2, `CPG_MODE_OFF);
    check_all();
  endtask

  // Check the channel's SEQ and run against the reference and the lane
  task automatic check_numbers(input integer ch, input bit start);
    logic [31:0] status;
    read_reg(ch_addr(ch, STATUS), status);
    `CHECK_EQ($sformatf("channel %0d seq", ch), status[23:16], want_seq[ch]);
    `CHECK_EQ($sformatf("channel %0d run", ch), status[15:8], want_run[ch]);
    checks = checks + 1;
    if (status[23:16] == lane_seq[ch])
      fail($sformatf("channel %0d seq %0d is the lane's", ch, status[23:16]));
    if (start) begin
      checks = checks + 1;
      if (status[15:8] == 8'd0 || status[15:8] == lane_run[ch])
        fail($sformatf(
             "channel %0d run %0d is 0 or the lane's (%0d)", ch, status[15:8], lane_run[ch]));
    end
  endtask

  // Look the channel up as its lane and act on the entry, which must be new to the lane
  task automatic lane_takes(input integer ch);
    logic [CMD_W-1:0] entry;
    lookup(ch % NL, ch, entry);
    checks = checks + 1;
    if (entry !== want_entry[ch])
      fail($sformatf(
           "channel %0d entry seq %0d run %0d, want %0d %0d",
           ch,
           entry[`CPG_CMD_SEQ],
           entry[`CPG_CMD_RUN],
           want_entry[ch][`CPG_CMD_SEQ],
           want_entry[ch][`CPG_CMD_RUN]
           ));
    checks = checks + 1;
    if (entry[`CPG_CMD_SEQ] == lane_seq[ch])
      fail($sformatf("channel %0d lane ignores seq %0d", ch, entry[`CPG_CMD_SEQ]));
    lane_act(ch, entry);
  endtask

  // 255 STARTs written back to back with no lookup, then one more, and later
  // 256 STOPs after the lane has acted: every SEQ passes over the lane's
  task automatic test_seq_wrap();
    integer ch;
    integer skips;
    ch = NUM_CH - 2;
    set_block(1'b0, 32'd300);
    if (L5_EN != 0) set_block(1'b1, 32'd600);
    stage_random(ch);
    skips = 0;
    for (int n = 0; n < 256; n++) begin
      if (want_seq[ch] + 8'd1 == lane_seq[ch]) skips = skips + 1;
      command(ch, START, band_block(ch) + (n == 255 ? 32'd3 : 32'd1000), `CPG_MODE_FLL);
      check_numbers(ch, 1'b1);
    end
    `CHECK_EQ("sequence numbers passed over while starting", skips, 1);
    `CHECK_EQ("channel state", want_state[ch], `CPG_CH_PULL_IN);
    lane_takes(ch);

    skips = 0;
    for (int n = 0; n < 256; n++) begin
      if (want_seq[ch] + 8'd1 == lane_seq[ch]) skips = skips + 1;
      command(ch, STOP, band_block(ch) + 32'd5, `CPG_MODE_OFF);
      check_numbers(ch, 1'b0);
    end
    `CHECK_EQ("sequence numbers passed over while stopping", skips, 1);
    lane_takes(ch);
    check_all();
  endtask

  // 255 STARTs, then a STOP and a START. On one channel the lane applies only
  // the first START, on another every START: the new run is neither 0 nor the lane's.
  task automatic test_run_wrap();
    integer first;
    integer second;
    first  = 2;
    second = NUM_CH - 1;
    set_block(1'b0, 32'd800);
    if (L5_EN != 0) set_block(1'b1, 32'd900);
    stage_random(first);
    stage_random(second);
    for (int n = 0; n < 255; n++) begin
      command(first, START, band_block(first) + 32'd10, `CPG_MODE_PLL);
      if (n == 0) lane_takes(first);
      command(second, START, band_block(second) + 32'd10, `CPG_MODE_FLL_PLL);
      lane_takes(second);
    end
    `CHECK_EQ("first channel's lane run", lane_run[first], 1);
    `CHECK_EQ("second channel's lane run", lane_run[second], 255);
    command(first, STOP, band_block(first) + 32'd10, `CPG_MODE_OFF);
    command(second, STOP, band_block(second) + 32'd10, `CPG_MODE_OFF);
    lane_takes(second);
    command(first, START, band_block(first) + 32'd10, `CPG_MODE_PLL);
    command(second, START, band_block(second) + 32'd10, `CPG_MODE_PLL);
    `CHECK_EQ("first channel's new run", want_run[first], 2);
    `CHECK_EQ("second channel's new run", want_run[second], 1);
    check_numbers(first, 1'b1);
    check_numbers(second, 1'b1);
    lane_takes(first);
    lane_takes(second);
    check_all();
  endtask

  // ---------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "start";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    cycles           = 0;
    errors           = 0;
    checks           = 0;
    lookups          = 0;
    state_irqs       = 0;
    cmd_irqs         = 0;
    lanes_run        = 1'b0;
    rst_n            = 1'b0;
    reg_req_valid    = 1'b0;
    reg_req_write    = 1'b0;
    reg_req_addr     = '0;
    reg_req_wdata    = '0;
    time_break       = 1'b0;
    l1_stream_valid  = 1'b0;
    l1_stream_index  = '0;
    l5_stream_valid  = 1'b0;
    l5_stream_index  = '0;
    mbox_req_valid   = '0;
    mbox_req_channel = '0;
    chan_running     = '0;
    lstat_valid      = 1'b0;
    lstat_channel    = '0;
    lstat_data       = '0;
    flush_done       = 1'b0;
    case_loaded      = 1'b0;
    case_channel     = 0;
    case_result      = '0;
    case_tcfg        = '0;
    case_segments    = 0;
    table_holds      = 1'b0;
    ho_busy          = 1'b0;
    flush_delay      = 4;
    aid_cycle        = 0;
    flush_cycle      = 0;
    done_cycle       = 0;
    req_cycle        = 0;
    rsp_cycle        = 0;
    answers          = 0;
    popped           = 0;
    reset_reference();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case (test_name)
      "start": test_start();
      "stop": test_stop();
      "lock": test_lock();
      "time_break": test_break();
      "race": test_race(1'b0);
      "reset": test_reset();
      "handover": test_handover();
      "handover_refused": test_handover_refused();
      "handover_break": test_handover_break();
      "aiding": test_aiding();
      "aiding_flush": test_aiding_flush();
      "aiding_lost": test_aiding_lost();
      "aiding_handover": test_aiding_handover();
      "aiding_race": test_race(1'b1);
      "aiding_reset": test_aiding_reset();
      "seq_wrap": test_seq_wrap();
      "run_wrap": test_run_wrap();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("test %s: %0d checks, %0d lookups, %0d errors", test_name, checks, lookups, errors);
    if (errors == 0 && checks > 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL");
    end
    $finish;
  end

endmodule

// L1/L5 build of the same testbench
module tb_chan_l1l5;
  tb_chan #(.L5_EN(1)) u_tb ();
endmodule
