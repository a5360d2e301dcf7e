// Code NCO: chip fraction, chip index and period count in skewed slices.
//
// The 40-bit fraction steps in the cycle that `advance` is high, the chip index one
// cycle later with the fraction's carry and the wrap at the code length, and the period
// count and secondary index two cycles later. `switch_valid` with `advance` loads the
// code rate that governs the steps from the next sample on. `chip_step` (one cycle
// after slice 0) tells the code window that the chip index moves on, and `epoch`
// (two cycles after) marks the next sample as a code epoch.
`include "cpg_defs.vh"

module cpg_gen_code_nco (
    input clk,
    input rst_n,

    input [   `CPG_CHIP_W-1:0] code_len,
    input [`CPG_SEC_INDEX_W:0] sec_len,

    input                        load,
    input [`CPG_CODE_FRAC_W-1:0] load_frac,
    input [     `CPG_CHIP_W-1:0] load_chip,
    input [   `CPG_PERIOD_W-1:0] load_period,
    input [`CPG_SEC_INDEX_W-1:0] load_sec,
    input [`CPG_CODE_RATE_W-1:0] load_rate,
    input                        advance,
    input                        switch_valid,
    input [`CPG_CODE_RATE_W-1:0] switch_rate,

    // slice 0 of the current sample
    output [`CPG_CODE_FRAC_W-1:0] frac,
    output [`CPG_CODE_RATE_W-1:0] rate,
    // one cycle after slice 0
    output [     `CPG_CHIP_W-1:0] chip,
    output                        chip_step,
    // two cycles after slice 0
    output                        epoch,
    output [   `CPG_PERIOD_W-1:0] epoch_period,
    output [`CPG_SEC_INDEX_W-1:0] epoch_sec,
    // deskewed state of the sample whose slice 0 was two cycles ago
    output [`CPG_CODE_FRAC_W-1:0] state_frac,
    output [     `CPG_CHIP_W-1:0] state_chip,
    output [   `CPG_PERIOD_W-1:0] state_period,
    output [`CPG_SEC_INDEX_W-1:0] state_sec,
    output [`CPG_CODE_RATE_W-1:0] state_rate
);

  localparam FW = `CPG_CODE_FRAC_W;
  localparam CW = `CPG_CHIP_W;
  localparam PW = `CPG_PERIOD_W;
  localparam XW = `CPG_SEC_INDEX_W;
  localparam GW = `CPG_CODE_RATE_W;

  reg  [FW-1:0] frac_reg;
  reg  [GW-1:0] rate_reg;
  reg           carry1_reg;
  reg           advance1_reg;
  reg  [CW-1:0] chip_reg;
  reg           wrap2_reg;
  reg           advance2_reg;
  reg  [PW-1:0] period_reg;
  reg  [XW-1:0] sec_reg;

  reg  [FW-1:0] frac_d1_reg;
  reg  [FW-1:0] frac_d2_reg;
  reg  [CW-1:0] chip_d1_reg;
  reg  [GW-1:0] rate_d1_reg;
  reg  [GW-1:0] rate_d2_reg;

  wire [  FW:0] frac_sum = {1'b0, frac_reg} + {1'b0, rate_reg};
  wire [CW-1:0] last_chip = code_len - 1'b1;
  wire          wrap = carry1_reg && (chip_reg == last_chip);
  wire [  XW:0] sec_next = {1'b0, sec_reg} + 1'b1;

  // slice control
  always @(posedge clk) begin
    if (!rst_n) begin
      advance1_reg <= 1'b0;
      advance2_reg <= 1'b0;
      wrap2_reg    <= 1'b0;
    end else begin
      advance1_reg <= advance & ~load;
      advance2_reg <= advance1_reg & ~load;
      wrap2_reg    <= advance1_reg & wrap & ~load;
    end
  end

  // slice 0: fraction and rate
  always @(posedge clk) begin
    if (load) begin
      frac_reg   <= load_frac;
      rate_reg   <= load_rate;
      carry1_reg <= 1'b0;
    end else if (advance) begin
      frac_reg   <= frac_sum[FW-1:0];
      carry1_reg <= frac_sum[FW];
      if (switch_valid) begin
        rate_reg <= switch_rate;
      end
    end
  end

  // slice 1: chip index
  always @(posedge clk) begin
    if (load) begin
      chip_reg <= load_chip;
    end else if (advance1_reg && carry1_reg) begin
      chip_reg <= wrap ? {CW{1'b0}} : chip_reg + 1'b1;
    end
  end

  // slice 2: period count and secondary index
  always @(posedge clk) begin
    if (load) begin
      period_reg <= load_period;
      sec_reg    <= load_sec;
    end else if (advance2_reg && wrap2_reg) begin
      period_reg <= period_reg + 1'b1;
      sec_reg    <= (sec_next == sec_len || sec_len == {(XW + 1) {1'b0}}) ? {XW{1'b0}} :
          sec_next[XW-1:0];
    end
  end

  // deskew
  always @(posedge clk) begin
    frac_d1_reg <= frac_reg;
    frac_d2_reg <= frac_d1_reg;
    chip_d1_reg <= chip_reg;
    rate_d1_reg <= rate_reg;
    rate_d2_reg <= rate_d1_reg;
  end

  assign frac         = frac_reg;
  assign rate         = rate_reg;
  assign chip         = chip_reg;
  assign chip_step    = advance1_reg & carry1_reg;
  assign epoch        = advance2_reg & wrap2_reg;
  assign epoch_period = period_reg;
  assign epoch_sec    = sec_reg;
  assign state_frac   = frac_d2_reg;
  assign state_chip   = chip_d1_reg;
  assign state_period = period_reg;
  assign state_sec    = sec_reg;
  assign state_rate   = rate_d2_reg;

endmodule
