// Assertions for the handover engine
`include "cpg_defs.vh"

module cpg_chan_ff_chk (
    input clk,
    input rst_n,

    input                        ff_req_valid,
    input                        ff_req_ready,
    input                        ff_done_valid,
    input                        ff_done_ok,
    input [                 3:0] ff_done_reason,
    input [`CPG_NCO_STATE_W-1:0] ff_done_state,

    input        ho_req_valid,
    input        ho_req_ready,
    input [15:0] ho_req_result,
    input [ 2:0] ho_req_peak,
    input        ho_rsp_valid,

    input                     tcfg_req_valid,
    input                     tcfg_req_ready,
    input [`CPG_TARGET_W-1:0] tcfg_req_target,
    input                     tcfg_rsp_valid,

    input                     seg_req_valid,
    input                     seg_req_ready,
    input [`CPG_TARGET_W-1:0] seg_req_target,
    input                     seg_rsp_valid,
    input                     seg_pop_valid,
    input [`CPG_TARGET_W-1:0] seg_pop_target,

    input idle,
    input answer_done,
    input phase_valid,
    input code_valid
);

  // one handover at a time, one answer each
  reg busy;
  integer ho_outstanding;
  integer tcfg_outstanding;
  integer seg_outstanding;
  reg [`CPG_TARGET_W-1:0] seg_target;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      ho_outstanding <= 0;
      tcfg_outstanding <= 0;
      seg_outstanding <= 0;
    end else begin
      if (ff_req_valid && ff_req_ready) busy <= 1'b1;
      else if (ff_done_valid) busy <= 1'b0;
      ho_outstanding <= ho_outstanding + (ho_req_valid && ho_req_ready ? 1 : 0) -
          (ho_rsp_valid ? 1 : 0);
      tcfg_outstanding <= tcfg_outstanding + (tcfg_req_valid && tcfg_req_ready ? 1 : 0) -
          (tcfg_rsp_valid ? 1 : 0);
      seg_outstanding <= seg_outstanding + (seg_req_valid && seg_req_ready ? 1 : 0) -
          (seg_rsp_valid ? 1 : 0);
      if (seg_req_valid) seg_target <= seg_req_target;
    end
  end

  ready_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ff_req_ready |-> !busy)
  else $error("handover request taken while one is running");

  done_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ff_done_valid |-> busy)
  else $error("handover answer without a request");

  done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ff_done_valid |=> !ff_done_valid)
  else $error("handover answer longer than one cycle");

  ok_reasons :
  assert property (@(posedge clk) disable iff (!rst_n)
      ff_done_valid && ff_done_ok |-> ff_done_reason == 4'd0 || ff_done_reason == 4'd9 ||
      ff_done_reason == 4'd10)
  else $error("accepted handover with a refusal reason");

  refused_reasons :
  assert property (@(posedge clk) disable iff (!rst_n)
      ff_done_valid && !ff_done_ok |-> ff_done_reason >= 4'd5 && ff_done_reason <= 4'd8 &&
      ff_done_state == {`CPG_NCO_STATE_W{1'b0}})
  else $error("refused handover without a refusal reason, or with a state");

  armed_state_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      ff_done_valid |-> ff_done_state[`CPG_NCO_CODE_DLL] == 0 && ff_done_state[`CPG_NCO_PN] == 0 &&
      ff_done_state[`CPG_NCO_SPARE] == 0)
  else $error("armed state with a loop code part, noise seed or spare bits");

  // requests held until taken
  ho_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ho_req_valid && !ho_req_ready |=> ho_req_valid && $stable(
      ho_req_result
  ) && $stable(
      ho_req_peak
  ))
  else $error("seed request dropped or changed before it was taken");

  tcfg_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tcfg_req_valid && !tcfg_req_ready |=> tcfg_req_valid && $stable(
      tcfg_req_target
  ))
  else $error("configuration request dropped or changed before it was taken");

  seg_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_req_valid && !seg_req_ready |=> seg_req_valid && $stable(
      seg_req_target
  ))
  else $error("segment lookup dropped or changed before it was taken");

  // one lookup of each kind in flight, and none without a handover
  one_seed_request :
  assert property (@(posedge clk) disable iff (!rst_n) ho_req_valid |-> ho_outstanding == 0)
  else $error("second seed request while one is outstanding");

  one_tcfg_request :
  assert property (@(posedge clk) disable iff (!rst_n) tcfg_req_valid |-> tcfg_outstanding == 0)
  else $error("second configuration request while one is outstanding");

  one_seg_request :
  assert property (@(posedge clk) disable iff (!rst_n) seg_req_valid |-> seg_outstanding == 0)
  else $error("second segment lookup while one is outstanding");

  lookups_in_handover :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ho_req_valid || tcfg_req_valid || seg_pop_valid) |-> busy)
  else $error("lookup or pop outside a handover");

  // a pop follows the answer of a lookup of the same target and never meets one
  pop_after_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_pop_valid |-> seg_outstanding == 0 && seg_pop_target == seg_target)
  else $error("segment pop with a lookup in flight or of another target");

  // the engine is never idle with a lookup in flight
  settled_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      ff_req_ready |-> ho_outstanding == 0 && tcfg_outstanding == 0 && seg_outstanding == 0 &&
      !seg_req_valid)
  else $error("engine ready with a lookup in flight");

  // The sums take three cycles to settle after their last step, and every
  // step is in before the engine goes idle
  settled_at_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_done |-> !phase_valid && !code_valid && !$past(
      phase_valid
  ) && !$past(
      code_valid
  ) && !$past(
      phase_valid, 2
  ) && !$past(
      code_valid, 2
  ))
  else $error("answer taken before the phase and code sums settled");

  drained_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !phase_valid && !code_valid)
  else $error("phase or code step after the pipelines were taken as empty");

