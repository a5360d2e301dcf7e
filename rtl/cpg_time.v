// Time base: epochs and their mitigation flags, receiver time, steering, PPS
// targets and event tags.
//
// Three copies of the receiver-time integrator run on the same schedule of
// changes. The live one follows the count and gives T for epochs and the
// registers, the look-ahead one runs up to two blocks ahead and finds the PPS
// samples, and the trailing one stays a little behind so that event tags,
// which reach us after their sample, still find T at their count.
`include "cpg_defs.vh"
`include "cpg_fe_mit_defs.vh"
`include "cpg_time_defs.vh"

module cpg_time #(
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,

    input                        reg_req_valid,
    input                        reg_req_write,
    input  [`CPG_REG_ADDR_W-1:0] reg_req_addr,
    input  [`CPG_REG_DATA_W-1:0] reg_req_wdata,
    output                       reg_rsp_valid,
    output [`CPG_REG_DATA_W-1:0] reg_rsp_rdata,
    output                       reg_rsp_error,
    output [     `CPG_IRQ_W-1:0] irq_event,

    input                     l1_stream_valid,
    input  [`CPG_INDEX_W-1:0] l1_stream_index,
    input                     l5_stream_valid,
    input  [`CPG_INDEX_W-1:0] l5_stream_index,
    input                     count_valid,
    input  [`CPG_COUNT_W-1:0] count,
    input                     fe_restart,
    output                    time_break,

    input                          l1_summary_valid,
    input [`CPG_MIT_SUMMARY_W-1:0] l1_summary,
    input                          l5_summary_valid,
    input [`CPG_MIT_SUMMARY_W-1:0] l5_summary,

    output [    `CPG_INDEX_W-1:0] l1_epoch_index,
    output [`CPG_EPOCH_NUM_W-1:0] l1_epoch_number,
    output [    `CPG_INDEX_W-1:0] l5_epoch_index,
    output [`CPG_EPOCH_NUM_W-1:0] l5_epoch_number,
    output                        epoch_enable,
    output                        epoch_valid,
    output [    `CPG_EPOCH_W-1:0] epoch_data,

    output                          l1_mit_valid,
    output [  `CPG_EPOCH_NUM_W-1:0] l1_mit_number,
    output [`CPG_MIT_SUMMARY_W-1:0] l1_mit_flags,
    output                          l5_mit_valid,
    output [  `CPG_EPOCH_NUM_W-1:0] l5_mit_number,
    output [`CPG_MIT_SUMMARY_W-1:0] l5_mit_flags,

    output                    pps_req_valid,
    input                     pps_req_ready,
    output [`CPG_COUNT_W-1:0] pps_req_count,
    output [            31:0] pps_req_width,
    input                     pps_done_valid,
    input                     pps_done_late,
    input                     event_valid,
    input  [`CPG_COUNT_W-1:0] event_count
);

  localparam SW = `CPG_TIME_SUB_W;
  localparam TW = `CPG_TIME_SEC_W;
  localparam AW = `CPG_TIME_AHEAD_W;
  localparam [AW-1:0] LOOKAHEAD = `CPG_TIME_LOOKAHEAD;
  localparam [AW-1:0] TRAIL = `CPG_TIME_TRAIL;

  // count tracking
  reg                         known_reg;
  reg                         break_reg;
  wire                        init;
  wire                        live_advance;
  wire                        ahead_advance;
  wire                        trail_advance;
  reg  [              AW-1:0] ahead_reg;
  reg  [              AW-1:0] lag_reg;

  // registers
  wire                        epoch_en;
  wire                        pps_en;
  wire [    `CPG_COUNT_W-1:0] epoch_start;
  wire [                31:0] epoch_period;
  wire [                31:0] pps_width;
  wire                        cmd_valid;
  wire                        cmd_is_set;
  wire [    `CPG_COUNT_W-1:0] cmd_count;
  wire [              TW-1:0] cmd_sec;
  wire [              SW-1:0] cmd_sub;
  wire [                31:0] cmd_rate;

  // change schedule
  wire                        change_busy;
  wire                        change_refused;
  wire                        change_valid;
  wire                        change_is_set;
  wire [    `CPG_COUNT_W-1:0] change_before;
  wire [    `CPG_COUNT_W-1:0] change_before2;
  wire [              TW-1:0] change_sec;
  wire [              SW-1:0] change_sub;
  wire [              SW-1:0] change_sub_less;
  wire [              SW-1:0] change_sub_room;
  wire [              SW-1:0] change_rate;
  wire [              SW-1:0] change_rate_less;
  wire [              SW-1:0] change_rate_room;

  // integrators
  wire [    `CPG_COUNT_W-1:0] live_count;
  wire                        live_valid;
  wire [              TW-1:0] live_sec;
  wire [              SW-1:0] live_sub;
  wire [              SW-1:0] live_rate;
  wire                        live_stepped;
  wire [    `CPG_COUNT_W-1:0] ahead_count;
  wire                        ahead_valid;
  wire [              TW-1:0] ahead_sec;
  wire [              SW-1:0] ahead_sub;
  wire                        ahead_changed;
  wire                        ahead_stepped;
  wire                        ahead_hold;
  wire [    `CPG_COUNT_W-1:0] trail_count;
  wire                        trail_valid;
  wire [              TW-1:0] trail_sec;
  wire [              SW-1:0] trail_sub;
  wire                        trail_stepped;

  // epochs
  wire                        l1_active;
  wire [    `CPG_COUNT_W-1:0] l1_next_count;
  wire                        l1_hit;
  wire [    `CPG_COUNT_W-1:0] l1_hit_count;
  wire [`CPG_EPOCH_NUM_W-1:0] l1_hit_number;
  wire                        l1_hit_first;
  wire                        l1_hit_skipped;
  reg                         epoch_time_ok_reg;
  reg  [    `CPG_COUNT_W-1:0] epoch_time_count_reg;
  reg  [              TW-1:0] epoch_sec_reg;
  reg  [              SW-1:0] epoch_sub_reg;
  reg                         epoch_valid_reg;
  reg  [    `CPG_EPOCH_W-1:0] epoch_data_reg;
  wire [                 5:0] epoch_flags;

  // PPS and events
  wire                        pps_done;
  wire                        pps_done_late_flag;
  wire [              TW-1:0] pps_sec;
  wire [    `CPG_COUNT_W-1:0] pps_count;
  wire [              SW-1:0] pps_residual;
  wire [                31:0] pps_skipped;
  wire [                 3:0] event_ready;
  wire                        event_overflow;
  wire                        event_tagged;
  wire [    `CPG_COUNT_W-1:0] event_head_count;
  wire [              TW-1:0] event_head_sec;
  wire [              SW-1:0] event_head_sub;
  wire                        event_head_valid;
  wire                        event_pop;
  wire                        event_overflow_clear;

  // integrator outputs that a copy does not need
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        unused_live_changed;
  wire [              SW-1:0] unused_ahead_rate;
  wire [              SW-1:0] unused_trail_rate;
  wire                        unused_trail_changed;
  /* verilator lint_on UNUSEDSIGNAL */

  // The first sample after our reset, and every restart, start all three
  // integrators at that count with T unknown
  assign init = count_valid & (!known_reg | fe_restart);

  always @(posedge clk) begin
    if (!rst_n) begin
      known_reg <= 1'b0;
      break_reg <= 1'b0;
    end else begin
      break_reg <= fe_restart;
      if (count_valid) begin
        known_reg <= 1'b1;
      end
    end
  end

  assign time_break = break_reg;

  // integrator pacing, from distances in counts
  assign live_advance = count_valid & !init;
  assign ahead_advance = known_reg & !init & !ahead_changed & !ahead_hold & ($signed(
      ahead_reg
  ) < $signed(
      LOOKAHEAD
  ));
  assign trail_advance = known_reg & !init & ($signed(lag_reg) > $signed(TRAIL));

  always @(posedge clk) begin
    if (!rst_n | init) begin
      ahead_reg <= {AW{1'b0}};
      lag_reg   <= {AW{1'b0}};
    end else begin
      ahead_reg <= ahead_reg + {{(AW - 1) {1'b0}}, ahead_advance} - {{(AW - 1) {1'b0}}, live_advance};
      lag_reg <= lag_reg + {{(AW - 1) {1'b0}}, live_advance} - {{(AW - 1) {1'b0}}, trail_advance};
    end
  end

  // registers
  cpg_time_regs u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .reg_req_valid       (reg_req_valid),
      .reg_req_write       (reg_req_write),
      .reg_req_addr        (reg_req_addr),
      .reg_req_wdata       (reg_req_wdata),
      .reg_rsp_valid       (reg_rsp_valid),
      .reg_rsp_rdata       (reg_rsp_rdata),
      .reg_rsp_error       (reg_rsp_error),
      .epoch_en            (epoch_en),
      .pps_en              (pps_en),
      .epoch_start         (epoch_start),
      .epoch_period        (epoch_period),
      .pps_width           (pps_width),
      .cmd_valid           (cmd_valid),
      .cmd_is_set          (cmd_is_set),
      .cmd_count           (cmd_count),
      .cmd_sec             (cmd_sec),
      .cmd_sub             (cmd_sub),
      .cmd_rate            (cmd_rate),
      .change_busy         (change_busy),
      .change_refused      (change_refused),
      .time_break          (break_reg),
      .time_valid          (live_valid),
      .next_epoch_number   (l1_epoch_number),
      .next_epoch_count    (l1_next_count),
      .live_count          (live_count),
      .live_sec            (live_sec),
      .live_sub            (live_sub),
      .live_rate           (live_rate),
      .pps_done            (pps_done),
      .pps_done_late       (pps_done_late_flag),
      .pps_sec             (pps_sec),
      .pps_count           (pps_count),
      .pps_residual        (pps_residual),
      .pps_skipped         (pps_skipped),
      .event_ready         (event_ready),
      .event_overflow      (event_overflow),
      .event_count         (event_head_count),
      .event_sec           (event_head_sec),
      .event_sub           (event_head_sub),
      .event_valid         (event_head_valid),
      .event_pop           (event_pop),
      .event_overflow_clear(event_overflow_clear)
  );

  // change schedule
  cpg_time_change u_change (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (fe_restart),
      .cmd_valid       (cmd_valid),
      .cmd_is_set      (cmd_is_set),
      .cmd_count       (cmd_count),
      .cmd_sec         (cmd_sec),
      .cmd_sub         (cmd_sub),
      .cmd_rate        (cmd_rate),
      .count_known     (known_reg),
      .live_count      (live_count),
      .live_valid      (live_valid),
      .trail_stepped   (trail_stepped),
      .busy            (change_busy),
      .refused         (change_refused),
      .change_valid    (change_valid),
      .change_is_set   (change_is_set),
      .change_before   (change_before),
      .change_before2  (change_before2),
      .change_sec      (change_sec),
      .change_sub      (change_sub),
      .change_sub_less (change_sub_less),
      .change_sub_room (change_sub_room),
      .change_rate     (change_rate),
      .change_rate_less(change_rate_less),
      .change_rate_room(change_rate_room)
  );

  // live time
  cpg_time_integ u_live (
      .clk             (clk),
      .rst_n           (rst_n),
      .init            (init),
      .init_count      (count),
      .advance         (live_advance),
      .change_valid    (change_valid),
      .change_is_set   (change_is_set),
      .change_before   (change_before),
      .change_before2  (change_before2),
      .change_sec      (change_sec),
      .change_sub      (change_sub),
      .change_sub_less (change_sub_less),
      .change_sub_room (change_sub_room),
      .change_rate     (change_rate),
      .change_rate_less(change_rate_less),
      .change_rate_room(change_rate_room),
      .count           (live_count),
      .time_valid      (live_valid),
      .sec             (live_sec),
      .sub             (live_sub),
      .rate            (live_rate),
      .changed         (unused_live_changed),
      .stepped         (live_stepped)
  );

  // look-ahead time for PPS
  cpg_time_integ u_ahead (
      .clk             (clk),
      .rst_n           (rst_n),
      .init            (init),
      .init_count      (count),
      .advance         (ahead_advance),
      .change_valid    (change_valid),
      .change_is_set   (change_is_set),
      .change_before   (change_before),
      .change_before2  (change_before2),
      .change_sec      (change_sec),
      .change_sub      (change_sub),
      .change_sub_less (change_sub_less),
      .change_sub_room (change_sub_room),
      .change_rate     (change_rate),
      .change_rate_less(change_rate_less),
      .change_rate_room(change_rate_room),
      .count           (ahead_count),
      .time_valid      (ahead_valid),
      .sec             (ahead_sec),
      .sub             (ahead_sub),
      .rate            (unused_ahead_rate),
      .changed         (ahead_changed),
      .stepped         (ahead_stepped)
  );

  // trailing time for event tags
  cpg_time_integ u_trail (
      .clk             (clk),
      .rst_n           (rst_n),
      .init            (init),
      .init_count      (count),
      .advance         (trail_advance),
      .change_valid    (change_valid),
      .change_is_set   (change_is_set),
      .change_before   (change_before),
      .change_before2  (change_before2),
      .change_sec      (change_sec),
      .change_sub      (change_sub),
      .change_sub_less (change_sub_less),
      .change_sub_room (change_sub_room),
      .change_rate     (change_rate),
      .change_rate_less(change_rate_less),
      .change_rate_room(change_rate_room),
      .count           (trail_count),
      .time_valid      (trail_valid),
      .sec             (trail_sec),
      .sub             (trail_sub),
      .rate            (unused_trail_rate),
      .changed         (unused_trail_changed),
      .stepped         (trail_stepped)
  );

  // epoch trackers. The L1 sample in the restart cycle still belongs to the
  // old count, while the L5 sample there is already the new one.
  cpg_time_epoch #(
      .SHIFT(1)
  ) u_l1_epoch (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (epoch_en),
      .restart     (fe_restart),
      .start       (epoch_start),
      .period      (epoch_period),
      .stream_valid(l1_stream_valid & !fe_restart),
      .stream_index(l1_stream_index),
      .active      (l1_active),
      .epoch_count (l1_next_count),
      .epoch_index (l1_epoch_index),
      .epoch_number(l1_epoch_number),
      .hit         (l1_hit),
      .hit_count   (l1_hit_count),
      .hit_number  (l1_hit_number),
      .hit_first   (l1_hit_first),
      .hit_skipped (l1_hit_skipped)
  );

  generate
    if (L5_EN != 0) begin : g_l5
      // Only the L1 tracker reports epochs
      /* verilator lint_off UNUSEDSIGNAL */
      wire                        unused_active;
      wire [    `CPG_COUNT_W-1:0] unused_count;
      wire                        unused_hit;
      wire [    `CPG_COUNT_W-1:0] unused_hit_count;
      wire [`CPG_EPOCH_NUM_W-1:0] unused_hit_number;
      wire                        unused_hit_first;
      wire                        unused_hit_skipped;
      /* verilator lint_on UNUSEDSIGNAL */

      cpg_time_epoch #(
          .SHIFT(0)
      ) u_l5_epoch (
          .clk         (clk),
          .rst_n       (rst_n),
          .enable      (epoch_en),
          .restart     (fe_restart),
          .start       (epoch_start),
          .period      (epoch_period),
          .stream_valid(l5_stream_valid),
          .stream_index(l5_stream_index),
          .active      (unused_active),
          .epoch_count (unused_count),
          .epoch_index (l5_epoch_index),
          .epoch_number(l5_epoch_number),
          .hit         (unused_hit),
          .hit_count   (unused_hit_count),
          .hit_number  (unused_hit_number),
          .hit_first   (unused_hit_first),
          .hit_skipped (unused_hit_skipped)
      );
    end else begin : g_no_l5
      assign l5_epoch_index  = {`CPG_INDEX_W{1'b0}};
      assign l5_epoch_number = {`CPG_EPOCH_NUM_W{1'b0}};
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_l5 = l5_stream_valid | (|l5_stream_index);
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  assign epoch_enable = epoch_en & l1_active;

  // T at the next L1 epoch, taken when the live integrator passes its count,
  // which is always before the L1 stream passes the same count
  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_time_ok_reg <= 1'b0;
    end else if (live_count == l1_next_count) begin
      epoch_time_ok_reg <= live_valid;
    end
  end

  always @(posedge clk) begin
    if (live_count == l1_next_count) begin
      epoch_time_count_reg <= live_count;
      epoch_sec_reg        <= live_sec;
      epoch_sub_reg        <= live_sub;
    end
  end

  assign epoch_flags = {
    3'd0, l1_hit_skipped, l1_hit_first, epoch_time_ok_reg & (epoch_time_count_reg == l1_hit_count)
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_valid_reg <= 1'b0;
    end else begin
      epoch_valid_reg <= l1_hit;
    end
  end

  always @(posedge clk) begin
    if (l1_hit) begin
      epoch_data_reg[`CPG_EPOCH_NUMBER] <= l1_hit_number;
      epoch_data_reg[`CPG_EPOCH_COUNT]  <= l1_hit_count;
      epoch_data_reg[`CPG_EPOCH_SEC]    <= epoch_sec_reg;
      epoch_data_reg[`CPG_EPOCH_SUB]    <= epoch_sub_reg;
      epoch_data_reg[`CPG_EPOCH_FLAGS]  <= epoch_flags;
      epoch_data_reg[`CPG_EPOCH_MIT]    <= 8'd0;
    end
  end

  assign epoch_valid = epoch_valid_reg;
  assign epoch_data  = epoch_data_reg;

  // Mitigation flags follow each report once its block has ended
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CPG_COUNT_W-1:0] hit_count = epoch_data_reg[`CPG_EPOCH_COUNT];
  /* verilator lint_on UNUSEDSIGNAL */

  cpg_time_mit u_l1_mit (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (epoch_en),
      .clear        (break_reg),
      .summary_valid(l1_summary_valid),
      .summary      (l1_summary),
      .summary_block(count[`CPG_MIT_L1_BLOCK_LOG2+:`CPG_BLOCK_W]),
      .epoch_valid  (epoch_valid_reg),
      .epoch_block  (hit_count[`CPG_MIT_L1_BLOCK_LOG2+:`CPG_BLOCK_W]),
      .epoch_number (epoch_data_reg[`CPG_EPOCH_NUMBER]),
      .mit_valid    (l1_mit_valid),
      .mit_number   (l1_mit_number),
      .mit_flags    (l1_mit_flags)
  );

  generate
    if (L5_EN != 0) begin : g_l5_mit
      cpg_time_mit u_l5_mit (
          .clk          (clk),
          .rst_n        (rst_n),
          .enable       (epoch_en),
          .clear        (break_reg),
          .summary_valid(l5_summary_valid),
          .summary      (l5_summary),
          .summary_block(count[`CPG_MIT_L5_BLOCK_LOG2+:`CPG_BLOCK_W]),
          .epoch_valid  (epoch_valid_reg),
          .epoch_block  (hit_count[`CPG_MIT_L5_BLOCK_LOG2+:`CPG_BLOCK_W]),
          .epoch_number (epoch_data_reg[`CPG_EPOCH_NUMBER]),
          .mit_valid    (l5_mit_valid),
          .mit_number   (l5_mit_number),
          .mit_flags    (l5_mit_flags)
      );
    end else begin : g_no_l5_mit
      assign l5_mit_valid  = 1'b0;
      assign l5_mit_number = {`CPG_EPOCH_NUM_W{1'b0}};
      assign l5_mit_flags  = {`CPG_MIT_SUMMARY_W{1'b0}};
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_l5_summary = l5_summary_valid | (|l5_summary);
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // PPS targets
  cpg_time_pps u_pps (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (fe_restart),
      .pps_enable    (pps_en),
      .pps_width     (pps_width),
      .live_count    (live_count),
      .ahead_changed (ahead_changed),
      .ahead_stepped (ahead_stepped),
      .change_is_set (change_is_set),
      .ahead_valid   (ahead_valid),
      .ahead_count   (ahead_count),
      .ahead_sec     (ahead_sec),
      .ahead_sub     (ahead_sub),
      .ahead_hold    (ahead_hold),
      .pps_req_valid (pps_req_valid),
      .pps_req_ready (pps_req_ready),
      .pps_req_count (pps_req_count),
      .pps_req_width (pps_req_width),
      .pps_done_valid(pps_done_valid),
      .pps_done_late (pps_done_late),
      .done          (pps_done),
      .done_late     (pps_done_late_flag),
      .done_sec      (pps_sec),
      .done_count    (pps_count),
      .done_residual (pps_residual),
      .done_skipped  (pps_skipped)
  );

  // event tags
  cpg_time_event u_event (
      .clk           (clk),
      .rst_n         (rst_n),
      .time_break    (break_reg),
      .event_valid   (event_valid),
      .event_count   (event_count),
      .trail_count   (trail_count),
      .trail_valid   (trail_valid),
      .trail_sec     (trail_sec),
      .trail_sub     (trail_sub),
      .pop           (event_pop),
      .overflow_clear(event_overflow_clear),
      .ready_count   (event_ready),
      .overflow      (event_overflow),
      .completed     (event_tagged),
      .head_count    (event_head_count),
      .head_sec      (event_head_sec),
      .head_sub      (event_head_sub),
      .head_valid    (event_head_valid)
  );

  // interrupts
  reg [`CPG_IRQ_W-1:0] irq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_reg <= {`CPG_IRQ_W{1'b0}};
    end else begin
      irq_reg                      <= {`CPG_IRQ_W{1'b0}};
      irq_reg[`CPG_IRQ_TIME_BREAK] <= break_reg;
      irq_reg[`CPG_IRQ_PPS]        <= pps_done;
      irq_reg[`CPG_IRQ_EVENT]      <= event_tagged;
      irq_reg[`CPG_IRQ_STEER]      <= live_stepped | change_refused;
    end
  end

  assign irq_event = irq_reg;

endmodule
