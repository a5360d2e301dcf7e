// Assertions for cpg_fe_notch
`include "cpg_fe_mit_defs.vh"

module cpg_fe_notch_chk #(
    parameter SIDE_W = 1
) (
    input clk,
    input rst_n,

    input              in_valid,
    input              in_present,
    input              in_blanked,
    input              in_restart,
    input              in_switch,
    input              in_block_start,
    input [       1:0] cfg_mode,
    input [       3:0] cfg_k,
    input [       5:0] cfg_m,
    input [      15:0] cfg_zp_re,
    input [      15:0] cfg_zp_im,
    input [      15:0] cfg_detect_on,
    input [      15:0] cfg_detect_off,
    input [SIDE_W-1:0] in_side,

    input              out_valid,
    input              out_present,
    input              out_blanked,
    input              out_applied,
    input [SIDE_W-1:0] out_side,

    input        applied,
    input        applied_change,
    input [23:0] z_re,
    input [23:0] z_im,
    input [45:0] zmag,
    input        refused_event,
    input [ 2:0] sat_inc
);

  localparam LATENCY = `CPG_MIT_NOTCH_LATENCY;
  localparam STATE_LATENCY = `CPG_MIT_NOTCH_STATE_LATENCY;
  localparam PACE = `CPG_MIT_PACE;

  // Rules the chain keeps: present samples paced, configurations far apart and in range
  int since_present;
  int since_switch;

  longint zp_re_wide;
  longint zp_im_wide;

  assign zp_re_wide = 64'($signed(cfg_zp_re));
  assign zp_im_wide = 64'($signed(cfg_zp_im));

  always @(posedge clk) begin
    if (!rst_n) begin
      since_present <= PACE;
      since_switch  <= LATENCY;
    end else begin
      if (in_valid && in_present) since_present <= 1;
      else if (since_present < PACE) since_present <= since_present + 1;
      if (in_valid && in_switch) since_switch <= 1;
      else if (since_switch < LATENCY) since_switch <= since_switch + 1;
    end
  end

  input_paced :
  assume property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_present |-> since_present >= PACE)
  else $error("present sample %0d cycles after the previous one", since_present);

  switches_apart :
  assume property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_switch |-> since_switch >= LATENCY)
  else $error("configuration put in force %0d cycles after the previous one", since_switch);

  logic configuration_valid;

  assign configuration_valid = (cfg_mode != `CPG_MIT_MODE_REFUSED) &&
      (cfg_k >= `CPG_MIT_K_MIN) && (cfg_k <= `CPG_MIT_K_MAX) &&
      (cfg_m >= `CPG_MIT_M_MIN) && (cfg_m <= `CPG_MIT_M_MAX) &&
      (zp_re_wide * zp_re_wide + zp_im_wide * zp_im_wide <= 64'sh1000_0000) &&
      (cfg_detect_off < cfg_detect_on);

  configuration_in_range :
  assume property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_switch |-> configuration_valid)
  else $error("configuration out of range: mode %0d K %0d M %0d", cfg_mode, cfg_k, cfg_m);

  // Each count leaves exactly LATENCY cycles after it entered, with its flags and sideband
  logic [LATENCY-1:0] valid_line;
  logic [LATENCY-1:0] present_line;
  logic [LATENCY-1:0] blanked_line;
  logic [LATENCY-1:0] event_line;
  logic [SIDE_W-1:0] side_line[LATENCY];

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_line <= '0;
    end else begin
      valid_line <= {valid_line[LATENCY-2:0], in_valid};
    end
    present_line <= {present_line[LATENCY-2:0], in_present};
    blanked_line <= {blanked_line[LATENCY-2:0], in_present && in_blanked};
    event_line <= {
      event_line[LATENCY-2:0], in_valid && (in_block_start || in_restart || in_switch)
    };
    side_line[0] <= in_side;
    for (int stage = 1; stage < LATENCY; stage++) side_line[stage] <= side_line[stage-1];
  end

  out_at_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == valid_line[LATENCY-1])
  else
    $error(
        "out_valid %0d, but the count %0d cycles ago had in_valid %0d",
        out_valid,
        LATENCY,
        valid_line[LATENCY-1]
    );

  out_keeps_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_present == present_line[LATENCY-1] && out_blanked == blanked_line[LATENCY-1]
      && out_side == side_line[LATENCY-1])
  else $error("a count left with other flags or sideband than it came in with");

  counts_with_samples :
  assert property (@(posedge clk) disable iff (!rst_n)
      refused_event || sat_inc != 0 |-> out_valid && out_present)
  else $error("refused update or saturation counted without a present sample");

  // The applied state changes only at a block start, a restart or a new configuration
  logic out_applied_last;
  logic out_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_seen <= 1'b0;
    end else if (out_valid) begin
      out_seen         <= 1'b1;
      out_applied_last <= out_applied;
    end
  end

  out_applied_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_seen && out_applied != out_applied_last |-> event_line[LATENCY-1])
  else $error("out_applied changed inside a block");

  applied_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      applied_change |-> event_line[STATE_LATENCY-1])
  else $error("applied changed inside a block");

  applied_change_marks_change :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 applied_change == (applied != $past(
      applied
  )))
  else $error("applied_change does not follow the applied level");

  // The zero in use stays within the unit circle and its magnitude matches it
  zero_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) zmag <= `CPG_MIT_ZMAG_ONE)
  else $error("|z|^2 %0d above 2^44", zmag);

  longint z_re_wide;
  longint z_im_wide;
  longint zmag_wide;

  assign z_re_wide = 64'($signed(z_re));
  assign z_im_wide = 64'($signed(z_im));
  assign zmag_wide = {18'd0, zmag};

  zmag_of_z :
  assert property (@(posedge clk) disable iff (!rst_n)
      zmag_wide == z_re_wide * z_re_wide + z_im_wide * z_im_wide)
  else $error("zmag %0d is not |z|^2 of z (%0d, %0d)", zmag, $signed(z_re), $signed(z_im));

  // OFF holds z at zero and the stage removed, FIXED holds the programmed zero applied
  logic [1:0] mode_line[STATE_LATENCY];
  logic [15:0] zp_re_line[STATE_LATENCY];
  logic [15:0] zp_im_line[STATE_LATENCY];
  logic [1:0] mode_in_force;
  logic [15:0] zp_re_in_force;
  logic [15:0] zp_im_in_force;
  logic [STATE_LATENCY-1:0] switch_line;

  always @(posedge clk) begin
    if (!rst_n) begin
      switch_line    <= '0;
      mode_in_force  <= `CPG_MIT_MODE_OFF;
      zp_re_in_force <= '0;
      zp_im_in_force <= '0;
    end else begin
      switch_line <= {switch_line[STATE_LATENCY-2:0], in_valid && in_switch};
      // taken in the cycle the stage commits the switch, so both show together
      if (switch_line[STATE_LATENCY-2]) begin
        mode_in_force  <= mode_line[STATE_LATENCY-2];
        zp_re_in_force <= zp_re_line[STATE_LATENCY-2];
        zp_im_in_force <= zp_im_line[STATE_LATENCY-2];
      end
    end
    mode_line[0]  <= cfg_mode;
    zp_re_line[0] <= cfg_zp_re;
    zp_im_line[0] <= cfg_zp_im;
    for (int stage = 1; stage < STATE_LATENCY; stage++) begin
      mode_line[stage]  <= mode_line[stage-1];
      zp_re_line[stage] <= zp_re_line[stage-1];
      zp_im_line[stage] <= zp_im_line[stage-1];
    end
  end

  off_holds_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      mode_in_force == `CPG_MIT_MODE_OFF |-> z_re == 0 && z_im == 0 && zmag == 0 && !applied)
  else $error("stage OFF with z (%0d, %0d) or applied", $signed(z_re), $signed(z_im));

  fixed_holds_zp :
  assert property (@(posedge clk) disable iff (!rst_n)
      mode_in_force == `CPG_MIT_MODE_FIXED |-> applied
      && z_re == {zp_re_in_force, 8'd0} && z_im == {zp_im_in_force, 8'd0})
  else $error("stage FIXED with z (%0d, %0d) or not applied", $signed(z_re), $signed(z_im));

endmodule

bind cpg_fe_notch cpg_fe_notch_chk #(
    .SIDE_W(SIDE_W)
) u_cpg_fe_notch_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_valid),
    .in_present    (in_present),
    .in_blanked    (in_blanked),
    .in_restart    (in_restart),
    .in_switch     (in_switch),
    .in_block_start(in_block_start),
    .cfg_mode      (cfg_mode),
    .cfg_k         (cfg_k),
    .cfg_m         (cfg_m),
    .cfg_zp_re     (cfg_zp_re),
    .cfg_zp_im     (cfg_zp_im),
    .cfg_detect_on (cfg_detect_on),
    .cfg_detect_off(cfg_detect_off),
    .in_side       (in_side),
    .out_valid     (out_valid),
    .out_present   (out_present),
    .out_blanked   (out_blanked),
    .out_applied   (out_applied),
    .out_side      (out_side),
    .applied       (applied),
    .applied_change(applied_change),
    .z_re          (z_re),
    .z_im          (z_im),
    .zmag          (zmag),
    .refused_event (refused_event),
    .sat_inc       (sat_inc)
);
