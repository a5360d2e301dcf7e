// Mitigation registers of one band.
//
// Software writes the staged configuration and puts it in force with an APPLY
// that names a block. We check the block against the block of the latest count
// taken, keep one APPLY pending, and copy the staged words into the in-force
// words when the block's first count enters the chain. In that cycle the chain
// already sees the staged words, so the switch count runs with the new set.
`include "cpg_defs.vh"
`include "cpg_fe_mit_defs.vh"

module cpg_fe_mit_regs (
    input clk,
    input rst_n,

    input                          req_valid,
    input                          req_write,
    input  [`CPG_MIT_OFFSET_W-1:0] req_offset,
    input  [  `CPG_REG_DATA_W-1:0] req_wdata,
    output                         rsp_valid,
    output [  `CPG_REG_DATA_W-1:0] rsp_rdata,
    output                         rsp_error,

    // count entering the chain
    input                         take,
    input                         take_restart,
    input                         take_block_start,
    input  [`CPG_MIT_BLOCK_W-1:0] take_block,
    output                        apply_switch,

    // configuration in force for the entering count
    output                            cfg_blank_enable,
    output [      `CPG_MIT_PRE_W-1:0] cfg_pre,
    output [     `CPG_MIT_POST_W-1:0] cfg_post,
    output [`CPG_MIT_THRESHOLD_W-1:0] cfg_threshold,
    output [      `CPG_MIT_RUN_W-1:0] cfg_max_run,
    output [      `CPG_MIT_RUN_W-1:0] cfg_release,
    output [     `CPG_MIT_MODE_W-1:0] cfg_notch0_mode,
    output [        `CPG_MIT_K_W-1:0] cfg_notch0_k,
    output [        `CPG_MIT_M_W-1:0] cfg_notch0_m,
    output [       `CPG_MIT_ZP_W-1:0] cfg_notch0_zp_re,
    output [       `CPG_MIT_ZP_W-1:0] cfg_notch0_zp_im,
    output [   `CPG_MIT_DETECT_W-1:0] cfg_notch0_detect_on,
    output [   `CPG_MIT_DETECT_W-1:0] cfg_notch0_detect_off,
    output [     `CPG_MIT_MODE_W-1:0] cfg_notch1_mode,
    output [        `CPG_MIT_K_W-1:0] cfg_notch1_k,
    output [        `CPG_MIT_M_W-1:0] cfg_notch1_m,
    output [       `CPG_MIT_ZP_W-1:0] cfg_notch1_zp_re,
    output [       `CPG_MIT_ZP_W-1:0] cfg_notch1_zp_im,
    output [   `CPG_MIT_DETECT_W-1:0] cfg_notch1_detect_on,
    output [   `CPG_MIT_DETECT_W-1:0] cfg_notch1_detect_off,
    output                            cfg_req_auto,
    output [     `CPG_MIT_GAIN_W-1:0] cfg_req_gain,
    output [   `CPG_MIT_TARGET_W-1:0] cfg_req_target,
    output [      `CPG_MIT_MIN_W-1:0] cfg_req_min,

    // chain status
    input                            pulse_event,
    input                            overload_event,
    input                            blanked_event,
    input                            window_open,
    input                            hold,
    input                            notch0_applied,
    input [        `CPG_MIT_Z_W-1:0] notch0_z_re,
    input [        `CPG_MIT_Z_W-1:0] notch0_z_im,
    input [     `CPG_MIT_ZMAG_W-1:0] notch0_zmag,
    input                            notch0_refused_event,
    input [`CPG_MIT_NOTCH_SAT_W-1:0] notch0_sat_inc,
    input                            notch1_applied,
    input [        `CPG_MIT_Z_W-1:0] notch1_z_re,
    input [        `CPG_MIT_Z_W-1:0] notch1_z_im,
    input [     `CPG_MIT_ZMAG_W-1:0] notch1_zmag,
    input                            notch1_refused_event,
    input [`CPG_MIT_NOTCH_SAT_W-1:0] notch1_sat_inc,
    input [     `CPG_MIT_GAIN_W-1:0] gain,
    input [  `CPG_MIT_REQ_SAT_W-1:0] req_sat_inc
);

  localparam DW = `CPG_REG_DATA_W;
  localparam NW = `CPG_MIT_WORDS;
  localparam WW = `CPG_MIT_WORD_W;
  localparam BW = `CPG_MIT_BLOCK_W;
  localparam ZW = `CPG_MIT_Z_W;
  localparam SZW = `CPG_MIT_STATE_Z_W;
  localparam QW = 2 * `CPG_MIT_ZP_W;
  localparam [ZW:0] ROUND_HALF = 1 << (`CPG_MIT_ZP_SHIFT - 1);
  localparam [SZW:0] STATE_Z_MAX = {2'b00, {(SZW - 1) {1'b1}}};
  localparam [SZW:0] STATE_Z_MIN = {2'b11, {(SZW - 1) {1'b0}}};

  // word index of each staged register
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [WW-1:0] word_of(input [`CPG_MIT_OFFSET_W-1:0] offset);
    word_of = offset[WW+1:2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam [WW-1:0] W_BLANK_CTRL = word_of(`CPG_MIT_R_BLANK_CTRL);
  localparam [WW-1:0] W_THRESHOLD = word_of(`CPG_MIT_R_BLANK_THRESHOLD);
  localparam [WW-1:0] W_BLANK_RUN = word_of(`CPG_MIT_R_BLANK_RUN);
  localparam [WW-1:0] W_NOTCH0_CTRL = word_of(`CPG_MIT_R_NOTCH0_CTRL);
  localparam [WW-1:0] W_NOTCH0_Z = word_of(`CPG_MIT_R_NOTCH0_Z);
  localparam [WW-1:0] W_NOTCH0_DETECT = word_of(`CPG_MIT_R_NOTCH0_DETECT);
  localparam [WW-1:0] W_NOTCH1_CTRL = word_of(`CPG_MIT_R_NOTCH1_CTRL);
  localparam [WW-1:0] W_NOTCH1_Z = word_of(`CPG_MIT_R_NOTCH1_Z);
  localparam [WW-1:0] W_NOTCH1_DETECT = word_of(`CPG_MIT_R_NOTCH1_DETECT);
  localparam [WW-1:0] W_REQUANT_CTRL = word_of(`CPG_MIT_R_REQUANT_CTRL);
  localparam [WW-1:0] W_REQUANT_AUTO = word_of(`CPG_MIT_R_REQUANT_AUTO);
  localparam [2**WW-1:0] STAGED_WORDS = (1 << W_BLANK_CTRL) | (1 << W_THRESHOLD) |
      (1 << W_BLANK_RUN) | (1 << W_NOTCH0_CTRL) | (1 << W_NOTCH0_Z) | (1 << W_NOTCH0_DETECT) |
      (1 << W_NOTCH1_CTRL) | (1 << W_NOTCH1_Z) | (1 << W_NOTCH1_DETECT) | (1 << W_REQUANT_CTRL) |
      (1 << W_REQUANT_AUTO);

  // staged and in-force words, field bits only
  reg [DW-1:0] staged_reg[0:NW-1];
  reg [DW-1:0] force_reg[0:NW-1];

  // APPLY
  reg pending_reg;
  reg refused_reg;
  reg cancelled_reg;
  reg forced_reg;
  reg [BW-1:0] pending_block_reg;
  reg [BW-1:0] apply_block_reg;
  reg [BW-1:0] force_block_reg;
  reg [BW-1:0] last_block_reg;

  // zero write, checked over two more cycles
  reg zero_load_reg;
  reg zero_check_reg;
  reg [WW-1:0] zero_word_reg;
  reg [DW-1:0] zero_data_reg;
  reg [QW-1:0] zero_re_square_reg;
  reg [QW-1:0] zero_im_square_reg;

  // counters and status
  reg [DW-1:0] blanked_reg;
  reg [DW-1:0] pulses_reg;
  reg [DW-1:0] overloads_reg;
  reg [DW-1:0] notch0_refused_reg;
  reg [DW-1:0] notch0_sat_reg;
  reg [DW-1:0] notch1_refused_reg;
  reg [DW-1:0] notch1_sat_reg;
  reg [DW-1:0] req_sat_reg;
  reg [SZW-1:0] notch0_state_re_reg;
  reg [SZW-1:0] notch0_state_im_reg;
  reg [SZW-1:0] notch1_state_re_reg;
  reg [SZW-1:0] notch1_state_im_reg;

  // response
  reg rsp_valid_reg;
  reg [DW-1:0] rsp_rdata_reg;
  reg rsp_error_reg;

  wire [WW-1:0] word;
  wire in_force_half;
  wire staged_word;
  wire zero_word;
  wire [BW-1:0] current_block;
  wire [BW-1:0] apply_distance;
  wire apply_write;
  wire apply_ok;
  wire cancel;
  wire [`CPG_MIT_ZP_W-1:0] zero_re;
  wire [`CPG_MIT_ZP_W-1:0] zero_im;
  wire signed [QW-1:0] zero_re_product;
  wire signed [QW-1:0] zero_im_product;
  wire [DW-1:0] zero_sum;
  wire zero_ok;
  wire [DW-1:0] cfg_word[0:NW-1];
  reg [DW-1:0] write_mask;
  reg write_ok;
  reg [DW-1:0] read_data;
  reg mapped;
  reg writable;
  integer w;

  // MIT_NOTCH_ZMAG drops the low bits of |z|^2
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CPG_MIT_ZMAG_SHIFT-1:0] unused_zmag = notch0_zmag[`CPG_MIT_ZMAG_SHIFT-1:0] ^
      notch1_zmag[`CPG_MIT_ZMAG_SHIFT-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // decode
  assign word = req_offset[WW+1:2];
  assign in_force_half = req_offset[6];
  assign staged_word = !req_offset[7] & STAGED_WORDS[word];
  assign zero_word = (word == W_NOTCH0_Z) | (word == W_NOTCH1_Z);

  // The latest count taken includes the one taken in the cycle of the write
  assign current_block = take ? take_block : last_block_reg;
  assign apply_distance = req_wdata - current_block - 1'b1;
  assign apply_write = req_valid & req_write & (req_offset == `CPG_MIT_R_APPLY);
  assign apply_ok = !apply_distance[BW-1];

  assign apply_switch = take & take_block_start & !take_restart & pending_reg &
      (take_block == pending_block_reg);
  assign cancel = take & take_restart & pending_reg;

  always @(*) begin
    case (word)
      W_BLANK_CTRL: write_mask = `CPG_MIT_MASK_BLANK_CTRL;
      W_THRESHOLD: write_mask = `CPG_MIT_MASK_THRESHOLD;
      W_NOTCH0_CTRL, W_NOTCH1_CTRL: write_mask = `CPG_MIT_MASK_NOTCH_CTRL;
      W_REQUANT_CTRL: write_mask = `CPG_MIT_MASK_REQUANT_CTRL;
      W_REQUANT_AUTO: write_mask = `CPG_MIT_MASK_REQUANT_AUTO;
      default: write_mask = {DW{1'b1}};
    endcase
  end

  always @(*) begin
    case (word)
      W_THRESHOLD:
      write_ok = (req_wdata[`CPG_MIT_F_THRESHOLD] >= `CPG_MIT_THRESHOLD_MIN) &
          (req_wdata[`CPG_MIT_F_THRESHOLD] <= `CPG_MIT_THRESHOLD_MAX);
      W_NOTCH0_CTRL, W_NOTCH1_CTRL:
      write_ok = (req_wdata[`CPG_MIT_F_MODE] != `CPG_MIT_MODE_REFUSED) &
          (req_wdata[`CPG_MIT_F_K] >= `CPG_MIT_K_MIN) & (req_wdata[`CPG_MIT_F_K] <= `CPG_MIT_K_MAX) &
          (req_wdata[`CPG_MIT_F_M] >= `CPG_MIT_M_MIN) & (req_wdata[`CPG_MIT_F_M] <= `CPG_MIT_M_MAX);
      W_NOTCH0_DETECT, W_NOTCH1_DETECT:
      write_ok = req_wdata[`CPG_MIT_F_DETECT_OFF] < req_wdata[`CPG_MIT_F_DETECT_ON];
      W_REQUANT_CTRL: write_ok = req_wdata[`CPG_MIT_F_GAIN] != {`CPG_MIT_GAIN_W{1'b0}};
      W_REQUANT_AUTO: write_ok = req_wdata[`CPG_MIT_F_MIN] <= `CPG_MIT_MIN_MAX;
      default: write_ok = 1'b1;
    endcase
  end

  // rnd(z, 8) clamped to 16 bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [SZW-1:0] state_z(input [ZW-1:0] z);
    reg [ ZW:0] rounded;
    reg [SZW:0] value;
    begin
      rounded = {z[ZW-1], z} + ROUND_HALF;
      value   = rounded[ZW:`CPG_MIT_ZP_SHIFT];
      if ($signed(value) > $signed(STATE_Z_MAX)) begin
        state_z = STATE_Z_MAX[SZW-1:0];
      end else if ($signed(value) < $signed(STATE_Z_MIN)) begin
        state_z = STATE_Z_MIN[SZW-1:0];
      end else begin
        state_z = value[SZW-1:0];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    read_data = {DW{1'b0}};
    mapped    = 1'b1;
    writable  = 1'b0;
    if (staged_word) begin
      read_data = in_force_half ? force_reg[word] : staged_reg[word];
      writable  = !in_force_half;
    end else begin
      case (req_offset)
        `CPG_MIT_R_APPLY: begin
          read_data = apply_block_reg;
          writable  = 1'b1;
        end
        `CPG_MIT_R_APPLY_STATUS: begin
          read_data[`CPG_MIT_S_PENDING]   = pending_reg;
          read_data[`CPG_MIT_S_REFUSED]   = refused_reg;
          read_data[`CPG_MIT_S_CANCELLED] = cancelled_reg;
          read_data[`CPG_MIT_S_FORCED]    = forced_reg;
        end
        `CPG_MIT_R_FORCE_BLOCK:    read_data = force_block_reg;
        `CPG_MIT_R_BLANKED:        read_data = blanked_reg;
        `CPG_MIT_R_PULSES:         read_data = pulses_reg;
        `CPG_MIT_R_OVERLOADS:      read_data = overloads_reg;
        `CPG_MIT_R_STATUS: begin
          read_data[`CPG_MIT_S_APPLIED0] = notch0_applied;
          read_data[`CPG_MIT_S_APPLIED1] = notch1_applied;
          read_data[`CPG_MIT_S_OPEN]     = window_open;
          read_data[`CPG_MIT_S_HOLD]     = hold;
        end
        `CPG_MIT_R_NOTCH0_STATE_Z: read_data = {notch0_state_im_reg, notch0_state_re_reg};
        `CPG_MIT_R_NOTCH0_ZMAG:    read_data = notch0_zmag[`CPG_MIT_ZMAG_SHIFT+:DW];
        `CPG_MIT_R_NOTCH0_REFUSED: read_data = notch0_refused_reg;
        `CPG_MIT_R_NOTCH0_SAT:     read_data = notch0_sat_reg;
        `CPG_MIT_R_NOTCH1_STATE_Z: read_data = {notch1_state_im_reg, notch1_state_re_reg};
        `CPG_MIT_R_NOTCH1_ZMAG:    read_data = notch1_zmag[`CPG_MIT_ZMAG_SHIFT+:DW];
        `CPG_MIT_R_NOTCH1_REFUSED: read_data = notch1_refused_reg;
        `CPG_MIT_R_NOTCH1_SAT:     read_data = notch1_sat_reg;
        `CPG_MIT_R_GAIN:           read_data[`CPG_MIT_GAIN_W-1:0] = gain;
        `CPG_MIT_R_REQUANT_SAT:    read_data = req_sat_reg;
        default:                   mapped = 1'b0;
      endcase
    end
  end

  // Zero words need |zp|^2, which takes a multiply and an add, so their write
  // is checked and committed two cycles after the request and answered then.
  assign zero_re = zero_data_reg[`CPG_MIT_F_ZP_RE];
  assign zero_im = zero_data_reg[`CPG_MIT_F_ZP_IM];
  assign zero_re_product = $signed(zero_re) * $signed(zero_re);
  assign zero_im_product = $signed(zero_im) * $signed(zero_im);
  assign zero_sum = zero_re_square_reg + zero_im_square_reg;
  assign zero_ok = zero_sum <= `CPG_MIT_ZP_LIMIT;

  always @(posedge clk) begin
    if (!rst_n) begin
      zero_load_reg  <= 1'b0;
      zero_check_reg <= 1'b0;
    end else begin
      zero_load_reg  <= req_valid & req_write & staged_word & !in_force_half & zero_word;
      zero_check_reg <= zero_load_reg;
    end
  end

  always @(posedge clk) begin
    if (req_valid) begin
      zero_word_reg <= word;
      zero_data_reg <= req_wdata;
    end
    if (zero_load_reg) begin
      zero_re_square_reg <= zero_re_product;
      zero_im_square_reg <= zero_im_product;
    end
  end

  // staged and in-force words
  always @(posedge clk) begin
    if (!rst_n) begin
      for (w = 0; w < NW; w = w + 1) begin
        staged_reg[w] <= {DW{1'b0}};
        force_reg[w]  <= {DW{1'b0}};
      end
      staged_reg[W_THRESHOLD] <= {{(DW - `CPG_MIT_THRESHOLD_W) {1'b0}}, `CPG_MIT_RESET_THRESHOLD};
      staged_reg[W_BLANK_RUN] <= `CPG_MIT_RESET_BLANK_RUN;
      staged_reg[W_NOTCH0_CTRL] <= `CPG_MIT_RESET_NOTCH_CTRL;
      staged_reg[W_NOTCH0_DETECT] <= `CPG_MIT_RESET_DETECT;
      staged_reg[W_NOTCH1_CTRL] <= `CPG_MIT_RESET_NOTCH_CTRL;
      staged_reg[W_NOTCH1_DETECT] <= `CPG_MIT_RESET_DETECT;
      staged_reg[W_REQUANT_CTRL] <= `CPG_MIT_RESET_REQUANT_CTRL;
      staged_reg[W_REQUANT_AUTO] <= `CPG_MIT_RESET_REQUANT_AUTO;
      force_reg[W_THRESHOLD] <= {{(DW - `CPG_MIT_THRESHOLD_W) {1'b0}}, `CPG_MIT_RESET_THRESHOLD};
      force_reg[W_BLANK_RUN] <= `CPG_MIT_RESET_BLANK_RUN;
      force_reg[W_NOTCH0_CTRL] <= `CPG_MIT_RESET_NOTCH_CTRL;
      force_reg[W_NOTCH0_DETECT] <= `CPG_MIT_RESET_DETECT;
      force_reg[W_NOTCH1_CTRL] <= `CPG_MIT_RESET_NOTCH_CTRL;
      force_reg[W_NOTCH1_DETECT] <= `CPG_MIT_RESET_DETECT;
      force_reg[W_REQUANT_CTRL] <= `CPG_MIT_RESET_REQUANT_CTRL;
      force_reg[W_REQUANT_AUTO] <= `CPG_MIT_RESET_REQUANT_AUTO;
    end else begin
      if (req_valid & req_write & staged_word & !in_force_half & !zero_word & write_ok) begin
        staged_reg[word] <= req_wdata & write_mask;
      end
      if (zero_check_reg & zero_ok) begin
        staged_reg[zero_word_reg] <= zero_data_reg;
      end
      if (apply_switch) begin
        for (w = 0; w < NW; w = w + 1) begin
          force_reg[w] <= staged_reg[w];
        end
      end
    end
  end

  // APPLY, pending and status bits. An accepted APPLY wins over the switch or
  // the cancel of the one pending before it.
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg       <= 1'b0;
      refused_reg       <= 1'b0;
      cancelled_reg     <= 1'b0;
      forced_reg        <= 1'b0;
      pending_block_reg <= {BW{1'b0}};
      apply_block_reg   <= {BW{1'b0}};
      force_block_reg   <= {BW{1'b0}};
      last_block_reg    <= {BW{1'b0}};
    end else begin
      if (take) begin
        last_block_reg <= take_block;
      end
      if (apply_switch) begin
        forced_reg      <= 1'b1;
        force_block_reg <= pending_block_reg;
      end
      if (apply_write & apply_ok) begin
        pending_reg       <= 1'b1;
        refused_reg       <= 1'b0;
        cancelled_reg     <= 1'b0;
        pending_block_reg <= req_wdata;
        apply_block_reg   <= req_wdata;
      end else begin
        if (apply_switch | cancel) begin
          pending_reg <= 1'b0;
        end
        if (cancel) begin
          cancelled_reg <= 1'b1;
        end
        if (apply_write) begin
          refused_reg <= 1'b1;
        end
      end
    end
  end

  // counters
  always @(posedge clk) begin
    if (!rst_n) begin
      blanked_reg        <= {DW{1'b0}};
      pulses_reg         <= {DW{1'b0}};
      overloads_reg      <= {DW{1'b0}};
      notch0_refused_reg <= {DW{1'b0}};
      notch0_sat_reg     <= {DW{1'b0}};
      notch1_refused_reg <= {DW{1'b0}};
      notch1_sat_reg     <= {DW{1'b0}};
      req_sat_reg        <= {DW{1'b0}};
    end else begin
      blanked_reg        <= blanked_reg + blanked_event;
      pulses_reg         <= pulses_reg + pulse_event;
      overloads_reg      <= overloads_reg + overload_event;
      notch0_refused_reg <= notch0_refused_reg + notch0_refused_event;
      notch0_sat_reg     <= notch0_sat_reg + {{(DW - `CPG_MIT_NOTCH_SAT_W) {1'b0}}, notch0_sat_inc};
      notch1_refused_reg <= notch1_refused_reg + notch1_refused_event;
      notch1_sat_reg     <= notch1_sat_reg + {{(DW - `CPG_MIT_NOTCH_SAT_W) {1'b0}}, notch1_sat_inc};
      req_sat_reg        <= req_sat_reg + {{(DW - `CPG_MIT_REQ_SAT_W) {1'b0}}, req_sat_inc};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      notch0_state_re_reg <= {SZW{1'b0}};
      notch0_state_im_reg <= {SZW{1'b0}};
      notch1_state_re_reg <= {SZW{1'b0}};
      notch1_state_im_reg <= {SZW{1'b0}};
    end else begin
      notch0_state_re_reg <= state_z(notch0_z_re);
      notch0_state_im_reg <= state_z(notch0_z_im);
      notch1_state_re_reg <= state_z(notch1_z_re);
      notch1_state_im_reg <= state_z(notch1_z_im);
    end
  end

  // access
  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
      rsp_rdata_reg <= {DW{1'b0}};
      rsp_error_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= (req_valid & !(req_write & staged_word & !in_force_half & zero_word)) |
          zero_check_reg;
      if (zero_check_reg) begin
        rsp_error_reg <= !zero_ok;
        rsp_rdata_reg <= {DW{1'b0}};
      end else if (req_valid) begin
        rsp_error_reg <= !mapped | (req_write & (!writable | !write_ok));
        rsp_rdata_reg <= (req_write | !mapped) ? {DW{1'b0}} : read_data;
      end
    end
  end

  // configuration for the entering count
  genvar g;
  generate
    for (g = 0; g < NW; g = g + 1) begin : g_cfg
      assign cfg_word[g] = apply_switch ? staged_reg[g] : force_reg[g];
    end
  endgenerate

  assign cfg_blank_enable      = cfg_word[W_BLANK_CTRL][`CPG_MIT_F_BLANK_EN];
  assign cfg_pre               = cfg_word[W_BLANK_CTRL][`CPG_MIT_F_PRE];
  assign cfg_post              = cfg_word[W_BLANK_CTRL][`CPG_MIT_F_POST];
  assign cfg_threshold         = cfg_word[W_THRESHOLD][`CPG_MIT_F_THRESHOLD];
  assign cfg_max_run           = cfg_word[W_BLANK_RUN][`CPG_MIT_F_MAX_RUN];
  assign cfg_release           = cfg_word[W_BLANK_RUN][`CPG_MIT_F_RELEASE];
  assign cfg_notch0_mode       = cfg_word[W_NOTCH0_CTRL][`CPG_MIT_F_MODE];
  assign cfg_notch0_k          = cfg_word[W_NOTCH0_CTRL][`CPG_MIT_F_K];
  assign cfg_notch0_m          = cfg_word[W_NOTCH0_CTRL][`CPG_MIT_F_M];
  assign cfg_notch0_zp_re      = cfg_word[W_NOTCH0_Z][`CPG_MIT_F_ZP_RE];
  assign cfg_notch0_zp_im      = cfg_word[W_NOTCH0_Z][`CPG_MIT_F_ZP_IM];
  assign cfg_notch0_detect_on  = cfg_word[W_NOTCH0_DETECT][`CPG_MIT_F_DETECT_ON];
  assign cfg_notch0_detect_off = cfg_word[W_NOTCH0_DETECT][`CPG_MIT_F_DETECT_OFF];
  assign cfg_notch1_mode       = cfg_word[W_NOTCH1_CTRL][`CPG_MIT_F_MODE];
  assign cfg_notch1_k          = cfg_word[W_NOTCH1_CTRL][`CPG_MIT_F_K];
  assign cfg_notch1_m          = cfg_word[W_NOTCH1_CTRL][`CPG_MIT_F_M];
  assign cfg_notch1_zp_re      = cfg_word[W_NOTCH1_Z][`CPG_MIT_F_ZP_RE];
  assign cfg_notch1_zp_im      = cfg_word[W_NOTCH1_Z][`CPG_MIT_F_ZP_IM];
  assign cfg_notch1_detect_on  = cfg_word[W_NOTCH1_DETECT][`CPG_MIT_F_DETECT_ON];
  assign cfg_notch1_detect_off = cfg_word[W_NOTCH1_DETECT][`CPG_MIT_F_DETECT_OFF];
  assign cfg_req_auto          = cfg_word[W_REQUANT_CTRL][`CPG_MIT_F_AUTO];
  assign cfg_req_gain          = cfg_word[W_REQUANT_CTRL][`CPG_MIT_F_GAIN];
  assign cfg_req_target        = cfg_word[W_REQUANT_AUTO][`CPG_MIT_F_TARGET];
  assign cfg_req_min           = cfg_word[W_REQUANT_AUTO][`CPG_MIT_F_MIN];

  assign rsp_valid             = rsp_valid_reg;
  assign rsp_rdata             = rsp_rdata_reg;
  assign rsp_error             = rsp_error_reg;

endmodule
