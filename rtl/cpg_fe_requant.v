// Requantizer of one band.
//
// We scale each count by the gain in use and clamp the result back to a code,
// and in AUTO mode we step the gain at block starts from the sums of the block
// before. That step needs the sums up to the count just before the block
// start, which may have been scaled one cycle earlier, so a stepping block
// start is scaled with all three gains it can end up with and the product is
// picked one stage later, when those sums are known.
`include "cpg_fe_mit_defs.vh"

module cpg_fe_requant #(
    parameter SIDE_W = 1
) (
    input clk,
    input rst_n,

    input                    in_valid,
    input                    in_present,
    input                    in_blanked,
    input [`CPG_MIT_X_W-1:0] in_y_re,
    input [`CPG_MIT_X_W-1:0] in_y_im,
    input                    in_restart,
    input                    in_switch,
    input                    in_block_start,
    input [      SIDE_W-1:0] in_side,

    input                         cfg_auto,
    input [  `CPG_MIT_GAIN_W-1:0] cfg_gain,
    input [`CPG_MIT_TARGET_W-1:0] cfg_target,
    input [   `CPG_MIT_MIN_W-1:0] cfg_min,

    output                          out_valid,
    output                          out_present,
    output                          out_blanked,
    output [   `CPG_MIT_CODE_W-1:0] out_i,
    output [   `CPG_MIT_CODE_W-1:0] out_q,
    output [            SIDE_W-1:0] out_side,
    output [   `CPG_MIT_GAIN_W-1:0] gain,
    output [`CPG_MIT_REQ_SAT_W-1:0] sat_inc
);

  localparam XW = `CPG_MIT_X_W;
  localparam GW = `CPG_MIT_GAIN_W;
  localparam CW = `CPG_MIT_CODE_W;
  localparam TW = `CPG_MIT_TARGET_W;
  localparam MW = `CPG_MIT_MIN_W;
  localparam NW = `CPG_MIT_REQ_COUNT_W;
  localparam DW = `CPG_MIT_REQ_DIFF_W;
  localparam SW = `CPG_MIT_REQ_SAT_W;
  localparam SHIFT = `CPG_MIT_REQ_SHIFT;
  localparam STEP_SHIFT = `CPG_MIT_GAIN_STEP_SHIFT;
  localparam PRODUCT_W = XW + GW;
  localparam WIDE_W = PRODUCT_W - SHIFT;
  localparam LEVEL_SUM_W = CW + 1;
  localparam DELTA_W = TW + 2;

  localparam [31:0] RESET_CTRL = `CPG_MIT_RESET_REQUANT_CTRL;
  localparam [31:0] RESET_AUTO = `CPG_MIT_RESET_REQUANT_AUTO;
  localparam [GW-1:0] GAIN_ONE = `CPG_MIT_GAIN_ONE;
  localparam [GW-1:0] GAIN_MAX = `CPG_MIT_GAIN_MAX;
  localparam [GW-1:0] GAIN_LEAST = 1;
  localparam [CW-1:0] CODE_HIGH = `CPG_MIT_CODE_MAX;
  localparam [CW-1:0] CODE_LOW = `CPG_MIT_CODE_MIN;

  // configuration in force
  reg                    auto_reg;
  reg  [         GW-1:0] gain_cfg_reg;
  reg  [         TW-1:0] target_reg;
  reg  [         MW-1:0] min_reg;

  // scaling stage
  reg                    scale_valid_reg;
  reg                    scale_present_reg;
  reg                    scale_blanked_reg;
  reg  [         XW-1:0] scale_y_re_reg;
  reg  [         XW-1:0] scale_y_im_reg;
  reg                    scale_restart_reg;
  reg                    scale_switch_reg;
  reg                    scale_block_start_reg;
  reg  [     SIDE_W-1:0] scale_side_reg;
  reg                    scale_auto_was_reg;
  reg  [         GW-1:0] scale_gain_was_reg;

  // gain of the latest count scaled, and its two possible steps
  reg  [         GW-1:0] gain_reg;
  reg  [         GW-1:0] gain_down_reg;
  reg  [         GW-1:0] gain_up_reg;

  // picking stage
  reg                    pick_valid_reg;
  reg                    pick_present_reg;
  reg                    pick_blanked_reg;
  reg                    pick_clear_reg;
  reg                    pick_stepping_reg;
  reg  [     SIDE_W-1:0] pick_side_reg;
  reg  [         TW-1:0] pick_target_reg;
  reg  [         MW-1:0] pick_min_reg;
  reg  [         GW-1:0] pick_gain_reg;
  reg  [         GW-1:0] pick_gain_down_reg;
  reg  [         GW-1:0] pick_gain_up_reg;
  reg  [     WIDE_W-1:0] pick_re_reg;
  reg  [     WIDE_W-1:0] pick_im_reg;
  reg  [     WIDE_W-1:0] pick_re_down_reg;
  reg  [     WIDE_W-1:0] pick_im_down_reg;
  reg  [     WIDE_W-1:0] pick_re_up_reg;
  reg  [     WIDE_W-1:0] pick_im_up_reg;

  // block sums, kept as 8 S - TARGET n, and the step they call for
  reg  [         DW-1:0] diff_reg;
  reg  [         NW-1:0] samples_reg;
  reg                    step_down_reg;
  reg                    step_up_reg;

  // output
  reg                    out_valid_reg;
  reg                    out_present_reg;
  reg                    out_blanked_reg;
  reg  [         CW-1:0] out_i_reg;
  reg  [         CW-1:0] out_q_reg;
  reg  [     SIDE_W-1:0] out_side_reg;
  reg  [         GW-1:0] out_gain_reg;
  reg  [         SW-1:0] sat_inc_reg;

  wire [         GW-1:0] gain_resolved;
  wire [         GW-1:0] gain_prev;
  wire [         GW-1:0] gain_restarted;
  wire                   keep_auto_gain;
  wire [         GW-1:0] gain_now;
  wire                   stepping;
  wire [         GW-1:0] gain_now_down;
  wire [         GW-1:0] gain_now_up;
  wire [         GW-1:0] gain_resolved_down;
  wire [         GW-1:0] gain_resolved_up;
  wire [         GW-1:0] gain_store;
  wire [         GW-1:0] gain_store_down;
  wire [         GW-1:0] gain_store_up;
  wire                   gain_load;
  wire [     WIDE_W-1:0] wide_re;
  wire [     WIDE_W-1:0] wide_im;
  wire [     WIDE_W-1:0] wide_re_down;
  wire [     WIDE_W-1:0] wide_im_down;
  wire [     WIDE_W-1:0] wide_re_up;
  wire [     WIDE_W-1:0] wide_im_up;
  wire [     WIDE_W-1:0] picked_re;
  wire [     WIDE_W-1:0] picked_im;
  wire [         CW-1:0] code_i;
  wire [         CW-1:0] code_q;
  wire                   clamp_i;
  wire                   clamp_q;
  wire                   counted;
  wire [LEVEL_SUM_W-1:0] level_sum;
  wire [    DELTA_W-1:0] delta;
  wire [         DW-1:0] diff_next;
  wire [         NW-1:0] samples_next;
  wire                   enough;

  // v = y * g, kept from bit SHIFT up, which is all that floor(v / 2^SHIFT) needs
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [WIDE_W-1:0] scaled(input [XW-1:0] value, input [GW-1:0] factor);
    reg signed [PRODUCT_W:0] product;
    begin
      product = $signed(value) * $signed({1'b0, factor});
      scaled  = product[PRODUCT_W-1:SHIFT];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A wide value whose top bits all copy the code's sign bit is a code as it
  // stands, anything else clamps.
  function automatic fits(input [WIDE_W-CW:0] top);
    begin
      fits = (top == {(WIDE_W - CW + 1) {1'b0}}) | (top == {(WIDE_W - CW + 1) {1'b1}});
    end
  endfunction

  function automatic [CW-1:0] clamped(input [WIDE_W-1:0] wide);
    begin
      if (fits(wide[WIDE_W-1:CW-1])) clamped = wide[CW-1:0];
      else if (wide[WIDE_W-1]) clamped = CODE_LOW;
      else clamped = CODE_HIGH;
    end
  endfunction

  // |2c + 1| of a code, 2m + 1 with m the low bits inverted for a negative code
  function automatic [CW-1:0] level_magnitude(input [CW-1:0] code);
    begin
      level_magnitude = {code[CW-2:0] ^ {(CW - 1) {code[CW-1]}}, 1'b1};
    end
  endfunction

  // AUTO steps of a gain, max(g >> 5, 1) either way within 1 to 4,095
  function automatic [GW-1:0] stepped_down(input [GW-1:0] value);
    reg [GW-1:0] step;
    begin
      step = value >> STEP_SHIFT;
      if (step == {GW{1'b0}}) step = GAIN_LEAST;
      stepped_down = (value > step) ? value - step : GAIN_LEAST;
    end
  endfunction

  function automatic [GW-1:0] stepped_up(input [GW-1:0] value);
    reg [GW-1:0] step;
    reg [  GW:0] sum;
    begin
      step = value >> STEP_SHIFT;
      if (step == {GW{1'b0}}) step = GAIN_LEAST;
      sum        = {1'b0, value} + {1'b0, step};
      stepped_up = (sum > {1'b0, GAIN_MAX}) ? GAIN_MAX : sum[GW-1:0];
    end
  endfunction

  // configuration, taken with the count that switches it
  always @(posedge clk) begin
    if (!rst_n) begin
      auto_reg     <= RESET_CTRL[`CPG_MIT_F_AUTO];
      gain_cfg_reg <= RESET_CTRL[`CPG_MIT_F_GAIN];
      target_reg   <= RESET_AUTO[`CPG_MIT_F_TARGET];
      min_reg      <= RESET_AUTO[`CPG_MIT_F_MIN];
    end else if (in_valid & in_switch) begin
      auto_reg     <= cfg_auto;
      gain_cfg_reg <= cfg_gain;
      target_reg   <= cfg_target;
      min_reg      <= cfg_min;
    end
  end

  // scaling stage
  always @(posedge clk) begin
    if (!rst_n) begin
      scale_valid_reg <= 1'b0;
    end else begin
      scale_valid_reg <= in_valid;
    end
  end

  // The configuration of the count before is kept, because a restart at a
  // switching count takes the old GAIN and the switch looks at the old mode.
  always @(posedge clk) begin
    if (in_valid) begin
      scale_present_reg     <= in_present;
      scale_blanked_reg     <= in_blanked;
      scale_y_re_reg        <= in_y_re;
      scale_y_im_reg        <= in_y_im;
      scale_restart_reg     <= in_restart;
      scale_switch_reg      <= in_switch;
      scale_block_start_reg <= in_block_start;
      scale_side_reg        <= in_side;
      scale_auto_was_reg    <= auto_reg;
      scale_gain_was_reg    <= gain_cfg_reg;
    end
  end

  // A stepping count learns its gain only in the picking stage, so the count
  // right behind it takes the gain from there rather than from gain_reg.
  assign gain_resolved = step_down_reg ? pick_gain_down_reg :
      step_up_reg ? pick_gain_up_reg : pick_gain_reg;
  assign gain_prev = (pick_valid_reg & pick_stepping_reg) ? gain_resolved : gain_reg;
  assign gain_restarted = scale_restart_reg ? scale_gain_was_reg : gain_prev;
  assign keep_auto_gain = auto_reg & scale_auto_was_reg;
  assign gain_now = (scale_switch_reg & !keep_auto_gain) ? gain_cfg_reg : gain_restarted;

  // A restart or a switch drops the sums, so only a plain block start in AUTO
  // can step.
  assign stepping = scale_block_start_reg & auto_reg & !scale_restart_reg & !scale_switch_reg;

  // products with this count's gain and with both steps from it
  assign wide_re = scaled(scale_y_re_reg, gain_now);
  assign wide_im = scaled(scale_y_im_reg, gain_now);
  assign wide_re_down = scaled(scale_y_re_reg, gain_down_reg);
  assign wide_im_down = scaled(scale_y_im_reg, gain_down_reg);
  assign wide_re_up = scaled(scale_y_re_reg, gain_up_reg);
  assign wide_im_up = scaled(scale_y_im_reg, gain_up_reg);

  // gain of the latest count scaled; a stepping count writes it once picked
  assign gain_now_down = stepped_down(gain_now);
  assign gain_now_up = stepped_up(gain_now);
  assign gain_resolved_down = stepped_down(gain_resolved);
  assign gain_resolved_up = stepped_up(gain_resolved);
  assign gain_load = scale_valid_reg & !stepping;
  assign gain_store = gain_load ? gain_now : gain_resolved;
  assign gain_store_down = gain_load ? gain_now_down : gain_resolved_down;
  assign gain_store_up = gain_load ? gain_now_up : gain_resolved_up;

  always @(posedge clk) begin
    if (!rst_n) begin
      gain_reg      <= GAIN_ONE;
      gain_down_reg <= stepped_down(GAIN_ONE);
      gain_up_reg   <= stepped_up(GAIN_ONE);
    end else if (gain_load | (pick_valid_reg & pick_stepping_reg)) begin
      gain_reg      <= gain_store;
      gain_down_reg <= gain_store_down;
      gain_up_reg   <= gain_store_up;
    end
  end

  // picking stage
  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg    <= 1'b0;
      pick_stepping_reg <= 1'b0;
    end else begin
      pick_valid_reg    <= scale_valid_reg;
      pick_stepping_reg <= scale_valid_reg & stepping;
    end
  end

  always @(posedge clk) begin
    if (scale_valid_reg) begin
      pick_present_reg   <= scale_present_reg;
      pick_blanked_reg   <= scale_blanked_reg;
      pick_clear_reg     <= scale_restart_reg | scale_switch_reg | scale_block_start_reg;
      pick_side_reg      <= scale_side_reg;
      pick_target_reg    <= target_reg;
      pick_min_reg       <= min_reg;
      pick_gain_reg      <= gain_now;
      pick_gain_down_reg <= gain_down_reg;
      pick_gain_up_reg   <= gain_up_reg;
      pick_re_reg        <= wide_re;
      pick_im_reg        <= wide_im;
      pick_re_down_reg   <= wide_re_down;
      pick_im_down_reg   <= wide_im_down;
      pick_re_up_reg     <= wide_re_up;
      pick_im_up_reg     <= wide_im_up;
    end
  end

  assign picked_re = !pick_stepping_reg ? pick_re_reg :
      step_down_reg ? pick_re_down_reg : step_up_reg ? pick_re_up_reg : pick_re_reg;
  assign picked_im = !pick_stepping_reg ? pick_im_reg :
      step_down_reg ? pick_im_down_reg : step_up_reg ? pick_im_up_reg : pick_im_reg;

  // codes and clamps
  assign code_i = clamped(picked_re);
  assign code_q = clamped(picked_im);
  assign clamp_i = !fits(picked_re[WIDE_W-1:CW-1]);
  assign clamp_q = !fits(picked_im[WIDE_W-1:CW-1]);

  // block sums over present samples that are not blanked
  assign counted = pick_present_reg & !pick_blanked_reg;
  assign level_sum = {1'b0, level_magnitude(code_i)} + {1'b0, level_magnitude(code_q)};
  assign delta = {2'b00, level_sum, 3'b000} - {2'b00, pick_target_reg};
  assign diff_next = (pick_clear_reg ? {DW{1'b0}} : diff_reg) +
      (counted ? {{(DW - DELTA_W) {delta[DELTA_W-1]}}, delta} : {DW{1'b0}});
  assign samples_next = (pick_clear_reg ? {NW{1'b0}} : samples_reg) + {{(NW - 1) {1'b0}}, counted};
  assign enough = (pick_min_reg <= samples_next);

  always @(posedge clk) begin
    if (!rst_n) begin
      diff_reg      <= {DW{1'b0}};
      samples_reg   <= {NW{1'b0}};
      step_down_reg <= 1'b0;
      step_up_reg   <= 1'b0;
    end else if (pick_valid_reg) begin
      diff_reg      <= diff_next;
      samples_reg   <= samples_next;
      step_down_reg <= enough & !diff_next[DW-1] & (diff_next != {DW{1'b0}});
      step_up_reg   <= enough & diff_next[DW-1];
    end
  end

  // output
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_gain_reg  <= GAIN_ONE;
      sat_inc_reg   <= {SW{1'b0}};
    end else begin
      out_valid_reg <= pick_valid_reg;
      sat_inc_reg   <= {SW{1'b0}};
      if (pick_valid_reg) begin
        out_gain_reg <= pick_stepping_reg ? gain_resolved : pick_gain_reg;
        sat_inc_reg  <= counted ? {1'b0, clamp_i} + {1'b0, clamp_q} : {SW{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (pick_valid_reg) begin
      out_present_reg <= pick_present_reg;
      out_blanked_reg <= pick_blanked_reg;
      out_i_reg       <= code_i;
      out_q_reg       <= code_q;
      out_side_reg    <= pick_side_reg;
    end
  end

  assign out_valid   = out_valid_reg;
  assign out_present = out_present_reg;
  assign out_blanked = out_blanked_reg;
  assign out_i       = out_i_reg;
  assign out_q       = out_q_reg;
  assign out_side    = out_side_reg;
  assign gain        = out_gain_reg;
  assign sat_inc     = sat_inc_reg;

endmodule
