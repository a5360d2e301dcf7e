// Assertions for cpg_fe_chain
`include "cpg_fe_mit_defs.vh"

module cpg_fe_chain_chk #(
    parameter SIDE_W = 1
) (
    input clk,
    input rst_n,

    input                       in_valid,
    input                       in_present,
    input [`CPG_MIT_CODE_W-1:0] in_i,
    input [`CPG_MIT_CODE_W-1:0] in_q,
    input                       in_restart,
    input                       in_switch,
    input                       in_block_start,
    input                       in_block_end,
    input [         SIDE_W-1:0] in_side,

    input                          out_valid,
    input                          out_present,
    input                          out_blanked,
    input [   `CPG_MIT_CODE_W-1:0] out_raw_i,
    input [   `CPG_MIT_CODE_W-1:0] out_raw_q,
    input [            SIDE_W-1:0] out_side,
    input                          out_summary_valid,
    input [`CPG_MIT_SUMMARY_W-1:0] out_summary,

    input                                  blank_valid,
    input                                  blank_present,
    input                                  blank_overload,
    input [`CPG_MIT_SB_STAGE_W+SIDE_W-1:0] notch0_in_side,
    input                                  notch0_valid,
    input                                  notch0_out_applied,
    input [`CPG_MIT_SB_STAGE_W+SIDE_W-1:0] notch1_in_side,
    input                                  notch1_valid,
    input                                  notch1_out_applied,
    input [`CPG_MIT_SB_STAGE_W+SIDE_W-1:0] req_in_side,
    input                                  req_valid,
    input [           `CPG_MIT_GAIN_W-1:0] gain
);

  localparam DEPTH = `CPG_MIT_DELAY;
  localparam CW = `CPG_MIT_CODE_W;
  localparam AT_NOTCH0 = `CPG_MIT_BLANK_LATENCY;
  localparam AT_NOTCH1 = AT_NOTCH0 + `CPG_MIT_NOTCH_LATENCY;
  localparam AT_REQUANT = AT_NOTCH1 + `CPG_MIT_NOTCH_LATENCY;
  localparam AT_LAST = AT_REQUANT + `CPG_MIT_REQUANT_LATENCY;
  localparam AT_OUT = `CPG_MIT_CHAIN_LATENCY;

  typedef struct packed {
    logic              valid;
    logic              present;
    logic [CW-1:0]     i;
    logic [CW-1:0]     q;
    logic              restart;
    logic              switch_;
    logic              block_start;
    logic              block_end;
    logic [SIDE_W-1:0] side;
    logic              overload;
    logic              applied0;
    logic              applied1;
  } entry_t;

  // Our own delay line, and the leaving count followed cycle by cycle, so
  // pipe[n - 1] is what the chain should show n cycles after the push
  entry_t line[DEPTH];
  entry_t pipe[AT_OUT];
  integer entered;
  entry_t entering;
  logic [`CPG_MIT_SUMMARY_W-1:0] gathered;
  logic last_applied0;
  logic last_applied1;
  logic [`CPG_MIT_GAIN_W-1:0] last_gain;
  logic seen_requant;

  always @* begin
    entering             = '0;
    entering.valid       = 1'b1;
    entering.present     = in_present;
    entering.i           = in_i;
    entering.q           = in_q;
    entering.restart     = in_restart;
    entering.switch_     = in_switch;
    entering.block_start = in_block_start;
    entering.block_end   = in_block_end;
    entering.side        = in_side;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      entered <= 0;
      for (int index = 0; index < AT_OUT; index++) pipe[index] <= '0;
    end else begin
      if (in_valid) begin
        line[0] <= entering;
        for (int index = 1; index < DEPTH; index++) line[index] <= line[index-1];
        if (entered < DEPTH) entered <= entered + 1;
      end
      pipe[0] <= (in_valid && entered == DEPTH) ? line[DEPTH-1] : '0;
      for (int index = 1; index < AT_OUT; index++) pipe[index] <= pipe[index-1];
      pipe[AT_NOTCH0].overload  <= pipe[AT_NOTCH0-1].valid & blank_overload;
      pipe[AT_NOTCH1].applied0  <= pipe[AT_NOTCH1-1].valid & notch0_out_applied;
      pipe[AT_REQUANT].applied1 <= pipe[AT_REQUANT-1].valid & notch1_out_applied;
    end
  end

  // block summary as the specification forms it
  entry_t                          leaving;
  logic   [`CPG_MIT_SUMMARY_W-1:0] leaving_bits;
  logic   [`CPG_MIT_SUMMARY_W-1:0] block_bits;

  assign leaving = pipe[AT_OUT-1];
  assign leaving_bits = {
    leaving.overload, leaving.applied1, leaving.applied0, out_present & out_blanked
  };
  assign block_bits = (leaving.restart ? '0 : gathered) | leaving_bits;

  always @(posedge clk) begin
    if (!rst_n) begin
      gathered      <= '0;
      last_applied0 <= 1'b0;
      last_applied1 <= 1'b0;
      last_gain     <= `CPG_MIT_GAIN_ONE;
      seen_requant  <= 1'b0;
    end else begin
      if (leaving.valid) gathered <= leaving.block_end ? '0 : block_bits;
      if (notch0_valid) last_applied0 <= notch0_out_applied;
      if (notch1_valid) last_applied1 <= notch1_out_applied;
      if (pipe[AT_LAST-1].valid) begin
        last_gain    <= gain;
        seen_requant <= 1'b1;
      end
    end
  end

  function automatic logic flags_match(input entry_t expected,
                                       input logic [`CPG_MIT_SB_STAGE_W+SIDE_W-1:0] side);
    flags_match = side[`CPG_MIT_SB_RESTART] == expected.restart &&
        side[`CPG_MIT_SB_SWITCH] == expected.switch_ &&
        side[`CPG_MIT_SB_BLOCK_START] == expected.block_start &&
        side[`CPG_MIT_SB_BLOCK_END] == expected.block_end &&
        side[`CPG_MIT_SB_RAW_I] == expected.i && side[`CPG_MIT_SB_RAW_Q] == expected.q &&
        side[`CPG_MIT_SB_STAGE_W+:SIDE_W] == expected.side;
  endfunction

  // every count leaves each unit once, in order, with its own flags
  notch0_takes_leaving_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      blank_valid == pipe[AT_NOTCH0-1].valid && (!blank_valid ||
      blank_present == pipe[AT_NOTCH0-1].present && flags_match(
      pipe[AT_NOTCH0-1], notch0_in_side
  )))
  else $error("stage 0 is not given the count leaving the delay line with its flags");

  notch1_takes_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      notch0_valid == pipe[AT_NOTCH1-1].valid &&
      (!notch0_valid || flags_match(
      pipe[AT_NOTCH1-1], notch1_in_side
  )))
  else $error("stage 1 is not given the count from stage 0 with its flags");

  requant_takes_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      notch1_valid == pipe[AT_REQUANT-1].valid &&
      (!notch1_valid || flags_match(
      pipe[AT_REQUANT-1], req_in_side
  )))
  else $error("the requantizer is not given the count from stage 1 with its flags");

  output_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid == leaving.valid && (!out_valid || out_present == leaving.present &&
      out_raw_i == leaving.i && out_raw_q == leaving.q && out_side == leaving.side))
  else $error("the chain's output is not the next count in order");

  // summary with the block's last count, a restart dropping what came before
  summary_at_block_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_summary_valid == (leaving.valid && leaving.block_end) &&
      (!out_summary_valid || out_summary == block_bits))
  else $error("block summary %b, expected %b", out_summary, block_bits);

  // applied state and gain change only on a block start, switch or restart
  notch0_applied_at_marks :
  assert property (@(posedge clk) disable iff (!rst_n)
      notch0_valid && notch0_out_applied != last_applied0 |->
      pipe[AT_NOTCH1-1].block_start || pipe[AT_NOTCH1-1].switch_ || pipe[AT_NOTCH1-1].restart)
  else $error("stage 0 applied state changed inside a block");

  notch1_applied_at_marks :
  assert property (@(posedge clk) disable iff (!rst_n)
      notch1_valid && notch1_out_applied != last_applied1 |->
      pipe[AT_REQUANT-1].block_start || pipe[AT_REQUANT-1].switch_ || pipe[AT_REQUANT-1].restart)
  else $error("stage 1 applied state changed inside a block");

  gain_at_marks :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe[AT_LAST-1].valid && seen_requant && gain != last_gain |->
      pipe[AT_LAST-1].block_start || pipe[AT_LAST-1].switch_ || pipe[AT_LAST-1].restart)
  else $error("gain changed inside a block");

  req_valid_follows :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid == pipe[AT_LAST-1].valid)
  else $error("the requantizer's output is out of step with the chain");

