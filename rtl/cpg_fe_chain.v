// Mitigation chain of one band: blanker, two notch stages and requantizer.
//
// Every count enters the blanker with its flags and the caller's bits in the
// blanker's sideband. After the delay line the raw codes and the overload mark
// join them, and each stage takes its restart, switch and block start from the
// sideband of the count it is given, so a configuration or a restart reaches
// every stage with the count it belongs to. The block summary is gathered at
// the output and sent with the block's last count.
`include "cpg_fe_mit_defs.vh"

module cpg_fe_chain #(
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

    input                            cfg_blank_enable,
    input [      `CPG_MIT_PRE_W-1:0] cfg_pre,
    input [     `CPG_MIT_POST_W-1:0] cfg_post,
    input [`CPG_MIT_THRESHOLD_W-1:0] cfg_threshold,
    input [      `CPG_MIT_RUN_W-1:0] cfg_max_run,
    input [      `CPG_MIT_RUN_W-1:0] cfg_release,

    input [  `CPG_MIT_MODE_W-1:0] cfg_notch0_mode,
    input [     `CPG_MIT_K_W-1:0] cfg_notch0_k,
    input [     `CPG_MIT_M_W-1:0] cfg_notch0_m,
    input [    `CPG_MIT_ZP_W-1:0] cfg_notch0_zp_re,
    input [    `CPG_MIT_ZP_W-1:0] cfg_notch0_zp_im,
    input [`CPG_MIT_DETECT_W-1:0] cfg_notch0_detect_on,
    input [`CPG_MIT_DETECT_W-1:0] cfg_notch0_detect_off,

    input [  `CPG_MIT_MODE_W-1:0] cfg_notch1_mode,
    input [     `CPG_MIT_K_W-1:0] cfg_notch1_k,
    input [     `CPG_MIT_M_W-1:0] cfg_notch1_m,
    input [    `CPG_MIT_ZP_W-1:0] cfg_notch1_zp_re,
    input [    `CPG_MIT_ZP_W-1:0] cfg_notch1_zp_im,
    input [`CPG_MIT_DETECT_W-1:0] cfg_notch1_detect_on,
    input [`CPG_MIT_DETECT_W-1:0] cfg_notch1_detect_off,

    input                         cfg_req_auto,
    input [  `CPG_MIT_GAIN_W-1:0] cfg_req_gain,
    input [`CPG_MIT_TARGET_W-1:0] cfg_req_target,
    input [   `CPG_MIT_MIN_W-1:0] cfg_req_min,

    output                          out_valid,
    output                          out_present,
    output                          out_blanked,
    output [   `CPG_MIT_CODE_W-1:0] out_i,
    output [   `CPG_MIT_CODE_W-1:0] out_q,
    output [   `CPG_MIT_CODE_W-1:0] out_raw_i,
    output [   `CPG_MIT_CODE_W-1:0] out_raw_q,
    output [            SIDE_W-1:0] out_side,
    output                          out_summary_valid,
    output [`CPG_MIT_SUMMARY_W-1:0] out_summary,

    output pulse_event,
    output overload_event,
    output blanked_event,
    output window_open,
    output hold,

    output                       notch0_applied,
    output                       notch0_applied_change,
    output [   `CPG_MIT_Z_W-1:0] notch0_z_re,
    output [   `CPG_MIT_Z_W-1:0] notch0_z_im,
    output [`CPG_MIT_ZMAG_W-1:0] notch0_zmag,
    output                       notch0_refused_event,
    output [                2:0] notch0_sat_inc,

    output                       notch1_applied,
    output                       notch1_applied_change,
    output [   `CPG_MIT_Z_W-1:0] notch1_z_re,
    output [   `CPG_MIT_Z_W-1:0] notch1_z_im,
    output [`CPG_MIT_ZMAG_W-1:0] notch1_zmag,
    output                       notch1_refused_event,
    output [                2:0] notch1_sat_inc,

    output [   `CPG_MIT_GAIN_W-1:0] gain,
    output [`CPG_MIT_REQ_SAT_W-1:0] req_sat_inc
);

  localparam CW = `CPG_MIT_CODE_W;
  localparam XW = `CPG_MIT_X_W;
  localparam FRAC = `CPG_MIT_X_FRAC;
  localparam FLAGS_W = `CPG_MIT_SB_FLAGS_W;
  localparam BLANK_SIDE_W = FLAGS_W + SIDE_W;
  localparam STAGE_W = `CPG_MIT_SB_STAGE_W;
  localparam STAGE_SIDE_W = STAGE_W + SIDE_W;
  localparam APPLIED0 = `CPG_MIT_SB_APPLIED0;
  localparam APPLIED1 = `CPG_MIT_SB_APPLIED1;
  localparam SUM_W = `CPG_MIT_SUMMARY_W;

  // blanker
  wire [BLANK_SIDE_W-1:0] blank_in_side;
  wire                    blank_valid;
  wire                    blank_present;
  wire [          CW-1:0] blank_i;
  wire [          CW-1:0] blank_q;
  wire                    blank_blanked;
  wire                    blank_overload;
  wire [BLANK_SIDE_W-1:0] blank_side;

  // notch stages
  wire [STAGE_SIDE_W-1:0] notch0_in_side;
  wire [          XW-1:0] notch0_x_re;
  wire [          XW-1:0] notch0_x_im;
  wire                    notch0_valid;
  wire                    notch0_present;
  wire                    notch0_blanked;
  wire [          XW-1:0] notch0_y_re;
  wire [          XW-1:0] notch0_y_im;
  wire                    notch0_out_applied;
  wire [STAGE_SIDE_W-1:0] notch0_side;
  wire [STAGE_SIDE_W-1:0] notch1_in_side;
  wire                    notch1_valid;
  wire                    notch1_present;
  wire                    notch1_blanked;
  wire [          XW-1:0] notch1_y_re;
  wire [          XW-1:0] notch1_y_im;
  wire                    notch1_out_applied;
  wire [STAGE_SIDE_W-1:0] notch1_side;

  // requantizer
  wire [STAGE_SIDE_W-1:0] req_in_side;
  wire                    req_valid;
  wire                    req_present;
  wire                    req_blanked;
  wire [          CW-1:0] req_i;
  wire [          CW-1:0] req_q;
  wire [STAGE_SIDE_W-1:0] req_side;

  // output and block summary
  reg                     out_valid_reg;
  reg                     out_present_reg;
  reg                     out_blanked_reg;
  reg  [          CW-1:0] out_i_reg;
  reg  [          CW-1:0] out_q_reg;
  reg  [          CW-1:0] out_raw_i_reg;
  reg  [          CW-1:0] out_raw_q_reg;
  reg  [      SIDE_W-1:0] out_side_reg;
  reg                     summary_valid_reg;
  reg  [       SUM_W-1:0] summary_reg;
  reg  [       SUM_W-1:0] gathered_reg;
  reg  [       SUM_W-1:0] count_bits;
  wire [       SUM_W-1:0] block_bits;

  // The count's flags ride below the caller's bits
  assign blank_in_side = {in_side, in_block_end, in_block_start, in_switch, in_restart};

  cpg_fe_blank #(
      .SIDE_W(BLANK_SIDE_W)
  ) u_blank (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_present    (in_present),
      .in_i          (in_i),
      .in_q          (in_q),
      .in_restart    (in_restart),
      .in_switch     (in_switch),
      .in_side       (blank_in_side),
      .cfg_enable    (cfg_blank_enable),
      .cfg_pre       (cfg_pre),
      .cfg_post      (cfg_post),
      .cfg_threshold (cfg_threshold),
      .cfg_max_run   (cfg_max_run),
      .cfg_release   (cfg_release),
      .out_valid     (blank_valid),
      .out_present   (blank_present),
      .out_i         (blank_i),
      .out_q         (blank_q),
      .out_blanked   (blank_blanked),
      .out_overload  (blank_overload),
      .out_side      (blank_side),
      .pulse_event   (pulse_event),
      .overload_event(overload_event),
      .blanked_event (blanked_event),
      .window_open   (window_open),
      .hold          (hold)
  );

  // Raw codes and the overload mark join the flags; the applied bits are
  // filled in by the stage that knows them.
  assign notch0_in_side = {
    blank_side[BLANK_SIDE_W-1:FLAGS_W],
    2'b00,
    blank_overload,
    blank_q,
    blank_i,
    blank_side[FLAGS_W-1:0]
  };

  // level of the raw code, (2c + 1) * 2^8
  assign notch0_x_re = {{(XW - CW - 1 - FRAC) {blank_i[CW-1]}}, blank_i, 1'b1, {FRAC{1'b0}}};
  assign notch0_x_im = {{(XW - CW - 1 - FRAC) {blank_q[CW-1]}}, blank_q, 1'b1, {FRAC{1'b0}}};

  cpg_fe_notch #(
      .SIDE_W(STAGE_SIDE_W)
  ) u_notch0 (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (blank_valid),
      .in_present    (blank_present),
      .in_blanked    (blank_blanked),
      .in_x_re       (notch0_x_re),
      .in_x_im       (notch0_x_im),
      .in_restart    (notch0_in_side[`CPG_MIT_SB_RESTART]),
      .in_switch     (notch0_in_side[`CPG_MIT_SB_SWITCH]),
      .in_block_start(notch0_in_side[`CPG_MIT_SB_BLOCK_START]),
      .cfg_mode      (cfg_notch0_mode),
      .cfg_k         (cfg_notch0_k),
      .cfg_m         (cfg_notch0_m),
      .cfg_zp_re     (cfg_notch0_zp_re),
      .cfg_zp_im     (cfg_notch0_zp_im),
      .cfg_detect_on (cfg_notch0_detect_on),
      .cfg_detect_off(cfg_notch0_detect_off),
      .in_side       (notch0_in_side),
      .out_valid     (notch0_valid),
      .out_present   (notch0_present),
      .out_blanked   (notch0_blanked),
      .out_y_re      (notch0_y_re),
      .out_y_im      (notch0_y_im),
      .out_applied   (notch0_out_applied),
      .out_side      (notch0_side),
      .applied       (notch0_applied),
      .applied_change(notch0_applied_change),
      .z_re          (notch0_z_re),
      .z_im          (notch0_z_im),
      .zmag          (notch0_zmag),
      .refused_event (notch0_refused_event),
      .sat_inc       (notch0_sat_inc)
  );

  assign notch1_in_side = {
    notch0_side[STAGE_SIDE_W-1:APPLIED0+1], notch0_out_applied, notch0_side[APPLIED0-1:0]
  };

  cpg_fe_notch #(
      .SIDE_W(STAGE_SIDE_W)
  ) u_notch1 (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (notch0_valid),
      .in_present    (notch0_present),
      .in_blanked    (notch0_blanked),
      .in_x_re       (notch0_y_re),
      .in_x_im       (notch0_y_im),
      .in_restart    (notch1_in_side[`CPG_MIT_SB_RESTART]),
      .in_switch     (notch1_in_side[`CPG_MIT_SB_SWITCH]),
      .in_block_start(notch1_in_side[`CPG_MIT_SB_BLOCK_START]),
      .cfg_mode      (cfg_notch1_mode),
      .cfg_k         (cfg_notch1_k),
      .cfg_m         (cfg_notch1_m),
      .cfg_zp_re     (cfg_notch1_zp_re),
      .cfg_zp_im     (cfg_notch1_zp_im),
      .cfg_detect_on (cfg_notch1_detect_on),
      .cfg_detect_off(cfg_notch1_detect_off),
      .in_side       (notch1_in_side),
      .out_valid     (notch1_valid),
      .out_present   (notch1_present),
      .out_blanked   (notch1_blanked),
      .out_y_re      (notch1_y_re),
      .out_y_im      (notch1_y_im),
      .out_applied   (notch1_out_applied),
      .out_side      (notch1_side),
      .applied       (notch1_applied),
      .applied_change(notch1_applied_change),
      .z_re          (notch1_z_re),
      .z_im          (notch1_z_im),
      .zmag          (notch1_zmag),
      .refused_event (notch1_refused_event),
      .sat_inc       (notch1_sat_inc)
  );

  // Each stage overwrites the applied bit it was given as a placeholder
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_placeholders = notch0_side[APPLIED0] ^ notch1_side[APPLIED1];
  /* verilator lint_on UNUSEDSIGNAL */

  assign req_in_side = {
    notch1_side[STAGE_SIDE_W-1:APPLIED1+1], notch1_out_applied, notch1_side[APPLIED1-1:0]
  };

  cpg_fe_requant #(
      .SIDE_W(STAGE_SIDE_W)
  ) u_requant (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (notch1_valid),
      .in_present    (notch1_present),
      .in_blanked    (notch1_blanked),
      .in_y_re       (notch1_y_re),
      .in_y_im       (notch1_y_im),
      .in_restart    (req_in_side[`CPG_MIT_SB_RESTART]),
      .in_switch     (req_in_side[`CPG_MIT_SB_SWITCH]),
      .in_block_start(req_in_side[`CPG_MIT_SB_BLOCK_START]),
      .in_side       (req_in_side),
      .cfg_auto      (cfg_req_auto),
      .cfg_gain      (cfg_req_gain),
      .cfg_target    (cfg_req_target),
      .cfg_min       (cfg_req_min),
      .out_valid     (req_valid),
      .out_present   (req_present),
      .out_blanked   (req_blanked),
      .out_i         (req_i),
      .out_q         (req_q),
      .out_side      (req_side),
      .gain          (gain),
      .sat_inc       (req_sat_inc)
  );

  // block summary; a restart drops what the block gathered before it
  always @* begin
    count_bits                        = {SUM_W{1'b0}};
    count_bits[`CPG_MIT_SUM_BLANKED]  = req_present & req_blanked;
    count_bits[`CPG_MIT_SUM_NOTCH0]   = req_side[APPLIED0];
    count_bits[`CPG_MIT_SUM_NOTCH1]   = req_side[APPLIED1];
    count_bits[`CPG_MIT_SUM_OVERLOAD] = req_side[`CPG_MIT_SB_OVERLOAD];
  end

  assign block_bits = (req_side[`CPG_MIT_SB_RESTART] ? {SUM_W{1'b0}} : gathered_reg) | count_bits;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg     <= 1'b0;
      summary_valid_reg <= 1'b0;
      gathered_reg      <= {SUM_W{1'b0}};
    end else begin
      out_valid_reg     <= req_valid;
      summary_valid_reg <= req_valid & req_side[`CPG_MIT_SB_BLOCK_END];
      if (req_valid) begin
        gathered_reg <= req_side[`CPG_MIT_SB_BLOCK_END] ? {SUM_W{1'b0}} : block_bits;
      end
    end
  end

  always @(posedge clk) begin
    if (req_valid) begin
      out_present_reg <= req_present;
      out_blanked_reg <= req_blanked;
      out_i_reg       <= req_i;
      out_q_reg       <= req_q;
      out_raw_i_reg   <= req_side[`CPG_MIT_SB_RAW_I];
      out_raw_q_reg   <= req_side[`CPG_MIT_SB_RAW_Q];
      out_side_reg    <= req_side[STAGE_SIDE_W-1:STAGE_W];
      summary_reg     <= block_bits;
    end
  end

  assign out_valid         = out_valid_reg;
  assign out_present       = out_present_reg;
  assign out_blanked       = out_blanked_reg;
  assign out_i             = out_i_reg;
  assign out_q             = out_q_reg;
  assign out_raw_i         = out_raw_i_reg;
  assign out_raw_q         = out_raw_q_reg;
  assign out_side          = out_side_reg;
  assign out_summary_valid = summary_valid_reg;
  assign out_summary       = summary_reg;

endmodule
