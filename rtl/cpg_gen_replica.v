// Replica of one sample with edge weights in 32nds, BPSK or BOC(1,1).
//
// The code phase half a sample ahead (C + G/2) picks the chip and its fraction. The
// window bits are the chips before, at and after the code NCO's chip index, valid one
// cycle after the fraction, so the carry of the half-sample add selects between them.
// The replica leaves four cycles after the sample's fraction came in.
`include "cpg_defs.vh"

module cpg_gen_replica #(
    parameter L5_BAND = 0
) (
    input clk,

    input                        boc,
    // slice 0 of the sample
    input [`CPG_CODE_FRAC_W-1:0] frac,
    input [`CPG_CODE_RATE_W-1:0] rate,
    // one cycle later: chips at index - 1, index and index + 1 (1 = chip value -1)
    input                        chip_prev,
    input                        chip_cur,
    input                        chip_next,

    output [`CPG_REPLICA_W-1:0] replica
);

  localparam FW = `CPG_CODE_FRAC_W;
  localparam GW = `CPG_CODE_RATE_W;
  localparam RW = `CPG_REPLICA_W;
  localparam WW = `CPG_WEIGHT_W;

  // Half-sample phase
  reg  [FW-1:0] half_frac_reg;
  reg           half_carry_reg;
  reg  [GW-1:0] rate1_reg;
  wire [  FW:0] half_sum = {1'b0, frac} + {2'b00, rate[GW-1:1]};

  always @(posedge clk) begin
    half_frac_reg  <= half_sum[FW-1:0];
    half_carry_reg <= half_sum[FW];
    rate1_reg      <= rate;
  end

  // Edge and chip values
  wire          chip_here = half_carry_reg ? chip_next : chip_cur;
  wire          chip_before = half_carry_reg ? chip_cur : chip_prev;
  wire          boc_late = boc & half_frac_reg[FW-1];
  wire [FW-1:0] edge_frac = boc_late ? {1'b0, half_frac_reg[FW-2:0]} : half_frac_reg;
  // 1 stands for -1
  wire          value_a = boc_late ? chip_here : (boc ? ~chip_before : chip_before);
  wire          value_b = boc_late ? ~chip_here : chip_here;
  wire          has_edge = (value_a != value_b) && (edge_frac < rate1_reg);

  reg  [FW-1:0] edge_frac_reg;
  reg           has_edge2_reg;
  reg           value_b2_reg;

  always @(posedge clk) begin
    edge_frac_reg <= edge_frac;
    has_edge2_reg <= has_edge;
    value_b2_reg  <= value_b;
  end

  // Weight w = min(32, (f1 * W + 2^39) >> 40), W = 640 on L1 and 128 on L5.
  // W is 5 * 2^7 on L1, so we scale by 5 and take the weight from bit 33 up,
  // rounded by a half at bit 32.
  localparam [FW+2:0] WEIGHT_ROUND = {{(FW + 2) {1'b0}}, 1'b1} << (FW - 8);
  localparam [9:0] WEIGHT_FULL = 10'd32;

  // the low bits only carry into the weight
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FW+2:0] scaled = (L5_BAND ? {3'b000, edge_frac_reg} :
      ({3'b000, edge_frac_reg} + {1'b0, edge_frac_reg, 2'b00})) + WEIGHT_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [9:0] weight_full = scaled[FW+2:FW-7];
  wire [WW-1:0] weight = (weight_full > WEIGHT_FULL) ? WEIGHT_FULL[WW-1:0] : weight_full[WW-1:0];

  reg [WW-1:0] weight_reg;
  reg has_edge3_reg;
  reg value_b3_reg;

  always @(posedge clk) begin
    weight_reg    <= weight;
    has_edge3_reg <= has_edge2_reg;
    value_b3_reg  <= value_b2_reg;
  end

  // r = b * (2w - 32) across an edge, else 32 b
  wire [RW-1:0] magnitude = has_edge3_reg ? ({weight_reg, 1'b0} - 7'd32) : 7'd32;
  reg  [RW-1:0] replica_reg;

  always @(posedge clk) begin
    replica_reg <= value_b3_reg ? (~magnitude + 1'b1) : magnitude;
  end

  assign replica = replica_reg;

endmodule
