// Assertions for cpg_loop
`include "cpg_defs.vh"
module cpg_loop_chk #(
    parameter L5_EN = 0
) (
    input                         clk,
    input                         rst_n,
    input                         reg_req_valid,
    input                         reg_rsp_valid,
    input [                 19:0] irq_event,
    input [                  3:0] dump_valid,
    input [                  3:0] dump_ready,
    input [                  3:0] dump_pending,
    input [    4*`CPG_DUMP_W-1:0] dump_data,
    input [                  3:0] ctab_req_valid,
    input [                  3:0] ctab_req_ready,
    input [                  3:0] ctab_rsp_valid,
    input                         lstat_valid,
    input                         rd_req_valid,
    input                         rd_req_ready,
    input [                  7:0] rd_req_ring,
    input [                  4:0] rd_req_count,
    input                         rd_done_valid,
    input                         integ_busy,
    input [                  5:0] integ_step,
    input                         cordic_done,
    input                         phase_div_done,
    input                         code_div_done,
    input                         corr_valid,
    input [                  1:0] corr_mode,
    input [(L5_EN ? 36 : 24)-1:0] active,
    input                         use_valid,
    input [                  5:0] use_channel,
    input                         rec_valid,
    input [                  3:0] rec_word,
    input [                  5:0] rec_channel,
    input                         mismatch_valid,
    input                         fallback_valid,
    input                         rec_drop,
    input                         wr_req_valid,
    input                         wr_req_ready,
    input                         wr_req_accept,
    input [                  7:0] wr_req_ring,
    input [                 13:0] wr_req_beats,
    input                         wr_data_valid,
    input                         wr_data_ready,
    input                         wr_done_valid
);

  localparam int NUM_CH = L5_EN ? 36 : 24;

  // No transfer while in reset
  reset_quiet :
  assert property (@(posedge clk) !rst_n |-> dump_ready == 4'd0 && ctab_req_ready == 4'd0)
  else $error("dump or lookup accepted in reset");

  // The first edge in reset only loads the reset values, so the check starts
  // one edge later (the checker's own history is empty before that).
  int unsigned edges_seen = 0;

  always @(posedge clk) if (edges_seen < 2) edges_seen <= edges_seen + 1;

  reset_no_request :
  assert property (@(posedge clk) edges_seen >= 2 && !rst_n && $past(!rst_n) |-> !rd_req_valid)
  else $error("assistance request in reset");

  // Dumps: one lane at a time, only when offered, never for a channel still in integration
  dump_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      dump_ready
  ) && (dump_ready & ~dump_valid) == 4'd0)
  else $error("dump_ready %b with dump_valid %b", dump_ready, dump_valid);

  dump_interlock :
  assert property (@(posedge clk) disable iff (!rst_n) (dump_ready & dump_pending) == 4'd0)
  else $error("dump taken for a channel with an integration in progress");

  // The interlock is looked up a cycle before the grant, so a dump is taken only
  // if it was offered and not taken in the previous cycle, and an offer not
  // taken is either withdrawn or kept unchanged
  logic [3:0] dump_waiting;

  always @(posedge clk) dump_waiting <= rst_n ? dump_valid & ~dump_ready : 4'd0;

  genvar lane;
  generate
    for (lane = 0; lane < 4; lane++) begin : g_dump
      wire  [`CPG_DUMP_W-1:0] offered = dump_data[lane*`CPG_DUMP_W+:`CPG_DUMP_W];
      logic [`CPG_DUMP_W-1:0] offered_last;

      always @(posedge clk) offered_last <= offered;

      dump_offered_before :
      assert property (@(posedge clk) disable iff (!rst_n) dump_ready[lane] |-> dump_waiting[lane])
      else $error("dump taken on lane %0d in the cycle it was first offered", lane);

      dump_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          dump_waiting[lane] && dump_valid[lane] |-> offered == offered_last)
      else $error("dump on lane %0d changed while offered", lane);
    end
  endgenerate

  // Lookups: accepted only when asked, answered exactly two cycles later
  generate
    for (lane = 0; lane < 4; lane++) begin : g_lane
      ctab_ready_valid :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctab_req_ready[lane] |-> ctab_req_valid[lane])
      else $error("lookup ready without a request on lane %0d", lane);

      ctab_answer :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctab_req_valid[lane] && ctab_req_ready[lane] |-> ##2 ctab_rsp_valid[lane])
      else $error("lookup on lane %0d not answered in two cycles", lane);

      ctab_no_extra :
      assert property (@(posedge clk) disable iff (!rst_n) ctab_rsp_valid[lane] |-> $past(
          ctab_req_valid[lane] && ctab_req_ready[lane], 2
      ))
      else $error("lookup answer on lane %0d without a request", lane);
    end
  endgenerate

  // Register port: one answer per request, within 64 cycles
  logic reg_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_open <= 1'b0;
    end else if (reg_req_valid) begin
      reg_open <= 1'b1;
    end else if (reg_rsp_valid) begin
      reg_open <= 1'b0;
    end
  end

  reg_answer :
  assert property (@(posedge clk) disable iff (!rst_n) reg_req_valid |-> ##[1:64] reg_rsp_valid)
  else $error("register request not answered in 64 cycles");

  reg_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_valid |-> reg_open)
  else $error("register answer without a request");

  // DMA reads: held until taken, one at a time, one or two entries of an assistance ring
  logic rd_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_open <= 1'b0;
    end else if (rd_req_valid && rd_req_ready) begin
      rd_open <= 1'b1;
    end else if (rd_done_valid) begin
      rd_open <= 1'b0;
    end
  end

  rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req_ring
  ) && $stable(
      rd_req_count
  ))
  else $error("assistance request dropped or changed before it was taken");

  rd_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid |-> !rd_open)
  else $error("second assistance request while one is outstanding");

  rd_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid |-> (rd_req_count == 5'd1 || rd_req_count == 5'd2) &&
      int'(rd_req_ring) >= 64 && int'(rd_req_ring) < 64 + NUM_CH)
  else $error("assistance request of %0d entries from ring %0d", rd_req_count, rd_req_ring);

  // Status words are single pulses, interrupts only on the loop's own bits
  lstat_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) lstat_valid |=> !lstat_valid)
  else $error("two status words in a row");

  irq_bits :
  assert property (@(posedge clk) disable iff (!rst_n) (irq_event & ~20'h80060) == 20'd0)
  else $error("interrupt event on bits %h", irq_event);

  // The integration schedule relies on fixed operator latencies
  cordic_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) cordic_done |-> integ_busy && integ_step == 6'd19)
  else $error("CORDIC finished at step %0d", integ_step);

  phase_div_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_div_done |-> integ_busy && integ_step == 6'd32)
  else $error("phase division finished at step %0d", integ_step);

  code_div_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_div_done |-> integ_busy && integ_step == 6'd36)
  else $error("code division finished at step %0d", integ_step);

  corr_only_closed :
  assert property (@(posedge clk) disable iff (!rst_n) corr_valid |-> corr_mode != 2'd0)
  else $error("correction written in mode OFF");

  // The aiding word is asked for exactly once per integration that passed the
  // check, at step 1, and a record leaves only with a status word whose
  // integration used a word with RECORD set
  use_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      use_valid == (integ_busy && integ_step == 6'd1))
  else $error("aiding word asked for at step %0d", integ_step);

  use_channel_ok :
  assert property (@(posedge clk) disable iff (!rst_n) use_valid |-> int'(use_channel) < NUM_CH)
  else $error("aiding word asked for channel %0d", use_channel);

  record_with_status :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> lstat_valid && rec_word[3])
  else $error("record without a status word or without RECORD");

  record_every_time :
  assert property (@(posedge clk) disable iff (!rst_n) lstat_valid && rec_word[3] |-> rec_valid)
  else $error("integration with RECORD set formed no record");

  wire [63:0] active_wide = 64'(active);

  record_active :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> int'(rec_channel) < NUM_CH && active_wide[rec_channel])
  else $error("record of inactive channel %0d", rec_channel);

  fallback_only_on_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n) fallback_valid |-> mismatch_valid)
  else $error("wipe fallback without a mismatch detection");

  // Record writes: one request at a time, held until taken, eight beats to ring
  // 132 after an accept and nothing after a refusal
  bit wr_open;
  int wr_beats;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_open  <= 1'b0;
      wr_beats <= 0;
    end else begin
      if (wr_req_valid && wr_req_ready && wr_req_accept) begin
        wr_open  <= 1'b1;
        wr_beats <= 0;
      end
      if (wr_data_valid && wr_data_ready) wr_beats <= wr_beats + 1;
      if (wr_done_valid) wr_open <= 1'b0;
    end
  end

  wr_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid && !wr_req_ready |=> wr_req_valid)
  else $error("record request dropped before it was taken");

  wr_req_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid |-> wr_req_ring == 8'd132 && wr_req_beats == 14'd8)
  else $error("record request for ring %0d with %0d beats", wr_req_ring, wr_req_beats);

  wr_req_closed :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid |-> !wr_open)
  else $error("record request while one is open");

  wr_data_open :
  assert property (@(posedge clk) disable iff (!rst_n) wr_data_valid |-> wr_open && wr_beats < 8)
  else $error("record beat outside an accepted record");

  // Cover points
  cover_record :
  cover property (@(posedge clk) disable iff (!rst_n) rec_valid);

  cover_record_drop :
  cover property (@(posedge clk) disable iff (!rst_n) rec_drop);

  cover_record_refused :
  cover property (@(posedge clk) disable iff (!rst_n) wr_req_valid && wr_req_ready && !wr_req_accept);

  cover_aided_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) mismatch_valid && !fallback_valid);

  cover_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) irq_event[6]);

  cover_underrun :
  cover property (@(posedge clk) disable iff (!rst_n) irq_event[5]);

  cover_two_lanes_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(dump_valid) >= 2);

  cover_lookup_contention :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(ctab_req_valid) >= 2);

