// Code rate and code step of one piece for the handover engine.
//
// We recompute G = G_nom + ((F * K_aid) >>> 62) + G_seg from the piece's
// frequency parts and return the code advance steps * G. One piece enters per
// cycle and leaves nine cycles later. The 64 by 32 product is formed from
// twelve products of 16-bit slices of F by 11-bit parts of K_aid, and no stage
// adds more than 34 bits.
`include "cpg_defs.vh"

module cpg_chan_ff_rate #(
    parameter TAG_W = 1
) (
    input clk,
    input rst_n,

    input [     `CPG_KAID_W-1:0] kaid,
    input [`CPG_CODE_RATE_W-1:0] code_nom,

    input                        in_valid,
    input [     `CPG_FREQ_W-1:0] in_freq_p,
    input [     `CPG_FREQ_W-1:0] in_freq_o,
    input [`CPG_CODE_CORR_W-1:0] in_code_seg,
    input [                12:0] in_steps,
    input [           TAG_W-1:0] in_tag,

    output             out_valid,
    output [     52:0] out_step,
    output [TAG_W-1:0] out_tag
);

  localparam GW = `CPG_CODE_RATE_W;
  localparam FW = `CPG_FREQ_W;
  localparam DEPTH = 9;

  `include "cpg_gen_add.vh"

  reg [DEPTH-1:0] valid_reg;
  reg [DEPTH*TAG_W-1:0] tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
    end else begin
      valid_reg <= {valid_reg[DEPTH-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    tag_reg <= {tag_reg[(DEPTH-1)*TAG_W-1:0], in_tag};
  end

  // stage 1: low word of F = F_p + F_o
  reg [32:0] freq_low1_reg;
  reg [31:0] freq_p_high1_reg;
  reg [31:0] freq_o_high1_reg;
  reg [`CPG_CODE_CORR_W-1:0] seg1_reg;
  reg [12:0] steps1_reg;

  always @(posedge clk) begin
    freq_low1_reg    <= {1'b0, in_freq_p[31:0]} + {1'b0, in_freq_o[31:0]};
    freq_p_high1_reg <= in_freq_p[63:32];
    freq_o_high1_reg <= in_freq_o[63:32];
    seg1_reg         <= in_code_seg;
    steps1_reg       <= in_steps;
  end

  // stage 2: high word of F
  reg [FW-1:0] freq2_reg;
  reg [`CPG_CODE_CORR_W-1:0] seg2_reg;
  reg [12:0] steps2_reg;

  always @(posedge clk) begin
    freq2_reg <= {
      freq_p_high1_reg + freq_o_high1_reg + {31'd0, freq_low1_reg[32]}, freq_low1_reg[31:0]
    };
    seg2_reg <= seg1_reg;
    steps2_reg <= steps1_reg;
  end

  // stage 3: products of the 16-bit slices of F by the parts of K_aid at bits
  // 0, 11 and 22
  //
  // Every bit of K_aid would drive all four slices. K_aid holds still for the
  // whole handover, so the upper slices take copies of it from a chain of
  // registers, which synthesis can't merge. The chain settles three cycles
  // after K_aid is loaded, and the first piece reaches this stage at least
  // six cycles after it.
  reg [`CPG_KAID_W-1:0] kaid_copy1_reg;
  reg [`CPG_KAID_W-1:0] kaid_copy2_reg;
  reg [`CPG_KAID_W-1:0] kaid_copy3_reg;

  always @(posedge clk) begin
    kaid_copy1_reg <= kaid;
    kaid_copy2_reg <= kaid_copy1_reg;
    kaid_copy3_reg <= kaid_copy2_reg;
  end

  wire signed [11:0] kaid_part0 = {1'b0, kaid_copy3_reg[10:0]};
  wire signed [11:0] kaid_part1 = {1'b0, kaid_copy3_reg[21:11]};
  wire signed [10:0] kaid_part2 = {1'b0, kaid_copy3_reg[31:22]};

  reg [26:0] slice00_reg;
  reg [26:0] slice10_reg;
  reg [26:0] slice20_reg;
  reg [27:0] slice30_reg;
  reg [26:0] slice01_reg;
  reg [26:0] slice11_reg;
  reg [26:0] slice21_reg;
  reg [27:0] slice31_reg;
  reg [25:0] slice02_reg;
  reg [25:0] slice12_reg;
  reg [25:0] slice22_reg;
  reg [26:0] slice32_reg;
  reg [`CPG_CODE_CORR_W-1:0] seg3_reg;
  reg [12:0] steps3_reg;

  always @(posedge clk) begin
    slice00_reg <= freq2_reg[15:0] * kaid[10:0];
    slice01_reg <= freq2_reg[15:0] * kaid[21:11];
    slice02_reg <= freq2_reg[15:0] * kaid[31:22];
    slice10_reg <= freq2_reg[31:16] * kaid_copy1_reg[10:0];
    slice11_reg <= freq2_reg[31:16] * kaid_copy1_reg[21:11];
    slice12_reg <= freq2_reg[31:16] * kaid_copy1_reg[31:22];
    slice20_reg <= freq2_reg[47:32] * kaid_copy2_reg[10:0];
    slice21_reg <= freq2_reg[47:32] * kaid_copy2_reg[21:11];
    slice22_reg <= freq2_reg[47:32] * kaid_copy2_reg[31:22];
    slice30_reg <= $signed(freq2_reg[63:48]) * kaid_part0;
    slice31_reg <= $signed(freq2_reg[63:48]) * kaid_part1;
    slice32_reg <= $signed(freq2_reg[63:48]) * kaid_part2;
    seg3_reg    <= seg2_reg;
    steps3_reg  <= steps2_reg;
  end

  // stage 4: F * K_aid + (G_nom + G_seg) * 2^62 as eight rows of 102 bits, so
  // that bits 101:62 of the sum are the code rate. Each product row holds two
  // slices side by side. The rows are reduced to two before the adds.
  localparam SUM_W = GW + 62;

  function automatic [2*SUM_W-1:0] compress;
    input [SUM_W-1:0] a;
    input [SUM_W-1:0] b;
    input [SUM_W-1:0] c;
    compress = {
      (a[SUM_W-2:0] & b[SUM_W-2:0]) | (a[SUM_W-2:0] & c[SUM_W-2:0]) | (b[SUM_W-2:0] & c[SUM_W-2:0]),
      1'b0,
      a ^ b ^ c
    };
  endfunction

  wire [SUM_W-1:0] row_even0 = {43'd0, slice20_reg, 5'd0, slice00_reg};
  wire [SUM_W-1:0] row_odd0 = {{26{slice30_reg[27]}}, slice30_reg, 5'd0, slice10_reg, 16'd0};
  wire [SUM_W-1:0] row_even1 = {32'd0, slice21_reg, 5'd0, slice01_reg, 11'd0};
  wire [SUM_W-1:0] row_odd1 = {{15{slice31_reg[27]}}, slice31_reg, 5'd0, slice11_reg, 27'd0};
  wire [SUM_W-1:0] row_even2 = {22'd0, slice22_reg, 6'd0, slice02_reg, 22'd0};
  wire [SUM_W-1:0] row_odd2 = {{5{slice32_reg[26]}}, slice32_reg, 6'd0, slice12_reg, 38'd0};
  wire [SUM_W-1:0] row_nom = {code_nom, 62'd0};
  wire [SUM_W-1:0] row_seg = {
    {(GW - `CPG_CODE_CORR_W) {seg3_reg[`CPG_CODE_CORR_W-1]}}, seg3_reg, 62'd0
  };

  wire [2*SUM_W-1:0] level_a = compress(row_even0, row_odd0, row_even1);
  wire [2*SUM_W-1:0] level_b = compress(row_odd1, row_even2, row_odd2);
  wire [2*SUM_W-1:0] level_c = compress(
      level_a[SUM_W-1:0], level_a[2*SUM_W-1:SUM_W], level_b[SUM_W-1:0]
  );
  wire [2*SUM_W-1:0] level_d = compress(level_b[2*SUM_W-1:SUM_W], row_nom, row_seg);
  wire [2*SUM_W-1:0] level_e = compress(
      level_c[SUM_W-1:0], level_c[2*SUM_W-1:SUM_W], level_d[SUM_W-1:0]
  );
  wire [2*SUM_W-1:0] level_f = compress(
      level_e[SUM_W-1:0], level_e[2*SUM_W-1:SUM_W], level_d[2*SUM_W-1:SUM_W]
  );
  wire [SUM_W-1:0] save3 = level_f[SUM_W-1:0];
  wire [SUM_W-1:0] carry3 = level_f[2*SUM_W-1:SUM_W];
  // The sum is added in three words of 34 bits, and only the carry of the
  // low word is needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [34:0] low3 = {1'b0, save3[33:0]} + {1'b0, carry3[33:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  reg [SUM_W-35:0] save4_reg;
  reg [SUM_W-35:0] carry4_reg;
  reg up4_reg;
  reg [12:0] steps4_reg;

  always @(posedge clk) begin
    save4_reg  <= save3[SUM_W-1:34];
    carry4_reg <= carry3[SUM_W-1:34];
    up4_reg    <= low3[34];
    steps4_reg <= steps3_reg;
  end

  // stage 5: the middle word, of which bits 67:62 are the rate's lowest
  /* verilator lint_off UNUSEDSIGNAL */
  wire [34:0] middle4 = {1'b0, save4_reg[33:0]} + {1'b0, carry4_reg[33:0]} + {34'd0, up4_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  reg [SUM_W-69:0] save5_reg;
  reg [SUM_W-69:0] carry5_reg;
  reg [5:0] rate_low5_reg;
  reg up5_reg;
  reg [12:0] steps5_reg;

  always @(posedge clk) begin
    save5_reg     <= save4_reg[SUM_W-35:34];
    carry5_reg    <= carry4_reg[SUM_W-35:34];
    rate_low5_reg <= middle4[33:28];
    up5_reg       <= middle4[34];
    steps5_reg    <= steps4_reg;
  end

  // stage 6: code rate
  reg [GW-1:0] rate6_reg;
  reg [  12:0] steps6_reg;

  always @(posedge clk) begin
    rate6_reg  <= {save5_reg + carry5_reg + {{(SUM_W - 69) {1'b0}}, up5_reg}, rate_low5_reg};
    steps6_reg <= steps5_reg;
  end

  // stage 7: step products on the low seven and high six bits of the count,
  // each in two parts split at bit 20 of the rate. The upper part takes a copy
  // of the count that loads only for a valid piece, so that synthesis keeps it
  // apart and each copy drives half the load.
  reg [12:0] steps_copy6_reg;

  always @(posedge clk) begin
    if (valid_reg[4]) steps_copy6_reg <= steps5_reg;
  end

  reg [26:0] step_ll7_reg;
  reg [26:0] step_hl7_reg;
  reg [25:0] step_lh7_reg;
  reg [25:0] step_hh7_reg;

  always @(posedge clk) begin
    step_ll7_reg <= rate6_reg[19:0] * steps6_reg[6:0];
    step_hl7_reg <= rate6_reg[GW-1:20] * steps_copy6_reg[6:0];
    step_lh7_reg <= rate6_reg[19:0] * steps6_reg[12:7];
    step_hh7_reg <= rate6_reg[GW-1:20] * steps_copy6_reg[12:7];
  end

  // stage 8: the four parts reduced by two carry-save steps, low word added.
  // The step stays below 2^53, so the top bits are not read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [127:0] step_a = save_carry(
      {37'd0, step_ll7_reg}, {17'd0, step_hl7_reg, 20'd0}, {31'd0, step_lh7_reg, 7'd0}
  );
  wire [127:0] step_b = save_carry(step_a[63:0], step_a[127:64], {11'd0, step_hh7_reg, 27'd0});
  /* verilator lint_on UNUSEDSIGNAL */
  wire [32:0] step_low7 = {1'b0, step_b[31:0]} + {1'b0, step_b[95:64]};

  reg [31:0] step_low8_reg;
  reg step_up8_reg;
  reg [20:0] step_save8_reg;
  reg [20:0] step_carry8_reg;

  always @(posedge clk) begin
    step_low8_reg   <= step_low7[31:0];
    step_up8_reg    <= step_low7[32];
    step_save8_reg  <= step_b[52:32];
    step_carry8_reg <= step_b[116:96];
  end

  // stage 9: high word
  reg [52:0] step9_reg;

  always @(posedge clk) begin
    step9_reg <= {step_save8_reg + step_carry8_reg + {20'd0, step_up8_reg}, step_low8_reg};
  end

  assign out_valid = valid_reg[DEPTH-1];
  assign out_step  = step9_reg;
  assign out_tag   = tag_reg[DEPTH*TAG_W-1:(DEPTH-1)*TAG_W];

endmodule
