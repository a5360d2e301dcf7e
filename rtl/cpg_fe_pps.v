// PPS output stage and its handshake with the core.
//
// The core hands over a target count and a width with a toggle that crosses
// through a synchronizer, and holds both fields until the fe side echoes the
// toggle. The fe side raises the pin at the edge that captures the target
// sample, or at once with the late flag if that sample has already gone by, and
// reports every firing back with a second toggle. Either reset clears the target
// on the fe side, because both sides are held while the crossing is in reset.
`include "cpg_defs.vh"

module cpg_fe_pps (
    input clk,
    input crossing_reset_core,

    input                     count_valid,
    input                     pps_req_valid,
    output                    pps_req_ready,
    input  [`CPG_COUNT_W-1:0] pps_req_count,
    input  [            31:0] pps_req_width,
    output                    pps_done_valid,
    output                    pps_done_late,

    input                     fe_clk,
    input                     fe_rst_n,
    input                     crossing_reset_fe,
    input                     capturing,
    input  [`CPG_COUNT_W-1:0] next_count,
    output                    pps
);

  // core side
  reg                     req_toggle_reg;
  reg  [`CPG_COUNT_W-1:0] req_count_reg;
  reg  [            31:0] req_width_reg;
  reg                     done_seen_reg;
  reg                     done_valid_reg;
  reg                     done_late_reg;
  reg                     flush_reg;
  wire                    ack_toggle;
  wire                    done_toggle;
  wire                    req_idle;
  wire                    req_take;

  // fe side
  reg                     req_seen_reg;
  reg                     armed_reg;
  reg  [`CPG_COUNT_W-1:0] target_reg;
  reg  [            31:0] width_reg;
  reg                     fe_done_toggle_reg;
  reg                     fe_late_reg;
  reg  [            31:0] remaining_reg;
  reg                     pps_reg;
  wire                    fe_req_toggle;
  wire                    fire;
  wire                    pin_busy;
  wire [            31:0] remaining_next;

  // Requests that arrive between an fe reset and the first sample after it
  // belong to the old count, so we take and discard them until then.
  always @(posedge clk) begin
    if (crossing_reset_core) begin
      flush_reg <= 1'b1;
    end else if (count_valid) begin
      flush_reg <= 1'b0;
    end
  end

  // request toggle
  cpg_sync u_ack_sync (
      .clk  (clk),
      .rst_n(!crossing_reset_core),
      .d    (req_seen_reg),
      .q    (ack_toggle)
  );

  assign req_idle      = (req_toggle_reg == ack_toggle);
  assign pps_req_ready = !crossing_reset_core & (req_idle | flush_reg);
  assign req_take      = pps_req_valid & pps_req_ready & !flush_reg;

  always @(posedge clk) begin
    if (crossing_reset_core) begin
      req_toggle_reg <= 1'b0;
    end else if (req_take) begin
      req_toggle_reg <= !req_toggle_reg;
    end
  end

  always @(posedge clk) begin
    if (req_take) begin
      req_count_reg <= pps_req_count;
      req_width_reg <= pps_req_width;
    end
  end

  // done toggle, with the late flag already stable in the fe domain
  cpg_sync u_done_sync (
      .clk  (clk),
      .rst_n(!crossing_reset_core),
      .d    (fe_done_toggle_reg),
      .q    (done_toggle)
  );

  always @(posedge clk) begin
    if (crossing_reset_core) begin
      done_seen_reg  <= 1'b0;
      done_valid_reg <= 1'b0;
      done_late_reg  <= 1'b0;
    end else begin
      done_seen_reg  <= done_toggle;
      done_valid_reg <= (done_toggle != done_seen_reg);
      if (done_toggle != done_seen_reg) begin
        done_late_reg <= fe_late_reg;
      end
    end
  end

  assign pps_done_valid = done_valid_reg;
  assign pps_done_late  = done_late_reg;

  // fe side target
  cpg_sync u_req_sync (
      .clk  (fe_clk),
      .rst_n(!crossing_reset_fe),
      .d    (req_toggle_reg),
      .q    (fe_req_toggle)
  );

  assign fire = armed_reg & capturing & (next_count >= target_reg);

  always @(posedge fe_clk) begin
    if (crossing_reset_fe) begin
      req_seen_reg       <= 1'b0;
      armed_reg          <= 1'b0;
      fe_done_toggle_reg <= 1'b0;
      fe_late_reg        <= 1'b0;
    end else begin
      if (fe_req_toggle != req_seen_reg) begin
        req_seen_reg <= fe_req_toggle;
        armed_reg    <= 1'b1;
      end else if (fire) begin
        armed_reg <= 1'b0;
      end
      if (fire) begin
        fe_done_toggle_reg <= !fe_done_toggle_reg;
        fe_late_reg        <= (next_count != target_reg);
      end
    end
  end

  always @(posedge fe_clk) begin
    if (fe_req_toggle != req_seen_reg) begin
      target_reg <= req_count_reg;
      width_reg  <= req_width_reg;
    end
  end

  // pin, where a firing while it is high is reported but not shown
  assign pin_busy       = (remaining_reg != 32'd0);
  assign remaining_next = (fire & !pin_busy) ? width_reg : pin_busy ? remaining_reg - 1'b1 : 32'd0;

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      remaining_reg <= 32'd0;
      pps_reg       <= 1'b0;
    end else begin
      remaining_reg <= remaining_next;
      pps_reg       <= (remaining_next != 32'd0);
    end
  end

  assign pps = pps_reg;

endmodule
