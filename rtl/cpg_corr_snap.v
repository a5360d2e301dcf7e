// Snapshot fields from the NCO state at a measurement epoch.
//
// On L1 the code phase moves back by G/4 in 2^-42 chip, borrowing from the chip index
// and the period count, and the carrier phase becomes (4P - F) >> 34. Both subtracts
// run in pieces of at most 34 bits over three cycles. On L5 the state passes through.
`include "cpg_defs.vh"

module cpg_corr_snap #(
    parameter L5_BAND = 0
) (
    input clk,
    input rst_n,

    input                        capture,
    input [     `CPG_CHIP_W-1:0] code_len,
    input [    `CPG_PHASE_W-1:0] phase,
    input [     `CPG_FREQ_W-1:0] freq,
    input [`CPG_CODE_FRAC_W-1:0] code_frac,
    input [     `CPG_CHIP_W-1:0] code_chip,
    input [   `CPG_PERIOD_W-1:0] code_period,
    input [`CPG_CODE_RATE_W-1:0] code_rate,

    output        done,
    output [31:0] period_out,
    output [15:0] chip_out,
    output [31:0] frac_out,
    output [31:0] cycles_out,
    output [31:0] carrier_frac_out,
    output [31:0] freq_out,
    output [31:0] rate_out
);

  localparam CW = `CPG_CHIP_W;

  // Captured state, of which L5 reports only the upper bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg [95:0] phase_reg;
  reg [63:0] freq_reg;
  reg [39:0] frac_reg;
  reg [39:0] rate_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [CW-1:0] chip_reg;
  reg [31:0] period_reg;
  reg [3:0] step_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= 4'd0;
    end else begin
      step_reg <= {step_reg[2:0], capture};
    end
  end

  always @(posedge clk) begin
    if (capture) begin
      phase_reg  <= phase;
      freq_reg   <= freq;
      frac_reg   <= code_frac;
      chip_reg   <= code_chip;
      period_reg <= code_period;
      rate_reg   <= code_rate;
    end
  end

  generate
    if (L5_BAND) begin : g_l5
      // the L5 code rate needs no code length here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CW-1:0] unused_len = code_len;
      /* verilator lint_on UNUSEDSIGNAL */

      assign period_out       = period_reg;
      assign chip_out         = {{(16 - CW) {1'b0}}, chip_reg};
      assign frac_out         = frac_reg[39:8];
      assign cycles_out       = phase_reg[95:64];
      assign carrier_frac_out = phase_reg[63:32];
    end else begin : g_l1
      reg [10:0] code_low_reg;
      reg code_borrow_reg;
      reg [20:0] code_high_reg;
      reg code_wrap_reg;
      reg carrier_borrow0_reg;
      reg [31:0] carrier_low_reg;
      reg carrier_borrow1_reg;
      reg [31:0] carrier_high_reg;
      reg [CW-1:0] chip_fix_reg;
      reg [31:0] period_fix_reg;

      // Code: {frac, 00} - G in two 21-bit pieces; the low ten bits only borrow
      /* verilator lint_off UNUSEDSIGNAL */
      wire [21:0] code_low_diff = {1'b0, frac_reg[18:0], 2'b00} - {1'b0, rate_reg[20:0]};
      /* verilator lint_on UNUSEDSIGNAL */
      wire [21:0] code_high_diff = {1'b0, frac_reg[39:19]} - {3'b000, rate_reg[39:21]} -
          {21'd0, code_borrow_reg};

      // Carrier: 4P - F, the borrow of the low 34 bits, then two 32-bit pieces
      wire carrier_low_borrow = ({phase_reg[31:0], 2'b00} < freq_reg[33:0]);
      wire [32:0] carrier_mid_diff = {1'b0, phase_reg[63:32]} -
          {1'b0, {2{freq_reg[63]}}, freq_reg[63:34]} - {32'd0, carrier_borrow0_reg};
      // P[95:64] plus the sign of F minus the borrow moves by -1, 0 or +1, and both
      // neighbours are registered first so the borrow only picks one
      reg [31:0] phase_up_reg;
      reg [31:0] phase_down_reg;
      wire [31:0] carrier_high_diff = (freq_reg[63] && !carrier_borrow1_reg) ? phase_up_reg :
          ((carrier_borrow1_reg && !freq_reg[63]) ? phase_down_reg : phase_reg[95:64]);
      reg [31:0] period_less_reg;
      reg chip_zero_reg;

      always @(posedge clk) begin
        if (step_reg[0]) begin
          phase_up_reg        <= phase_reg[95:64] + 1'b1;
          phase_down_reg      <= phase_reg[95:64] - 1'b1;
          period_less_reg     <= period_reg - 1'b1;
          chip_zero_reg       <= (chip_reg == {CW{1'b0}});
          code_low_reg        <= code_low_diff[20:10];
          code_borrow_reg     <= code_low_diff[21];
          carrier_borrow0_reg <= carrier_low_borrow;
        end
        if (step_reg[1]) begin
          code_high_reg       <= code_high_diff[20:0];
          code_wrap_reg       <= code_high_diff[21];
          carrier_low_reg     <= carrier_mid_diff[31:0];
          carrier_borrow1_reg <= carrier_mid_diff[32];
        end
        if (step_reg[2]) begin
          carrier_high_reg <= carrier_high_diff;
          if (code_wrap_reg) begin
            chip_fix_reg   <= chip_zero_reg ? code_len - 1'b1 : chip_reg - 1'b1;
            period_fix_reg <= chip_zero_reg ? period_less_reg : period_reg;
          end else begin
            chip_fix_reg   <= chip_reg;
            period_fix_reg <= period_reg;
          end
        end
      end

      assign period_out       = period_fix_reg;
      assign chip_out         = {{(16 - CW) {1'b0}}, chip_fix_reg};
      assign frac_out         = {code_high_reg, code_low_reg};
      assign cycles_out       = carrier_high_reg;
      assign carrier_frac_out = carrier_low_reg;
    end
  endgenerate

  assign done     = step_reg[3];
  assign freq_out = freq_reg[63:32];
  assign rate_out = rate_reg[39:8];

endmodule