endmodule

// Copies that split the load of a multiplier operand hold its value whenever
// their products are formed
module cpg_chan_ff_rate_chk (
    input clk,
    input rst_n,

    input        products_valid,
    input [31:0] kaid,
    input [31:0] kaid_copy1,
    input [31:0] kaid_copy2,
    input [31:0] kaid_copy3,
    input        steps_valid,
    input [12:0] steps,
    input [12:0] steps_copy
);

  kaid_copies_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      products_valid |-> kaid_copy1 == kaid && kaid_copy2 == kaid && kaid_copy3 == kaid)
  else $error("code rate product formed before the copies of K_aid settled");

  steps_copy_equal :
  assert property (@(posedge clk) disable iff (!rst_n) steps_valid |-> steps_copy == steps)
  else $error("step product formed from a stale copy of the count");

endmodule

module cpg_chan_ff_seg_chk (
    input        clk,
    input        rst_n,
    input        product,
    input [ 9:0] offset,
    input [ 9:0] offset_copy,
    input [10:0] rest,
    input [10:0] rest_copy
);

  count_copies_equal :
  assert property (@(posedge clk) disable iff (!rst_n)
      product |-> offset_copy == offset && rest_copy == rest)
  else $error("segment products formed from a stale copy of a sample count");

endmodule

bind cpg_chan_ff cpg_chan_ff_chk u_cpg_chan_ff_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ff_req_valid   (ff_req_valid),
    .ff_req_ready   (ff_req_ready),
    .ff_done_valid  (ff_done_valid),
    .ff_done_ok     (ff_done_ok),
    .ff_done_reason (ff_done_reason),
    .ff_done_state  (ff_done_state),
    .ho_req_valid   (ho_req_valid),
    .ho_req_ready   (ho_req_ready),
    .ho_req_result  (ho_req_result),
    .ho_req_peak    (ho_req_peak),
    .ho_rsp_valid   (ho_rsp_valid),
    .tcfg_req_valid (tcfg_req_valid),
    .tcfg_req_ready (tcfg_req_ready),
    .tcfg_req_target(tcfg_req_target),
    .tcfg_rsp_valid (tcfg_rsp_valid),
    .seg_req_valid  (seg_req_valid),
    .seg_req_ready  (seg_req_ready),
    .seg_req_target (seg_req_target),
    .seg_rsp_valid  (seg_rsp_valid),
    .seg_pop_valid  (seg_pop_valid),
    .seg_pop_target (seg_pop_target),
    .idle           (state_reg == ST_IDLE || state_reg == ST_FETCH || state_reg == ST_OFFSET),
    .answer_done    (answer_done),
    .phase_valid    (jump_valid),
    .code_valid     (rate_valid)
);

bind cpg_chan_ff_rate cpg_chan_ff_rate_chk u_cpg_chan_ff_rate_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .products_valid(valid_reg[1]),
    .kaid          (kaid),
    .kaid_copy1    (kaid_copy1_reg),
    .kaid_copy2    (kaid_copy2_reg),
    .kaid_copy3    (kaid_copy3_reg),
    .steps_valid   (valid_reg[5]),
    .steps         (steps6_reg),
    .steps_copy    (steps_copy6_reg)
);

bind cpg_chan_ff_seg cpg_chan_ff_seg_chk u_cpg_chan_ff_seg_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .product    (state_reg == ST_PRODUCT),
    .offset     (offset_reg),
    .offset_copy(offset_copy_reg),
    .rest       (rest_reg),
    .rest_copy  (rest_copy_reg)
);
