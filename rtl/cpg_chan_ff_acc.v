// Carrier phase and code phase sums of the handover engine.
//
// The phase takes one 96-bit advance per cycle in three 32-bit words, each a
// cycle behind the one below, so it settles three cycles after the last
// advance. The code phase takes one advance per cycle with at most one wrap at
// L, or once a delay with at most one borrow, and moves the period count and
// secondary index with it. It is kept in the same way, as two 20-bit halves of
// the fraction, the chip count, and the period count with the index, so it
// settles four cycles after the last advance.
`include "cpg_defs.vh"

module cpg_chan_ff_acc (
    input clk,
    input rst_n,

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

  localparam CW = `CPG_CHIP_W;
  localparam SW = `CPG_SEC_INDEX_W;

  `include "cpg_gen_add.vh"

  // carrier phase
  reg [31:0] phase_low_reg;
  reg [31:0] phase_middle_reg;
  reg [31:0] phase_high_reg;
  reg [31:0] middle_step_reg;
  reg [31:0] high_step_reg;
  reg [31:0] high_step_next_reg;
  reg middle_carry_reg;
  reg high_carry_reg;

  wire [32:0] phase_low_sum = {1'b0, phase_low_reg} + {1'b0, phase_step[31:0]};
  wire [32:0] phase_middle_sum = {1'b0, phase_middle_reg} + {1'b0, middle_step_reg} +
      {32'd0, middle_carry_reg};
  wire [31:0] phase_high_sum = phase_high_reg + high_step_reg + {31'd0, high_carry_reg};

  always @(posedge clk) begin
    if (init) begin
      phase_low_reg      <= 32'd0;
      phase_middle_reg   <= 32'd0;
      phase_high_reg     <= 32'd0;
      middle_step_reg    <= 32'd0;
      high_step_reg      <= 32'd0;
      high_step_next_reg <= 32'd0;
      middle_carry_reg   <= 1'b0;
      high_carry_reg     <= 1'b0;
    end else begin
      if (phase_valid) begin
        phase_low_reg <= phase_low_sum[31:0];
      end
      middle_carry_reg   <= phase_valid & phase_low_sum[32];
      middle_step_reg    <= phase_valid ? phase_step[63:32] : 32'd0;
      high_step_next_reg <= phase_valid ? phase_step[95:64] : 32'd0;
      phase_middle_reg   <= phase_middle_sum[31:0];
      high_carry_reg     <= phase_middle_sum[32];
      high_step_reg      <= high_step_next_reg;
      phase_high_reg     <= phase_high_sum;
    end
  end

  // code phase: the low half of the fraction takes each step at once, the high
  // half a cycle later and the chip count a cycle after that, each with the
  // carry or borrow from below. A wrap at L only moves the chip count, because
  // L has no fraction bits.
  reg [19:0] frac_low_reg;
  reg [19:0] frac_high_reg;
  reg [CW-1:0] chip_reg;
  reg [`CPG_PERIOD_W-1:0] period_reg;
  reg [SW-1:0] sec_reg;
  reg upper_valid_reg;
  reg upper_back_reg;
  reg upper_carry_reg;
  reg [32:0] upper_step_reg;
  reg chip_valid_reg;
  reg chip_back_reg;
  reg chip_carry_reg;
  reg [12:0] chip_step_reg;

  wire [20:0] frac_low_ahead = {1'b0, frac_low_reg} + {1'b0, code_step[19:0]};
  wire [20:0] frac_low_back = {1'b0, frac_low_reg} - {1'b0, code_step[19:0]};
  wire [20:0] frac_high_ahead = {1'b0, frac_high_reg} + {1'b0, upper_step_reg[19:0]} +
      {20'd0, upper_carry_reg};
  wire [20:0] frac_high_back = {1'b0, frac_high_reg} - {1'b0, upper_step_reg[19:0]} -
      {20'd0, upper_carry_reg};

  always @(posedge clk) begin
    if (!rst_n || init) begin
      upper_valid_reg <= 1'b0;
      chip_valid_reg  <= 1'b0;
    end else begin
      upper_valid_reg <= code_valid;
      chip_valid_reg  <= upper_valid_reg;
    end
  end

  always @(posedge clk) begin
    upper_back_reg  <= code_back;
    upper_carry_reg <= code_back ? frac_low_back[20] : frac_low_ahead[20];
    upper_step_reg  <= code_step[52:20];
    chip_back_reg   <= upper_back_reg;
    chip_carry_reg  <= upper_back_reg ? frac_high_back[20] : frac_high_ahead[20];
    chip_step_reg   <= upper_step_reg[32:20];
  end

  wire [CW:0] chip_ahead = {1'b0, chip_reg} + {2'd0, chip_step_reg} + {{CW{1'b0}}, chip_carry_reg};
  wire [CW+1:0] chip_ahead_less = {1'b0, chip_ahead} - {2'd0, code_len};
  wire [CW:0] chip_back = {1'b0, chip_reg} - {2'd0, chip_step_reg} - {{CW{1'b0}}, chip_carry_reg};
  wire wrap_up = !chip_ahead_less[CW+1];
  wire wrap_down = chip_back[CW];

  wire [SW:0] sec_plus = {1'b0, sec_reg} + 1'b1;
  wire [SW-1:0] sec_up = ({1'b0, sec_plus} >= {1'b0, sec_len}) ? {SW{1'b0}} : sec_plus[SW-1:0];
  // Secondary codes hold at most 2,048 chips, so the last index fits 11 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] sec_last = (sec_len == 12'd0) ? 12'd0 : sec_len - 12'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SW-1:0] sec_down = (sec_reg == {SW{1'b0}}) ? sec_last[SW-1:0] : sec_reg - 1'b1;

  always @(posedge clk) begin
    if (init) begin
      frac_low_reg <= init_frac[19:0];
    end else if (code_valid) begin
      frac_low_reg <= code_back ? frac_low_back[19:0] : frac_low_ahead[19:0];
    end
  end

  always @(posedge clk) begin
    if (init) begin
      frac_high_reg <= init_frac[39:20];
    end else if (upper_valid_reg) begin
      frac_high_reg <= upper_back_reg ? frac_high_back[19:0] : frac_high_ahead[19:0];
    end
  end

  // The period count and secondary index follow the chip count a cycle later
  reg wrap_up_reg;
  reg wrap_down_reg;

  always @(posedge clk) begin
    if (init) begin
      chip_reg <= init_chip;
    end else if (chip_valid_reg && chip_back_reg) begin
      chip_reg <= wrap_down ? chip_back[CW-1:0] + code_len : chip_back[CW-1:0];
    end else if (chip_valid_reg) begin
      chip_reg <= wrap_up ? chip_ahead_less[CW-1:0] : chip_ahead[CW-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || init) begin
      wrap_up_reg   <= 1'b0;
      wrap_down_reg <= 1'b0;
    end else begin
      wrap_up_reg   <= chip_valid_reg && !chip_back_reg && wrap_up;
      wrap_down_reg <= chip_valid_reg && chip_back_reg && wrap_down;
    end
  end

  always @(posedge clk) begin
    if (init) begin
      period_reg <= init_period;
      sec_reg    <= init_sec;
    end else if (wrap_down_reg) begin
      period_reg <= period_reg - 32'd1;
      sec_reg    <= sec_down;
    end else if (wrap_up_reg) begin
      period_reg <= period_reg + 32'd1;
      sec_reg    <= sec_up;
    end
  end

  assign phase     = {phase_high_reg, phase_middle_reg, phase_low_reg};
  assign period    = period_reg;
  assign chip      = chip_reg;
  assign frac      = {frac_high_reg, frac_low_reg};
  assign sec_index = sec_reg;

endmodule
