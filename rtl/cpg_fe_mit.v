// Mitigation chains of both bands, their pacing and their registers.
//
// Both chains shift on one take signal, so a count enters the L1 and L5
// chains together and leaves them together. We keep our own copy of the
// presence bits of the blanker's delay line and take a count only when the
// entry it pushes out is missing on every band or the last present entry left
// at least CPG_MIT_PACE cycles before. The count, restart and gap flags travel
// in the L1 chain's sideband.
`include "cpg_defs.vh"
`include "cpg_fe_defs.vh"
`include "cpg_fe_mit_defs.vh"

module cpg_fe_mit #(
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,

    input                         s_valid,
    output                        s_ready,
    input  [    `CPG_COUNT_W-1:0] s_count,
    input                         s_restart,
    input                         s_gap,
    input                         s_l1_present,
    input  [`CPG_FE_SAMPLE_W-1:0] s_l1_i,
    input  [`CPG_FE_SAMPLE_W-1:0] s_l1_q,
    input                         s_l5_present,
    input  [`CPG_FE_SAMPLE_W-1:0] s_l5_i,
    input  [`CPG_FE_SAMPLE_W-1:0] s_l5_q,

    output                          m_valid,
    output [      `CPG_COUNT_W-1:0] m_count,
    output                          m_restart,
    output                          m_gap,
    output                          m_l1_present,
    output                          m_l1_blanked,
    output [  `CPG_FE_SAMPLE_W-1:0] m_l1_i,
    output [  `CPG_FE_SAMPLE_W-1:0] m_l1_q,
    output [  `CPG_FE_SAMPLE_W-1:0] m_l1_raw_i,
    output [  `CPG_FE_SAMPLE_W-1:0] m_l1_raw_q,
    output                          m_l5_present,
    output                          m_l5_blanked,
    output [  `CPG_FE_SAMPLE_W-1:0] m_l5_i,
    output [  `CPG_FE_SAMPLE_W-1:0] m_l5_q,
    output [  `CPG_FE_SAMPLE_W-1:0] m_l5_raw_i,
    output [  `CPG_FE_SAMPLE_W-1:0] m_l5_raw_q,
    output                          m_l1_summary_valid,
    output [`CPG_MIT_SUMMARY_W-1:0] m_l1_summary,
    output                          m_l5_summary_valid,
    output [`CPG_MIT_SUMMARY_W-1:0] m_l5_summary,

    input                        reg_req_valid,
    input                        reg_req_write,
    input  [`CPG_REG_ADDR_W-1:0] reg_req_addr,
    input  [`CPG_REG_DATA_W-1:0] reg_req_wdata,
    output                       reg_rsp_valid,
    output [`CPG_REG_DATA_W-1:0] reg_rsp_rdata,
    output                       reg_rsp_error,

    output irq_overload,
    output irq_notch
);

  localparam CW = `CPG_FE_SAMPLE_W;
  localparam DW = `CPG_REG_DATA_W;
  localparam BW = `CPG_MIT_BLOCK_W;
  localparam DEPTH = `CPG_MIT_DELAY;
  localparam PACE_W = `CPG_MIT_PACE_W;
  localparam [PACE_W-1:0] PACE = `CPG_MIT_PACE;
  localparam [`CPG_MIT_DELAY_W-1:0] FULL = DEPTH;
  localparam L1_LOG2 = `CPG_MIT_L1_BLOCK_LOG2;
  localparam L5_LOG2 = `CPG_MIT_L5_BLOCK_LOG2;
  localparam SIDE_W = `CPG_COUNT_W + 2;
  localparam NBANDS = 2;

  // presence bits of the delay line and the pace of present entries leaving
  reg [DEPTH-1:0] line_present_reg;
  reg [`CPG_MIT_DELAY_W-1:0] line_fill_reg;
  reg [PACE_W-1:0] since_present_reg;

  // absent L5 block and interrupts
  reg absent_rsp_valid_reg;
  reg irq_overload_reg;
  reg irq_notch_reg;

  wire line_full;
  wire leaving_present;
  wire take;
  wire entering_present;
  wire [SIDE_W-1:0] l1_in_side;
  wire [SIDE_W-1:0] l1_out_side;

  // band-indexed wires, L1 at 0 and L5 at 1
  wire [NBANDS-1:0] band_present;
  wire [NBANDS*CW-1:0] band_i;
  wire [NBANDS*CW-1:0] band_q;
  wire [NBANDS-1:0] block_start;
  wire [NBANDS-1:0] block_end;
  wire [NBANDS*BW-1:0] block;
  wire [NBANDS-1:0] req_select;
  wire [NBANDS-1:0] rsp_valid;
  wire [NBANDS*DW-1:0] rsp_rdata;
  wire [NBANDS-1:0] rsp_error;
  wire [NBANDS-1:0] out_valid;
  wire [NBANDS-1:0] out_present;
  wire [NBANDS-1:0] out_blanked;
  wire [NBANDS*CW-1:0] out_i;
  wire [NBANDS*CW-1:0] out_q;
  wire [NBANDS*CW-1:0] out_raw_i;
  wire [NBANDS*CW-1:0] out_raw_q;
  wire [NBANDS-1:0] summary_valid;
  wire [NBANDS*`CPG_MIT_SUMMARY_W-1:0] summary;
  wire [NBANDS-1:0] overload_event;
  wire [NBANDS-1:0] notch_change;

  // Only the band bit and the offset are decoded here, the rest by the caller
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CPG_REG_ADDR_W-`CPG_MIT_BAND_BIT-2:0] unused_addr =
      reg_req_addr[`CPG_REG_ADDR_W-1:`CPG_MIT_BAND_BIT+1];
  /* verilator lint_on UNUSEDSIGNAL */

  // pacing
  assign line_full = line_fill_reg == FULL;
  assign leaving_present = line_full & line_present_reg[DEPTH-1];
  assign s_ready = !leaving_present | (since_present_reg == PACE);
  assign take = s_valid & s_ready;
  assign entering_present = s_l1_present | ((L5_EN != 0) & s_l5_present);

  always @(posedge clk) begin
    if (!rst_n) begin
      line_present_reg  <= {DEPTH{1'b0}};
      line_fill_reg     <= {`CPG_MIT_DELAY_W{1'b0}};
      since_present_reg <= PACE;
    end else begin
      if (take) begin
        line_present_reg <= {line_present_reg[DEPTH-2:0], entering_present};
        if (!line_full) begin
          line_fill_reg <= line_fill_reg + 1'b1;
        end
      end
      if (take & leaving_present) begin
        since_present_reg <= {{(PACE_W - 1) {1'b0}}, 1'b1};
      end else if (since_present_reg != PACE) begin
        since_present_reg <= since_present_reg + 1'b1;
      end
    end
  end

  // entering count per band
  assign band_present[0] = s_l1_present;
  assign band_i[0+:CW] = s_l1_i;
  assign band_q[0+:CW] = s_l1_q;
  assign block_start[0] = ~|s_count[L1_LOG2-1:0];
  assign block_end[0] = &s_count[L1_LOG2-1:0];
  assign block[0+:BW] = s_count[L1_LOG2+:BW];

  assign band_present[1] = (L5_EN != 0) & s_l5_present;
  assign band_i[CW+:CW] = s_l5_i;
  assign band_q[CW+:CW] = s_l5_q;
  assign block_start[1] = ~|s_count[L5_LOG2-1:0];
  assign block_end[1] = &s_count[L5_LOG2-1:0];
  assign block[BW+:BW] = s_count[L5_LOG2+:BW];

  assign l1_in_side = {s_count, s_restart, s_gap};

  assign req_select[0] = reg_req_valid & !reg_req_addr[`CPG_MIT_BAND_BIT];
  assign req_select[1] = reg_req_valid & reg_req_addr[`CPG_MIT_BAND_BIT];

  genvar b;
  generate
    for (b = 0; b < NBANDS; b = b + 1) begin : g_band
      if (b == 0 || L5_EN != 0) begin : g_on
        localparam BAND_SIDE_W = (b == 0) ? SIDE_W : 1;

        wire                            apply_switch;

        // configuration in force and chain status
        wire                            cfg_blank_enable;
        wire [      `CPG_MIT_PRE_W-1:0] cfg_pre;
        wire [     `CPG_MIT_POST_W-1:0] cfg_post;
        wire [`CPG_MIT_THRESHOLD_W-1:0] cfg_threshold;
        wire [      `CPG_MIT_RUN_W-1:0] cfg_max_run;
        wire [      `CPG_MIT_RUN_W-1:0] cfg_release;
        wire [     `CPG_MIT_MODE_W-1:0] cfg_notch0_mode;
        wire [        `CPG_MIT_K_W-1:0] cfg_notch0_k;
        wire [        `CPG_MIT_M_W-1:0] cfg_notch0_m;
        wire [       `CPG_MIT_ZP_W-1:0] cfg_notch0_zp_re;
        wire [       `CPG_MIT_ZP_W-1:0] cfg_notch0_zp_im;
        wire [   `CPG_MIT_DETECT_W-1:0] cfg_notch0_detect_on;
        wire [   `CPG_MIT_DETECT_W-1:0] cfg_notch0_detect_off;
        wire [     `CPG_MIT_MODE_W-1:0] cfg_notch1_mode;
        wire [        `CPG_MIT_K_W-1:0] cfg_notch1_k;
        wire [        `CPG_MIT_M_W-1:0] cfg_notch1_m;
        wire [       `CPG_MIT_ZP_W-1:0] cfg_notch1_zp_re;
        wire [       `CPG_MIT_ZP_W-1:0] cfg_notch1_zp_im;
        wire [   `CPG_MIT_DETECT_W-1:0] cfg_notch1_detect_on;
        wire [   `CPG_MIT_DETECT_W-1:0] cfg_notch1_detect_off;
        wire                            cfg_req_auto;
        wire [     `CPG_MIT_GAIN_W-1:0] cfg_req_gain;
        wire [   `CPG_MIT_TARGET_W-1:0] cfg_req_target;
        wire [      `CPG_MIT_MIN_W-1:0] cfg_req_min;

        wire                            pulse_event;
        wire                            blanked_event;
        wire                            window_open;
        wire                            hold;
        wire                            notch0_applied;
        wire                            notch0_applied_change;
        wire [        `CPG_MIT_Z_W-1:0] notch0_z_re;
        wire [        `CPG_MIT_Z_W-1:0] notch0_z_im;
        wire [     `CPG_MIT_ZMAG_W-1:0] notch0_zmag;
        wire                            notch0_refused_event;
        wire [`CPG_MIT_NOTCH_SAT_W-1:0] notch0_sat_inc;
        wire                            notch1_applied;
        wire                            notch1_applied_change;
        wire [        `CPG_MIT_Z_W-1:0] notch1_z_re;
        wire [        `CPG_MIT_Z_W-1:0] notch1_z_im;
        wire [     `CPG_MIT_ZMAG_W-1:0] notch1_zmag;
        wire                            notch1_refused_event;
        wire [`CPG_MIT_NOTCH_SAT_W-1:0] notch1_sat_inc;
        wire [     `CPG_MIT_GAIN_W-1:0] gain;
        wire [  `CPG_MIT_REQ_SAT_W-1:0] req_sat_inc;
        wire [         BAND_SIDE_W-1:0] in_side;
        wire [         BAND_SIDE_W-1:0] out_side;

        cpg_fe_mit_regs u_regs (
            .clk                  (clk),
            .rst_n                (rst_n),
            .req_valid            (req_select[b]),
            .req_write            (reg_req_write),
            .req_offset           (reg_req_addr[`CPG_MIT_OFFSET_W-1:0]),
            .req_wdata            (reg_req_wdata),
            .rsp_valid            (rsp_valid[b]),
            .rsp_rdata            (rsp_rdata[b*DW+:DW]),
            .rsp_error            (rsp_error[b]),
            .take                 (take),
            .take_restart         (s_restart),
            .take_block_start     (block_start[b]),
            .take_block           (block[b*BW+:BW]),
            .apply_switch         (apply_switch),
            .cfg_blank_enable     (cfg_blank_enable),
            .cfg_pre              (cfg_pre),
            .cfg_post             (cfg_post),
            .cfg_threshold        (cfg_threshold),
            .cfg_max_run          (cfg_max_run),
            .cfg_release          (cfg_release),
            .cfg_notch0_mode      (cfg_notch0_mode),
            .cfg_notch0_k         (cfg_notch0_k),
            .cfg_notch0_m         (cfg_notch0_m),
            .cfg_notch0_zp_re     (cfg_notch0_zp_re),
            .cfg_notch0_zp_im     (cfg_notch0_zp_im),
            .cfg_notch0_detect_on (cfg_notch0_detect_on),
            .cfg_notch0_detect_off(cfg_notch0_detect_off),
            .cfg_notch1_mode      (cfg_notch1_mode),
            .cfg_notch1_k         (cfg_notch1_k),
            .cfg_notch1_m         (cfg_notch1_m),
            .cfg_notch1_zp_re     (cfg_notch1_zp_re),
            .cfg_notch1_zp_im     (cfg_notch1_zp_im),
            .cfg_notch1_detect_on (cfg_notch1_detect_on),
            .cfg_notch1_detect_off(cfg_notch1_detect_off),
            .cfg_req_auto         (cfg_req_auto),
            .cfg_req_gain         (cfg_req_gain),
            .cfg_req_target       (cfg_req_target),
            .cfg_req_min          (cfg_req_min),
            .pulse_event          (pulse_event),
            .overload_event       (overload_event[b]),
            .blanked_event        (blanked_event),
            .window_open          (window_open),
            .hold                 (hold),
            .notch0_applied       (notch0_applied),
            .notch0_z_re          (notch0_z_re),
            .notch0_z_im          (notch0_z_im),
            .notch0_zmag          (notch0_zmag),
            .notch0_refused_event (notch0_refused_event),
            .notch0_sat_inc       (notch0_sat_inc),
            .notch1_applied       (notch1_applied),
            .notch1_z_re          (notch1_z_re),
            .notch1_z_im          (notch1_z_im),
            .notch1_zmag          (notch1_zmag),
            .notch1_refused_event (notch1_refused_event),
            .notch1_sat_inc       (notch1_sat_inc),
            .gain                 (gain),
            .req_sat_inc          (req_sat_inc)
        );

        if (b == 0) begin : g_side
          assign in_side = l1_in_side;
          assign l1_out_side = out_side;
        end else begin : g_no_side
          assign in_side = 1'b0;
          // The L5 chain carries no sideband of its own
          /* verilator lint_off UNUSEDSIGNAL */
          wire unused_side = out_side;
          /* verilator lint_on UNUSEDSIGNAL */
        end

        cpg_fe_chain #(
            .SIDE_W(BAND_SIDE_W)
        ) u_chain (
            .clk                  (clk),
            .rst_n                (rst_n),
            .in_valid             (take),
            .in_present           (band_present[b]),
            .in_i                 (band_i[b*CW+:CW]),
            .in_q                 (band_q[b*CW+:CW]),
            .in_restart           (s_restart),
            .in_switch            (apply_switch),
            .in_block_start       (block_start[b]),
            .in_block_end         (block_end[b]),
            .in_side              (in_side),
            .cfg_blank_enable     (cfg_blank_enable),
            .cfg_pre              (cfg_pre),
            .cfg_post             (cfg_post),
            .cfg_threshold        (cfg_threshold),
            .cfg_max_run          (cfg_max_run),
            .cfg_release          (cfg_release),
            .cfg_notch0_mode      (cfg_notch0_mode),
            .cfg_notch0_k         (cfg_notch0_k),
            .cfg_notch0_m         (cfg_notch0_m),
            .cfg_notch0_zp_re     (cfg_notch0_zp_re),
            .cfg_notch0_zp_im     (cfg_notch0_zp_im),
            .cfg_notch0_detect_on (cfg_notch0_detect_on),
            .cfg_notch0_detect_off(cfg_notch0_detect_off),
            .cfg_notch1_mode      (cfg_notch1_mode),
            .cfg_notch1_k         (cfg_notch1_k),
            .cfg_notch1_m         (cfg_notch1_m),
            .cfg_notch1_zp_re     (cfg_notch1_zp_re),
            .cfg_notch1_zp_im     (cfg_notch1_zp_im),
            .cfg_notch1_detect_on (cfg_notch1_detect_on),
            .cfg_notch1_detect_off(cfg_notch1_detect_off),
            .cfg_req_auto         (cfg_req_auto),
            .cfg_req_gain         (cfg_req_gain),
            .cfg_req_target       (cfg_req_target),
            .cfg_req_min          (cfg_req_min),
            .out_valid            (out_valid[b]),
            .out_present          (out_present[b]),
            .out_blanked          (out_blanked[b]),
            .out_i                (out_i[b*CW+:CW]),
            .out_q                (out_q[b*CW+:CW]),
            .out_raw_i            (out_raw_i[b*CW+:CW]),
            .out_raw_q            (out_raw_q[b*CW+:CW]),
            .out_side             (out_side),
            .out_summary_valid    (summary_valid[b]),
            .out_summary          (summary[b*`CPG_MIT_SUMMARY_W+:`CPG_MIT_SUMMARY_W]),
            .pulse_event          (pulse_event),
            .overload_event       (overload_event[b]),
            .blanked_event        (blanked_event),
            .window_open          (window_open),
            .hold                 (hold),
            .notch0_applied       (notch0_applied),
            .notch0_applied_change(notch0_applied_change),
            .notch0_z_re          (notch0_z_re),
            .notch0_z_im          (notch0_z_im),
            .notch0_zmag          (notch0_zmag),
            .notch0_refused_event (notch0_refused_event),
            .notch0_sat_inc       (notch0_sat_inc),
            .notch1_applied       (notch1_applied),
            .notch1_applied_change(notch1_applied_change),
            .notch1_z_re          (notch1_z_re),
            .notch1_z_im          (notch1_z_im),
            .notch1_zmag          (notch1_zmag),
            .notch1_refused_event (notch1_refused_event),
            .notch1_sat_inc       (notch1_sat_inc),
            .gain                 (gain),
            .req_sat_inc          (req_sat_inc)
        );

        assign notch_change[b] = notch0_applied_change | notch1_applied_change;
      end else begin : g_off
        // The L5 inputs of the L1 build are tied off by the caller
        /* verilator lint_off UNUSEDSIGNAL */
        wire [2*CW+BW+2:0] unused_band = {
          band_present[b],
          band_i[b*CW+:CW],
          band_q[b*CW+:CW],
          block_start[b],
          block_end[b],
          block[b*BW+:BW]
        };
        /* verilator lint_on UNUSEDSIGNAL */
        assign rsp_valid[b] = 1'b0;
        assign rsp_rdata[b*DW+:DW] = {DW{1'b0}};
        assign rsp_error[b] = 1'b0;
        assign out_valid[b] = 1'b0;
        assign out_present[b] = 1'b0;
        assign out_blanked[b] = 1'b0;
        assign out_i[b*CW+:CW] = {CW{1'b0}};
        assign out_q[b*CW+:CW] = {CW{1'b0}};
        assign out_raw_i[b*CW+:CW] = {CW{1'b0}};
        assign out_raw_q[b*CW+:CW] = {CW{1'b0}};
        assign summary_valid[b] = 1'b0;
        assign summary[b*`CPG_MIT_SUMMARY_W+:`CPG_MIT_SUMMARY_W] = {`CPG_MIT_SUMMARY_W{1'b0}};
        assign overload_event[b] = 1'b0;
        assign notch_change[b] = 1'b0;
      end
    end
  endgenerate

  // The L5 block of the L1 build answers every access with an error
  always @(posedge clk) begin
    if (!rst_n) begin
      absent_rsp_valid_reg <= 1'b0;
      irq_overload_reg     <= 1'b0;
      irq_notch_reg        <= 1'b0;
    end else begin
      absent_rsp_valid_reg <= req_select[1] & (L5_EN == 0);
      irq_overload_reg     <= |overload_event;
      irq_notch_reg        <= |notch_change;
    end
  end

  // one request at a time, so at most one band answers
  assign reg_rsp_valid = |rsp_valid | absent_rsp_valid_reg;
  assign reg_rsp_rdata = rsp_valid[1] ? rsp_rdata[DW+:DW] : rsp_rdata[0+:DW];
  assign reg_rsp_error = rsp_valid[1] ? rsp_error[1] : (rsp_error[0] | absent_rsp_valid_reg);

  // Both chains move together, so the L1 chain's output stands for both
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_l5_valid = out_valid[1];
  /* verilator lint_on UNUSEDSIGNAL */

  assign m_valid = out_valid[0];
  assign {m_count, m_restart, m_gap} = l1_out_side;
  assign m_l1_present = out_present[0];
  assign m_l1_blanked = out_blanked[0];
  assign m_l1_i = out_i[0+:CW];
  assign m_l1_q = out_q[0+:CW];
  assign m_l1_raw_i = out_raw_i[0+:CW];
  assign m_l1_raw_q = out_raw_q[0+:CW];
  assign m_l5_present = out_present[1];
  assign m_l5_blanked = out_blanked[1];
  assign m_l5_i = out_i[CW+:CW];
  assign m_l5_q = out_q[CW+:CW];
  assign m_l5_raw_i = out_raw_i[CW+:CW];
  assign m_l5_raw_q = out_raw_q[CW+:CW];
  assign m_l1_summary_valid = summary_valid[0];
  assign m_l1_summary = summary[0+:`CPG_MIT_SUMMARY_W];
  assign m_l5_summary_valid = summary_valid[1];
  assign m_l5_summary = summary[`CPG_MIT_SUMMARY_W+:`CPG_MIT_SUMMARY_W];
  assign irq_overload = irq_overload_reg;
  assign irq_notch = irq_notch_reg;

endmodule