endmodule

bind cpg_loop cpg_loop_chk #(
    .L5_EN(L5_EN)
) u_cpg_loop_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .reg_req_valid (reg_req_valid),
    .reg_rsp_valid (reg_rsp_valid),
    .irq_event     (irq_event),
    .dump_valid    (dump_valid),
    .dump_ready    (dump_ready),
    .dump_pending  (u_intake.lane_pending),
    .dump_data     (dump_data),
    .ctab_req_valid(ctab_req_valid),
    .ctab_req_ready(ctab_req_ready),
    .ctab_rsp_valid(ctab_rsp_valid),
    .lstat_valid   (lstat_valid),
    .rd_req_valid  (rd_req_valid),
    .rd_req_ready  (rd_req_ready),
    .rd_req_ring   (rd_req_ring),
    .rd_req_count  (rd_req_count),
    .rd_done_valid (rd_done_valid),
    .integ_busy    (u_integ.busy_reg),
    .integ_step    (u_integ.step_reg),
    .cordic_done   (u_integ.u_disc.cordic_done),
    .phase_div_done(u_integ.u_disc.phase_div_done),
    .code_div_done (u_integ.u_disc.code_div_done),
    .corr_valid    (u_integ.corr_valid),
    .corr_mode     (u_integ.mode_reg),
    .active        (active_reg),
    .use_valid     (u_integ.use_valid),
    .use_channel   (u_integ.use_channel),
    .rec_valid     (u_integ.rec_valid),
    .rec_word      (u_integ.word_reg),
    .rec_channel   (u_integ.channel),
    .mismatch_valid(u_integ.mismatch_valid),
    .fallback_valid(u_integ.fallback_valid),
    .rec_drop      (u_record.in_drop_reg),
    .wr_req_valid  (wr_req_valid),
    .wr_req_ready  (wr_req_ready),
    .wr_req_accept (wr_req_accept),
    .wr_req_ring   (wr_req_ring),
    .wr_req_beats  (wr_req_beats),
    .wr_data_valid (wr_data_valid),
    .wr_data_ready (wr_data_ready),
    .wr_done_valid (wr_done_valid)
);

