// Assertions for cpg_chan
`include "cpg_defs.vh"

module cpg_chan_chk #(
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,

    input reg_req_valid,
    input reg_rsp_valid,
    input [`CPG_IRQ_W-1:0] irq_event,

    input [`CPG_MAX_LANES-1:0] mbox_req_valid,
    input [`CPG_MAX_LANES-1:0] mbox_req_ready,
    input [`CPG_MAX_LANES*`CPG_CH_W-1:0] mbox_req_channel,
    input [`CPG_MAX_LANES-1:0] mbox_rsp_valid,

    input [`CPG_MAX_CH-1:0] chan_enable,
    input [`CPG_MAX_CH*`CPG_RUN_W-1:0] chan_run,
    input [`CPG_MAX_CH*`CPG_SEQ_W-1:0] chan_cmd_seq,
    input loop_cmd_valid,
    input [1:0] loop_cmd_kind,
    input [`CPG_RUN_W-1:0] loop_cmd_run,
    input [`CPG_MODE_W-1:0] loop_cmd_mode,
    input [`CPG_CH_W-1:0] loop_cmd_channel,
    input [`CPG_AID_W-1:0] loop_cmd_aiding,

    // aiding changes and the prediction flush
    input loop_aid_valid,
    input [`CPG_CH_W-1:0] loop_aid_channel,
    input [`CPG_AID_W-1:0] loop_aid_word,
    input [`CPG_BLOCK_W-1:0] loop_aid_block,
    input flush_valid,
    input [`CPG_TARGET_W-1:0] flush_target,
    input [`CPG_BLOCK_W-1:0] flush_block,
    input flush_done,

    input rd_req_valid,

    // handover engine
    input ff_req_valid,
    input ff_req_ready,
    input [`CPG_CH_W-1:0] ff_req_channel,
    input ff_done_valid,
    input [`CPG_CH_W-1:0] ff_done_channel,
    input ff_done_ok,
    input [3:0] ff_done_reason,
    input [`CPG_BLOCK_W-1:0] ff_done_block,
    input [`CPG_NCO_STATE_W-1:0] ff_done_state,
    input ho_active,
    input ho_done,
    input [`CPG_CH_W-1:0] ho_channel,

    // internal state
    input [(L5_EN ? 36 : 24)*`CPG_CH_STATE_W-1:0] ch_state,
    input [(L5_EN ? 36 : 24)-1:0] ch_enable,
    input [(L5_EN ? 36 : 24)-1:0] ch_loss_pending,
    input commit_valid,
    input commit_ready,
    input entry_write,
    input [`CPG_CH_W-1:0] entry_channel,
    input [1:0] entry_kind,
    input [`CPG_RUN_W-1:0] entry_run,
    input [`CPG_SEQ_W-1:0] entry_seq,
    input time_break
);

  localparam NUM_CH = L5_EN ? 36 : 24;
  localparam NL = `CPG_MAX_LANES;

  // one response per register request, within 64 cycles
  integer outstanding;
  integer wait_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 0;
      wait_cycles <= 0;
    end else begin
      outstanding <= outstanding + (reg_req_valid ? 1 : 0) - (reg_rsp_valid ? 1 : 0);
      wait_cycles <= (outstanding != 0 && !reg_rsp_valid) ? wait_cycles + 1 : 0;
    end
  end

  rsp_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_valid |-> outstanding == 1)
  else $error("register response without a request");

  one_request :
  assert property (@(posedge clk) disable iff (!rst_n) reg_req_valid |-> outstanding == 0)
  else $error("register request while one is outstanding");

  rsp_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) wait_cycles < 64)
  else $error("register response later than 64 cycles");

  // interrupt bits
  irq_own_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (irq_event & ~((1 << `CPG_IRQ_CHAN_STATE) | (1 << `CPG_IRQ_CHAN_CMD))) == 0)
  else $error("interrupt outside the channel bits");

  // mailbox lookups
  genvar lane;
  generate
    for (lane = 0; lane < NL; lane = lane + 1) begin : g_lane
      req_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          mbox_req_valid[lane] && !mbox_req_ready[lane] |=> mbox_req_valid[lane] &&
          $stable(
          mbox_req_channel[lane*`CPG_CH_W+:`CPG_CH_W]
      ))
      else $error("lane %0d dropped or changed a waiting mailbox lookup", lane);

      rsp_after_grant :
      assert property (@(posedge clk) disable iff (!rst_n) mbox_rsp_valid[lane] == $past(
          mbox_req_valid[lane] && mbox_req_ready[lane]
      ))
      else $error("lane %0d mailbox response not one cycle after its grant", lane);
    end
  endgenerate

  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mbox_req_ready))
  else $error("more than one mailbox lookup granted");

  ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (mbox_req_ready & ~mbox_req_valid) == 0)
  else $error("mailbox ready without a request");

  no_grant_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) entry_write |-> mbox_req_ready == 0)
  else $error("mailbox lookup granted in a write cycle");

  // New numbers never match the lane's, so no entry is ignored and no old
  // correction or dump is taken for the new run
  wire [`CPG_SEQ_W-1:0] entry_lane_seq = chan_cmd_seq[entry_channel*`CPG_SEQ_W+:`CPG_SEQ_W];
  wire [`CPG_RUN_W-1:0] entry_lane_run = chan_run[entry_channel*`CPG_RUN_W+:`CPG_RUN_W];
  wire [`CPG_RUN_W-1:0] loop_lane_run = chan_run[loop_cmd_channel*`CPG_RUN_W+:`CPG_RUN_W];

  entry_channel_range :
  assert property (@(posedge clk) disable iff (!rst_n) entry_write |-> entry_channel < NUM_CH)
  else $error("mailbox entry for channel %0d", entry_channel);

  entry_seq_new :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_write && entry_channel < NUM_CH |-> entry_seq != entry_lane_seq)
  else $error("channel %0d entry SEQ %0d is the lane's last acted", entry_channel, entry_seq);

  start_run_new :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_write && entry_channel < NUM_CH && entry_kind == `CPG_CMD_START |->
      entry_run != 0 && entry_run != entry_lane_run)
  else $error("channel %0d START run %0d is 0 or the lane's", entry_channel, entry_run);

  loop_start_run_new :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_cmd_valid && loop_cmd_kind == `CPG_CMD_START && loop_cmd_channel < NUM_CH |->
      loop_cmd_run != 0 && loop_cmd_run != loop_lane_run)
  else $error("loop START for channel %0d with run %0d", loop_cmd_channel, loop_cmd_run);

  // loop commands
  loop_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n) loop_cmd_valid |-> loop_cmd_kind != 0)
  else $error("loop command of kind 0");

  loop_channel_range :
  assert property (@(posedge clk) disable iff (!rst_n) loop_cmd_valid |-> loop_cmd_channel < NUM_CH)
  else $error("loop command for channel %0d", loop_cmd_channel);

  loop_stop_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_cmd_valid && loop_cmd_kind == `CPG_CMD_STOP |-> loop_cmd_mode == `CPG_MODE_OFF)
  else $error("loop STOP with a mode");

  loop_start_aiding :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_cmd_valid && loop_cmd_kind != `CPG_CMD_START |-> loop_cmd_aiding == 0)
  else $error("loop command other than START with an aiding word");

  loop_aiding_carrier :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_cmd_valid |-> loop_cmd_aiding[`CPG_AID_CARRIER] != 2'd3)
  else $error("START with CARRIER = 3");

  // aiding changes
  aid_channel_range :
  assert property (@(posedge clk) disable iff (!rst_n) loop_aid_valid |-> loop_aid_channel < NUM_CH)
  else $error("aiding change for channel %0d", loop_aid_channel);

  aid_carrier :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_aid_valid |-> loop_aid_word[`CPG_AID_CARRIER] != 2'd3)
  else $error("aiding change with CARRIER = 3");

  // The engine commits an AIDING only in a cycle free of status words, so the
  // loop never sees it together with a loop command.
  aid_alone :
  assert property (@(posedge clk) disable iff (!rst_n) loop_aid_valid |-> !loop_cmd_valid)
  else $error("aiding change in the cycle of a loop command");

  // flush handshake
  logic flush_outstanding;
  logic flush_answer_due;
  logic flush_done_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_outstanding <= 1'b0;
      flush_answer_due  <= 1'b0;
      flush_done_seen   <= 1'b0;
    end else begin
      if (flush_valid) begin
        flush_outstanding <= 1'b1;
      end else if (flush_done) begin
        flush_outstanding <= 1'b0;
      end
      if (flush_valid) begin
        flush_answer_due <= 1'b1;
        flush_done_seen  <= 1'b0;
      end else if (reg_rsp_valid) begin
        flush_answer_due <= 1'b0;
      end else if (flush_done) begin
        flush_done_seen <= 1'b1;
      end
    end
  end

  flush_with_aid :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_valid |-> loop_aid_valid && flush_target == loop_aid_channel &&
      flush_block == loop_aid_block)
  else $error("flush without its aiding change");

  flush_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) flush_valid |-> !flush_outstanding)
  else $error("flush while another is outstanding");

  flush_done_awaited :
  assert property (@(posedge clk) disable iff (!rst_n) flush_done |-> flush_outstanding)
  else $error("flush_done without a flush outstanding");

  // The write of a FLUSH is answered after flush_done, and earlier only when
  // the register port's limit is near.
  flush_answer_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_rsp_valid && flush_answer_due |-> flush_done_seen || wait_cycles >= 48)
  else $error("flush answered before flush_done");

  // one writer per cycle on the channel state
  commit_between_status :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> commit_ready)
  else $error("commit in a cycle with a status word");

  no_commit_at_break :
  assert property (@(posedge clk) disable iff (!rst_n) time_break |-> !commit_valid)
  else $error("commit in a time break cycle");

  // enable and loss flags agree with the state
  genvar ch;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_channel
      wire [`CPG_CH_STATE_W-1:0] state = ch_state[ch*`CPG_CH_STATE_W+:`CPG_CH_STATE_W];

      enable_means_active :
      assert property (@(posedge clk) disable iff (!rst_n)
          ch_enable[ch] |-> (state == `CPG_CH_PULL_IN || state == `CPG_CH_PLL_LOCK ||
          state == `CPG_CH_TRACKING || state == `CPG_CH_HANDOVER))
      else $error("channel %0d enabled in state %0d", ch, state);

      handover_owned :
      assert property (@(posedge clk) disable iff (!rst_n)
          state == `CPG_CH_HANDOVER |-> ho_active && ho_channel == ch)
      else $error("channel %0d in HANDOVER without the engine", ch);

      loss_means_lost :
      assert property (@(posedge clk) disable iff (!rst_n)
          ch_loss_pending[ch] |-> state == `CPG_CH_LOST)
      else $error("channel %0d has a loss stop pending in state %0d", ch, state);

      aid_running :
      assert property (@(posedge clk) disable iff (!rst_n)
          loop_aid_valid && loop_aid_channel == ch |-> state == `CPG_CH_PULL_IN ||
          state == `CPG_CH_PLL_LOCK || state == `CPG_CH_TRACKING)
      else $error("aiding change for channel %0d in state %0d", ch, state);

      state_known :
      assert property (@(posedge clk) disable iff (!rst_n)
          state != `CPG_CH_ARMED && state <= `CPG_CH_ARMED)
      else $error("channel %0d in reserved state %0d", ch, state);
    end
  endgenerate

  enable_outside_build :
  assert property (@(posedge clk) disable iff (!rst_n) (chan_enable >> NUM_CH) == 0)
  else $error("chan_enable set for a channel outside the build");

  dma_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_req_valid)
  else $error("DMA read request raised");

  // handover requests and answers
  ff_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ff_req_valid && !ff_req_ready |=> ff_req_valid && $stable(
      ff_req_channel
  ))
  else $error("handover request dropped or changed before it was taken");

  ff_req_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      ff_req_valid |-> ho_active && !ho_done && ff_req_channel == ho_channel)
  else $error("handover request outside an active handover");

  ff_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      ff_done_valid |-> ho_active && !ho_done && ff_done_channel == ho_channel)
  else $error("handover answer without a request");

  // The answer is read in place, so it must hold until it has been committed.
  ff_done_held :
  assert property (@(posedge clk) disable iff (!rst_n) ho_done && $past(
      ho_done
  ) |-> $stable(
      {ff_done_ok, ff_done_reason, ff_done_block, ff_done_state, ff_done_channel}
  ))
  else $error("handover answer changed before its commit");

  ff_refusal_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      ff_done_valid && !ff_done_ok |-> ff_done_state == 0)
  else $error("refused handover carries a state");

endmodule

bind cpg_chan cpg_chan_chk #(
    .L5_EN(L5_EN)
) u_cpg_chan_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .reg_req_valid   (reg_req_valid),
    .reg_rsp_valid   (reg_rsp_valid),
    .irq_event       (irq_event),
    .mbox_req_valid  (mbox_req_valid),
    .mbox_req_ready  (mbox_req_ready),
    .mbox_req_channel(mbox_req_channel),
    .mbox_rsp_valid  (mbox_rsp_valid),
    .chan_enable     (chan_enable),
    .chan_run        (chan_run),
    .chan_cmd_seq    (chan_cmd_seq),
    .loop_cmd_valid  (loop_cmd_valid),
    .loop_cmd_kind   (loop_cmd_kind),
    .loop_cmd_run    (loop_cmd_run),
    .loop_cmd_mode   (loop_cmd_mode),
    .loop_cmd_channel(loop_cmd_channel),
    .loop_cmd_aiding (loop_cmd_aiding),
    .loop_aid_valid  (loop_aid_valid),
    .loop_aid_channel(loop_aid_channel),
    .loop_aid_word   (loop_aid_word),
    .loop_aid_block  (loop_aid_block),
    .flush_valid     (flush_valid),
    .flush_target    (flush_target),
    .flush_block     (flush_block),
    .flush_done      (flush_done),
    .rd_req_valid    (rd_req_valid),
    .ff_req_valid    (ho_request_reg),
    .ff_req_ready    (ff_req_ready),
    .ff_req_channel  (ho_channel_reg),
    .ff_done_valid   (ff_done_valid),
    .ff_done_channel (ff_done_channel),
    .ff_done_ok      (ff_done_ok),
    .ff_done_reason  (ff_done_reason),
    .ff_done_block   (ff_done_block),
    .ff_done_state   (ff_done_state),
    .ho_active       (ho_active_reg),
    .ho_done         (ho_done_reg),
    .ho_channel      (ho_channel_reg),
    .ch_state        (ch_state),
    .ch_enable       (ch_enable),
    .ch_loss_pending (ch_loss_pending),
    .commit_valid    (commit_valid),
    .commit_ready    (commit_ready),
    .entry_write     (entry_write),
    .entry_channel   (engine_ch_reg),
    .entry_kind      (entry_kind),
    .entry_run       (entry_run),
    .entry_seq       (entry_seq),
    .time_break      (break_reg)
);

// Mailbox contents: a write has the port, and a lookup answers with the entry
// last written to its channel since reset and the last time break, or zero
module cpg_chan_mbox_chk #(
    parameter NUM_CH = 24
) (
    input                                 clk,
    input                                 rst_n,
    input                                 time_break,
    input                                 wr_valid,
    input [           $clog2(NUM_CH)-1:0] wr_index,
    input [               `CPG_CMD_W-1:0] wr_data,
    input [           `CPG_MAX_LANES-1:0] mbox_req_ready,
    input [ `CPG_MAX_LANES*`CPG_CH_W-1:0] mbox_req_channel,
    input [           `CPG_MAX_LANES-1:0] mbox_rsp_valid,
    input [`CPG_MAX_LANES*`CPG_CMD_W-1:0] mbox_rsp_data
);

  localparam NL = `CPG_MAX_LANES;
  localparam CW = `CPG_CH_W;
  localparam DW = `CPG_CMD_W;

  logic [DW-1:0] entry   [NUM_CH];
  logic          written [NUM_CH];
  logic [DW-1:0] expected[    NL];
  logic [CW-1:0] channel;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CH; c++) written[c] <= 1'b0;
    end else begin
      for (int lane = 0; lane < NL; lane++) begin
        if (mbox_req_ready[lane]) begin
          channel = mbox_req_channel[lane*CW+:CW];
          expected[lane] <= (int'(channel) < NUM_CH && written[int'(channel)] && !time_break) ?
              entry[int'(channel)] : '0;
        end
      end
      if (wr_valid) entry[int'(wr_index)] <= wr_data;
      if (time_break) begin
        for (int c = 0; c < NUM_CH; c++) written[c] <= 1'b0;
      end else if (wr_valid) begin
        written[int'(wr_index)] <= 1'b1;
      end
    end
  end

  write_has_port :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> mbox_req_ready == '0)
  else $error("lookup granted in a write cycle");

  for (genvar lane = 0; lane < NL; lane++) begin : g_lane
    answer_is_last_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        mbox_rsp_valid[lane] |-> mbox_rsp_data[lane*DW+:DW] == expected[lane])
    else $error("lane %0d: mailbox entry is not the one last written to its channel", lane);
  end

endmodule

bind cpg_chan_mbox cpg_chan_mbox_chk #(
    .NUM_CH(NUM_CH)
) u_cpg_chan_mbox_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .time_break      (time_break),
    .wr_valid        (wr_valid),
    .wr_index        (wr_index),
    .wr_data         (wr_data),
    .mbox_req_ready  (mbox_req_ready),
    .mbox_req_channel(mbox_req_channel),
    .mbox_rsp_valid  (mbox_rsp_valid),
    .mbox_rsp_data   (mbox_rsp_data)
);
