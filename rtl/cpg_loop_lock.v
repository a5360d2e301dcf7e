// Wipe-mismatch check and the phase, frequency and code lock detectors of one
// integration, registered when update is high
`include "cpg_loop_defs.vh"

module cpg_loop_lock (
    input clk,
    input update,

    // this integration
    input                         loop_on,
    input [`CPG_LOOP_ANGLE_W-1:0] fe,
    input                         fe_valid,
    input                         four_quadrant,
    input [  `CPG_LOOP_MAG_W-1:0] avg_i,
    input [                 38:0] ratio_q,
    input [  `CPG_LOOP_CN0_W-1:0] cn0,

    // state before it
    input [ 7:0] window_old,
    input [ 7:0] count_old,
    input [ 2:0] locks_old,
    input [23:0] counts_old,

    // settings
    input [ 7:0] mm_window,
    input [ 7:0] mm_thresh,
    input [23:0] fl_thresh,
    input [15:0] cl_thresh,
    input [ 7:0] lock_in,
    input [ 7:0] lock_out,

    // state after it
    output        fire,
    output [ 7:0] window_new,
    output [ 7:0] count_new,
    output [ 2:0] locks_new,
    output [23:0] counts_new
);

  localparam AW = `CPG_LOOP_ANGLE_W;

  // Wipe mismatch: a jump of a quarter cycle or more between wiped prompts
  wire [AW-1:0] fe_abs = fe[AW-1] ? ~fe + 1'b1 : fe;
  wire checked = loop_on && fe_valid && four_quadrant;
  wire jump = (fe_abs >= 24'h400000);
  wire [7:0] window_count = window_old + {7'd0, checked};
  wire [7:0] jump_count = count_old + {7'd0, checked && jump};
  wire [7:0] window_limit = (mm_window == 8'd0) ? 8'd1 : mm_window;
  reg fire_reg;
  reg [7:0] window_new_reg;
  reg [7:0] count_new_reg;

  always @(posedge clk) begin
    if (update) begin
      fire_reg <= checked && (jump_count > mm_thresh);
      if (checked && (jump_count > mm_thresh || window_count >= window_limit)) begin
        window_new_reg <= 8'd0;
        count_new_reg  <= 8'd0;
      end else begin
        window_new_reg <= window_count;
        count_new_reg  <= jump_count;
      end
    end
  end

  // Tests of this integration
  wire [38:0] phase_left = {6'd0, avg_i, 4'd0};
  reg  [ 2:0] pass;

  always @(*) begin
    pass[`CPG_LOOP_LOCK_PHASE] = (phase_left > ratio_q);
    pass[`CPG_LOOP_LOCK_FREQ]  = fe_valid && (fe_abs <= fl_thresh);
    pass[`CPG_LOOP_LOCK_CODE]  = (cn0 >= cl_thresh);
  end

  // Each detector counts passes while clear and fails while set
  wire [7:0] lock_in_limit = (lock_in == 8'd0) ? 8'd1 : lock_in;
  wire [7:0] lock_out_limit = (lock_out == 8'd0) ? 8'd1 : lock_out;
  reg [2:0] locks_next;
  reg [23:0] counts_next;
  reg [2:0] locks_new_reg;
  reg [23:0] counts_new_reg;
  reg [7:0] count_next;
  integer d;

  always @(*) begin
    for (d = 0; d < 3; d = d + 1) begin
      count_next = (locks_old[d] ^ pass[d]) ? counts_old[d*8+:8] + 8'd1 : 8'd0;
      if (!locks_old[d] && count_next >= lock_in_limit) begin
        locks_next[d]       = 1'b1;
        counts_next[d*8+:8] = 8'd0;
      end else if (locks_old[d] && count_next >= lock_out_limit) begin
        locks_next[d]       = 1'b0;
        counts_next[d*8+:8] = 8'd0;
      end else begin
        locks_next[d]       = locks_old[d];
        counts_next[d*8+:8] = count_next;
      end
    end
  end

  always @(posedge clk) begin
    if (update) begin
      locks_new_reg  <= locks_next;
      counts_new_reg <= counts_next;
    end
  end

  assign fire       = fire_reg;
  assign window_new = window_new_reg;
  assign count_new  = count_new_reg;
  assign locks_new  = locks_new_reg;
  assign counts_new = counts_new_reg;

endmodule
