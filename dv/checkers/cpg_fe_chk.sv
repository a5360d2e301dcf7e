// Assertions for cpg_fe
module cpg_fe_chk #(
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,
    input fe_clk,
    input fe_rst_n,

    input        fifo_s_valid,
    input        fifo_s_ready,
    input [82:0] fifo_s_data,
    input        crossing_reset_fe,

    input        l1_stream_valid,
    input [63:0] l1_stream_index,
    input [ 5:0] l1_stream_i,
    input [ 5:0] l1_stream_q,
    input        l1_stream_ok,
    input        l5_stream_valid,
    input [63:0] l5_stream_index,
    input [ 4:0] l5_stream_i,
    input [ 4:0] l5_stream_q,
    input        l5_stream_ok,
    input        count_valid,
    input [63:0] count,
    input        fe_restart,

    input        reg_req_valid,
    input [15:0] reg_req_addr,
    input        reg_rsp_valid,
    input [`CPG_IRQ_REG_W-1:0] irq_event,

    input pps_req_valid,
    input pps_req_ready,
    input [63:0] pps_req_count,
    input [31:0] pps_req_width
);

  // Write side: counts increase between restarts
  logic        fe_seen;
  logic [63:0] fe_last_count;

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      fe_seen <= 1'b0;
    end else if (fifo_s_valid && fifo_s_ready) begin
      fe_seen       <= 1'b1;
      fe_last_count <= fifo_s_data[63:0];
    end
  end

  entry_count_increases :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
      fifo_s_valid && fifo_s_ready && fe_seen && !fifo_s_data[82]
      |-> fifo_s_data[63:0] > fe_last_count)
  else $error("FIFO entry count %0d not above the previous %0d", fifo_s_data[63:0], fe_last_count);

  no_write_when_full :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) fifo_s_valid |-> fifo_s_ready)
  else $error("FIFO write offered while full or in reset");

  no_write_in_reset :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) crossing_reset_fe |-> !fifo_s_valid)
  else $error("FIFO written while the crossing is in reset");

  // Core side: one count per sample, gapless between restarts
  logic        count_seen;
  logic [63:0] last_count;
  logic        l1_seen;
  logic [63:0] l1_last_index;
  logic        l1_restart_open;
  logic        l5_seen;
  logic [63:0] l5_last_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_seen      <= 1'b0;
      l1_seen         <= 1'b0;
      l5_seen         <= 1'b0;
      l1_restart_open <= 1'b0;
    end else begin
      if (count_valid) begin
        count_seen <= 1'b1;
        last_count <= count;
      end
      if (l1_stream_valid) begin
        l1_seen       <= 1'b1;
        l1_last_index <= l1_stream_index;
      end
      if (fe_restart) begin
        l1_restart_open <= 1'b1;
      end else if (l1_stream_valid) begin
        l1_restart_open <= 1'b0;
      end
      if (l5_stream_valid) begin
        l5_seen       <= 1'b1;
        l5_last_index <= l5_stream_index;
      end
    end
  end

  count_gapless :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_valid && count_seen && !fe_restart |-> count == last_count + 1)
  else $error("count %0d after %0d", count, last_count);

  l1_index_gapless :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_stream_valid && l1_seen && !l1_restart_open && !fe_restart
      |-> l1_stream_index == l1_last_index + 1)
  else $error("L1 index %0d after %0d", l1_stream_index, l1_last_index);

  l5_index_gapless :
  assert property (@(posedge clk) disable iff (!rst_n)
      l5_stream_valid && l5_seen && !fe_restart |-> l5_stream_index == l5_last_index + 1)
  else $error("L5 index %0d after %0d", l5_stream_index, l5_last_index);

  l5_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      l5_stream_valid |-> count_valid && l5_stream_index == count)
  else $error("L5 sample without its count");

  restart_with_count :
  assert property (@(posedge clk) disable iff (!rst_n) fe_restart |-> count_valid)
  else $error("fe_restart without a sample");

  // Samples that are not ok carry zero levels, and levels stay in range
  l1_zero_when_missing :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_stream_valid && !l1_stream_ok |-> l1_stream_i == 0 && l1_stream_q == 0)
  else $error("L1 sample not ok with nonzero level");

  l5_zero_when_missing :
  assert property (@(posedge clk) disable iff (!rst_n)
      l5_stream_valid && !l5_stream_ok |-> l5_stream_i == 0 && l5_stream_q == 0)
  else $error("L5 sample not ok with nonzero level");

  // A blanked sample is level 0, so a pair sum is odd in both parts when one
  // half was blanked and a level is 0 in both parts when it was
  l1_levels_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_stream_valid && l1_stream_ok |-> l1_stream_i[0] == l1_stream_q[0]
          && $signed(l1_stream_i) >= -30 && $signed(l1_stream_i) <= 30
          && $signed(l1_stream_q) >= -30 && $signed(l1_stream_q) <= 30)
  else $error("L1 pair sum out of range");

  l5_levels_odd :
  assert property (@(posedge clk) disable iff (!rst_n)
      l5_stream_valid && l5_stream_ok |-> (l5_stream_i[0] && l5_stream_q[0])
          || (l5_stream_i == 0 && l5_stream_q == 0))
  else $error("L5 level neither odd nor a blanked zero");

  no_l5_in_l1_build :
  assert property (@(posedge clk) disable iff (!rst_n) L5_EN == 0 |-> !l5_stream_valid)
  else $error("L5 stream in the L1 build");

  // Register port and interrupts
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

  reg_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_valid |-> reg_open || $past(reg_req_valid))
  else $error("register response without a request");

  reg_answers :
  assert property (@(posedge clk) disable iff (!rst_n) reg_req_valid |-> ##[1:64] reg_rsp_valid)
  else $error("register request not answered");

  bank_read_in_four :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_req_valid && reg_req_addr[11] |-> ##[1:4] reg_rsp_valid)
  else $error("statistics bank access not answered within four cycles");

  irq_own_bits :
  assert property (@(posedge clk) disable iff (!rst_n) (irq_event & ~22'h34_0002) == 0)
  else $error("interrupt outside FE_LOSS, FE_STATS, MIT_OVERLOAD and MIT_NOTCH");

  // PPS request handshake
  pps_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pps_req_valid && !pps_req_ready |=> pps_req_valid && $stable(pps_req_count)
          && $stable(pps_req_width))
  else $error("PPS request dropped or changed while waiting");

endmodule

bind cpg_fe cpg_fe_chk #(
    .L5_EN(L5_EN)
) u_cpg_fe_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .fe_clk           (fe_clk),
    .fe_rst_n         (fe_rst_n),
    .fifo_s_valid     (fifo_s_valid),
    .fifo_s_ready     (fifo_s_ready),
    .fifo_s_data      (fifo_s_data),
    .crossing_reset_fe(crossing_reset_fe),
    .l1_stream_valid  (l1_stream_valid),
    .l1_stream_index  (l1_stream_index),
    .l1_stream_i      (l1_stream_i),
    .l1_stream_q      (l1_stream_q),
    .l1_stream_ok     (l1_stream_ok),
    .l5_stream_valid  (l5_stream_valid),
    .l5_stream_index  (l5_stream_index),
    .l5_stream_i      (l5_stream_i),
    .l5_stream_q      (l5_stream_q),
    .l5_stream_ok     (l5_stream_ok),
    .count_valid      (count_valid),
    .count            (count),
    .fe_restart       (fe_restart),
    .reg_req_valid    (reg_req_valid),
    .reg_req_addr     (reg_req_addr),
    .reg_rsp_valid    (reg_rsp_valid),
    .irq_event        (irq_event),
    .pps_req_valid    (pps_req_valid),
    .pps_req_ready    (pps_req_ready),
    .pps_req_count    (pps_req_count),
    .pps_req_width    (pps_req_width)
);

// Event tags: the crossing FIFO takes every tag unless a reset of either side
// holds it. A tag comes at most once in four fe_clk cycles and the core side
// pops one on every core cycle, so the four entries never fill in between.
module cpg_fe_event_chk (
    input fe_clk,
    input fe_rst_n,
    input clk,
    input rise,
    input tag_ok,
    input fifo_s_ready,
    input s_reset_active
);

  // The FIFO may fill while the core clock is stopped, as the top-level
  // testbench does on purpose. After the clock resumes, a full FIFO takes
  // about four fe_clk cycles to show free entries, so the check waits for
  // eight fe_clk cycles, each with at least one core edge.
  localparam SETTLE_CYCLES = 8;

  int unsigned core_edges = 0;
  int unsigned core_edges_seen = 0;
  int unsigned core_running = 0;

  always @(posedge clk) core_edges <= core_edges + 1;

  always @(posedge fe_clk) begin
    core_edges_seen <= core_edges;
    if (core_edges == core_edges_seen) begin
      core_running <= 0;
    end else if (core_running < SETTLE_CYCLES) begin
      core_running <= core_running + 1;
    end
  end

  tag_never_refused :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
      rise && tag_ok && !s_reset_active && core_running == SETTLE_CYCLES |-> fifo_s_ready)
  else $error("event tag refused while neither side of the FIFO is in reset");

  cover_tag_lost_in_reset :
  cover property (@(posedge fe_clk) disable iff (!fe_rst_n) rise && tag_ok && s_reset_active);

  cover_tag_lost_clock_stopped :
  cover property (@(posedge fe_clk) disable iff (!fe_rst_n)
      rise && tag_ok && !s_reset_active && !fifo_s_ready);

endmodule

// The FIFO's reset flag has no use in the design, hence its name
bind cpg_fe_event cpg_fe_event_chk u_cpg_fe_event_chk (
    .fe_clk        (fe_clk),
    .fe_rst_n      (fe_rst_n),
    .clk           (clk),
    .rise          (rise),
    .tag_ok        (tag_ok),
    .fifo_s_ready  (fifo_s_ready),
    .s_reset_active(unused_s_reset_active)
);

// Window control of the statistics: every window is 2^k counts long, the
// sequence number goes up by one per completed window, and the interrupt
// follows the copies.
module cpg_fe_stats_chk (
    input        clk,
    input        rst_n,
    input        stats_restart,
    input [ 4:0] stats_log2,
    input        win_valid_reg,
    input        win_first_reg,
    input        win_last_reg,
    input [31:0] done_seq_reg,
    input [ 1:0] copied,
    input        stats_irq
);

  logic        open;
  logic [ 4:0] open_log2;
  logic [31:0] length;
  logic [31:0] next_seq;

  always @(posedge clk) begin
    if (!rst_n) begin
      open     <= 1'b0;
      next_seq <= 32'd0;
    end else begin
      if (win_valid_reg && win_first_reg) begin
        open      <= !win_last_reg;
        open_log2 <= stats_log2;
        length    <= 32'd1;
      end else if (win_valid_reg) begin
        length <= length + 1;
        if (win_last_reg) open <= 1'b0;
      end
      if (stats_restart) begin
        next_seq <= 32'd0;
      end else if (win_valid_reg && win_last_reg) begin
        next_seq <= next_seq + 1;
      end
    end
  end

  window_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_valid_reg && win_last_reg && !win_first_reg |-> open && length + 1 == 32'd1 << open_log2)
  else $error("window of %0d counts closed, k = %0d", length + 1, open_log2);

  window_log2_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_valid_reg && win_first_reg |-> stats_log2 >= 5'd12 && stats_log2 <= 5'd24)
  else $error("window opened with k = %0d", stats_log2);

  no_window_without_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_valid_reg && !win_first_reg |-> open)
  else $error("count accumulated outside a window");

  seq_by_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_valid_reg && win_last_reg |-> done_seq_reg == next_seq)
  else
    $error(
        "window completed with sequence number %0d, expected %0d",
        $sampled(done_seq_reg),
        $sampled(next_seq)
    );

  irq_per_copy :
  assert property (@(posedge clk) disable iff (!rst_n) stats_irq == |copied)
  else $error("FE_STATS pulse does not match the copies");

endmodule

// One band's bank: the bank never changes while it is held, a copy holds a
// full window, and each copy gives one pulse.
module cpg_fe_stats_band_chk (
    input        clk,
    input        rst_n,
    input        win_valid,
    input        win_first,
    input        win_last,
    input        ready_reg,
    input        release_bank,
    input        held_reg,
    input        keep,
    input        copied_reg,
    input [24:0] present_reg,
    input [24:0] missing_reg,
    input [31:0] bank_seq_reg,
    input [63:0] bank_start_reg,
    input [24:0] bank_present_reg,
    input [24:0] bank_missing_reg,
    input [28:0] bank_sum_i_reg,
    input [28:0] bank_sum_q_reg,
    input [31:0] bank_sum_ii_reg,
    input [31:0] bank_sum_qq_reg,
    input [32:0] bank_sum_iq_reg
);

  logic [31:0] length;
  logic [31:0] window_length;

  always @(posedge clk) begin
    if (win_valid) begin
      length <= win_first ? 32'd1 : length + 1;
      if (win_last) window_length <= win_first ? 32'd1 : length + 1;
    end
  end

  logic [300:0] bank;
  assign bank = {
    bank_seq_reg,
    bank_start_reg,
    bank_present_reg,
    bank_missing_reg,
    bank_sum_i_reg,
    bank_sum_q_reg,
    bank_sum_ii_reg,
    bank_sum_qq_reg,
    bank_sum_iq_reg
  };

  held_bank_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_reg && !release_bank |=> $stable(bank) && held_reg)
  else $error("held bank changed");

  held_no_copy :
  assert property (@(posedge clk) disable iff (!rst_n) held_reg && !release_bank |-> !keep)
  else $error("window copied into a held bank");

  copy_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready_reg && (!held_reg || release_bank) |-> keep)
  else $error("window ready with a free bank but not copied");

  copy_is_full_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      keep |-> 32'(present_reg) + 32'(missing_reg) == window_length
          && window_length >= 32'd4096 && window_length <= 32'd16777216
          && (window_length & (window_length - 1)) == 0)
  else $error("copy of %0d present and %0d missing, window of %0d counts", present_reg,
              missing_reg, window_length);

  banked_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      keep |=> held_reg && 32'(bank_present_reg) + 32'(bank_missing_reg) == $past(window_length))
  else $error("bank after a copy holds %0d + %0d", bank_present_reg, bank_missing_reg);

  one_pulse_per_copy :
  assert property (@(posedge clk) disable iff (!rst_n) keep |=> copied_reg)
  else $error("copy without FE_STATS pulse");

  no_pulse_without_copy :
  assert property (@(posedge clk) disable iff (!rst_n) copied_reg |-> $past(keep))
  else $error("FE_STATS pulse without a copy");

  cover_release_on_ready :
  cover property (@(posedge clk) disable iff (!rst_n) ready_reg && held_reg && release_bank);

  cover_window_lost :
  cover property (@(posedge clk) disable iff (!rst_n) ready_reg && held_reg && !release_bank);

endmodule

bind cpg_fe_stats cpg_fe_stats_chk u_cpg_fe_stats_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .stats_restart(stats_restart),
    .stats_log2   (stats_log2),
    .win_valid_reg(win_valid_reg),
    .win_first_reg(win_first_reg),
    .win_last_reg (win_last_reg),
    .done_seq_reg (done_seq_reg),
    .copied       (copied),
    .stats_irq    (stats_irq)
);

bind cpg_fe_stats_band cpg_fe_stats_band_chk u_cpg_fe_stats_band_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .win_valid       (win_valid),
    .win_first       (win_first),
    .win_last        (win_last),
    .ready_reg       (ready_reg),
    .release_bank    (release_bank),
    .held_reg        (held_reg),
    .keep            (keep),
    .copied_reg      (copied_reg),
    .present_reg     (present_reg),
    .missing_reg     (missing_reg),
    .bank_seq_reg    (bank_seq_reg),
    .bank_start_reg  (bank_start_reg),
    .bank_present_reg(bank_present_reg),
    .bank_missing_reg(bank_missing_reg),
    .bank_sum_i_reg  (bank_sum_i_reg),
    .bank_sum_q_reg  (bank_sum_q_reg),
    .bank_sum_ii_reg (bank_sum_ii_reg),
    .bank_sum_qq_reg (bank_sum_qq_reg),
    .bank_sum_iq_reg (bank_sum_iq_reg)
);
