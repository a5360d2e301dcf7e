// Carrier NCO: per-sample phase and frequency in skewed 32-bit slices.
//
// A sample steps slice 0 of P and F in the cycle that `advance` is high, slice 1 one
// cycle later and slice 2 of P two cycles later, each with the carry registered from
// the slice below, so no add is wider than 32 bits. `switch_valid` with `advance`
// makes the next sample a switch sample: its F is `switch_freq` and the steps from it
// use `switch_rate`. The carrier index and the deskewed state are valid a fixed number
// of cycles after the sample's slice 0.
`include "cpg_defs.vh"

module cpg_gen_carrier_nco (
    input clk,
    input rst_n,

    input                    load,
    input [`CPG_PHASE_W-1:0] load_phase,
    input [ `CPG_FREQ_W-1:0] load_freq,
    input [ `CPG_FREQ_W-1:0] load_rate,
    input                    advance,
    input                    switch_valid,
    input [ `CPG_FREQ_W-1:0] switch_freq,
    input [ `CPG_FREQ_W-1:0] switch_rate,

    // sample whose slice 0 was one cycle ago
    output [`CPG_CARRIER_INDEX_W-1:0] index,
    // sample whose slice 0 was two cycles ago
    output [        `CPG_PHASE_W-1:0] phase,
    output [         `CPG_FREQ_W-1:0] freq
);

  localparam SW = 32;

  // slice 0
  reg [SW-1:0] freq0_reg;
  reg [SW-1:0] rate0_reg;
  reg [SW-1:0] phase0_reg;
  reg freq_carry0_reg;
  reg phase_carry0_reg;
  reg advance1_reg;
  reg switch1_reg;
  reg [SW-1:0] switch_freq1_reg;
  reg [SW-1:0] switch_rate1_reg;

  // slice 1
  reg [SW-1:0] freq1_reg;
  reg [SW-1:0] rate1_reg;
  reg [SW-1:0] phase1_reg;
  reg phase_carry1_reg;
  reg freq_sign2_reg;
  reg advance2_reg;

  // slice 2: the carries into the integer cycles, and the steps with a negative F
  reg [SW-1:0] phase2_reg;
  reg [SW-1:0] negative2_reg;

  // deskew
  reg [SW-1:0] phase0_d1_reg;
  reg [SW-1:0] phase0_d2_reg;
  reg [SW-1:0] phase1_d1_reg;
  reg [SW-1:0] freq0_d1_reg;
  reg [SW-1:0] freq0_d2_reg;
  reg [SW-1:0] freq1_d1_reg;

  wire [SW:0] freq0_sum = {1'b0, freq0_reg} + {1'b0, rate0_reg};
  wire [SW:0] phase0_sum = {1'b0, phase0_reg} + {1'b0, freq0_reg};
  wire [SW-1:0] freq1_sum = freq1_reg + rate1_reg + {{(SW - 1) {1'b0}}, freq_carry0_reg};
  wire [SW:0] phase1_sum = {1'b0, phase1_reg} + {1'b0, freq1_reg} + {{SW{1'b0}}, phase_carry0_reg};
  // The sign extension of F would make the integer slice a three-input add with
  // one high-fanout input. We keep the carries and the negative steps in two
  // incrementers instead and subtract them only where the phase is read.
  wire [SW-1:0] phase2_sum = phase2_reg + {{(SW - 1) {1'b0}}, phase_carry1_reg};
  wire [SW-1:0] negative2_sum = negative2_reg + {{(SW - 1) {1'b0}}, freq_sign2_reg};

  // slice pipeline control
  always @(posedge clk) begin
    if (!rst_n) begin
      advance1_reg <= 1'b0;
      advance2_reg <= 1'b0;
      switch1_reg  <= 1'b0;
    end else begin
      advance1_reg <= advance & ~load;
      advance2_reg <= advance1_reg & ~load;
      switch1_reg  <= advance & switch_valid & ~load;
    end
  end

  // slice 0
  always @(posedge clk) begin
    if (load) begin
      freq0_reg        <= load_freq[SW-1:0];
      rate0_reg        <= load_rate[SW-1:0];
      phase0_reg       <= load_phase[SW-1:0];
      freq_carry0_reg  <= 1'b0;
      phase_carry0_reg <= 1'b0;
    end else if (advance) begin
      if (switch_valid) begin
        freq0_reg       <= switch_freq[SW-1:0];
        rate0_reg       <= switch_rate[SW-1:0];
        freq_carry0_reg <= 1'b0;
      end else begin
        freq0_reg       <= freq0_sum[SW-1:0];
        freq_carry0_reg <= freq0_sum[SW];
      end
      phase0_reg       <= phase0_sum[SW-1:0];
      phase_carry0_reg <= phase0_sum[SW];
    end
    switch_freq1_reg <= switch_freq[2*SW-1:SW];
    switch_rate1_reg <= switch_rate[2*SW-1:SW];
  end

  // slice 1
  always @(posedge clk) begin
    if (load) begin
      freq1_reg        <= load_freq[2*SW-1:SW];
      rate1_reg        <= load_rate[2*SW-1:SW];
      phase1_reg       <= load_phase[2*SW-1:SW];
      phase_carry1_reg <= 1'b0;
    end else if (advance1_reg) begin
      if (switch1_reg) begin
        freq1_reg <= switch_freq1_reg;
        rate1_reg <= switch_rate1_reg;
      end else begin
        freq1_reg <= freq1_sum;
      end
      phase1_reg       <= phase1_sum[SW-1:0];
      phase_carry1_reg <= phase1_sum[SW];
    end
    freq_sign2_reg <= freq1_reg[SW-1];
  end

  // slice 2
  always @(posedge clk) begin
    if (load) begin
      phase2_reg    <= load_phase[3*SW-1:2*SW];
      negative2_reg <= {SW{1'b0}};
    end else if (advance2_reg) begin
      phase2_reg    <= phase2_sum;
      negative2_reg <= negative2_sum;
    end
  end

  // deskew
  always @(posedge clk) begin
    phase0_d1_reg <= phase0_reg;
    phase0_d2_reg <= phase0_d1_reg;
    phase1_d1_reg <= phase1_reg;
    freq0_d1_reg  <= freq0_reg;
    freq0_d2_reg  <= freq0_d1_reg;
    freq1_d1_reg  <= freq1_reg;
  end

  assign index = phase1_reg[SW-1-:`CPG_CARRIER_INDEX_W];
  assign phase = {phase2_reg - negative2_reg, phase1_d1_reg, phase0_d2_reg};
  assign freq  = {freq1_d1_reg, freq0_d2_reg};

endmodule
