// Carrier phase and code phase sums of the handover engine.
//
// The phase takes one 96-bit advance per cycle in two registered halves, so it
// settles two cycles after the last advance. The code phase takes one advance
// per cycle with at most one wrap at L, or once a delay with at most one
// borrow, and moves the period count and secondary index with it.
`include "cpg_defs.vh"

module cpg_chan_ff_acc (
    input clk,

    input                        init,
    input [   `CPG_PERIOD_W-1:0] init_period,
    input [     `CPG_CHIP_W-1:0] init_chip,
    input [`CPG_CODE_FRAC_W-1:0] init_frac,
    input [`CPG_SEC_INDEX_W-1:0] init_sec,
    input [                13:0] code_len,
    input [                11:0] sec_len,

    input                    phase_valid,
    input [`CPG_PHASE_W-1:0] phase_step,

    input        code_valid,
    input        code_back,
    input [52:0] code_step,

    output [    `CPG_PHASE_W-1:0] phase,
    output [   `CPG_PERIOD_W-1:0] period,
    output [     `CPG_CHIP_W-1:0] chip,
    output [`CPG_CODE_FRAC_W-1:0] frac,
    output [`CPG_SEC_INDEX_W-1:0] sec_index
);

  localparam HALF = `CPG_PHASE_W / 2;
  localparam XW = `CPG_CHIP_W + `CPG_CODE_FRAC_W;
  localparam SW = `CPG_SEC_INDEX_W;

  `include "cpg_gen_add.vh"

  // carrier phase
  reg [HALF-1:0] low_reg;
  reg [HALF-1:0] high_reg;
  reg [HALF-1:0] high_step_reg;
  reg carry_reg;

  // The top bits of the 64-bit forms are zero and not read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] low_sum = add_split(
      {{(64 - HALF) {1'b0}}, low_reg}, {{(64 - HALF) {1'b0}}, phase_step[HALF-1:0]}, 1'b0
  );
  wire [63:0] high_sum = add_split(
      {{(64 - HALF) {1'b0}}, high_reg}, {{(64 - HALF) {1'b0}}, high_step_reg}, carry_reg
  );
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (init) begin
      low_reg       <= {HALF{1'b0}};
      high_reg      <= {HALF{1'b0}};
      high_step_reg <= {HALF{1'b0}};
      carry_reg     <= 1'b0;
    end else begin
      if (phase_valid) begin
        low_reg <= low_sum[HALF-1:0];
      end
      carry_reg     <= phase_valid & low_sum[HALF];
      high_step_reg <= phase_valid ? phase_step[`CPG_PHASE_W-1:HALF] : {HALF{1'b0}};
      high_reg      <= high_sum[HALF-1:0];
    end
  end

  // code phase
  reg [XW-1:0] position_reg;
  reg [`CPG_PERIOD_W-1:0] period_reg;
  reg [SW-1:0] sec_reg;

  wire [XW+1:0] span = {2'b00, code_len, {`CPG_CODE_FRAC_W{1'b0}}};
  wire [XW+1:0] position = {2'b00, position_reg};
  wire [XW+1:0] step = {{(XW + 2 - 53) {1'b0}}, code_step};
  // Each sum runs at 64 bits through the carry-select add, the three-term ones
  // after a carry-save step. Only the low XW + 2 bits are read, and the top
  // bits of the plain sums are zero whenever they are chosen.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] position_wide = {{(62 - XW) {1'b0}}, position};
  wire [63:0] step_wide = {{(62 - XW) {1'b0}}, step};
  wire [63:0] span_wide = {{(62 - XW) {1'b0}}, span};
  wire [63:0] up_save = position_wide ^ step_wide ^ ~span_wide;
  wire [63:0] up_carry = {
    (position_wide[62:0] & step_wide[62:0]) | (position_wide[62:0] & ~span_wide[62:0]) |
        (step_wide[62:0] & ~span_wide[62:0]),
    1'b0
  };
  wire [63:0] down_save = position_wide ^ ~step_wide ^ span_wide;
  wire [63:0] down_carry = {
    (position_wide[62:0] & ~step_wide[62:0]) | (position_wide[62:0] & span_wide[62:0]) |
        (~step_wide[62:0] & span_wide[62:0]),
    1'b0
  };
  wire [63:0] ahead_sum = add_split(position_wide, step_wide, 1'b0);
  wire [63:0] ahead_wrapped_sum = add_split(up_save, up_carry, 1'b1);
  wire [63:0] back_sum = add_split(position_wide, ~step_wide, 1'b1);
  wire [63:0] back_wrapped_sum = add_split(down_save, down_carry, 1'b1);
  wire [XW+1:0] ahead = ahead_sum[XW+1:0];
  wire [XW+1:0] ahead_wrapped = ahead_wrapped_sum[XW+1:0];
  wire [XW+1:0] back = back_sum[XW+1:0];
  wire [XW+1:0] back_wrapped = back_wrapped_sum[XW+1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire wrap_up = !ahead_wrapped[XW+1];
  wire wrap_down = back[XW+1];

  wire [SW:0] sec_plus = {1'b0, sec_reg} + 1'b1;
  wire [SW-1:0] sec_up = ({1'b0, sec_plus} >= {1'b0, sec_len}) ? {SW{1'b0}} : sec_plus[SW-1:0];
  // Secondary codes hold at most 2,048 chips, so the last index fits 11 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] sec_last = (sec_len == 12'd0) ? 12'd0 : sec_len - 12'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SW-1:0] sec_down = (sec_reg == {SW{1'b0}}) ? sec_last[SW-1:0] : sec_reg - 1'b1;

  always @(posedge clk) begin
    if (init) begin
      position_reg <= {init_chip, init_frac};
      period_reg   <= init_period;
      sec_reg      <= init_sec;
    end else if (code_valid && code_back) begin
      position_reg <= wrap_down ? back_wrapped[XW-1:0] : back[XW-1:0];
      if (wrap_down) begin
        period_reg <= period_reg - 32'd1;
        sec_reg    <= sec_down;
      end
    end else if (code_valid) begin
      position_reg <= wrap_up ? ahead_wrapped[XW-1:0] : ahead[XW-1:0];
      if (wrap_up) begin
        period_reg <= period_reg + 32'd1;
        sec_reg    <= sec_up;
      end
    end
  end

  assign phase     = {high_reg, low_reg};
  assign period    = period_reg;
  assign chip      = position_reg[XW-1:`CPG_CODE_FRAC_W];
  assign frac      = position_reg[`CPG_CODE_FRAC_W-1:0];
  assign sec_index = sec_reg;

endmodule
