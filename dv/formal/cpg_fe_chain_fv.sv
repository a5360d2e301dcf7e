// Formal harness of cpg_fe_chain. One entering count picked at random is
// followed through the chain: it must reach each stage and leave exactly
// once, pushed out by the fifteenth count after it and a fixed latency later,
// with its present flag and raw codes, and each stage must be given it with
// its own restart, switch and block start. Since that holds for every count,
// the counts leave once and in order. The gain and the applied state of each
// notch stage may change only on a count that carries a block start, switch
// or restart.
`include "cpg_fe_mit_defs.vh"

module cpg_fe_chain_fv (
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
    input                       pick,

    input                            cfg_blank_enable,
    input [      `CPG_MIT_PRE_W-1:0] cfg_pre,
    input [     `CPG_MIT_POST_W-1:0] cfg_post,
    input [`CPG_MIT_THRESHOLD_W-1:0] cfg_threshold,
    input [      `CPG_MIT_RUN_W-1:0] cfg_max_run,
    input [      `CPG_MIT_RUN_W-1:0] cfg_release,
    input [     `CPG_MIT_MODE_W-1:0] cfg_notch0_mode,
    input [        `CPG_MIT_K_W-1:0] cfg_notch0_k,
    input [        `CPG_MIT_M_W-1:0] cfg_notch0_m,
    input [       `CPG_MIT_ZP_W-1:0] cfg_notch0_zp_re,
    input [       `CPG_MIT_ZP_W-1:0] cfg_notch0_zp_im,
    input [   `CPG_MIT_DETECT_W-1:0] cfg_notch0_detect_on,
    input [   `CPG_MIT_DETECT_W-1:0] cfg_notch0_detect_off,
    input [     `CPG_MIT_MODE_W-1:0] cfg_notch1_mode,
    input [        `CPG_MIT_K_W-1:0] cfg_notch1_k,
    input [        `CPG_MIT_M_W-1:0] cfg_notch1_m,
    input [       `CPG_MIT_ZP_W-1:0] cfg_notch1_zp_re,
    input [       `CPG_MIT_ZP_W-1:0] cfg_notch1_zp_im,
    input [   `CPG_MIT_DETECT_W-1:0] cfg_notch1_detect_on,
    input [   `CPG_MIT_DETECT_W-1:0] cfg_notch1_detect_off,
    input                            cfg_req_auto,
    input [     `CPG_MIT_GAIN_W-1:0] cfg_req_gain,
    input [   `CPG_MIT_TARGET_W-1:0] cfg_req_target,
    input [      `CPG_MIT_MIN_W-1:0] cfg_req_min
);

  localparam CW = `CPG_MIT_CODE_W;
  localparam DEPTH = `CPG_MIT_DELAY;
  localparam LATENCY = `CPG_MIT_CHAIN_LATENCY;
  localparam STAGE_W = `CPG_MIT_SB_STAGE_W;
  localparam AT_NOTCH0 = `CPG_MIT_BLANK_LATENCY;
  localparam AT_NOTCH1 = AT_NOTCH0 + `CPG_MIT_NOTCH_LATENCY;
  localparam AT_REQUANT = AT_NOTCH1 + `CPG_MIT_NOTCH_LATENCY;
  localparam COUNTER_W = 6;

  wire                          out_valid;
  wire                          out_present;
  wire                          out_blanked;
  wire [                CW-1:0] out_i;
  wire [                CW-1:0] out_q;
  wire [                CW-1:0] out_raw_i;
  wire [                CW-1:0] out_raw_q;
  wire                          out_tag;
  wire                          out_summary_valid;
  wire [`CPG_MIT_SUMMARY_W-1:0] out_summary;
  wire [   `CPG_MIT_GAIN_W-1:0] gain;
  wire                          tag_in;

  cpg_fe_chain #(
      .SIDE_W(1)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .in_valid             (in_valid),
      .in_present           (in_present),
      .in_i                 (in_i),
      .in_q                 (in_q),
      .in_restart           (in_restart),
      .in_switch            (in_switch),
      .in_block_start       (in_block_start),
      .in_block_end         (in_block_end),
      .in_side              (tag_in),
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
      .out_valid            (out_valid),
      .out_present          (out_present),
      .out_blanked          (out_blanked),
      .out_i                (out_i),
      .out_q                (out_q),
      .out_raw_i            (out_raw_i),
      .out_raw_q            (out_raw_q),
      .out_side             (out_tag),
      .out_summary_valid    (out_summary_valid),
      .out_summary          (out_summary),
      .pulse_event          (),
      .overload_event       (),
      .blanked_event        (),
      .window_open          (),
      .hold                 (),
      .notch0_applied       (),
      .notch0_applied_change(),
      .notch0_z_re          (),
      .notch0_z_im          (),
      .notch0_zmag          (),
      .notch0_refused_event (),
      .notch0_sat_inc       (),
      .notch1_applied       (),
      .notch1_applied_change(),
      .notch1_z_re          (),
      .notch1_z_im          (),
      .notch1_zmag          (),
      .notch1_refused_event (),
      .notch1_sat_inc       (),
      .gain                 (gain),
      .req_sat_inc          ()
  );

  // first cycle in reset, later resets free
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  // the registers never put the refused mode in force
  always @(*) begin
    if (!started_reg) assume (!rst_n);
    assume (cfg_notch0_mode != `CPG_MIT_MODE_REFUSED && cfg_notch1_mode != `CPG_MIT_MODE_REFUSED);
  end

  // delay line fill and the valid we expect at the output
  reg  [COUNTER_W-1:0] fill_reg;
  reg  [  LATENCY-1:0] valid_pipe_reg;
  wire                 pushes_out = in_valid && fill_reg == DEPTH;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_reg       <= 0;
      valid_pipe_reg <= 0;
    end else begin
      if (in_valid && fill_reg != DEPTH) fill_reg <= fill_reg + 1'b1;
      valid_pipe_reg <= {valid_pipe_reg[LATENCY-2:0], pushes_out};
    end
  end

  // The followed count is pushed out by the fifteenth count that enters after
  // it, and each unit has it a fixed number of cycles after that push.
  reg                 picked_reg;
  reg                 in_line_reg;
  reg                 in_pipe_reg;
  reg [COUNTER_W-1:0] behind_reg;
  reg [COUNTER_W-1:0] since_reg;
  reg                 tag_present_reg;
  reg [       CW-1:0] tag_i_reg;
  reg [       CW-1:0] tag_q_reg;
  reg                 tag_restart_reg;
  reg                 tag_switch_reg;
  reg                 tag_block_start_reg;

  assign tag_in = in_valid && pick && !picked_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      picked_reg  <= 1'b0;
      in_line_reg <= 1'b0;
      in_pipe_reg <= 1'b0;
    end else begin
      if (tag_in) begin
        picked_reg          <= 1'b1;
        in_line_reg         <= 1'b1;
        behind_reg          <= 0;
        tag_present_reg     <= in_present;
        tag_i_reg           <= in_i;
        tag_q_reg           <= in_q;
        tag_restart_reg     <= in_restart;
        tag_switch_reg      <= in_switch;
        tag_block_start_reg <= in_block_start;
      end
      if (in_line_reg && in_valid) begin
        if (behind_reg == DEPTH - 1) begin
          in_line_reg <= 1'b0;
          in_pipe_reg <= 1'b1;
          since_reg   <= 0;
        end else begin
          behind_reg <= behind_reg + 1'b1;
        end
      end
      if (in_pipe_reg) begin
        since_reg <= since_reg + 1'b1;
        if (since_reg == LATENCY - 1) in_pipe_reg <= 1'b0;
      end
    end
  end

  wire due_notch0 = in_pipe_reg && since_reg == AT_NOTCH0 - 1;
  wire due_notch1 = in_pipe_reg && since_reg == AT_NOTCH1 - 1;
  wire due_requant = in_pipe_reg && since_reg == AT_REQUANT - 1;
  wire due_out = in_pipe_reg && since_reg == LATENCY - 1;

  // flags a stage is given with the followed count
  function automatic flags_match(input [STAGE_W:0] side, input restart, input switch_,
                                 input block_start);
    flags_match = side[`CPG_MIT_SB_RESTART] == restart && side[`CPG_MIT_SB_SWITCH] == switch_ &&
        side[`CPG_MIT_SB_BLOCK_START] == block_start;
  endfunction

  wire at_notch0 = u_dut.blank_valid && u_dut.notch0_in_side[STAGE_W];
  wire at_notch1 = u_dut.notch0_valid && u_dut.notch1_in_side[STAGE_W];
  wire at_requant = u_dut.notch1_valid && u_dut.req_in_side[STAGE_W];

  // gain of the count before
  reg [`CPG_MIT_GAIN_W-1:0] last_gain_reg;
  wire [STAGE_W:0] req_side = u_dut.req_side;
  wire mark = req_side[`CPG_MIT_SB_RESTART] | req_side[`CPG_MIT_SB_SWITCH] |
      req_side[`CPG_MIT_SB_BLOCK_START];

  always @(posedge clk) begin
    if (!rst_n) last_gain_reg <= `CPG_MIT_GAIN_ONE;
    else if (u_dut.req_valid) last_gain_reg <= gain;
  end

  // applied state of each stage on the count before
  reg last_applied0_reg;
  reg last_applied1_reg;
  wire [STAGE_W:0] notch0_side = u_dut.notch0_side;
  wire [STAGE_W:0] notch1_side = u_dut.notch1_side;
  wire mark0 = notch0_side[`CPG_MIT_SB_RESTART] | notch0_side[`CPG_MIT_SB_SWITCH] |
      notch0_side[`CPG_MIT_SB_BLOCK_START];
  wire mark1 = notch1_side[`CPG_MIT_SB_RESTART] | notch1_side[`CPG_MIT_SB_SWITCH] |
      notch1_side[`CPG_MIT_SB_BLOCK_START];

  always @(posedge clk) begin
    if (!rst_n) begin
      last_applied0_reg <= 1'b0;
      last_applied1_reg <= 1'b0;
    end else begin
      if (u_dut.notch0_valid) last_applied0_reg <= u_dut.notch0_out_applied;
      if (u_dut.notch1_valid) last_applied1_reg <= u_dut.notch1_out_applied;
    end
  end

  always @(posedge clk) begin
    if (started_reg && rst_n) begin
      // one count out for every count pushed out of the line, at the latency
      assert (out_valid == valid_pipe_reg[LATENCY-1]);

      // the followed count reaches each unit once, when it is due, with its
      // own flags, and leaves as it entered
      assert (at_notch0 == due_notch0);
      assert (at_notch1 == due_notch1);
      assert (at_requant == due_requant);
      assert ((out_valid && out_tag) == due_out);
      if (due_notch0) begin
        assert (flags_match(
            u_dut.notch0_in_side[STAGE_W:0], tag_restart_reg, tag_switch_reg, tag_block_start_reg
        ));
        assert (u_dut.blank_present == tag_present_reg);
      end
      if (due_notch1) begin
        assert (flags_match(u_dut.notch1_in_side[STAGE_W:0], tag_restart_reg, tag_switch_reg,
                            tag_block_start_reg));
      end
      if (due_requant) begin
        assert (flags_match(u_dut.req_in_side[STAGE_W:0], tag_restart_reg, tag_switch_reg,
                            tag_block_start_reg));
      end
      if (due_out) begin
        assert (out_present == tag_present_reg);
        assert (out_raw_i == tag_i_reg && out_raw_q == tag_q_reg);
      end

      // the gain changes only on a block start, switch or restart
      if (u_dut.req_valid && gain != last_gain_reg) assert (mark);
      if (!u_dut.req_valid) assert (gain == last_gain_reg);

      // and so does the applied state of each stage
      if (u_dut.notch0_valid && u_dut.notch0_out_applied != last_applied0_reg) assert (mark0);
      if (u_dut.notch1_valid && u_dut.notch1_out_applied != last_applied1_reg) assert (mark1);
    end
  end

endmodule