// Correction table contents: a lookup answers with the entry last written to its
// channel and parity before the grant (the table reads before it writes), or
// zero when none was written since reset or the channel's START
module cpg_loop_ctab_chk #(
    parameter NUM_CH = 24
) (
    input                                  clk,
    input                                  rst_n,
    input                                  write_valid,
    input [                 `CPG_CH_W-1:0] write_channel,
    input [               `CPG_CORR_W-1:0] write_data,
    input                                  clear_valid,
    input [                 `CPG_CH_W-1:0] clear_channel,
    input [            `CPG_MAX_LANES-1:0] ctab_req_ready,
    input [  `CPG_MAX_LANES*`CPG_CH_W-1:0] ctab_req_channel,
    input [            `CPG_MAX_LANES-1:0] ctab_req_parity,
    input [            `CPG_MAX_LANES-1:0] ctab_rsp_valid,
    input [`CPG_MAX_LANES*`CPG_CORR_W-1:0] ctab_rsp_data
);

  localparam NL = `CPG_MAX_LANES;
  localparam CW = `CPG_CH_W;
  localparam DW = `CPG_CORR_W;

  logic [DW-1:0] entry       [NUM_CH][2];
  logic          written     [NUM_CH][2];
  logic [DW-1:0] expected    [    NL];
  logic [DW-1:0] expected_out[    NL];
  logic [CW-1:0] channel;
  logic          parity;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        written[c][0] <= 1'b0;
        written[c][1] <= 1'b0;
      end
    end else begin
      for (int lane = 0; lane < NL; lane++) begin
        if (ctab_req_ready[lane]) begin
          channel = ctab_req_channel[lane*CW+:CW];
          parity  = ctab_req_parity[lane];
          expected[lane] <= (channel < NUM_CH && written[int'(channel)][parity]) ?
              entry[int'(channel)][parity] : '0;
        end
        expected_out[lane] <= expected[lane];
      end
      if (write_valid && write_channel < NUM_CH) begin
        parity = write_data[`CPG_CORR_BLOCK_LSB];
        entry[int'(write_channel)][parity]   <= write_data;
        written[int'(write_channel)][parity] <= 1'b1;
      end
      if (clear_valid && clear_channel < NUM_CH) begin
        written[int'(clear_channel)][0] <= 1'b0;
        written[int'(clear_channel)][1] <= 1'b0;
      end
    end
  end

  write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> write_channel < NUM_CH)
  else $error("correction written to channel %0d, past the last one", write_channel);

  for (genvar lane = 0; lane < NL; lane++) begin : g_lane
    answer_is_last_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctab_rsp_valid[lane] |-> ctab_rsp_data[lane*DW+:DW] == expected_out[lane])
    else $error("lane %0d: correction is not the one last written to its channel and parity", lane);
  end

endmodule

bind cpg_loop_ctab cpg_loop_ctab_chk #(
    .NUM_CH(NUM_CH)
) u_cpg_loop_ctab_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .write_valid     (write_valid),
    .write_channel   (write_channel),
    .write_data      (write_data),
    .clear_valid     (clear_valid),
    .clear_channel   (clear_channel),
    .ctab_req_ready  (ctab_req_ready),
    .ctab_req_channel(ctab_req_channel),
    .ctab_req_parity (ctab_req_parity),
    .ctab_rsp_valid  (ctab_rsp_valid),
    .ctab_rsp_data   (ctab_rsp_data)
);

// Assistance lookups: each one answered exactly three cycles later, and only
// for a channel of the build
module cpg_loop_assist_chk #(
    parameter NUM_CH = 24
) (
    input                 clk,
    input                 rst_n,
    input                 lookup_valid,
    input [`CPG_CH_W-1:0] lookup_channel,
    input                 lookup_done
);

  lookup_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> lookup_channel < NUM_CH)
  else $error("lookup for channel %0d, past the last one", lookup_channel);

  lookup_answer :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> ##3 lookup_done)
  else $error("lookup not answered in three cycles");

  lookup_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_done |-> $past(lookup_valid, 3))
  else $error("lookup answer without a lookup");

  cover_lookup_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_valid ##1 lookup_valid);

endmodule

bind cpg_loop_assist cpg_loop_assist_chk #(
    .NUM_CH(NUM_CH)
) u_cpg_loop_assist_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .lookup_valid  (lookup_valid),
    .lookup_channel(lookup_channel),
    .lookup_done   (lookup_done)
);
