// PPS targets from the look-ahead integrator.
//
// The look-ahead stops for one cycle after every advance that wrapped a second
// or applied a change, and we compare its seconds with the last second fired.
// A higher second is the next pulse, at the look-ahead's count, with its
// residual and the seconds skipped. While a pulse is on its way to the fe side
// and until the fe side reports it, the look-ahead is held, because the fe side
// keeps one target at a time. A set only moves the base second. A second found
// while PPS_EN is clear is kept pending and handed over if PPS_EN is set before
// the live count reaches it.
`include "cpg_defs.vh"
`include "cpg_time_defs.vh"

module cpg_time_pps (
    input clk,
    input rst_n,

    input clear,
    input pps_enable,
    input [31:0] pps_width,

    input [`CPG_COUNT_W-1:0] live_count,

    input                        ahead_changed,
    input                        ahead_stepped,
    input                        change_is_set,
    input                        ahead_valid,
    input  [   `CPG_COUNT_W-1:0] ahead_count,
    input  [`CPG_TIME_SEC_W-1:0] ahead_sec,
    input  [`CPG_TIME_SUB_W-1:0] ahead_sub,
    output                       ahead_hold,

    output                    pps_req_valid,
    input                     pps_req_ready,
    output [`CPG_COUNT_W-1:0] pps_req_count,
    output [            31:0] pps_req_width,
    input                     pps_done_valid,
    input                     pps_done_late,

    output                       done,
    output                       done_late,
    output [`CPG_TIME_SEC_W-1:0] done_sec,
    output [   `CPG_COUNT_W-1:0] done_count,
    output [`CPG_TIME_SUB_W-1:0] done_residual,
    output [               31:0] done_skipped
);

  localparam TW = `CPG_TIME_SEC_W;

  reg  [             TW-1:0] base_reg;
  reg                        req_valid_reg;
  reg                        wait_reg;
  reg                        pending_reg;
  reg                        target_new_reg;
  reg                        short_reg;
  reg  [   `CPG_COUNT_W-1:0] target_count_reg;
  reg  [             TW-1:0] target_sec_reg;
  reg  [`CPG_TIME_SUB_W-1:0] target_sub_reg;
  reg  [               31:0] target_skipped_reg;
  reg  [               31:0] width_reg;

  reg                        done_reg;
  reg                        done_late_reg;
  reg  [             TW-1:0] done_sec_reg;
  reg  [   `CPG_COUNT_W-1:0] done_count_reg;
  reg  [`CPG_TIME_SUB_W-1:0] done_sub_reg;
  reg  [               31:0] done_skipped_reg;

  wire                       rebase;
  wire                       crossed;
  wire                       handover;

  assign rebase = ahead_changed & ahead_stepped & change_is_set;
  assign crossed = ahead_changed & !rebase & ahead_valid & (ahead_sec > base_reg);

  // A pending second is judged against the live count of the previous cycle,
  // because the 64-bit compare is registered. The cycle after a new target is
  // captured the compare still holds the old target, so it is skipped. Once
  // the live count has reached the second it stays pending but can never be
  // handed over, because the live count only grows until a restart clears it.
  assign handover = pending_reg & !target_new_reg & short_reg & pps_enable & !wait_reg & !rebase & !crossed;

  always @(posedge clk) begin
    short_reg <= live_count < target_count_reg;
  end

  always @(posedge clk) begin
    if (!rst_n | clear) begin
      base_reg       <= {TW{1'b0}};
      req_valid_reg  <= 1'b0;
      wait_reg       <= 1'b0;
      pending_reg    <= 1'b0;
      target_new_reg <= 1'b0;
    end else begin
      target_new_reg <= crossed;
      if (rebase | crossed) begin
        base_reg <= ahead_sec;
      end

      // second found while PPS_EN is clear
      if (rebase) begin
        pending_reg <= 1'b0;
      end else if (crossed) begin
        pending_reg <= !pps_enable;
      end else if (handover) begin
        pending_reg <= 1'b0;
      end

      if ((crossed & pps_enable) | handover) begin
        req_valid_reg <= 1'b1;
        wait_reg      <= 1'b1;
      end else if (pps_req_ready) begin
        req_valid_reg <= 1'b0;
      end
      if (pps_done_valid) begin
        wait_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (crossed) begin
      target_count_reg   <= ahead_count;
      target_sec_reg     <= ahead_sec;
      target_sub_reg     <= ahead_sub;
      target_skipped_reg <= ahead_sec - base_reg - 1'b1;
      width_reg          <= pps_width;
    end
  end

  // report
  always @(posedge clk) begin
    if (!rst_n | clear) begin
      done_reg <= 1'b0;
    end else begin
      done_reg <= pps_done_valid & wait_reg;
    end
  end

  always @(posedge clk) begin
    if (pps_done_valid & wait_reg) begin
      done_late_reg    <= pps_done_late;
      done_sec_reg     <= target_sec_reg;
      done_count_reg   <= target_count_reg;
      done_sub_reg     <= target_sub_reg;
      done_skipped_reg <= target_skipped_reg;
    end
  end

  assign ahead_hold    = wait_reg;
  assign pps_req_valid = req_valid_reg;
  assign pps_req_count = target_count_reg;
  assign pps_req_width = width_reg;
  assign done          = done_reg;
  assign done_late     = done_late_reg;
  assign done_sec      = done_sec_reg;
  assign done_count    = done_count_reg;
  assign done_residual = done_sub_reg;
  assign done_skipped  = done_skipped_reg;

endmodule
