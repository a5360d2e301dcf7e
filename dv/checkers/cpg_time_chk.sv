// Assertions for cpg_time
`include "cpg_defs.vh"

module cpg_time_chk (
    input clk,
    input rst_n,

    input        reg_req_valid,
    input        reg_rsp_valid,
    input [`CPG_IRQ_W-1:0] irq_event,

    input        fe_restart,
    input        time_break,
    input        count_valid,
    input [63:0] count,
    input        init,

    input        epoch_en,
    input        epoch_valid,
    input [31:0] epoch_number,
    input [63:0] epoch_count,

    input        pps_req_valid,
    input        pps_req_ready,
    input [63:0] pps_req_count,
    input [31:0] pps_req_width,
    input [31:0] target_sec,

    input [15:0] ahead_distance,
    input [15:0] lag_distance,
    input [63:0] live_count,
    input [63:0] ahead_count,
    input        ahead_changed,
    input        ahead_stepped,
    input [31:0] ahead_sec,
    input        change_is_set,
    input [57:0] live_sub,
    input [57:0] ahead_sub,
    input [57:0] trail_sub,
    input        change_valid,
    input [63:0] change_before
);

  localparam logic [57:0] SECOND = 58'd40920000 << 32;

  // Register port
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

  localparam [`CPG_IRQ_W-1:0] OWN_IRQS = (1 << `CPG_IRQ_TIME_BREAK) | (1 << `CPG_IRQ_PPS) |
      (1 << `CPG_IRQ_EVENT) | (1 << `CPG_IRQ_STEER);

  irq_own_bits :
  assert property (@(posedge clk) disable iff (!rst_n) (irq_event & ~OWN_IRQS) == 0)
  else $error("interrupt outside the time bits");

  // Time break follows the restart by one cycle
  break_after_restart :
  assert property (@(posedge clk) disable iff (!rst_n) fe_restart |=> time_break)
  else $error("fe_restart without time_break");

  break_only_after_restart :
  assert property (@(posedge clk) disable iff (!rst_n) time_break |-> $past(fe_restart))
  else $error("time_break without fe_restart");

  // The live integrator follows the count
  live_follows_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_valid |=> live_count == $past(count))
  else $error("live integrator at %0d, count was %0d", live_count, $past(count));

  // Integrator windows: the look-ahead never passes its window, the trailing
  // copy never overtakes the live one
  ahead_window :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(ahead_distance) <= 4080)
  else $error("look-ahead %0d counts ahead", $signed(ahead_distance));

  trail_behind :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(lag_distance) >= 0)
  else $error("trailing integrator ahead of the live one");

  ahead_position :
  assert property (@(posedge clk) disable iff (!rst_n || init)
      ahead_count == live_count + {{48{ahead_distance[15]}}, ahead_distance})
  else $error("look-ahead count and distance disagree");

  // No integrator has passed a change when it is scheduled
  change_in_future :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(change_valid) |-> ahead_count < change_before)
  else $error("change scheduled at or behind the look-ahead");

  sub_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_sub < SECOND && ahead_sub < SECOND && trail_sub < SECOND)
  else $error("sub-second time out of range");

  // Epochs in order between breaks. Numbers start again at 0 when the
  // trackers are started again, counts never go back.
  logic        epoch_seen;
  logic        number_seen;
  logic [31:0] last_number;
  logic [63:0] last_count;

  always @(posedge clk) begin
    if (!rst_n || time_break) begin
      epoch_seen  <= 1'b0;
      number_seen <= 1'b0;
    end else if (epoch_valid) begin
      epoch_seen  <= 1'b1;
      number_seen <= 1'b1;
      last_number <= epoch_number;
      last_count  <= epoch_count;
    end else if (!epoch_en) begin
      number_seen <= 1'b0;
    end
  end

  epoch_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      epoch_valid && epoch_seen && !time_break |-> epoch_count > last_count &&
          (!number_seen || epoch_number > last_number))
  else $error("epoch %0d at %0d after %0d at %0d", epoch_number, epoch_count, last_number, last_count);

  // PPS: requests held until taken, seconds in increasing order between
  // sets. A set reaching the look-ahead starts the order again above the
  // second it set, and a step keeps the order.
  logic        last_known;
  logic [31:0] last_sec;
  wire         ahead_set = ahead_changed && ahead_stepped && change_is_set;

  always @(posedge clk) begin
    if (!rst_n || fe_restart) begin
      last_known <= 1'b0;
    end else if (ahead_set) begin
      last_known <= 1'b1;
      last_sec   <= ahead_sec;
    end else if (pps_req_valid && pps_req_ready) begin
      last_known <= 1'b1;
      last_sec   <= target_sec;
    end
  end

  pps_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || fe_restart)
      pps_req_valid && !pps_req_ready |=> pps_req_valid && $stable(pps_req_count)
          && $stable(pps_req_width))
  else $error("PPS request dropped or changed while waiting");

  pps_seconds_increase :
  assert property (@(posedge clk) disable iff (!rst_n)
      pps_req_valid && pps_req_ready && last_known |-> target_sec > last_sec)
  else $error("PPS second %0d after %0d", $sampled(target_sec), $sampled(last_sec));

  // A request that does not follow a look-ahead step is a second kept while
  // PPS_EN was clear. Its hand-over is decided one cycle after the live count
  // is sampled, and that count must still be short of the second.
  pps_pending_in_time :
  assert property (@(posedge clk) disable iff (!rst_n || fe_restart)
      $rose(pps_req_valid) && !$past(ahead_changed) |-> $past(live_count, 2) < pps_req_count)
  else $error("pending PPS second at %0d handed over at live count %0d", pps_req_count, $past(live_count, 2));

endmodule

bind cpg_time cpg_time_chk u_cpg_time_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .reg_req_valid  (reg_req_valid),
    .reg_rsp_valid  (reg_rsp_valid),
    .irq_event      (irq_event),
    .fe_restart     (fe_restart),
    .time_break     (time_break),
    .count_valid    (count_valid),
    .count          (count),
    .init           (init),
    .epoch_en       (epoch_en),
    .epoch_valid    (epoch_valid),
    .epoch_number   (epoch_data[31:0]),
    .epoch_count    (epoch_data[95:32]),
    .pps_req_valid  (pps_req_valid),
    .pps_req_ready  (pps_req_ready),
    .pps_req_count  (pps_req_count),
    .pps_req_width  (pps_req_width),
    .target_sec     (u_pps.target_sec_reg),
    .ahead_distance (ahead_reg),
    .lag_distance   (lag_reg),
    .live_count     (live_count),
    .ahead_count    (ahead_count),
    .ahead_changed  (ahead_changed),
    .ahead_stepped  (ahead_stepped),
    .ahead_sec      (ahead_sec),
    .change_is_set  (change_is_set),
    .live_sub       (live_sub),
    .ahead_sub      (ahead_sub),
    .trail_sub      (trail_sub),
    .change_valid   (change_valid),
    .change_before  (change_before)
);

// Assertions for the mitigation flags of one band
module cpg_time_mit_chk (
    input clk,
    input rst_n,

    input        clear,
    input        epoch_valid,
    input [31:0] epoch_block,
    input        waiting,
    input [31:0] wait_block,
    input        closes,
    input        shared,
    input        mit_valid
);

  // Two epochs wait at once only inside one block
  shared_in_block :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      epoch_valid && waiting |-> epoch_block == wait_block)
  else $error("epoch of block %0d reported while block %0d still waits", epoch_block, wait_block);

  one_report_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !(closes && shared))
  else $error("a close and a shared epoch in one cycle");

  // One report for every epoch taken, none without an epoch
  integer owed;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      owed <= 0;
    end else begin
      owed <= owed + (epoch_valid ? 1 : 0) - (mit_valid ? 1 : 0);
    end
  end

  reports_owed :
  assert property (@(posedge clk) disable iff (!rst_n || clear) owed >= 0 && owed <= 2)
  else $error("%0d mitigation reports owed", owed);

endmodule

bind cpg_time_mit cpg_time_mit_chk u_cpg_time_mit_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .epoch_valid(epoch_valid),
    .epoch_block(epoch_block),
    .waiting    (wait_reg),
    .wait_block (wait_block_reg),
    .closes     (closes),
    .shared     (shared),
    .mit_valid  (mit_valid)
);
