// Adaptive notch stage of one band.
//
// Every count runs down one pipeline of fixed length, and in cycle 5 we commit
// its whole effect on the state (restart, new configuration, applied decision,
// the new d and the swap z = zn) in count order. A present sample forms p, y
// and d' on the shared multiplier before that and its update of zn after it,
// and the update is dropped if a later count has loaded zn in the meantime.
// The sample reads d and z in cycle 1, so it applies the loads and d changes
// of the counts still ahead of it in the pipeline on its own.
`include "cpg_fe_mit_defs.vh"

module cpg_fe_notch #(
    parameter SIDE_W = 1
) (
    input clk,
    input rst_n,

    input                         in_valid,
    input                         in_present,
    input                         in_blanked,
    input [     `CPG_MIT_X_W-1:0] in_x_re,
    input [     `CPG_MIT_X_W-1:0] in_x_im,
    input                         in_restart,
    input                         in_switch,
    input                         in_block_start,
    input [  `CPG_MIT_MODE_W-1:0] cfg_mode,
    input [     `CPG_MIT_K_W-1:0] cfg_k,
    input [     `CPG_MIT_M_W-1:0] cfg_m,
    input [    `CPG_MIT_ZP_W-1:0] cfg_zp_re,
    input [    `CPG_MIT_ZP_W-1:0] cfg_zp_im,
    input [`CPG_MIT_DETECT_W-1:0] cfg_detect_on,
    input [`CPG_MIT_DETECT_W-1:0] cfg_detect_off,
    input [           SIDE_W-1:0] in_side,

    output                    out_valid,
    output                    out_present,
    output                    out_blanked,
    output [`CPG_MIT_X_W-1:0] out_y_re,
    output [`CPG_MIT_X_W-1:0] out_y_im,
    output                    out_applied,
    output [      SIDE_W-1:0] out_side,

    output                            applied,
    output                            applied_change,
    output [        `CPG_MIT_Z_W-1:0] z_re,
    output [        `CPG_MIT_Z_W-1:0] z_im,
    output [     `CPG_MIT_ZMAG_W-1:0] zmag,
    output                            refused_event,
    output [`CPG_MIT_NOTCH_SAT_W-1:0] sat_inc
);

  localparam XW = `CPG_MIT_X_W;
  localparam DW = `CPG_MIT_D_W;
  localparam ZW = `CPG_MIT_Z_W;
  localparam PW = `CPG_MIT_P_W;
  localparam ZPW = `CPG_MIT_ZP_W;
  localparam MW = `CPG_MIT_ZMAG_W;
  localparam SUMW = `CPG_MIT_NOTCH_SUM_W;
  localparam CW = `CPG_MIT_NOTCH_ZC_W;
  localparam QW = `CPG_MIT_NOTCH_SQUARE_W;
  localparam NW = `CPG_MIT_NOTCH_SAT_W;
  localparam KW = `CPG_MIT_K_W;
  localparam AW = `CPG_MIT_NOTCH_SHIFT_W;
  localparam MODEW = `CPG_MIT_MODE_W;
  localparam DETW = `CPG_MIT_DETECT_W;
  localparam FRAC = `CPG_MIT_Z_FRAC;

  // d with room for the largest change of K
  localparam WIDE = DW + 7;

  // pipeline stages: operands read in 1, state committed in COMMIT, zn accepted in ACCEPT
  localparam LAST = `CPG_MIT_NOTCH_LATENCY;
  localparam COMMIT = `CPG_MIT_NOTCH_STATE_LATENCY - 1;
  localparam ACCEPT = LAST - 1;
  localparam ROUND = COMMIT - 1;
  localparam SUMMED = COMMIT + 3;
  localparam SQUARED = SUMMED + 1;

  localparam [MODEW-1:0] OFF = `CPG_MIT_MODE_OFF;
  localparam [MODEW-1:0] ADAPT = `CPG_MIT_MODE_ADAPT;
  localparam [MODEW-1:0] FIXED = `CPG_MIT_MODE_FIXED;

  localparam [31:0] RESET_CTRL = `CPG_MIT_RESET_NOTCH_CTRL;
  localparam [31:0] RESET_DETECT = `CPG_MIT_RESET_DETECT;
  localparam [MW-1:0] ZMAG_ONE = `CPG_MIT_ZMAG_ONE;
  localparam ZP_MAG_SHIFT = 2 * `CPG_MIT_ZP_SHIFT;
  localparam [`CPG_MIT_M_W-1:0] M_OFFSET = `CPG_MIT_NOTCH_M_OFFSET;

  // saturation to 24 bits, with the clamp flag on top
  function [DW:0] clamp_d;
    input [WIDE-1:0] value;
    begin
      if (value[WIDE-1:DW-1] == {(WIDE - DW + 1) {value[WIDE-1]}}) begin
        clamp_d = {1'b0, value[DW-1:0]};
      end else begin
        clamp_d = {1'b1, value[WIDE-1], {(DW - 1) {!value[WIDE-1]}}};
      end
    end
  endfunction

  // saturation to 16 bits, with the clamp flag on top
  function [XW:0] clamp_x;
    input [PW:0] value;
    begin
      if (value[PW:XW-1] == {(PW - XW + 2) {value[PW]}}) begin
        clamp_x = {1'b0, value[XW-1:0]};
      end else begin
        clamp_x = {1'b1, value[PW], {(XW - 1) {!value[PW]}}};
      end
    end
  endfunction

  // d scaled by 2^amount for a change of K: saturated up, rounded down
  function [DW:0] scale_d;
    input [DW-1:0] value;
    input [AW-1:0] amount;
    reg [WIDE-1:0] wide;
    reg [DW:0] half;
    reg [AW-1:0] down;
    begin
      if (!amount[AW-1]) begin
        wide = {{(WIDE - DW) {value[DW-1]}}, value} << amount;
        scale_d = clamp_d(wide);
      end else begin
        down = -amount;
        half = {{DW{1'b0}}, 1'b1} << (down - 1'b1);
        wide = $signed({{(WIDE - DW) {value[DW-1]}}, value} + {{(WIDE - DW - 1) {1'b0}}, half}) >>>
            down;
        scale_d = {1'b0, wide[DW-1:0]};
      end
    end
  endfunction

  function [NW-1:0] count_two;
    input first;
    input second;
    begin
      count_two = {{(NW - 1) {1'b0}}, first} + {{(NW - 1) {1'b0}}, second};
    end
  endfunction

  integer                    stage;

  // configuration taken at entry, and the one in force at the commit
  reg     [       MODEW-1:0] entry_mode_reg;
  reg     [          KW-1:0] entry_k_reg;
  reg     [`CPG_MIT_M_W-1:0] entry_m_reg;
  reg     [         ZPW-1:0] entry_zp_re_reg;
  reg     [         ZPW-1:0] entry_zp_im_reg;
  reg     [        DETW-1:0] entry_detect_on_reg;
  reg     [        DETW-1:0] entry_detect_off_reg;
  reg     [          AW-1:0] k_change_reg;
  reg     [       MODEW-1:0] force_mode_reg;
  reg     [         ZPW-1:0] force_zp_re_reg;
  reg     [         ZPW-1:0] force_zp_im_reg;
  reg     [          MW-1:0] force_zp_mag_reg;
  reg     [        DETW-1:0] force_detect_on_reg;
  reg     [        DETW-1:0] force_detect_off_reg;

  // |zp|^2 of the entry copy
  reg     [       2*ZPW-1:0] zp_re_square_reg;
  reg     [       2*ZPW-1:0] zp_im_square_reg;
  reg     [          MW-1:0] zp_mag_reg;

  // state
  reg     [          DW-1:0] d_re_reg;
  reg     [          DW-1:0] d_im_reg;
  reg     [          ZW-1:0] z_re_reg;
  reg     [          ZW-1:0] z_im_reg;
  reg     [          MW-1:0] zmag_reg;
  reg     [          ZW-1:0] zn_re_reg;
  reg     [          ZW-1:0] zn_im_reg;
  reg     [          MW-1:0] znmag_reg;
  reg                        applied_reg;
  reg                        applied_change_reg;
  reg                        zn_loaded_reg;

  // latest load of z at entry, for samples that read z before it commits
  reg     [          ZW-1:0] entry_z_re_reg;
  reg     [          ZW-1:0] entry_z_im_reg;

  // count pipeline
  reg     [          LAST:1] valid_pipe;
  reg     [          LAST:1] present_pipe;
  reg     [          LAST:1] blanked_pipe;
  reg     [        COMMIT:1] restart_pipe;
  reg     [        COMMIT:1] switch_pipe;
  reg     [        COMMIT:1] block_pipe;
  reg     [        COMMIT:1] load_pipe;
  reg     [        COMMIT:1] load_new_pipe;
  reg     [        COMMIT:1] clear_pipe;
  reg     [        COMMIT:1] scale_pipe;
  reg     [       MODEW-1:0] mode_pipe            [     1:COMMIT];
  reg     [          XW-1:0] re_pipe              [       1:LAST];
  reg     [          XW-1:0] im_pipe              [       1:LAST];
  reg     [      SIDE_W-1:0] side_pipe            [       1:LAST];
  reg     [   LAST:COMMIT+1] applied_pipe;
  reg     [ ACCEPT:COMMIT+1] update_pipe;
  reg     [          NW-1:0] sat_pipe             [COMMIT+1:LAST];
  reg                        refused_reg;

  // present sample
  reg     [          KW-1:0] sample_k_reg;
  reg     [`CPG_MIT_M_W-1:0] sample_m_reg;
  reg     [             1:0] sample_sat_reg;
  reg     [          DW-1:0] t_re_reg;
  reg     [          DW-1:0] t_im_reg;
  reg     [`CPG_MIT_M_W-1:0] step_shift_reg;
  reg     [          ZW-1:0] zn_used_re_reg;
  reg     [          ZW-1:0] zn_used_im_reg;
  reg     [          CW-1:0] zc_re_reg;
  reg     [          CW-1:0] zc_im_reg;
  reg     [          ZW-1:0] candidate_re_reg;
  reg     [          ZW-1:0] candidate_im_reg;
  reg                        candidate_near_reg;
  reg     [          QW-1:0] square_re_reg;
  reg     [          QW-1:0] square_im_reg;

  // entry
  wire                       switch_load;
  wire                       switch_clear;
  wire                       entry_load;
  wire    [       MODEW-1:0] entry_mode;

  assign entry_mode = in_switch ? cfg_mode : entry_mode_reg;
  assign switch_load = in_switch & ((cfg_mode != ADAPT) | (entry_mode_reg != ADAPT));
  assign switch_clear = in_switch & ((cfg_mode == OFF) | ((cfg_mode == ADAPT) &
      (entry_mode_reg != ADAPT)) | ((cfg_mode == FIXED) & (entry_mode_reg == OFF)));
  assign entry_load = in_restart | switch_load;

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_mode_reg       <= RESET_CTRL[`CPG_MIT_F_MODE];
      entry_k_reg          <= RESET_CTRL[`CPG_MIT_F_K];
      entry_m_reg          <= RESET_CTRL[`CPG_MIT_F_M];
      entry_zp_re_reg      <= {ZPW{1'b0}};
      entry_zp_im_reg      <= {ZPW{1'b0}};
      entry_detect_on_reg  <= RESET_DETECT[`CPG_MIT_F_DETECT_ON];
      entry_detect_off_reg <= RESET_DETECT[`CPG_MIT_F_DETECT_OFF];
      k_change_reg         <= {AW{1'b0}};
    end else if (in_valid & in_switch) begin
      entry_mode_reg       <= cfg_mode;
      entry_k_reg          <= cfg_k;
      entry_m_reg          <= cfg_m;
      entry_zp_re_reg      <= cfg_zp_re;
      entry_zp_im_reg      <= cfg_zp_im;
      entry_detect_on_reg  <= cfg_detect_on;
      entry_detect_off_reg <= cfg_detect_off;
      k_change_reg         <= cfg_k - entry_k_reg;
    end
  end

  always @(posedge clk) begin
    if (in_valid & entry_load) begin
      if (switch_load) begin
        entry_z_re_reg <= (cfg_mode == OFF) ? {ZW{1'b0}} : {cfg_zp_re, {`CPG_MIT_ZP_SHIFT{1'b0}}};
        entry_z_im_reg <= (cfg_mode == OFF) ? {ZW{1'b0}} : {cfg_zp_im, {`CPG_MIT_ZP_SHIFT{1'b0}}};
      end else begin
        entry_z_re_reg <= (entry_mode_reg == OFF) ? {ZW{1'b0}} :
            {entry_zp_re_reg, {`CPG_MIT_ZP_SHIFT{1'b0}}};
        entry_z_im_reg <= (entry_mode_reg == OFF) ? {ZW{1'b0}} :
            {entry_zp_im_reg, {`CPG_MIT_ZP_SHIFT{1'b0}}};
      end
    end
  end

  wire [2*ZPW:0] zp_mag_sum = {1'b0, zp_re_square_reg} + {1'b0, zp_im_square_reg};

  always @(posedge clk) begin
    zp_re_square_reg <= $signed(entry_zp_re_reg) * $signed(entry_zp_re_reg);
    zp_im_square_reg <= $signed(entry_zp_im_reg) * $signed(entry_zp_im_reg);
    zp_mag_reg <= {zp_mag_sum[MW-ZP_MAG_SHIFT-1:0], {ZP_MAG_SHIFT{1'b0}}};
  end

  // count pipeline
  wire commit = valid_pipe[COMMIT];
  wire stepping;
  wire update_next;
  wire applied_next;
  wire [NW-1:0] commit_sat;
  wire [XW-1:0] commit_re;
  wire [XW-1:0] commit_im;
  wire refused_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe  <= {LAST{1'b0}};
      update_pipe <= {(ACCEPT - COMMIT) {1'b0}};
      refused_reg <= 1'b0;
      for (stage = COMMIT + 1; stage <= LAST; stage = stage + 1) begin
        sat_pipe[stage] <= {NW{1'b0}};
      end
    end else begin
      valid_pipe <= {valid_pipe[LAST-1:1], in_valid};
      update_pipe <= {update_pipe[ACCEPT-1:COMMIT+1], commit & update_next};
      refused_reg <= refused_next;
      sat_pipe[COMMIT+1] <= commit ? commit_sat : {NW{1'b0}};
      for (stage = COMMIT + 2; stage <= LAST; stage = stage + 1) begin
        sat_pipe[stage] <= sat_pipe[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    present_pipe <= {present_pipe[LAST-1:1], in_present};
    blanked_pipe <= {blanked_pipe[LAST-1:1], in_present & in_blanked};
    restart_pipe <= {restart_pipe[COMMIT-1:1], in_restart};
    switch_pipe <= {switch_pipe[COMMIT-1:1], in_switch};
    block_pipe <= {block_pipe[COMMIT-1:1], in_block_start};
    load_pipe <= {load_pipe[COMMIT-1:1], entry_load};
    load_new_pipe <= {load_new_pipe[COMMIT-1:1], switch_load};
    clear_pipe <= {clear_pipe[COMMIT-1:1], in_restart | switch_clear};
    scale_pipe <= {scale_pipe[COMMIT-1:1], in_switch & !switch_clear & !in_restart};
    applied_pipe <= {applied_pipe[LAST-1:COMMIT+1], applied_next};
    mode_pipe[1] <= entry_mode;
    re_pipe[1] <= in_x_re;
    im_pipe[1] <= in_x_im;
    side_pipe[1] <= in_side;
    for (stage = 2; stage <= COMMIT; stage = stage + 1) begin
      mode_pipe[stage] <= mode_pipe[stage-1];
    end
    for (stage = 2; stage <= LAST; stage = stage + 1) begin
      side_pipe[stage] <= side_pipe[stage-1];
      if (stage != COMMIT + 1) begin
        re_pipe[stage] <= re_pipe[stage-1];
        im_pipe[stage] <= im_pipe[stage-1];
      end
    end
    re_pipe[COMMIT+1] <= commit_re;
    im_pipe[COMMIT+1] <= commit_im;
  end

  // cycle 1: operands of z d, with the loads and d changes still ahead applied
  wire prepare = valid_pipe[1] & present_pipe[1] & (mode_pipe[1] != OFF);
  wire [COMMIT:2] ahead = valid_pipe[COMMIT:2];
  wire d_cleared = clear_pipe[1] | (|(ahead & clear_pipe[COMMIT:2]));
  wire d_scaled = scale_pipe[1] | (|(ahead & scale_pipe[COMMIT:2]));
  wire z_loaded = load_pipe[1] | (|(ahead & load_pipe[COMMIT:2]));
  wire [DW:0] scaled_re = scale_d(d_re_reg, k_change_reg);
  wire [DW:0] scaled_im = scale_d(d_im_reg, k_change_reg);
  wire [DW-1:0] d_before_re = d_cleared ? {DW{1'b0}} : d_scaled ? scaled_re[DW-1:0] : d_re_reg;
  wire [DW-1:0] d_before_im = d_cleared ? {DW{1'b0}} : d_scaled ? scaled_im[DW-1:0] : d_im_reg;
  wire [ZW-1:0] z_before_re = z_loaded ? entry_z_re_reg : z_re_reg;
  wire [ZW-1:0] z_before_im = z_loaded ? entry_z_im_reg : z_im_reg;

  // cycle 5: y goes back into the multiplier for e = y conj(d)
  wire [SUMW-1:0] product_re;
  wire [SUMW-1:0] product_im;
  wire [SUMW-1:0] e_round;
  wire [SUMW-1:0] p_round = {{(SUMW - 1) {1'b0}}, 1'b1} << (FRAC - 1);
  wire [`CPG_MIT_M_W-1:0] e_shift = sample_m_reg - M_OFFSET;
  wire [XW:0] y_re;
  wire [XW:0] y_im;

  assign e_round = (e_shift == 0) ? {SUMW{1'b0}} : {{(SUMW - 1) {1'b0}}, 1'b1} << (e_shift - 1'b1);

  cpg_fe_notch_mult u_mult (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (prepare | (commit & update_next)),
      .in_conjugate(!prepare),
      .in_a_re     (prepare ? z_before_re : {{(DW - XW) {y_re[XW-1]}}, y_re[XW-1:0]}),
      .in_a_im     (prepare ? z_before_im : {{(DW - XW) {y_im[XW-1]}}, y_im[XW-1:0]}),
      .in_b_re     (d_before_re),
      .in_b_im     (d_before_im),
      .in_round    (prepare ? p_round : e_round),
      .out_re      (product_re),
      .out_im      (product_im)
  );

  always @(posedge clk) begin
    if (prepare) begin
      sample_k_reg   <= entry_k_reg;
      sample_m_reg   <= entry_m_reg;
      sample_sat_reg <= (scale_pipe[1] & !d_cleared) ? {scaled_re[DW], scaled_im[DW]} : 2'b00;
    end
  end

  // cycle 4: p = rnd(z d, 22) and t = rnd(p, K)
  wire [PW-1:0] p_re = product_re[FRAC+PW-1:FRAC];
  wire [PW-1:0] p_im = product_im[FRAC+PW-1:FRAC];
  wire [  PW:0] t_round = (sample_k_reg == 0) ? {(PW + 1) {1'b0}} :
      {{PW{1'b0}}, 1'b1} << (sample_k_reg - 1'b1);
  wire [PW:0] t_re_sum = {p_re[PW-1], p_re} + t_round;
  wire [PW:0] t_im_sum = {p_im[PW-1], p_im} + t_round;
  wire [PW:0] t_re = $signed(t_re_sum) >>> sample_k_reg;
  wire [PW:0] t_im = $signed(t_im_sum) >>> sample_k_reg;

  always @(posedge clk) begin
    if (valid_pipe[ROUND] & present_pipe[ROUND]) begin
      t_re_reg <= t_re[DW-1:0];
      t_im_reg <= t_im[DW-1:0];
    end
  end

  // cycle 5: commit, in count order
  wire [MODEW-1:0] mode = mode_pipe[COMMIT];
  wire restart = restart_pipe[COMMIT];
  wire switch = switch_pipe[COMMIT];
  wire load = load_pipe[COMMIT];
  wire blanked = blanked_pipe[COMMIT];
  wire [XW-1:0] x_re = re_pipe[COMMIT];
  wire [XW-1:0] x_im = im_pipe[COMMIT];
  wire load_zero = load_new_pipe[COMMIT] ? (mode == OFF) : (force_mode_reg == OFF);
  wire [ZPW-1:0] load_zp_re = load_new_pipe[COMMIT] ? entry_zp_re_reg : force_zp_re_reg;
  wire [ZPW-1:0] load_zp_im = load_new_pipe[COMMIT] ? entry_zp_im_reg : force_zp_im_reg;
  wire [   MW-1:0] load_mag = load_zero ? {MW{1'b0}} : load_new_pipe[COMMIT] ? zp_mag_reg :
      force_zp_mag_reg;
  wire [ZW-1:0] load_re = load_zero ? {ZW{1'b0}} : {load_zp_re, {`CPG_MIT_ZP_SHIFT{1'b0}}};
  wire [ZW-1:0] load_im = load_zero ? {ZW{1'b0}} : {load_zp_im, {`CPG_MIT_ZP_SHIFT{1'b0}}};
  wire [ZW-1:0] z_after_re = load ? load_re : z_re_reg;
  wire [ZW-1:0] z_after_im = load ? load_im : z_im_reg;
  wire [MW-1:0] zmag_after = load ? load_mag : zmag_reg;
  wire [ZW-1:0] zn_after_re = load ? load_re : zn_re_reg;
  wire [ZW-1:0] zn_after_im = load ? load_im : zn_im_reg;
  wire [MW-1:0] znmag_after = load ? load_mag : znmag_reg;
  wire [DETW-1:0] detect_on = switch ? entry_detect_on_reg : force_detect_on_reg;
  wire [DETW-1:0] detect_off = switch ? entry_detect_off_reg : force_detect_off_reg;
  wire [MW-1:0] on_level = {2'b00, detect_on, {`CPG_MIT_DETECT_SHIFT{1'b0}}};
  wire [MW-1:0] off_level = {2'b00, detect_off, {`CPG_MIT_DETECT_SHIFT{1'b0}}};
  reg applied_events;
  reg applied_decided;

  always @* begin
    applied_events = applied_reg;
    if (restart) begin
      applied_events = (force_mode_reg == FIXED);
    end
    if (switch) begin
      if (mode == FIXED) begin
        applied_events = 1'b1;
      end else if ((mode == OFF) | (force_mode_reg != ADAPT)) begin
        applied_events = 1'b0;
      end
    end
    applied_decided = applied_events;
    if (block_pipe[COMMIT] && (mode == ADAPT)) begin
      if (!applied_events && (zmag_after >= on_level)) begin
        applied_decided = 1'b1;
      end else if (applied_events && (zmag_after < off_level)) begin
        applied_decided = 1'b0;
      end
    end
  end

  assign applied_next = applied_decided;

  // the sample: d' = sat(x + p - t, 24), y = sat(x - t, 16), or coast d = sat(p, 24)
  wire [WIDE-1:0] x_re_wide = {{(WIDE - XW) {x_re[XW-1]}}, x_re};
  wire [WIDE-1:0] x_im_wide = {{(WIDE - XW) {x_im[XW-1]}}, x_im};
  wire [WIDE-1:0] p_re_wide = {{(WIDE - PW) {p_re[PW-1]}}, p_re};
  wire [WIDE-1:0] p_im_wide = {{(WIDE - PW) {p_im[PW-1]}}, p_im};
  wire [WIDE-1:0] t_re_wide = {{(WIDE - DW) {t_re_reg[DW-1]}}, t_re_reg};
  wire [WIDE-1:0] t_im_wide = {{(WIDE - DW) {t_im_reg[DW-1]}}, t_im_reg};
  wire [WIDE-1:0] d_new_re_sum = x_re_wide + p_re_wide - t_re_wide;
  wire [WIDE-1:0] d_new_im_sum = x_im_wide + p_im_wide - t_im_wide;
  wire [DW:0] d_new_re = clamp_d(d_new_re_sum);
  wire [DW:0] d_new_im = clamp_d(d_new_im_sum);
  wire [DW:0] coast_re = clamp_d(p_re_wide);
  wire [DW:0] coast_im = clamp_d(p_im_wide);
  wire [PW:0] y_re_sum = x_re_wide[PW:0] - t_re_wide[PW:0];
  wire [PW:0] y_im_sum = x_im_wide[PW:0] - t_im_wide[PW:0];
  wire [DW-1:0] d_next_re;
  wire [DW-1:0] d_next_im;
  wire [NW-1:0] sample_sat;

  assign y_re = clamp_x(y_re_sum);
  assign y_im = clamp_x(y_im_sum);
  assign stepping = present_pipe[COMMIT] & (mode != OFF);
  assign update_next = stepping & !blanked & (mode == ADAPT);

  assign d_next_re = stepping ? (blanked ? coast_re[DW-1:0] : d_new_re[DW-1:0]) :
      clear_pipe[COMMIT] ? {DW{1'b0}} : scale_pipe[COMMIT] ? scaled_re[DW-1:0] : d_re_reg;
  assign d_next_im = stepping ? (blanked ? coast_im[DW-1:0] : d_new_im[DW-1:0]) :
      clear_pipe[COMMIT] ? {DW{1'b0}} : scale_pipe[COMMIT] ? scaled_im[DW-1:0] : d_im_reg;

  assign sample_sat = (blanked ? count_two(
      coast_re[DW], coast_im[DW]
  ) : count_two(
      d_new_re[DW], d_new_im[DW]
  ) + count_two(
      y_re[XW], y_im[XW]
  )) + count_two(
      sample_sat_reg[1], sample_sat_reg[0]
  );
  assign commit_sat = stepping ? sample_sat :
      (scale_pipe[COMMIT] & !clear_pipe[COMMIT]) ? count_two(
      scaled_re[DW], scaled_im[DW]
  ) : {NW{1'b0}};

  assign commit_re = (stepping & !blanked & applied_next) ? y_re[XW-1:0] : x_re;
  assign commit_im = (stepping & !blanked & applied_next) ? y_im[XW-1:0] : x_im;

  always @(posedge clk) begin
    if (!rst_n) begin
      d_re_reg           <= {DW{1'b0}};
      d_im_reg           <= {DW{1'b0}};
      z_re_reg           <= {ZW{1'b0}};
      z_im_reg           <= {ZW{1'b0}};
      zmag_reg           <= {MW{1'b0}};
      applied_reg        <= 1'b0;
      applied_change_reg <= 1'b0;
    end else begin
      applied_change_reg <= commit & (applied_next != applied_reg);
      if (commit) begin
        d_re_reg    <= d_next_re;
        d_im_reg    <= d_next_im;
        z_re_reg    <= stepping ? zn_after_re : z_after_re;
        z_im_reg    <= stepping ? zn_after_im : z_after_im;
        zmag_reg    <= stepping ? znmag_after : zmag_after;
        applied_reg <= applied_next;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      force_mode_reg       <= RESET_CTRL[`CPG_MIT_F_MODE];
      force_zp_re_reg      <= {ZPW{1'b0}};
      force_zp_im_reg      <= {ZPW{1'b0}};
      force_zp_mag_reg     <= {MW{1'b0}};
      force_detect_on_reg  <= RESET_DETECT[`CPG_MIT_F_DETECT_ON];
      force_detect_off_reg <= RESET_DETECT[`CPG_MIT_F_DETECT_OFF];
    end else if (commit & switch) begin
      force_mode_reg       <= mode;
      force_zp_re_reg      <= entry_zp_re_reg;
      force_zp_im_reg      <= entry_zp_im_reg;
      force_zp_mag_reg     <= zp_mag_reg;
      force_detect_on_reg  <= entry_detect_on_reg;
      force_detect_off_reg <= entry_detect_off_reg;
    end
  end

  // the next sample takes the sample registers over in its cycle 1, before our cycle 8
  always @(posedge clk) begin
    if (commit & update_next) begin
      step_shift_reg <= e_shift;
      zn_used_re_reg <= zn_after_re;
      zn_used_im_reg <= zn_after_im;
    end
  end

  // cycle 8: zc = z + rnd(e, M - 6), the rounding constant already in the sum
  wire [SUMW-1:0] step_re = $signed(product_re) >>> step_shift_reg;
  wire [SUMW-1:0] step_im = $signed(product_im) >>> step_shift_reg;

  always @(posedge clk) begin
    if (update_pipe[SUMMED]) begin
      zc_re_reg <= {{(CW - ZW) {zn_used_re_reg[ZW-1]}}, zn_used_re_reg} + step_re[CW-1:0];
      zc_im_reg <= {{(CW - ZW) {zn_used_im_reg[ZW-1]}}, zn_used_im_reg} + step_im[CW-1:0];
    end
  end

  // cycle 9: a part beyond 1 in size refuses the update before its square
  wire [CW-1:0] one = {{(CW - 1) {1'b0}}, 1'b1} << FRAC;
  wire re_within = (zc_re_reg[CW-1:FRAC] == 0) | (&zc_re_reg[CW-1:FRAC]) | (zc_re_reg == one);
  wire im_within = (zc_im_reg[CW-1:FRAC] == 0) | (&zc_im_reg[CW-1:FRAC]) | (zc_im_reg == one);
  wire [2*ZW-1:0] zc_re_square = $signed(zc_re_reg[ZW-1:0]) * $signed(zc_re_reg[ZW-1:0]);
  wire [2*ZW-1:0] zc_im_square = $signed(zc_im_reg[ZW-1:0]) * $signed(zc_im_reg[ZW-1:0]);

  always @(posedge clk) begin
    if (update_pipe[SQUARED]) begin
      candidate_re_reg   <= zc_re_reg[ZW-1:0];
      candidate_im_reg   <= zc_im_reg[ZW-1:0];
      candidate_near_reg <= re_within & im_within;
      square_re_reg      <= zc_re_square[QW-1:0];
      square_im_reg      <= zc_im_square[QW-1:0];
    end
  end

  // cycle 10: accept when |zc|^2 <= 2^44, unless a later count loaded zn
  wire [MW-1:0] candidate_mag = {1'b0, square_re_reg} + {1'b0, square_im_reg};
  wire accept = update_pipe[ACCEPT] & candidate_near_reg & (candidate_mag <= ZMAG_ONE);

  assign refused_next = update_pipe[ACCEPT] & !accept;

  always @(posedge clk) begin
    if (!rst_n) begin
      zn_re_reg     <= {ZW{1'b0}};
      zn_im_reg     <= {ZW{1'b0}};
      znmag_reg     <= {MW{1'b0}};
      zn_loaded_reg <= 1'b0;
    end else begin
      if (commit & load) begin
        zn_re_reg <= load_re;
        zn_im_reg <= load_im;
        znmag_reg <= load_mag;
      end else if (accept & !zn_loaded_reg) begin
        zn_re_reg <= candidate_re_reg;
        zn_im_reg <= candidate_im_reg;
        znmag_reg <= candidate_mag;
      end
      if (commit & update_next) begin
        zn_loaded_reg <= 1'b0;
      end else if (commit & load) begin
        zn_loaded_reg <= 1'b1;
      end
    end
  end

  // bits known to be sign copies from the ranges of z, d and y
  // verilator lint_off UNUSEDSIGNAL
  wire unused_bits = ^{zp_mag_sum[2*ZPW:MW-ZP_MAG_SHIFT], t_re[PW:DW], t_im[PW:DW],
                       step_re[SUMW-1:CW],
                       step_im[SUMW-1:CW], zc_re_square[2*ZW-1:QW], zc_im_square[2*ZW-1:QW]};
  // verilator lint_on UNUSEDSIGNAL

  assign out_valid = valid_pipe[LAST];
  assign out_present = present_pipe[LAST];
  assign out_blanked = blanked_pipe[LAST];
  assign out_y_re = re_pipe[LAST];
  assign out_y_im = im_pipe[LAST];
  assign out_applied = applied_pipe[LAST];
  assign out_side = side_pipe[LAST];
  assign refused_event = refused_reg;
  assign sat_inc = sat_pipe[LAST];

  assign applied = applied_reg;
  assign applied_change = applied_change_reg;
  assign z_re = z_re_reg;
  assign z_im = z_im_reg;
  assign zmag = zmag_reg;

endmodule
