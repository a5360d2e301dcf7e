// Assertions for cpg_fe_blank
`include "cpg_fe_mit_defs.vh"

module cpg_fe_blank_chk #(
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
    input [         SIDE_W-1:0] in_side,
    input                       cfg_enable,

    input                       out_valid,
    input                       out_present,
    input [`CPG_MIT_CODE_W-1:0] out_i,
    input [`CPG_MIT_CODE_W-1:0] out_q,
    input                       out_blanked,
    input                       out_overload,
    input [         SIDE_W-1:0] out_side,

    input pulse_event,
    input overload_event,
    input blanked_event,
    input window_open,
    input hold
);

  localparam DEPTH = `CPG_MIT_DELAY;
  localparam LATENCY = `CPG_MIT_BLANK_LATENCY;

  // Our own copy of the delay line, with the enable each count entered under
  typedef struct packed {
    logic                       present;
    logic [`CPG_MIT_CODE_W-1:0] i;
    logic [`CPG_MIT_CODE_W-1:0] q;
    logic [SIDE_W-1:0]          side;
    logic                       enable;
  } entry_t;

  // What each count that entered LATENCY cycles ago should show
  typedef struct packed {
    logic   counted;
    logic   leaves;
    logic   present;
    logic   quiet;
    logic   enable;
    entry_t leaving;
  } step_t;

  entry_t line    [  DEPTH];
  integer entered;
  step_t  pipe    [LATENCY];
  step_t  step_in;
  step_t  due;

  always_comb begin
    step_in         = '0;
    step_in.counted = in_valid;
    step_in.leaves  = in_valid && entered >= DEPTH;
    step_in.present = in_present;
    step_in.quiet   = !in_present && !in_restart && !in_switch;
    step_in.enable  = cfg_enable;
    step_in.leaving = line[DEPTH-1];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      entered <= 0;
      for (int index = 0; index < LATENCY; index++) pipe[index] <= '0;
    end else begin
      pipe[0] <= step_in;
      for (int index = 1; index < LATENCY; index++) pipe[index] <= pipe[index-1];
      if (in_valid) begin
        if (entered < DEPTH) entered <= entered + 1;
        line[0] <= {in_present, in_i, in_q, in_side, cfg_enable};
        for (int index = 1; index < DEPTH; index++) line[index] <= line[index-1];
      end
    end
  end

  assign due = pipe[LATENCY-1];

  // Output timing and contents of the line
  out_after_full_line :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == due.leaves)
  else
    $error("out_valid %0d where a leaving count was %0sdue", out_valid, due.leaves ? "" : "not ");

  out_matches_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_present == due.leaving.present && out_side == due.leaving.side
          && out_i == due.leaving.i && out_q == due.leaving.q)
  else $error("leaving entry differs from the count %0d entries older", DEPTH);

  blanked_is_present :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_blanked |-> out_present)
  else $error("missing count leaves blanked");

  overload_is_present :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_overload |-> out_present)
  else $error("missing count carries the overload mark");

  no_blank_while_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !due.leaving.enable |-> !out_blanked)
  else $error("count entered with the blanker disabled leaves blanked");

  blanked_event_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      blanked_event == (out_valid && out_present && out_blanked))
  else $error("blanked_event disagrees with the leaving entry");

  // Events belong to a present count of an enabled blanker
  events_with_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      pulse_event || overload_event |-> due.counted && due.present && due.enable)
  else $error("event without a present count of an enabled blanker");

  one_event :
  assert property (@(posedge clk) disable iff (!rst_n) !(pulse_event && overload_event))
  else $error("window opened and closed by force at one count");

  // Window state
  open_or_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !(window_open && hold))
  else $error("window open and in hold at once");

  pulse_opens :
  assert property (@(posedge clk) disable iff (!rst_n) pulse_event |-> window_open)
  else $error("pulse_event without an open window");

  overload_from_open :
  assert property (@(posedge clk) disable iff (!rst_n) overload_event |-> $past(
      window_open
  ) && hold)
  else $error("overload_event from a window that was not open");

  closed_while_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      due.counted && !due.enable |-> !window_open && !hold)
  else $error("window state kept while the blanker is disabled");

  missing_keeps_state :
  assert property (@(posedge clk) disable iff (!rst_n) due.counted && due.quiet |-> $stable(
      window_open
  ) && $stable(
      hold
  ))
  else $error("missing count changed the window state");

endmodule

bind cpg_fe_blank cpg_fe_blank_chk #(
    .SIDE_W(SIDE_W)
) u_cpg_fe_blank_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_valid),
    .in_present    (in_present),
    .in_i          (in_i),
    .in_q          (in_q),
    .in_restart    (in_restart),
    .in_switch     (in_switch),
    .in_side       (in_side),
    .cfg_enable    (cfg_enable),
    .out_valid     (out_valid),
    .out_present   (out_present),
    .out_i         (out_i),
    .out_q         (out_q),
    .out_blanked   (out_blanked),
    .out_overload  (out_overload),
    .out_side      (out_side),
    .pulse_event   (pulse_event),
    .overload_event(overload_event),
    .blanked_event (blanked_event),
    .window_open   (window_open),
    .hold          (hold)
);
