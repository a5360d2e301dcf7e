// Assertions for cpg_fe_requant
`include "cpg_fe_mit_defs.vh"

module cpg_fe_requant_chk #(
    parameter SIDE_W = 1
) (
    input clk,
    input rst_n,

    input in_valid,
    input in_present,
    input in_blanked,
    input in_restart,
    input in_switch,
    input in_block_start,

    input                          out_valid,
    input                          out_present,
    input                          out_blanked,
    input [   `CPG_MIT_CODE_W-1:0] out_i,
    input [   `CPG_MIT_CODE_W-1:0] out_q,
    input [   `CPG_MIT_GAIN_W-1:0] gain,
    input [`CPG_MIT_REQ_SAT_W-1:0] sat_inc,

    input                            auto_reg,
    input [`CPG_MIT_REQ_COUNT_W-1:0] samples_reg
);

  localparam LATENCY = `CPG_MIT_REQUANT_LATENCY;
  localparam [`CPG_MIT_REQ_COUNT_W-1:0] BLOCK_MAX = 1 << `CPG_MIT_L1_BLOCK_LOG2;

  // flags of each count as it leaves, and the mode it was scaled in
  typedef struct packed {
    logic valid;
    logic present;
    logic blanked;
    logic restart_or_switch;
    logic block_start;
    logic auto_mode;
  } flags_t;

  flags_t pipe[LATENCY];
  logic last_block_start;
  logic seen_out;
  logic [`CPG_MIT_GAIN_W-1:0] last_gain;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < LATENCY; index++) pipe[index] <= '0;
      last_block_start <= 1'b0;
    end else begin
      pipe[0] <= '{
          in_valid,
          in_present,
          in_blanked,
          in_restart | in_switch,
          in_block_start,
          auto_reg
      };
      for (int index = 1; index < LATENCY; index++) pipe[index] <= pipe[index-1];
      if (in_valid) last_block_start <= in_block_start;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_out  <= 1'b0;
      last_gain <= `CPG_MIT_GAIN_ONE;
    end else if (out_valid) begin
      seen_out  <= 1'b1;
      last_gain <= gain;
    end
  end

  out_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == pipe[LATENCY-1].valid)
  else $error("out_valid is not in_valid %0d cycles later", LATENCY);

  out_flags_follow :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_present == pipe[LATENCY-1].present && out_blanked == pipe[LATENCY-1].blanked)
  else $error("out_present or out_blanked is not that of the count leaving");

  // The step of a block start is picked one stage after scaling, so the
  // requantizer needs the count before a stepping block start not to step too.
  step_not_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_block_start && !in_restart && !in_switch |-> !last_block_start)
  else $error("a block start without restart or switch directly after another block start");

  // the width bounds the gain at 4,095
  gain_never_zero :
  assert property (@(posedge clk) disable iff (!rst_n) gain != '0)
  else $error("gain is 0");

  gain_changes_at_marks :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && seen_out && gain != last_gain |->
      pipe[LATENCY-1].restart_or_switch || pipe[LATENCY-1].block_start)
  else $error("gain changed on a count with no block start, restart or switch");

  fixed_gain_never_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && seen_out && gain != last_gain && !pipe[LATENCY-1].restart_or_switch |->
      pipe[LATENCY-1].auto_mode)
  else $error("gain stepped at a block start in FIXED mode");

  gain_held_between_counts :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid |-> $stable(gain))
  else $error("gain changed with no count leaving");

  sat_only_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      sat_inc != 0 |-> out_valid && out_present && !out_blanked && sat_inc <= 2)
  else $error("sat_inc %0d on a count that is not counted", sat_inc);

  sums_within_block :
  assert property (@(posedge clk) disable iff (!rst_n) samples_reg <= BLOCK_MAX)
  else $error("%0d samples summed in one block", samples_reg);

  out_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      out_valid
  ) && (!out_valid || !$isunknown(
      {out_present, out_blanked, out_i, out_q, gain}
  )))
  else $error("unknown value on the output of a count");

endmodule

bind cpg_fe_requant cpg_fe_requant_chk #(
    .SIDE_W(SIDE_W)
) u_cpg_fe_requant_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_valid),
    .in_present    (in_present),
    .in_blanked    (in_blanked),
    .in_restart    (in_restart),
    .in_switch     (in_switch),
    .in_block_start(in_block_start),
    .out_valid     (out_valid),
    .out_present   (out_present),
    .out_blanked   (out_blanked),
    .out_i         (out_i),
    .out_q         (out_q),
    .gain          (gain),
    .sat_inc       (sat_inc),
    .auto_reg      (auto_reg),
    .samples_reg   (samples_reg)
);
