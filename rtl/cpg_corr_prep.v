// Turn preparation for one lane: commands, corrections, segments and block-start state.
//
// While a channel runs, we prepare the next (block, channel) in turn order: the
// mailbox decides whether the channel starts, stops, runs or is skipped, and for a
// running channel the correction, segment and target configuration are looked up and
// the block-start arithmetic is done on the limb MAC. Its results are the NCO start
// values and mid-block switch values for the turn, and the prediction context at the
// end of the block, which we write back straight away. The plan is held until the run
// side takes it.
`include "cpg_defs.vh"
`include "cpg_corr_defs.vh"

module cpg_corr_prep #(
    parameter L5_BAND = 0,
    parameter NUM_CH  = 12,
    parameter CH_BASE = 0,
    parameter CH_AW   = 4
) (
    input clk,
    input rst_n,
    input halt,

    // lane start
    input                            begin_valid,
    input [`CPG_CORR_BLOCK_ID_W-1:0] begin_block,

    // lookups
    output                     mbox_req_valid,
    input                      mbox_req_ready,
    output [    `CPG_CH_W-1:0] mbox_req_channel,
    input                      mbox_rsp_valid,
    input  [   `CPG_CMD_W-1:0] mbox_rsp_data,
    output                     ctab_req_valid,
    input                      ctab_req_ready,
    output [    `CPG_CH_W-1:0] ctab_req_channel,
    output                     ctab_req_parity,
    input                      ctab_rsp_valid,
    input  [  `CPG_CORR_W-1:0] ctab_rsp_data,
    output                     seg_req_valid,
    input                      seg_req_ready,
    output [`CPG_TARGET_W-1:0] seg_req_target,
    input                      seg_rsp_valid,
    input                      seg_rsp_present,
    input  [   `CPG_SEG_W-1:0] seg_rsp_data,
    output                     seg_pop_valid,
    output [`CPG_TARGET_W-1:0] seg_pop_target,
    output                     tcfg_req_valid,
    input                      tcfg_req_ready,
    output [`CPG_TARGET_W-1:0] tcfg_req_target,
    input                      tcfg_rsp_valid,
    // the band bit and spare bits are not needed: a lane has one band
    /* verilator lint_off UNUSEDSIGNAL */
    input  [  `CPG_TCFG_W-1:0] tcfg_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // running context read, granted between write-backs
    output             ctxb_read_req,
    output [CH_AW-1:0] ctxb_read_channel,
    input              ctxb_read_grant,

    // plan
    output                            plan_valid,
    input                             plan_take,
    output [                     1:0] plan_kind,
    output                            plan_start,
    output                            plan_last,
    output [               CH_AW-1:0] plan_channel,
    output [           `CPG_CH_W-1:0] plan_global_channel,
    output [          `CPG_RUN_W-1:0] plan_run,
    output [`CPG_CORR_BLOCK_ID_W-1:0] plan_block,
    output [`CPG_CORR_BLOCK_ID_W-1:0] plan_block_prev,
    output [`CPG_CORR_BLOCK_ID_W-1:0] plan_block_next,
    output [         `CPG_FREQ_W-1:0] plan_freq,
    output [         `CPG_FREQ_W-1:0] plan_rate,
    output [    `CPG_CODE_RATE_W-1:0] plan_code_rate,
    output [         `CPG_FREQ_W-1:0] plan_freq_o,
    output [         `CPG_FREQ_W-1:0] plan_rate_o,
    output [    `CPG_CODE_CORR_W-1:0] plan_code_dll,
    output                            plan_switch_mid,
    output [     `CPG_BLOCK_LOG2-1:0] plan_switch_offset,
    output [         `CPG_FREQ_W-1:0] plan_switch_freq,
    output [         `CPG_FREQ_W-1:0] plan_switch_rate,
    output [    `CPG_CODE_RATE_W-1:0] plan_switch_code_rate,
    output                            plan_late_corr,
    output                            plan_seg_late,
    output [         `CPG_CHIP_W-1:0] plan_code_len,
    output [      `CPG_SEC_INDEX_W:0] plan_sec_len,
    output                            plan_boc,
    output [         `CPG_CTXB_W-1:0] plan_start_ctx,

    // channel status
    output [           NUM_CH-1:0] running,
    output [NUM_CH*`CPG_RUN_W-1:0] run,
    output [NUM_CH*`CPG_SEQ_W-1:0] cmd_seq,
    output [           NUM_CH-1:0] start_late,
    output                         late_corr_event,
    output                         seg_late_event
);

  localparam BW = `CPG_CORR_BLOCK_ID_W;
  localparam OW = `CPG_BLOCK_LOG2;
  localparam FW = `CPG_FREQ_W;
  localparam GW = `CPG_CODE_RATE_W;
  // G = (F * K_aid) >>> 62 plus the other terms, so they are added at bit 62
  localparam AID_SHIFT = 62;
  localparam [CH_AW-1:0] LAST_CH = NUM_CH - 1;

  // prep states
  localparam [3:0] P_IDLE = 4'd0;
  localparam [3:0] P_MBOX = 4'd1;
  localparam [3:0] P_DECIDE = 4'd2;
  localparam [3:0] P_LOOKUP = 4'd3;
  localparam [3:0] P_MAC = 4'd4;
  localparam [3:0] P_WRITE = 4'd5;
  localparam [3:0] P_STOP_READ = 4'd6;
  localparam [3:0] P_PLAN = 4'd7;
  localparam [3:0] P_DRAIN = 4'd8;

  // MAC operand sources
  localparam [4:0] S_ZERO = 5'd0;
  localparam [4:0] S_BASE_RP = 5'd1;
  localparam [4:0] S_BASE_J = 5'd2;
  localparam [4:0] S_BASE_FO = 5'd3;
  localparam [4:0] S_CORR_DF = 5'd4;
  localparam [4:0] S_BASE_RO = 5'd5;
  localparam [4:0] S_CORR_DR = 5'd6;
  localparam [4:0] S_BASE_GDLL = 5'd7;
  localparam [4:0] S_CORR_DG = 5'd8;
  localparam [4:0] S_SEG_START = 5'd9;
  localparam [4:0] S_KBASE = 5'd10;
  localparam [4:0] S_FP0 = 5'd11;
  localparam [4:0] S_FO1 = 5'd12;
  localparam [4:0] S_GNOM_HI = 5'd13;
  localparam [4:0] S_GSEG0_HI = 5'd14;
  localparam [4:0] S_GDLL1_HI = 5'd15;
  localparam [4:0] S_KFIX = 5'd16;
  localparam [4:0] S_RP0S = 5'd17;
  localparam [4:0] S_RO1S = 5'd18;
  localparam [4:0] S_SEG_F = 5'd19;
  localparam [4:0] S_SEG_G_HI = 5'd20;
  localparam [4:0] S_SEG_RS = 5'd21;
  localparam [4:0] S_FPA = 5'd22;

  // multiplier operands
  localparam [1:0] X_F0 = 2'd0;
  localparam [1:0] X_FSW = 2'd1;
  localparam [1:0] X_RO1S = 2'd2;
  localparam [1:0] X_B = 2'd3;
  localparam [1:0] Y_K = 2'd0;
  localparam [1:0] Y_N = 2'd1;
  localparam [1:0] Y_1024 = 2'd2;
  localparam [1:0] Y_M = 2'd3;

  // result registers
  localparam [3:0] D_RP1 = 4'd0;
  localparam [3:0] D_FO1 = 4'd1;
  localparam [3:0] D_RO1 = 4'd2;
  localparam [3:0] D_GDLL1 = 4'd3;
  localparam [3:0] D_SEGD = 4'd4;
  localparam [3:0] D_F0 = 4'd5;
  localparam [3:0] D_G0 = 4'd6;
  localparam [3:0] D_RINC0 = 4'd7;
  localparam [3:0] D_FSW = 4'd8;
  localparam [3:0] D_GSW = 4'd9;
  localparam [3:0] D_RINC1 = 4'd10;
  localparam [3:0] D_FOEND = 4'd11;
  localparam [3:0] D_FPEND = 4'd12;

  // row conditions
  localparam [1:0] C_ALWAYS = 2'd0;
  localparam [1:0] C_SEG = 2'd1;
  localparam [1:0] C_SWITCH_MID = 2'd2;

  localparam [3:0] ROWS = 4'd13;
  localparam [3:0] DECIDE_ROW = 4'd4;

  // MAC sequencer states
  localparam [2:0] M_IDLE = 3'd0;
  localparam [2:0] M_ROW = 3'd1;
  localparam [2:0] M_ADD = 3'd2;
  localparam [2:0] M_MUL = 3'd3;
  localparam [2:0] M_NORM = 3'd4;
  localparam [2:0] M_WAIT = 3'd5;
  localparam [2:0] M_STORE = 3'd6;
  localparam [2:0] M_DECIDE = 3'd7;

  // ---------------------------------------------------------------------------
  // Turn order and channel state
  // ---------------------------------------------------------------------------
  reg  [                 3:0] state_reg;
  reg  [           CH_AW-1:0] channel_reg;
  reg  [              BW-1:0] block_reg;
  reg  [              BW-1:0] block_prev_reg;
  reg  [              BW-1:0] block_next_reg;
  reg  [          NUM_CH-1:0] running_reg;
  reg  [          NUM_CH-1:0] start_late_reg;
  reg  [      `CPG_RUN_W-1:0] run_reg           [0:NUM_CH-1];
  reg  [      `CPG_SEQ_W-1:0] cmd_seq_reg       [0:NUM_CH-1];
  reg  [                 1:0] kind_reg;
  reg                         start_reg;

  // lookup handshakes
  reg                         mbox_req_reg;
  reg                         ctab_req_reg;
  reg                         seg_req_reg;
  reg                         tcfg_req_reg;
  reg                         mbox_owed_reg;
  reg                         ctab_owed_reg;
  reg                         seg_owed_reg;
  reg                         tcfg_owed_reg;
  reg                         ctxa_read_reg;
  reg                         ctxb_req_reg;
  reg                         ctxb_done_reg;

  // captured responses
  reg  [      `CPG_SEQ_W-1:0] cmd_seq_in_reg;
  reg  [      `CPG_RUN_W-1:0] cmd_run_in_reg;
  reg  [                 1:0] cmd_kind_in_reg;
  reg  [    `CPG_BLOCK_W-1:0] cmd_block_in_reg;
  // the spare bits of the command state are not used
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [`CPG_NCO_STATE_W-1:0] cmd_state_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [     `CPG_CORR_W-1:0] corr_reg;
  reg                         seg_present_reg;
  reg  [      `CPG_SEG_W-1:0] seg_reg;
  reg  [     `CPG_CHIP_W-1:0] code_len_reg;
  reg  [  `CPG_SEC_INDEX_W:0] sec_len_reg;
  reg                         boc_reg;
  reg  [     `CPG_KAID_W-1:0] kaid_reg;
  reg  [              GW-1:0] code_nom_reg;

  // decisions
  reg                         apply_corr_reg;
  reg                         late_corr_reg;
  reg                         switch_reg;
  reg                         switch_first_reg;
  reg                         switch_mid_reg;
  reg                         seg_late_reg;
  reg  [              OW-1:0] switch_offset_reg;

  // results
  reg  [              FW-1:0] rp1_reg;
  reg  [              FW-1:0] fo1_reg;
  reg  [              FW-1:0] ro1_reg;
  reg  [`CPG_CODE_CORR_W-1:0] gdll1_reg;
  reg  [              FW-1:0] seg_diff_reg;
  reg  [              FW-1:0] f0_reg;
  reg  [              GW-1:0] g0_reg;
  reg  [              FW-1:0] rinc0_reg;
  reg  [              FW-1:0] fsw_reg;
  reg  [              GW-1:0] gsw_reg;
  reg  [              FW-1:0] rinc1_reg;
  reg  [              FW-1:0] fo_end_reg;
  reg  [              FW-1:0] fp_end_reg;

  wire [     `CPG_CTXA_W-1:0] ctxa_rdata;
  wire                        mac_done;

  // channel state padded to 2^CH_AW entries, so a read by channel index stays inside
  localparam PAD = (1 << CH_AW) - NUM_CH;
  wire [(1 << CH_AW)-1:0] running_pad = {{PAD{1'b0}}, running_reg};
  wire [(1 << CH_AW)*`CPG_RUN_W-1:0] run_pad;
  wire [(1 << CH_AW)*`CPG_SEQ_W-1:0] cmd_seq_pad;
  wire [`CPG_RUN_W-1:0] run_now = run_pad[channel_reg*`CPG_RUN_W+:`CPG_RUN_W];
  wire [`CPG_SEQ_W-1:0] cmd_seq_now = cmd_seq_pad[channel_reg*`CPG_SEQ_W+:`CPG_SEQ_W];

  // command and correction checks
  wire [`CPG_SEQ_W-1:0] cmd_seq_rsp = mbox_rsp_data[`CPG_CMD_SEQ];
  // Due when b - k is zero or negative, so b = k + 2^31 is due and applied late. Only
  // the sign of the lead is used, the zero test is a compare beside the subtract.
  wire cmd_on_time = cmd_block_in_reg == block_reg[`CPG_BLOCK_W-1:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CPG_BLOCK_W-1:0] cmd_lead = cmd_block_in_reg - block_reg[`CPG_BLOCK_W-1:0];
  wire [`CPG_BLOCK_W-1:0] corr_lead = corr_reg[`CPG_CORR_BLOCK] - block_reg[`CPG_BLOCK_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire cmd_due = cmd_lead[`CPG_BLOCK_W-1] || cmd_on_time;
  wire                     cmd_new = (cmd_seq_in_reg != cmd_seq_now) &&
      (cmd_kind_in_reg == `CPG_CMD_START || cmd_kind_in_reg == `CPG_CMD_STOP) && cmd_due;
  wire do_start = cmd_new && (cmd_kind_in_reg == `CPG_CMD_START);
  wire do_stop = cmd_new && (cmd_kind_in_reg == `CPG_CMD_STOP) && running_pad[channel_reg];
  wire keep_running = running_pad[channel_reg] && !(cmd_new && cmd_kind_in_reg == `CPG_CMD_STOP);

  wire corr_on_time = corr_reg[`CPG_CORR_BLOCK] == block_reg[`CPG_BLOCK_W-1:0];
  // The table has an entry per parity of the due block, and the context keeps
  // the SEQ and due block of the last entry applied from each, so we use the set of
  // the block's parity. SEQ counts the entries of both parities, so it can come
  // round to the same value between two entries of one parity; the due blocks of a
  // run's entries do not repeat.
  wire corr_odd = block_reg[0];
  wire seen_even = ctxa_rdata[`CPG_CTXA_CORR_SEEN0];
  wire seen_odd = ctxa_rdata[`CPG_CTXA_CORR_SEEN1];
  wire [`CPG_SEQ_W-1:0] last_seq_even = ctxa_rdata[`CPG_CTXA_CORR_SEQ0];
  wire [`CPG_SEQ_W-1:0] last_seq_odd = ctxa_rdata[`CPG_CTXA_CORR_SEQ1];
  wire [`CPG_BLOCK_W-1:0] last_block_even = ctxa_rdata[`CPG_CTXA_CORR_BLOCK0];
  wire [`CPG_BLOCK_W-1:0] last_block_odd = ctxa_rdata[`CPG_CTXA_CORR_BLOCK1];
  wire corr_seen = corr_odd ? seen_odd : seen_even;
  wire [`CPG_SEQ_W-1:0] corr_last_seq = corr_odd ? last_seq_odd : last_seq_even;
  wire [`CPG_BLOCK_W-1:0] corr_last_block = corr_odd ? last_block_odd : last_block_even;
  wire corr_is_last = (corr_reg[`CPG_CORR_SEQ] == corr_last_seq) &&
      (corr_reg[`CPG_CORR_BLOCK] == corr_last_block);
  wire                     corr_apply = !start_reg &&
      (corr_reg[`CPG_CORR_RUN] == run_now) &&
      (!corr_seen || !corr_is_last) &&
      (corr_lead[`CPG_BLOCK_W-1] || corr_on_time);
  wire corr_late = corr_apply && !corr_on_time;

  wire                     lookups_done = !ctab_req_reg && !ctab_owed_reg && !seg_req_reg &&
      !seg_owed_reg && !tcfg_req_reg && !tcfg_owed_reg && !ctxa_read_reg &&
      (start_reg || ctxb_done_reg);
  wire                     anything_owed = mbox_req_reg || mbox_owed_reg || ctab_req_reg ||
      ctab_owed_reg || seg_req_reg || seg_owed_reg || tcfg_req_reg || tcfg_owed_reg;

  // ---------------------------------------------------------------------------
  // Prediction context RAM
  // ---------------------------------------------------------------------------
  wire ctxa_write = (state_reg == P_WRITE) && !halt;
  wire [`CPG_CTXA_W-1:0] ctxa_wdata;

  cpg_ram_sp #(
      .WIDTH (`CPG_CTXA_W),
      .DEPTH (1 << CH_AW),
      .ADDR_W(CH_AW)
  ) u_ctxa (
      .clk  (clk),
      .en   (ctxa_read_reg || ctxa_write),
      .we   (ctxa_write),
      .addr (channel_reg),
      .wdata(ctxa_wdata),
      .rdata(ctxa_rdata)
  );

  // base state: the command's for a start, else the stored context
  wire [FW-1:0] base_fp = start_reg ? cmd_state_reg[`CPG_NCO_FREQ_P] : ctxa_rdata[`CPG_CTXA_FREQ_P];
  wire [FW-1:0] base_fo = start_reg ? cmd_state_reg[`CPG_NCO_FREQ_O] : ctxa_rdata[`CPG_CTXA_FREQ_O];
  wire [FW-1:0] base_rp = start_reg ? cmd_state_reg[`CPG_NCO_RATE_P] : ctxa_rdata[`CPG_CTXA_RATE_P];
  wire [FW-1:0] base_ro = start_reg ? cmd_state_reg[`CPG_NCO_RATE_O] : ctxa_rdata[`CPG_CTXA_RATE_O];
  wire [`CPG_JERK_W-1:0] base_j = start_reg ? cmd_state_reg[`CPG_NCO_JERK] :
      ctxa_rdata[`CPG_CTXA_JERK];
  wire [`CPG_CODE_CORR_W-1:0] base_gseg = start_reg ? cmd_state_reg[`CPG_NCO_CODE_SEG] :
      ctxa_rdata[`CPG_CTXA_CODE_SEG];
  wire [`CPG_CODE_CORR_W-1:0] base_gdll = start_reg ? cmd_state_reg[`CPG_NCO_CODE_DLL] :
      ctxa_rdata[`CPG_CTXA_CODE_DLL];

  // correction fields
  wire [FW-1:0] corr_df = corr_reg[`CPG_CORR_DFREQ];
  wire [`CPG_CORR_DRATE_W-1:0] corr_dr = corr_reg[`CPG_CORR_DRATE];
  wire [`CPG_CODE_CORR_W-1:0] corr_dg = corr_reg[`CPG_CORR_DCODE];

  // segment fields
  wire [FW-1:0] seg_start_count = seg_reg[`CPG_SEG_START];
  wire [FW-1:0] seg_start_index = L5_BAND ? seg_start_count : {1'b0, seg_start_count[FW-1:1]};
  wire [FW-1:0] seg_f = seg_reg[`CPG_SEG_FREQ];
  wire [FW-1:0] seg_r = seg_reg[`CPG_SEG_RATE];
  wire [`CPG_JERK_W-1:0] seg_j = seg_reg[`CPG_SEG_JERK];
  wire [`CPG_CODE_CORR_W-1:0] seg_g = seg_reg[`CPG_SEG_CODE];

  // piece values at the block start and through the block
  wire [FW-1:0] fp0 = switch_first_reg ? seg_f : base_fp;
  wire [FW-1:0] rp0 = switch_first_reg ? seg_r : rp1_reg;
  wire [`CPG_CODE_CORR_W-1:0] gseg0 = switch_first_reg ? seg_g : base_gseg;
  wire [FW-1:0] rp0s = {{8{rp0[FW-1]}}, rp0[FW-1:8]};
  wire [FW-1:0] ro1s = {{8{ro1_reg[FW-1]}}, ro1_reg[FW-1:8]};
  wire [FW-1:0] seg_rs = {{8{seg_r[FW-1]}}, seg_r[FW-1:8]};
  wire [FW-1:0] fpa = switch_reg ? seg_f : fp0;
  wire [FW-1:0] mul_b_value = switch_reg ? seg_rs : rp0s;
  wire [OW:0] steps_after = `CPG_BLOCK_LEN - {1'b0, switch_offset_reg};
  wire [OW:0] mul_m_value = switch_reg ? steps_after : `CPG_BLOCK_LEN;

  // ---------------------------------------------------------------------------
  // MAC program
  // ---------------------------------------------------------------------------
  reg [2:0] mac_state_reg;
  reg [3:0] row_reg;
  reg [1:0] slot_reg;
  reg [1:0] limb_x_reg;
  reg limb_y_reg;
  reg [2:0] norm_reg;
  reg [1:0] wait_reg;
  reg mac_done_reg;

  // row table
  reg [1:0] row_cond;
  reg [1:0] row_adds;
  reg [19:0] row_src;
  reg [3:0] row_sub;
  reg row_mul;
  reg [1:0] row_x;
  reg [1:0] row_y;
  reg row_y_two;
  reg [2:0] row_norm;
  reg [3:0] row_dest;

  always @(*) begin
    row_cond  = C_ALWAYS;
    row_adds  = 2'd1;
    row_src   = {S_ZERO, S_ZERO, S_ZERO, S_ZERO};
    row_sub   = 4'b0000;
    row_mul   = 1'b0;
    row_x     = X_F0;
    row_y     = Y_K;
    row_y_two = 1'b0;
    row_norm  = 3'd3;
    row_dest  = D_RP1;
    case (row_reg)
      4'd0: begin
        row_src  = {S_ZERO, S_ZERO, S_BASE_J, S_BASE_RP};
        row_dest = D_RP1;
      end
      4'd1: begin
        row_src  = {S_ZERO, S_ZERO, S_CORR_DF, S_BASE_FO};
        row_dest = D_FO1;
      end
      4'd2: begin
        row_src  = {S_ZERO, S_ZERO, S_CORR_DR, S_BASE_RO};
        row_dest = D_RO1;
      end
      4'd3: begin
        row_src  = {S_ZERO, S_ZERO, S_CORR_DG, S_BASE_GDLL};
        row_norm = 3'd1;
        row_dest = D_GDLL1;
      end
      4'd4: begin
        row_cond = C_SEG;
        row_src  = {S_ZERO, S_ZERO, S_KBASE, S_SEG_START};
        row_sub  = 4'b0010;
        row_dest = D_SEGD;
      end
      4'd5: begin
        row_src  = {S_ZERO, S_ZERO, S_FO1, S_FP0};
        row_dest = D_F0;
      end
      4'd6: begin
        row_adds  = 2'd3;
        row_src   = {S_KFIX, S_GDLL1_HI, S_GSEG0_HI, S_GNOM_HI};
        row_mul   = 1'b1;
        row_x     = X_F0;
        row_y     = Y_K;
        row_y_two = 1'b1;
        row_norm  = 3'd6;
        row_dest  = D_G0;
      end
      4'd7: begin
        row_src  = {S_ZERO, S_ZERO, S_RO1S, S_RP0S};
        row_dest = D_RINC0;
      end
      4'd8: begin
        row_cond = C_SWITCH_MID;
        row_src  = {S_ZERO, S_ZERO, S_FO1, S_SEG_F};
        row_mul  = 1'b1;
        row_x    = X_RO1S;
        row_y    = Y_N;
        row_dest = D_FSW;
      end
      4'd9: begin
        row_cond  = C_SWITCH_MID;
        row_adds  = 2'd3;
        row_src   = {S_KFIX, S_GDLL1_HI, S_SEG_G_HI, S_GNOM_HI};
        row_mul   = 1'b1;
        row_x     = X_FSW;
        row_y     = Y_K;
        row_y_two = 1'b1;
        row_norm  = 3'd6;
        row_dest  = D_GSW;
      end
      4'd10: begin
        row_cond = C_SWITCH_MID;
        row_src  = {S_ZERO, S_ZERO, S_RO1S, S_SEG_RS};
        row_dest = D_RINC1;
      end
      4'd11: begin
        row_adds = 2'd0;
        row_src  = {S_ZERO, S_ZERO, S_ZERO, S_FO1};
        row_mul  = 1'b1;
        row_x    = X_RO1S;
        row_y    = Y_1024;
        row_dest = D_FOEND;
      end
      default: begin
        row_adds = 2'd0;
        row_src  = {S_ZERO, S_ZERO, S_ZERO, S_FPA};
        row_mul  = 1'b1;
        row_x    = X_B;
        row_y    = Y_M;
        row_dest = D_FPEND;
      end
    endcase
  end

  wire row_enabled = (row_cond == C_ALWAYS) || (row_cond == C_SEG && seg_present_reg) ||
      (row_cond == C_SWITCH_MID && switch_mid_reg);

  // multiplier operands
  reg [FW-1:0] mul_x_value;
  reg [31:0] mul_y_value;

  always @(*) begin
    case (row_x)
      X_F0:    mul_x_value = f0_reg;
      X_FSW:   mul_x_value = fsw_reg;
      X_RO1S:  mul_x_value = ro1s;
      default: mul_x_value = mul_b_value;
    endcase
    case (row_y)
      Y_K:     mul_y_value = kaid_reg;
      Y_N:     mul_y_value = {{(32 - OW) {1'b0}}, switch_offset_reg};
      Y_1024:  mul_y_value = `CPG_BLOCK_LEN;
      default: mul_y_value = {{(31 - OW) {1'b0}}, mul_m_value};
    endcase
  end

  // operand sources, extended to 112 bits
  wire [  4:0] slot_src = row_src[slot_reg*5+:5];
  reg  [111:0] operand_value;

  always @(*) begin
    case (slot_src)
      S_BASE_RP:   operand_value = {{48{base_rp[FW-1]}}, base_rp};
      S_BASE_J:    operand_value = start_reg ? 112'd0 : {{80{base_j[`CPG_JERK_W-1]}}, base_j};
      S_BASE_FO:   operand_value = {{48{base_fo[FW-1]}}, base_fo};
      S_CORR_DF:   operand_value = apply_corr_reg ? {{48{corr_df[FW-1]}}, corr_df} : 112'd0;
      S_BASE_RO:   operand_value = {{48{base_ro[FW-1]}}, base_ro};
      S_CORR_DR:   operand_value = apply_corr_reg ? {{64{corr_dr[47]}}, corr_dr} : 112'd0;
      S_BASE_GDLL: operand_value = {{80{base_gdll[31]}}, base_gdll};
      S_CORR_DG:   operand_value = apply_corr_reg ? {{80{corr_dg[31]}}, corr_dg} : 112'd0;
      S_SEG_START: operand_value = {48'd0, seg_start_index};
      S_KBASE:     operand_value = {48'd0, block_reg, {OW{1'b0}}};
      S_FP0:       operand_value = {{48{fp0[FW-1]}}, fp0};
      S_FO1:       operand_value = {{48{fo1_reg[FW-1]}}, fo1_reg};
      S_GNOM_HI:   operand_value = {10'd0, code_nom_reg, 62'd0};
      S_GSEG0_HI:  operand_value = {{18{gseg0[31]}}, gseg0, 62'd0};
      S_GDLL1_HI:  operand_value = {{18{gdll1_reg[31]}}, gdll1_reg, 62'd0};
      S_KFIX:      operand_value = mul_x_value[FW-1] ? {16'd0, kaid_reg, 64'd0} : 112'd0;
      S_RP0S:      operand_value = {{48{rp0s[FW-1]}}, rp0s};
      S_RO1S:      operand_value = {{48{ro1s[FW-1]}}, ro1s};
      S_SEG_F:     operand_value = {{48{seg_f[FW-1]}}, seg_f};
      S_SEG_G_HI:  operand_value = {{18{seg_g[31]}}, seg_g, 62'd0};
      S_SEG_RS:    operand_value = {{48{seg_rs[FW-1]}}, seg_rs};
      S_FPA:       operand_value = {{48{fpa[FW-1]}}, fpa};
      default:     operand_value = 112'd0;
    endcase
  end

  wire         slot_sub = row_sub[slot_reg] || (slot_src == S_KFIX && mul_x_value[FW-1]);

  // registered MAC controls
  reg          mac_load_reg;
  reg          mac_add_reg;
  reg  [111:0] mac_operand_reg;
  reg          mac_carry_reg;
  reg          mac_mul_reg;
  reg  [ 15:0] mac_a_reg;
  reg  [ 15:0] mac_b_reg;
  reg  [  2:0] mac_column_reg;
  reg          mac_norm_reg;
  reg  [  2:0] mac_norm_limb_reg;
  // results are at most 102 bits wide
  /* verilator lint_off UNUSEDSIGNAL */
  wire [111:0] mac_result;
  /* verilator lint_on UNUSEDSIGNAL */

  wire         issue_add = (mac_state_reg == M_ADD);
  wire         issue_mul = (mac_state_reg == M_MUL);
  wire         issue_norm = (mac_state_reg == M_NORM);

  always @(posedge clk) begin
    mac_load_reg      <= issue_add && (slot_reg == 2'd0);
    mac_add_reg       <= issue_add && (slot_reg != 2'd0);
    mac_operand_reg   <= slot_sub ? ~operand_value : operand_value;
    mac_carry_reg     <= slot_sub;
    mac_mul_reg       <= issue_mul;
    mac_a_reg         <= mul_x_value[limb_x_reg*16+:16];
    mac_b_reg         <= mul_y_value[limb_y_reg*16+:16];
    mac_column_reg    <= {1'b0, limb_x_reg} + {2'b00, limb_y_reg};
    mac_norm_reg      <= issue_norm;
    mac_norm_limb_reg <= norm_reg;
  end

  cpg_corr_mac u_mac (
      .clk       (clk),
      .op_load   (mac_load_reg),
      .op_add    (mac_add_reg),
      .operand   (mac_operand_reg),
      .carry_in  (mac_carry_reg),
      .op_mul    (mac_mul_reg),
      .mul_a     (mac_a_reg),
      .mul_b     (mac_b_reg),
      .mul_column(mac_column_reg),
      .op_norm   (mac_norm_reg),
      .norm_limb (mac_norm_limb_reg),
      .result    (mac_result)
  );

  // sequencer
  wire mac_go = (state_reg == P_LOOKUP) && lookups_done && !halt;

  always @(posedge clk) begin
    if (!rst_n || halt) begin
      mac_state_reg <= M_IDLE;
      mac_done_reg  <= 1'b0;
    end else begin
      mac_done_reg <= 1'b0;
      case (mac_state_reg)
        M_IDLE: begin
          if (mac_go) begin
            mac_state_reg <= M_ROW;
            row_reg       <= 4'd0;
          end
        end
        M_ROW: begin
          if (row_reg == ROWS) begin
            mac_state_reg <= M_IDLE;
            mac_done_reg  <= 1'b1;
          end else if (row_enabled) begin
            mac_state_reg <= M_ADD;
            slot_reg      <= 2'd0;
          end else begin
            row_reg <= row_reg + 1'b1;
          end
        end
        M_ADD: begin
          if (slot_reg == row_adds) begin
            if (row_mul) begin
              mac_state_reg <= M_MUL;
              limb_x_reg    <= 2'd0;
              limb_y_reg    <= 1'b0;
            end else begin
              mac_state_reg <= M_WAIT;
              wait_reg      <= 2'd1;
            end
          end else begin
            slot_reg <= slot_reg + 1'b1;
          end
        end
        M_MUL: begin
          if (limb_x_reg == 2'd3 && (limb_y_reg || !row_y_two)) begin
            mac_state_reg <= M_WAIT;
            wait_reg      <= 2'd2;
          end else if (limb_x_reg == 2'd3) begin
            limb_x_reg <= 2'd0;
            limb_y_reg <= 1'b1;
          end else begin
            limb_x_reg <= limb_x_reg + 1'b1;
          end
        end
        M_WAIT: begin
          // operands reach the MAC a cycle late and products another cycle later
          if (wait_reg == 2'd0) begin
            mac_state_reg <= M_NORM;
            norm_reg      <= 3'd0;
          end else begin
            wait_reg <= wait_reg - 1'b1;
          end
        end
        M_NORM: begin
          if (norm_reg == row_norm - 1'b1) begin
            mac_state_reg <= M_STORE;
            wait_reg      <= 2'd2;
          end else begin
            norm_reg <= norm_reg + 1'b1;
          end
        end
        M_STORE: begin
          if (wait_reg != 2'd0) begin
            wait_reg <= wait_reg - 1'b1;
          end else begin
            mac_state_reg <= (row_reg == DECIDE_ROW) ? M_DECIDE : M_ROW;
            row_reg       <= row_reg + 1'b1;
          end
        end
        default: begin
          mac_state_reg <= M_ROW;
        end
      endcase
    end
  end

  wire store_now = (mac_state_reg == M_STORE) && (wait_reg == 2'd0);

  always @(posedge clk) begin
    if (store_now) begin
      case (row_dest)
        D_RP1:   rp1_reg <= mac_result[FW-1:0];
        D_FO1:   fo1_reg <= mac_result[FW-1:0];
        D_RO1:   ro1_reg <= mac_result[FW-1:0];
        D_GDLL1: gdll1_reg <= mac_result[31:0];
        D_SEGD:  seg_diff_reg <= mac_result[FW-1:0];
        D_F0:    f0_reg <= mac_result[FW-1:0];
        D_G0:    g0_reg <= mac_result[AID_SHIFT+GW-1:AID_SHIFT];
        D_RINC0: rinc0_reg <= mac_result[FW-1:0];
        D_FSW:   fsw_reg <= mac_result[FW-1:0];
        D_GSW:   gsw_reg <= mac_result[AID_SHIFT+GW-1:AID_SHIFT];
        D_RINC1: rinc1_reg <= mac_result[FW-1:0];
        D_FOEND: fo_end_reg <= mac_result[FW-1:0];
        default: fp_end_reg <= mac_result[FW-1:0];
      endcase
    end
  end

  // segment switch decision between rows 4 and 5
  wire seg_is_late = seg_diff_reg[FW-1];
  wire seg_in_block = !seg_diff_reg[FW-1] && (seg_diff_reg[FW-1:OW] == {(FW - OW) {1'b0}});

  always @(posedge clk) begin
    if (mac_go) begin
      switch_reg       <= 1'b0;
      switch_first_reg <= 1'b0;
      switch_mid_reg   <= 1'b0;
      seg_late_reg     <= 1'b0;
    end else if (mac_state_reg == M_DECIDE) begin
      switch_reg <= seg_present_reg && (seg_is_late || seg_in_block);
      switch_first_reg  <= seg_present_reg && (seg_is_late ||
          (seg_in_block && seg_diff_reg[OW-1:0] == {OW{1'b0}}));
      switch_mid_reg <= seg_present_reg && seg_in_block && (seg_diff_reg[OW-1:0] != {OW{1'b0}});
      seg_late_reg <= seg_present_reg && seg_is_late;
      switch_offset_reg <= seg_is_late ? {OW{1'b0}} : seg_diff_reg[OW-1:0];
    end
  end

  assign mac_done = mac_done_reg;

  // ---------------------------------------------------------------------------
  // Prep state machine
  // ---------------------------------------------------------------------------
  integer ch;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= P_IDLE;
      running_reg    <= {NUM_CH{1'b0}};
      start_late_reg <= {NUM_CH{1'b0}};
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        run_reg[ch]     <= {`CPG_RUN_W{1'b0}};
        cmd_seq_reg[ch] <= {`CPG_SEQ_W{1'b0}};
      end
      mbox_req_reg  <= 1'b0;
      ctab_req_reg  <= 1'b0;
      seg_req_reg   <= 1'b0;
      tcfg_req_reg  <= 1'b0;
      mbox_owed_reg <= 1'b0;
      ctab_owed_reg <= 1'b0;
      seg_owed_reg  <= 1'b0;
      tcfg_owed_reg <= 1'b0;
      ctxa_read_reg <= 1'b0;
      ctxb_req_reg  <= 1'b0;
      ctxb_done_reg <= 1'b0;
      kind_reg      <= `CPG_PLAN_SKIP;
      start_reg     <= 1'b0;
    end else begin
      ctxa_read_reg <= 1'b0;

      // handshakes run on through a halt, so no request or response is lost
      if (mbox_req_reg && mbox_req_ready) begin
        mbox_req_reg  <= 1'b0;
        mbox_owed_reg <= 1'b1;
      end
      if (mbox_rsp_valid) begin
        mbox_owed_reg <= 1'b0;
      end
      if (ctab_req_reg && ctab_req_ready) begin
        ctab_req_reg  <= 1'b0;
        ctab_owed_reg <= 1'b1;
      end
      if (ctab_rsp_valid) begin
        ctab_owed_reg <= 1'b0;
      end
      if (seg_req_reg && seg_req_ready) begin
        seg_req_reg  <= 1'b0;
        seg_owed_reg <= 1'b1;
      end
      if (seg_rsp_valid) begin
        seg_owed_reg <= 1'b0;
      end
      if (tcfg_req_reg && tcfg_req_ready) begin
        tcfg_req_reg  <= 1'b0;
        tcfg_owed_reg <= 1'b1;
      end
      if (tcfg_rsp_valid) begin
        tcfg_owed_reg <= 1'b0;
      end
      if (ctxb_req_reg && ctxb_read_grant) begin
        ctxb_req_reg  <= 1'b0;
        ctxb_done_reg <= 1'b1;
      end

      if (halt) begin
        state_reg    <= P_DRAIN;
        running_reg  <= {NUM_CH{1'b0}};
        ctxb_req_reg <= 1'b0;
      end else begin
        case (state_reg)
          P_IDLE: begin
            if (begin_valid) begin
              state_reg      <= P_MBOX;
              channel_reg    <= {CH_AW{1'b0}};
              block_reg      <= begin_block;
              block_prev_reg <= begin_block - 1'b1;
              block_next_reg <= begin_block + 1'b1;
              mbox_req_reg   <= 1'b1;
            end
          end
          P_MBOX: begin
            if (mbox_rsp_valid) begin
              state_reg <= P_DECIDE;
            end
          end
          P_DECIDE: begin
            start_reg     <= do_start;
            ctxb_done_reg <= 1'b0;
            if (cmd_new) begin
              cmd_seq_reg[channel_reg] <= cmd_seq_in_reg;
            end
            if (do_start) begin
              running_reg[channel_reg]    <= 1'b1;
              run_reg[channel_reg]        <= cmd_run_in_reg;
              start_late_reg[channel_reg] <= !cmd_on_time;
              kind_reg                    <= `CPG_PLAN_RUN;
              state_reg                   <= P_LOOKUP;
              seg_req_reg                 <= 1'b1;
              tcfg_req_reg                <= 1'b1;
            end else if (do_stop) begin
              running_reg[channel_reg] <= 1'b0;
              kind_reg                 <= `CPG_PLAN_STOP;
              state_reg                <= P_STOP_READ;
              ctxb_req_reg             <= 1'b1;
            end else if (keep_running) begin
              kind_reg      <= `CPG_PLAN_RUN;
              state_reg     <= P_LOOKUP;
              ctab_req_reg  <= 1'b1;
              seg_req_reg   <= 1'b1;
              tcfg_req_reg  <= 1'b1;
              ctxa_read_reg <= 1'b1;
              ctxb_req_reg  <= 1'b1;
            end else begin
              kind_reg  <= `CPG_PLAN_SKIP;
              state_reg <= P_PLAN;
            end
          end
          P_LOOKUP: begin
            if (mac_go) begin
              state_reg <= P_MAC;
            end
          end
          P_MAC: begin
            if (mac_done) begin
              state_reg <= P_WRITE;
            end
          end
          P_WRITE: begin
            state_reg <= P_PLAN;
          end
          P_STOP_READ: begin
            if (ctxb_done_reg) begin
              state_reg <= P_PLAN;
            end
          end
          P_PLAN: begin
            if (plan_take) begin
              state_reg    <= P_MBOX;
              mbox_req_reg <= 1'b1;
              if (channel_reg == LAST_CH) begin
                channel_reg    <= {CH_AW{1'b0}};
                block_prev_reg <= block_reg;
                block_reg      <= block_next_reg;
                block_next_reg <= block_next_reg + 1'b1;
              end else begin
                channel_reg <= channel_reg + 1'b1;
              end
            end
          end
          default: begin
            // halt: wait until every lookup has been answered
            if (!anything_owed) begin
              state_reg <= P_IDLE;
            end
          end
        endcase
      end
    end
  end

  // captured lookup data
  always @(posedge clk) begin
    if (mbox_rsp_valid) begin
      cmd_seq_in_reg   <= cmd_seq_rsp;
      cmd_run_in_reg   <= mbox_rsp_data[`CPG_CMD_RUN];
      cmd_kind_in_reg  <= mbox_rsp_data[`CPG_CMD_KIND];
      cmd_block_in_reg <= mbox_rsp_data[`CPG_CMD_BLOCK];
      cmd_state_reg    <= mbox_rsp_data[`CPG_CMD_STATE];
    end
    if (ctab_rsp_valid) begin
      corr_reg <= ctab_rsp_data;
    end
    if (seg_rsp_valid) begin
      seg_present_reg <= seg_rsp_present;
      seg_reg         <= seg_rsp_data;
    end
    if (tcfg_rsp_valid) begin
      code_len_reg <= tcfg_rsp_data[`CPG_TCFG_CODE_LEN];
      sec_len_reg  <= tcfg_rsp_data[`CPG_TCFG_SEC_LEN];
      boc_reg      <= tcfg_rsp_data[`CPG_TCFG_BOC];
      kaid_reg     <= tcfg_rsp_data[`CPG_TCFG_KAID];
      code_nom_reg <= tcfg_rsp_data[`CPG_TCFG_CODE_NOM];
    end
    if (mac_go) begin
      apply_corr_reg <= corr_apply;
      late_corr_reg  <= corr_late;
    end
  end

  // events
  reg late_corr_event_reg;
  reg seg_late_event_reg;
  reg seg_pop_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      late_corr_event_reg <= 1'b0;
      seg_late_event_reg  <= 1'b0;
      seg_pop_reg         <= 1'b0;
    end else begin
      late_corr_event_reg <= mac_go && corr_late;
      seg_late_event_reg <= (mac_state_reg == M_DECIDE) && seg_present_reg && seg_is_late && !halt;
      seg_pop_reg         <= (mac_state_reg == M_DECIDE) && seg_present_reg &&
          (seg_is_late || seg_in_block) && !halt;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  wire [FW-1:0] rp_end = switch_reg ? seg_r : rp1_reg;
  wire [`CPG_JERK_W-1:0] j_end = switch_reg ? seg_j : base_j;
  wire [`CPG_CODE_CORR_W-1:0] gseg_end = switch_reg ? seg_g : base_gseg;
  wire [`CPG_SEQ_W-1:0] seq_end = apply_corr_reg ? corr_reg[`CPG_CORR_SEQ] : corr_last_seq;
  wire seen_end = !start_reg && (apply_corr_reg || corr_seen);
  wire seen_even_end = corr_odd ? !start_reg && seen_even : seen_end;
  wire seen_odd_end = corr_odd ? seen_end : !start_reg && seen_odd;
  wire [`CPG_SEQ_W-1:0] seq_even_end = corr_odd ? last_seq_even : seq_end;
  wire [`CPG_SEQ_W-1:0] seq_odd_end = corr_odd ? seq_end : last_seq_odd;
  wire [`CPG_BLOCK_W-1:0] corr_block_end = apply_corr_reg ? corr_reg[`CPG_CORR_BLOCK] : corr_last_block;
  wire [`CPG_BLOCK_W-1:0] corr_block_even_end = corr_odd ? last_block_even : corr_block_end;
  wire [`CPG_BLOCK_W-1:0] corr_block_odd_end = corr_odd ? corr_block_end : last_block_odd;

  assign ctxa_wdata = {
    corr_block_odd_end,
    corr_block_even_end,
    seen_odd_end,
    seq_odd_end,
    seen_even_end,
    seq_even_end,
    gdll1_reg,
    gseg_end,
    j_end,
    ro1_reg,
    rp_end,
    fo_end_reg,
    fp_end_reg
  };

  // running context of a start
  reg  [`CPG_CTXB_W-1:0] start_ctx;
  wire [  `CPG_PN_W-1:0] seed = cmd_state_reg[`CPG_NCO_PN];

  always @(*) begin
    start_ctx = {`CPG_CTXB_W{1'b0}};
    start_ctx[`CPG_CTXB_PHASE] = cmd_state_reg[`CPG_NCO_PHASE];
    start_ctx[`CPG_CTXB_CODE_FRAC] = cmd_state_reg[`CPG_NCO_CODE_FRAC];
    start_ctx[`CPG_CTXB_CODE_CHIP] = cmd_state_reg[`CPG_NCO_CODE_CHIP];
    start_ctx[`CPG_CTXB_CODE_PERIOD] = cmd_state_reg[`CPG_NCO_CODE_PERIOD];
    start_ctx[`CPG_CTXB_SEC_INDEX] = cmd_state_reg[`CPG_NCO_SEC_INDEX];
    start_ctx[`CPG_CTXB_PN] = (seed == {`CPG_PN_W{1'b0}}) ? {{(`CPG_PN_W - 1) {1'b0}}, 1'b1} : seed;
    start_ctx[`CPG_CTXB_FLAG_PARTIAL] = 1'b1;
  end

  genvar out;
  generate
    for (out = 0; out < (1 << CH_AW); out = out + 1) begin : g_status
      if (out < NUM_CH) begin : g_real
        assign run[out*`CPG_RUN_W+:`CPG_RUN_W]         = run_reg[out];
        assign cmd_seq[out*`CPG_SEQ_W+:`CPG_SEQ_W]     = cmd_seq_reg[out];
        assign run_pad[out*`CPG_RUN_W+:`CPG_RUN_W]     = run_reg[out];
        assign cmd_seq_pad[out*`CPG_SEQ_W+:`CPG_SEQ_W] = cmd_seq_reg[out];
      end else begin : g_pad
        assign run_pad[out*`CPG_RUN_W+:`CPG_RUN_W]     = {`CPG_RUN_W{1'b0}};
        assign cmd_seq_pad[out*`CPG_SEQ_W+:`CPG_SEQ_W] = {`CPG_SEQ_W{1'b0}};
      end
    end
  endgenerate

  localparam [31:0] BASE_WORD = CH_BASE;
  localparam [`CPG_CH_W-1:0] BASE_ID = BASE_WORD[`CPG_CH_W-1:0];
  wire [`CPG_CH_W-1:0] global_channel = BASE_ID + {{(`CPG_CH_W - CH_AW) {1'b0}}, channel_reg};

  assign mbox_req_valid        = mbox_req_reg;
  assign mbox_req_channel      = global_channel;
  assign ctab_req_valid        = ctab_req_reg;
  assign ctab_req_channel      = global_channel;
  assign ctab_req_parity       = block_reg[0];
  assign seg_req_valid         = seg_req_reg;
  assign seg_req_target        = global_channel;
  assign seg_pop_valid         = seg_pop_reg;
  assign seg_pop_target        = global_channel;
  assign tcfg_req_valid        = tcfg_req_reg;
  assign tcfg_req_target       = global_channel;
  assign ctxb_read_req         = ctxb_req_reg;
  assign ctxb_read_channel     = channel_reg;
  assign plan_valid            = (state_reg == P_PLAN);
  assign plan_kind             = kind_reg;
  assign plan_start            = start_reg;
  assign plan_last             = (channel_reg == LAST_CH);
  assign plan_channel          = channel_reg;
  assign plan_global_channel   = global_channel;
  assign plan_run              = run_now;
  assign plan_block            = block_reg;
  assign plan_block_prev       = block_prev_reg;
  assign plan_block_next       = block_next_reg;
  assign plan_freq             = f0_reg;
  assign plan_rate             = rinc0_reg;
  assign plan_code_rate        = g0_reg;
  assign plan_freq_o           = fo1_reg;
  assign plan_rate_o           = ro1_reg;
  assign plan_code_dll         = gdll1_reg;
  assign plan_switch_mid       = switch_mid_reg;
  assign plan_switch_offset    = switch_offset_reg;
  assign plan_switch_freq      = fsw_reg;
  assign plan_switch_rate      = rinc1_reg;
  assign plan_switch_code_rate = gsw_reg;
  assign plan_late_corr        = late_corr_reg;
  assign plan_seg_late         = seg_late_reg;
  assign plan_code_len         = code_len_reg;
  assign plan_sec_len          = sec_len_reg;
  assign plan_boc              = boc_reg;
  assign plan_start_ctx        = start_ctx;
  assign running               = running_reg;
  assign start_late            = start_late_reg;
  assign late_corr_event       = late_corr_event_reg;
  assign seg_late_event        = seg_late_event_reg;

endmodule