endmodule

bind cpg_fe_chain cpg_fe_chain_chk #(
    .SIDE_W(SIDE_W)
) u_cpg_fe_chain_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .in_valid          (in_valid),
    .in_present        (in_present),
    .in_i              (in_i),
    .in_q              (in_q),
    .in_restart        (in_restart),
    .in_switch         (in_switch),
    .in_block_start    (in_block_start),
    .in_block_end      (in_block_end),
    .in_side           (in_side),
    .out_valid         (out_valid),
    .out_present       (out_present),
    .out_blanked       (out_blanked),
    .out_raw_i         (out_raw_i),
    .out_raw_q         (out_raw_q),
    .out_side          (out_side),
    .out_summary_valid (out_summary_valid),
    .out_summary       (out_summary),
    .blank_valid       (blank_valid),
    .blank_present     (blank_present),
    .blank_overload    (blank_overload),
    .notch0_in_side    (notch0_in_side),
    .notch0_valid      (notch0_valid),
    .notch0_out_applied(notch0_out_applied),
    .notch1_in_side    (notch1_in_side),
    .notch1_valid      (notch1_valid),
    .notch1_out_applied(notch1_out_applied),
    .req_in_side       (req_in_side),
    .req_valid         (req_valid),
    .gain              (gain)
);
