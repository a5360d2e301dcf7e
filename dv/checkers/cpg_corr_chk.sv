// Assertions for cpg_corr, its lanes and the lane datapath
`include "cpg_defs.vh"
`include "cpg_corr_defs.vh"

// Unit ports: stream, lookups, output handshakes and block order
module cpg_corr_chk #(
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,
    input time_break,

    input                    l1_stream_valid,
    input [`CPG_INDEX_W-1:0] l1_stream_index,
    input                    l5_stream_valid,
    input [`CPG_INDEX_W-1:0] l5_stream_index,

    input [                      `CPG_MAX_LANES-1:0] seg_req_valid,
    input [                      `CPG_MAX_LANES-1:0] seg_req_ready,
    input [        `CPG_MAX_LANES*`CPG_TARGET_W-1:0] seg_req_target,
    input [                      `CPG_MAX_LANES-1:0] seg_rsp_valid,
    input [                      `CPG_MAX_LANES-1:0] tcfg_req_valid,
    input [                      `CPG_MAX_LANES-1:0] tcfg_req_ready,
    input [        `CPG_MAX_LANES*`CPG_TARGET_W-1:0] tcfg_req_target,
    input [                      `CPG_MAX_LANES-1:0] tcfg_rsp_valid,
    input [                      `CPG_MAX_LANES-1:0] code_req_valid,
    input [                      `CPG_MAX_LANES-1:0] code_req_ready,
    input [        `CPG_MAX_LANES*`CPG_TARGET_W-1:0] code_req_target,
    input [                      `CPG_MAX_LANES-1:0] code_req_secondary,
    input [`CPG_MAX_LANES*`CPG_CODE_WORD_ADDR_W-1:0] code_req_word,
    input [                      `CPG_MAX_LANES-1:0] code_rsp_valid,
    input [                      `CPG_MAX_LANES-1:0] ctab_req_valid,
    input [                      `CPG_MAX_LANES-1:0] ctab_req_ready,
    input [            `CPG_MAX_LANES*`CPG_CH_W-1:0] ctab_req_channel,
    input [                      `CPG_MAX_LANES-1:0] ctab_rsp_valid,
    input [                      `CPG_MAX_LANES-1:0] mbox_req_valid,
    input [                      `CPG_MAX_LANES-1:0] mbox_req_ready,
    input [            `CPG_MAX_LANES*`CPG_CH_W-1:0] mbox_req_channel,
    input [                      `CPG_MAX_LANES-1:0] mbox_rsp_valid,

    input [             `CPG_MAX_LANES-1:0] dump_valid,
    input [             `CPG_MAX_LANES-1:0] dump_ready,
    input [ `CPG_MAX_LANES*`CPG_DUMP_W-1:0] dump_data,
    input [             `CPG_MAX_LANES-1:0] snap_valid,
    input [             `CPG_MAX_LANES-1:0] snap_ready,
    input [ `CPG_MAX_LANES*`CPG_SNAP_W-1:0] snap_data,
    input [             `CPG_MAX_LANES-1:0] lane_done_valid,
    input [`CPG_MAX_LANES*`CPG_BLOCK_W-1:0] lane_done_block,
    input [                `CPG_MAX_CH-1:0] chan_running
);

  localparam NL = `CPG_MAX_LANES;
  localparam NUM_LANES = L5_EN ? 4 : 2;
  localparam NUM_CH = L5_EN ? 36 : 24;
  localparam BREAK_SLACK = 64;

  // ---------------------------------------------------------------------------
  // Tracking streams: the index goes up by one a sample, except around a time break
  // ---------------------------------------------------------------------------
  int unsigned since_break;

  always @(posedge clk) begin
    if (!rst_n) since_break <= BREAK_SLACK;
    else if (time_break) since_break <= 0;
    else if (since_break < BREAK_SLACK) since_break <= since_break + 1;
  end

  genvar band;
  generate
    for (band = 0; band < (L5_EN ? 2 : 1); band = band + 1) begin : g_stream
      wire                            valid = band ? l5_stream_valid : l1_stream_valid;
      wire         [`CPG_INDEX_W-1:0] index = band ? l5_stream_index : l1_stream_index;
      logic        [`CPG_INDEX_W-1:0] last_index;
      bit                             have_last;
      int unsigned                    jump_age;
      bit                             jump_open;

      always @(posedge clk) begin
        if (!rst_n) begin
          have_last <= 1'b0;
          jump_open <= 1'b0;
        end else begin
          if (valid) begin
            last_index <= index;
            have_last  <= 1'b1;
            if (have_last && index != last_index + 1 && since_break >= BREAK_SLACK && !time_break) begin
              jump_open <= 1'b1;
              jump_age  <= 0;
            end
          end
          if (jump_open) begin
            jump_age <= jump_age + 1;
            if (time_break) jump_open <= 1'b0;
          end
        end
      end

      stream_gapless :
      assert property (@(posedge clk) disable iff (!rst_n) jump_open |-> jump_age < BREAK_SLACK)
      else $error("band %0d stream index broke from %0d without a time break", band, last_index);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Lookups: requests held until ready, each answered exactly once
  // ---------------------------------------------------------------------------
  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      wire [4:0] req_valid = {
        mbox_req_valid[lane],
        ctab_req_valid[lane],
        seg_req_valid[lane],
        tcfg_req_valid[lane],
        code_req_valid[lane]
      };
      wire [4:0] req_ready = {
        mbox_req_ready[lane],
        ctab_req_ready[lane],
        seg_req_ready[lane],
        tcfg_req_ready[lane],
        code_req_ready[lane]
      };
      wire [4:0] rsp_valid = {
        mbox_rsp_valid[lane],
        ctab_rsp_valid[lane],
        seg_rsp_valid[lane],
        tcfg_rsp_valid[lane],
        code_rsp_valid[lane]
      };
      wire [4:0][`CPG_TARGET_W+`CPG_CODE_WORD_ADDR_W:0] keys;

      assign keys[4] = {
        {(`CPG_TARGET_W - `CPG_CH_W + `CPG_CODE_WORD_ADDR_W + 1) {1'b0}},
        mbox_req_channel[lane*`CPG_CH_W+:`CPG_CH_W]
      };
      assign keys[3] = {
        {(`CPG_TARGET_W - `CPG_CH_W + `CPG_CODE_WORD_ADDR_W + 1) {1'b0}},
        ctab_req_channel[lane*`CPG_CH_W+:`CPG_CH_W]
      };
      assign keys[2] = {
        {(`CPG_CODE_WORD_ADDR_W + 1) {1'b0}}, seg_req_target[lane*`CPG_TARGET_W+:`CPG_TARGET_W]
      };
      assign keys[1] = {
        {(`CPG_CODE_WORD_ADDR_W + 1) {1'b0}}, tcfg_req_target[lane*`CPG_TARGET_W+:`CPG_TARGET_W]
      };
      assign keys[0] = {
        code_req_target[lane*`CPG_TARGET_W+:`CPG_TARGET_W],
        code_req_secondary[lane],
        code_req_word[lane*`CPG_CODE_WORD_ADDR_W+:`CPG_CODE_WORD_ADDR_W]
      };
      int owed[5];

      // Next-cycle rules use registered antecedents, which every simulator here handles
      // the same way inside nested generate loops.
      for (genvar port = 0; port < 5; port = port + 1) begin : g_port
        logic waited;
        logic [`CPG_TARGET_W+`CPG_CODE_WORD_ADDR_W:0] waited_key;

        always @(posedge clk) begin
          if (!rst_n) begin
            owed[port] <= 0;
            waited     <= 1'b0;
          end else begin
            owed[port] <= owed[port] + (req_valid[port] && req_ready[port]) - rsp_valid[port];
            waited     <= req_valid[port] && !req_ready[port];
            waited_key <= keys[port];
          end
        end

        lookup_held :
        assert property (@(posedge clk) disable iff (!rst_n)
            waited |-> req_valid[port] && keys[port] == waited_key)
        else $error("lane %0d lookup %0d dropped or changed its request before ready", lane, port);

        lookup_answered_once :
        assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[port] |-> owed[port] > 0)
        else $error("lane %0d lookup %0d answered without a request", lane, port);
      end


      // Dumps and snapshots
      logic                   dump_waited;
      logic                   snap_waited;
      logic [`CPG_DUMP_W-1:0] dump_last;
      logic [`CPG_SNAP_W-1:0] snap_last;

      always @(posedge clk) begin
        dump_waited <= rst_n && dump_valid[lane] && !dump_ready[lane];
        snap_waited <= rst_n && snap_valid[lane] && !snap_ready[lane];
        dump_last   <= dump_data[lane*`CPG_DUMP_W+:`CPG_DUMP_W];
        snap_last   <= snap_data[lane*`CPG_SNAP_W+:`CPG_SNAP_W];
      end

      dump_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          dump_waited |-> dump_valid[lane] && dump_data[lane*`CPG_DUMP_W+:`CPG_DUMP_W] == dump_last)
      else $error("lane %0d dropped or changed a dump before ready", lane);

      snap_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          snap_waited |-> snap_valid[lane] && snap_data[lane*`CPG_SNAP_W+:`CPG_SNAP_W] == snap_last)
      else $error("lane %0d dropped or changed a snapshot before ready", lane);

      // Blocks finish in order, one pulse each
      logic [`CPG_BLOCK_W-1:0] last_done;
      bit                      have_done;

      always @(posedge clk) begin
        if (!rst_n || time_break) have_done <= 1'b0;
        else if (lane_done_valid[lane]) begin
          have_done <= 1'b1;
          last_done <= lane_done_block[lane*`CPG_BLOCK_W+:`CPG_BLOCK_W];
        end
      end

      blocks_in_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          lane_done_valid[lane] && have_done && !time_break |->
          lane_done_block[lane*`CPG_BLOCK_W+:`CPG_BLOCK_W] == last_done + 1)
      else
        $error(
            "lane %0d finished block %0d after %0d",
            lane,
            lane_done_block[lane*`CPG_BLOCK_W+:`CPG_BLOCK_W],
            last_done
        );

      logic done_last;

      always @(posedge clk) done_last <= rst_n && lane_done_valid[lane];

      done_is_pulse :
      assert property (@(posedge clk) disable iff (!rst_n) done_last |-> !lane_done_valid[lane])
      else $error("lane %0d held lane_done_valid", lane);
    end

    for (lane = NUM_LANES; lane < NL; lane = lane + 1) begin : g_absent
      absent_lane_quiet :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(mbox_req_valid[lane] || ctab_req_valid[lane] || seg_req_valid[lane] ||
            tcfg_req_valid[lane] || code_req_valid[lane] || dump_valid[lane] ||
            snap_valid[lane] || lane_done_valid[lane]))
      else $error("lane %0d is not in this build but drives a port", lane);
    end
  endgenerate

  channels_of_build :
  assert property (@(posedge clk) disable iff (!rst_n) (chan_running >> NUM_CH) == 0)
  else $error("chan_running has a channel the build does not have");

endmodule

// Lane: error events, the context hazard and FIFO room
module cpg_corr_lane_chk #(
    parameter CH_AW = 4
) (
    input             clk,
    input             rst_n,
    input             halt,
    input             error_event,
    input             ctxb_read_grant,
    input [CH_AW-1:0] ctxb_read_channel,
    input [CH_AW-1:0] channel_reg,
    input [      2:0] run_state_reg,
    input             dp_dump_valid,
    input             dump_fifo_ready,
    input             snap_push,
    input             snap_fifo_ready
);

  localparam [2:0] R_PLAN = 3'd0;

  no_lane_error :
  assert property (@(posedge clk) disable iff (!rst_n || halt) !error_event)
  else $error("lane code window, sample buffer or output FIFO ran out");

  // The prep stage works one plan ahead and must never read the context in use
  context_not_in_use :
  assert property (@(posedge clk) disable iff (!rst_n || halt)
      ctxb_read_grant && run_state_reg != R_PLAN |-> ctxb_read_channel != channel_reg)
  else $error("prep read the context of channel %0d during its turn", channel_reg);

  dump_fits :
  assert property (@(posedge clk) disable iff (!rst_n) dp_dump_valid |-> dump_fifo_ready)
  else $error("dump pushed into a full FIFO");

  snap_fits :
  assert property (@(posedge clk) disable iff (!rst_n) snap_push |-> snap_fifo_ready)
  else $error("snapshot pushed into a full FIFO");

endmodule

// Datapath: every dump covers exactly one code period, counted sample by sample
module cpg_corr_lane_dp_chk (
    input                            clk,
    input                            rst_n,
    input                            load,
    input                            skip_first,
    input                            gen_enable,
    input [`CPG_CORR_BLOCK_ID_W-1:0] block,
    input [           `CPG_CH_W-1:0] channel,
    input [ 9*`CPG_CORR_TURN_W-1:0] stage_count_reg,
    input                            active9_reg,
    input                            close9,
    input                            code_epoch,
    input                            pend_valid_reg,
    input [        `CPG_INDEX_W-1:0] pend_index_reg,
    input [       `CPG_PERIOD_W-1:0] pend_period_reg,
    input                            flag_partial_reg,
    input                            done,
    input                            dump_valid,
    input [         `CPG_DUMP_W-1:0] dump_data,
    input [    `CPG_CORR_TURN_W-1:0] epoch_count,
    input                            epoch_wraps,
    input [         `CPG_FREQ_W-1:0] load_freq_o,
    input [         `CPG_FREQ_W-1:0] load_rate_o,
    input [    `CPG_CODE_CORR_W-1:0] load_code_dll,
    input [         `CPG_FREQ_W-1:0] pend_freq_o_reg,
    input [         `CPG_FREQ_W-1:0] pend_rate_o_reg,
    input [    `CPG_CODE_CORR_W-1:0] pend_code_dll_reg
);

  localparam NCH = `CPG_MAX_CH;

  longint unsigned        counted    [NCH];
  longint unsigned        next_index [NCH];
  longint unsigned        last_index [NCH];
  logic            [31:0] last_period[NCH];
  bit                     have_last  [NCH];

  // the turn's channel and block are in place the cycle after the load
  bit                     loaded;

  always @(posedge clk) begin
    loaded <= rst_n && load;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int ch = 0; ch < NCH; ch++) have_last[ch] <= 1'b0;
    end else begin
      if (loaded && skip_first) begin
        counted[channel]    <= 0;
        next_index[channel] <= {block, 10'd0};
        last_index[channel] <= {block, 10'd0};
        have_last[channel]  <= 1'b0;
      end else if (close9) begin
        counted[channel]     <= active9_reg ? 1 : 0;
        next_index[channel]  <= next_index[channel] + active9_reg;
        last_index[channel]  <= pend_index_reg;
        last_period[channel] <= pend_period_reg;
        have_last[channel]   <= 1'b1;
      end else if (active9_reg) begin
        counted[channel]    <= counted[channel] + 1;
        next_index[channel] <= next_index[channel] + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && close9) begin
      dump_covers_period :
      assert (counted[channel] == pend_index_reg - last_index[channel])
      else
        $error(
            "channel %0d dump at %0d summed %0d samples, the period has %0d",
            channel,
            pend_index_reg,
            counted[channel],
            pend_index_reg - last_index[channel]
        );
    end
  end

  // The datapath is reset by a time break, and no dump may leave until the next turn
  bit broken;

  always @(posedge clk) begin
    if (!rst_n) broken <= 1'b1;
    else if (load) broken <= 1'b0;
  end

  // The stage flags past the reset ones still carry the abandoned turn's last
  // samples for four cycles after a time break. Those sums are never saved or
  // dumped, so the sample rules skip them.
  wire live9 = active9_reg && !broken;

  // The sample in stage 9 is the next one of the channel, counted since its start
  wire epoch_sample = live9 && pend_valid_reg && next_index[channel] == pend_index_reg;

  close_on_epoch_sample :
  assert property (@(posedge clk) disable iff (!rst_n) close9 |-> epoch_sample)
  else $error("channel %0d dump closed on sample %0d, its epoch is %0d", channel,
              next_index[channel], pend_index_reg);

  no_missed_close :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_sample |-> close9)
  else $error("channel %0d passed its epoch sample %0d without a dump", channel, pend_index_reg);

  counted_since_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      live9 |-> next_index[channel] ==
          {block, 10'd0} + 64'(stage_count_reg[8*`CPG_CORR_TURN_W+:`CPG_CORR_TURN_W]) - `CPG_CORR_LAG)
  else $error("channel %0d summed sample %0d out of order", channel, next_index[channel]);

  one_dump_per_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      close9 && have_last[channel] |-> pend_period_reg == last_period[channel] + 1)
  else
    $error(
        "channel %0d dump of period %0d follows period %0d",
        channel,
        pend_period_reg,
        last_period[channel]
    );

  first_dump_partial :
  assert property (@(posedge clk) disable iff (!rst_n)
      close9 |-> flag_partial_reg == !have_last[channel])
  else $error("channel %0d partial flag wrong on the dump at %0d", channel, pend_index_reg);

  one_epoch_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_epoch && gen_enable |-> !pend_valid_reg || close9)
  else $error("channel %0d code epoch while a dump is still open", channel);

  // A STOP turn sends the dumps whose epoch is before the stop sample and no other
  wire [`CPG_INDEX_W-1:0] stop_index = {block, 10'd0};

  stop_sends_earlier :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && !gen_enable |-> !pend_valid_reg || pend_index_reg >= stop_index)
  else $error("channel %0d STOP left the dump at %0d unsent", channel, pend_index_reg);

  stop_sends_no_later :
  assert property (@(posedge clk) disable iff (!rst_n)
      close9 && !gen_enable |-> pend_index_reg < stop_index)
  else $error("channel %0d STOP at %0d sent the dump at %0d", channel, stop_index, pend_index_reg);

  no_dump_after_break :
  assert property (@(posedge clk) disable iff (!rst_n) broken |-> !dump_valid)
  else $error("channel %0d dump sent after a time break", channel);

  // Offset part: F_o at the epoch sample in closed form from the turn's block start,
  // or the block start itself for an epoch on its first sample, kept across turns
  logic [`CPG_FREQ_W-1:0] turn_freq_o;
  logic [`CPG_FREQ_W-1:0] turn_rate_o;
  logic [`CPG_CODE_CORR_W-1:0] turn_code_dll;
  logic [`CPG_FREQ_W-1:0] want_freq_o[NCH];
  logic [`CPG_FREQ_W-1:0] want_rate_o[NCH];
  logic [`CPG_CODE_CORR_W-1:0] want_code_dll[NCH];
  bit want_at_start[NCH];
  bit want_known[NCH];

  always @(posedge clk) begin
    if (load) begin
      turn_freq_o   <= load_freq_o;
      turn_rate_o   <= load_rate_o;
      turn_code_dll <= load_code_dll;
    end
    if (!rst_n) begin
      for (int ch = 0; ch < NCH; ch++) want_known[ch] <= 1'b0;
    end else if (loaded && skip_first) begin
      want_known[channel] <= 1'b0;
    end else if (code_epoch && gen_enable) begin
      want_known[channel]    <= 1'b1;
      want_at_start[channel] <= epoch_wraps;
      want_freq_o[channel] <= turn_freq_o + `CPG_FREQ_W'(epoch_count[9:0] + 11'd1) *
          `CPG_FREQ_W'($signed(turn_rate_o) >>> `CPG_RATE_SHIFT);
      want_rate_o[channel]   <= turn_rate_o;
      want_code_dll[channel] <= turn_code_dll;
    end
  end

  wire [`CPG_FREQ_W-1:0] closed_freq_o = want_at_start[channel] ? turn_freq_o : want_freq_o[channel];
  wire [`CPG_FREQ_W-1:0] closed_rate_o = want_at_start[channel] ? turn_rate_o : want_rate_o[channel];
  wire [`CPG_CODE_CORR_W-1:0] closed_code_dll = want_at_start[channel] ? turn_code_dll :
      want_code_dll[channel];

  offset_closed_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      close9 && want_known[channel] |-> pend_freq_o_reg == closed_freq_o &&
          pend_rate_o_reg == closed_rate_o && pend_code_dll_reg == closed_code_dll)
  else
    $error(
        "channel %0d dump at %0d has offset part %h %h %h, the closed form gives %h %h %h",
        channel,
        pend_index_reg,
        pend_freq_o_reg,
        pend_rate_o_reg,
        pend_code_dll_reg,
        closed_freq_o,
        closed_rate_o,
        closed_code_dll
    );

  // the dump leaves with the offset part its close saw
  logic [`CPG_FREQ_W-1:0] closed_freq_o_reg;
  logic [`CPG_FREQ_W-1:0] closed_rate_o_reg;
  logic [`CPG_CODE_CORR_W-1:0] closed_code_dll_reg;

  always @(posedge clk) begin
    if (close9) begin
      closed_freq_o_reg   <= pend_freq_o_reg;
      closed_rate_o_reg   <= pend_rate_o_reg;
      closed_code_dll_reg <= pend_code_dll_reg;
    end
  end

  offset_sent_as_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_valid |-> dump_data[`CPG_DUMP_FREQ_O] == closed_freq_o_reg &&
          dump_data[`CPG_DUMP_RATE_O] == closed_rate_o_reg &&
          dump_data[`CPG_DUMP_CODE_DLL] == closed_code_dll_reg)
  else $error("channel %0d dump left with an offset part other than at its close", channel);

endmodule

// Prep: a correction is applied once per table value and run, in its own run, once due
module cpg_corr_prep_chk #(
    parameter NUM_CH = 12,
    parameter CH_AW  = 4
) (
    input                            clk,
    input                            rst_n,
    input                            halt,
    input                            plan_valid,
    input                            plan_take,
    input [               CH_AW-1:0] channel_reg,
    input [`CPG_CORR_BLOCK_ID_W-1:0] block_reg,
    input                            start_reg,
    input [         `CPG_CORR_W-1:0] corr_reg,
    input [          `CPG_RUN_W-1:0] run_now,
    input                            mac_go,
    input                            corr_apply,
    input                            ctxa_write,
    input                            ctab_req_valid,
    input                            ctab_req_parity,
    input                            seen_even_end,
    input                            seen_odd_end,
    input [          `CPG_SEQ_W-1:0] seq_even_end,
    input [          `CPG_SEQ_W-1:0] seq_odd_end,
    input [        `CPG_BLOCK_W-1:0] corr_block_even_end,
    input [        `CPG_BLOCK_W-1:0] corr_block_odd_end,
    input [              NUM_CH-1:0] running,
    input [   NUM_CH*`CPG_RUN_W-1:0] run
);

  // The stored SEEN, SEQ and due block of each channel and parity as the rules leave
  // them. A channel is followed from the context write of its START, because the RAM
  // holds nothing before.
  bit model_valid[NUM_CH];
  bit model_seen[NUM_CH][2];
  logic [`CPG_SEQ_W-1:0] model_seq[NUM_CH][2];
  logic [`CPG_BLOCK_W-1:0] model_block[NUM_CH][2];
  bit expect_reg;

  wire parity = block_reg[0];
  wire [`CPG_BLOCK_W-1:0] corr_block = corr_reg[`CPG_CORR_BLOCK];
  wire [`CPG_BLOCK_W-1:0] lead = corr_block - block_reg[`CPG_BLOCK_W-1:0];
  wire due = lead[`CPG_BLOCK_W-1] || lead == '0;
  wire followed = channel_reg < NUM_CH && model_valid[channel_reg];
  wire expect_apply = !start_reg && corr_reg[`CPG_CORR_RUN] == run_now && due &&
      (!model_seen[channel_reg][parity] ||
       corr_reg[`CPG_CORR_SEQ] != model_seq[channel_reg][parity] ||
       corr_block != model_block[channel_reg][parity]);
  logic seen_end[2];
  logic [`CPG_SEQ_W-1:0] seq_end[2];
  logic [`CPG_BLOCK_W-1:0] block_end[2];

  assign seen_end[0]  = seen_even_end;
  assign seen_end[1]  = seen_odd_end;
  assign seq_end[0]   = seq_even_end;
  assign seq_end[1]   = seq_odd_end;
  assign block_end[0] = corr_block_even_end;
  assign block_end[1] = corr_block_odd_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) model_valid[ch] <= 1'b0;
    end else begin
      if (mac_go) expect_reg <= expect_apply;
      if (ctxa_write && channel_reg < NUM_CH) begin
        model_valid[channel_reg] <= model_valid[channel_reg] || start_reg;
        model_seen[channel_reg][parity] <= !start_reg &&
            (expect_reg || model_seen[channel_reg][parity]);
        model_seen[channel_reg][!parity] <= !start_reg && model_seen[channel_reg][!parity];
        if (!start_reg && expect_reg) begin
          model_seq[channel_reg][parity]   <= corr_reg[`CPG_CORR_SEQ];
          model_block[channel_reg][parity] <= corr_block;
        end
      end
    end
  end

  // the word the rules leave for each parity at a write-back
  bit rule_seen[2];
  logic [`CPG_SEQ_W-1:0] rule_seq[2];
  logic [`CPG_BLOCK_W-1:0] rule_block[2];
  bit written_ok[2];

  always_comb begin
    for (int q = 0; q < 2; q++) begin
      rule_seen[q] = (expect_reg && q[0] == parity) || model_seen[channel_reg][q];
      rule_seq[q] = (expect_reg && q[0] == parity) ? corr_reg[`CPG_CORR_SEQ] :
          model_seq[channel_reg][q];
      rule_block[q] = (expect_reg && q[0] == parity) ? corr_block : model_block[channel_reg][q];
      written_ok[q] = seen_end[q] == rule_seen[q] &&
          (!rule_seen[q] || (seq_end[q] == rule_seq[q] && block_end[q] == rule_block[q]));
    end
  end

  ctab_parity_of_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctab_req_valid |-> ctab_req_parity == parity)
  else $error("channel %0d looked up parity %0d for block %0d", channel_reg, ctab_req_parity,
              block_reg);

  corr_only_own_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      mac_go && corr_apply |-> corr_reg[`CPG_CORR_RUN] == run_now)
  else $error("channel %0d took a correction of run %0d in run %0d", channel_reg,
              corr_reg[`CPG_CORR_RUN], run_now);

  corr_only_due :
  assert property (@(posedge clk) disable iff (!rst_n) mac_go && corr_apply |-> due)
  else $error("channel %0d took a correction due at block %0d in block %0d", channel_reg,
              corr_block, block_reg[`CPG_BLOCK_W-1:0]);

  corr_own_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      mac_go && corr_apply |-> corr_reg[`CPG_CORR_BLOCK_LSB] == parity)
  else $error("channel %0d took a correction due at block %0d in block %0d", channel_reg,
              corr_block, block_reg[`CPG_BLOCK_W-1:0]);

  corr_not_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) mac_go && start_reg |-> !corr_apply)
  else $error("channel %0d took a correction in its START block", channel_reg);

  corr_once_per_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      mac_go && !start_reg && followed |-> corr_apply == expect_apply)
  else $error("channel %0d correction seq %0d run %0d block %0d: applied %0d, the rules say %0d",
              channel_reg, corr_reg[`CPG_CORR_SEQ], corr_reg[`CPG_CORR_RUN], corr_block,
              corr_apply, expect_apply);

  corr_written_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctxa_write && !start_reg && followed |->
      written_ok[0] && written_ok[1])
  else $error("channel %0d stored correction state %0d/%0d/%0d %0d/%0d/%0d is wrong", channel_reg,
              seen_even_end, seq_even_end, corr_block_even_end, seen_odd_end, seq_odd_end,
              corr_block_odd_end);

  corr_start_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctxa_write && start_reg |-> !seen_even_end && !seen_odd_end)
  else $error("channel %0d START kept the correction state of the last run", channel_reg);

  // Bounded response. Once a lookup has answered a correction of the channel's run
  // that is due, at most one block of its parity may end before the lane applies it.
  // The table is outside the unit, so we count from the answer and start again when
  // it changes. Applied means that we saw the lane decide to apply that answer since
  // it came, in this run. The SEQ and block the lane stores are not used here.
  localparam [CH_AW-1:0] LAST_CH = NUM_CH - 1;
  localparam ENTRY_W = `CPG_CORR_BLOCK_LSB + `CPG_BLOCK_W;
  wire block_done = plan_valid && plan_take && !halt && channel_reg == LAST_CH;
  wire [ENTRY_W-1:0] answer = corr_reg[ENTRY_W-1:0];

  genvar c, p;
  generate
    for (c = 0; c < NUM_CH; c = c + 1) begin : g_due
      for (p = 0; p < 2; p = p + 1) begin : g_parity
        logic [ENTRY_W-1:0] entry;
        bit entry_valid;
        bit entry_applied;
        logic [ENTRY_W-1:0] last_entry;
        bit last_valid;
        logic [1:0] late_blocks;

        wire start_turn = mac_go && channel_reg == c && start_reg;
        wire answered = mac_go && channel_reg == c && parity == p && !start_reg;
        wire answer_new = answered && (!entry_valid || answer != entry);
        wire [`CPG_BLOCK_W-1:0] entry_lead = entry[`CPG_CORR_BLOCK] -
            block_reg[`CPG_BLOCK_W-1:0];
        wire entry_due = entry_lead[`CPG_BLOCK_W-1] || entry_lead == '0;
        wire own_run = running[c] && run[c*`CPG_RUN_W+:`CPG_RUN_W] == entry[`CPG_CORR_RUN];
        wire waiting = entry_valid && own_run && entry_due && !entry_applied;

        always @(posedge clk) begin
          if (!rst_n) begin
            entry_valid   <= 1'b0;
            entry_applied <= 1'b0;
            last_valid    <= 1'b0;
            late_blocks   <= 2'd0;
          end else if (start_turn) begin
            entry_applied <= 1'b0;
            last_valid    <= 1'b0;
            late_blocks   <= 2'd0;
          end else if (answered) begin
            if (answer_new) begin
              entry       <= answer;
              entry_valid <= 1'b1;
              late_blocks <= 2'd0;
            end
            entry_applied <= corr_apply || (entry_applied && !answer_new);
            if (corr_apply) begin
              last_entry <= answer;
              last_valid <= 1'b1;
            end
          end else if (block_done && parity == p) begin
            late_blocks <= !waiting ? 2'd0 : (late_blocks == 2'd3) ? 2'd3 : late_blocks + 1'b1;
          end
        end

        // The loop writes each due block of a channel once per run, and the response
        // above relies on it: an answer that repeats the run and due block of the last
        // entry applied would be refused with the same SEQ.
        corr_due_block_new :
        assert property (@(posedge clk) disable iff (!rst_n)
            answer_new && last_valid |-> answer[`CPG_CORR_RUN] != last_entry[`CPG_CORR_RUN] ||
            answer[`CPG_CORR_BLOCK] != last_entry[`CPG_CORR_BLOCK])
        else
          $error(
              "channel %0d correction seq %0d run %0d repeats due block %0d of one applied",
              c,
              answer[`CPG_CORR_SEQ],
              answer[`CPG_CORR_RUN],
              answer[`CPG_CORR_BLOCK]
          );

        corr_due_applied :
        assert property (@(posedge clk) disable iff (!rst_n) late_blocks <= 2'd1)
        else
          $error(
              "channel %0d correction seq %0d run %0d due at block %0d not applied by block %0d",
              c,
              entry[`CPG_CORR_SEQ],
              entry[`CPG_CORR_RUN],
              entry[`CPG_CORR_BLOCK],
              block_reg[`CPG_BLOCK_W-1:0]
          );
      end
    end
  endgenerate

endmodule

bind cpg_corr cpg_corr_chk #(.L5_EN(L5_EN)) u_cpg_corr_chk (.*);

bind cpg_corr_lane cpg_corr_lane_chk #(.CH_AW(CH_AW)) u_cpg_corr_lane_chk (.*);

bind cpg_corr_lane_dp cpg_corr_lane_dp_chk u_cpg_corr_lane_dp_chk (.*);

bind cpg_corr_prep cpg_corr_prep_chk #(
    .NUM_CH(NUM_CH),
    .CH_AW (CH_AW)
) u_cpg_corr_prep_chk (.*);
