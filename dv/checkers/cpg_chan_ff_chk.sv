// Assertions for the handover engine
`include "cpg_defs.vh"

module cpg_chan_ff_chk (
    input clk,
    input rst_n,

    input                     ff_req_valid,
    input                     ff_req_ready,
    input                     ff_done_valid,
    input                     ff_done_ok,
    input [              3:0] ff_done_reason,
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
    input [`CPG_TARGET_W-1:0] seg_pop_target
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
      ho_req_valid && !ho_req_ready |=> ho_req_valid && $stable(ho_req_result) &&
      $stable(ho_req_peak))
  else $error("seed request dropped or changed before it was taken");

  tcfg_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tcfg_req_valid && !tcfg_req_ready |=> tcfg_req_valid && $stable(tcfg_req_target))
  else $error("configuration request dropped or changed before it was taken");

  seg_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_req_valid && !seg_req_ready |=> seg_req_valid && $stable(seg_req_target))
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
    .seg_pop_target (seg_pop_target)
);
