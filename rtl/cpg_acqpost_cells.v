// Coherent and non-coherent cells of a slot: the two RAMs and the word pipeline.
//
// A word issued by the slot's sequencer reads four coherent cells and four
// partial sums, rotates the sums by the group's twiddle, adds them and writes
// the cells back four cycles later. At the end of a block the cells' power
// goes instead to the non-coherent word lined up from two consecutive words,
// which is read, added with saturation and written back. Issues come every
// other cycle, so each single-port RAM sees its reads and writes on
// alternate cycles.
`include "cpg_defs.vh"
`include "cpg_acq_defs.vh"

module cpg_acqpost_cells (
    input clk,
    input rst_n,
    input start,

    // word issued by the sequencer, with its group's constants
    input         issue,
    input         issue_range,
    input [ 12:0] issue_addr,
    input         first_ps,
    input         block_end,
    input         first_block,
    input [ 15:0] tw_cos,
    input [ 15:0] tw_sin,
    input [  1:0] offset,
    input         emit,
    input [  6:0] nc_word,
    input [127:0] ps_rdata,

    // final scan of the non-coherent cells
    input          scan_read,
    input  [ 12:0] scan_addr,
    output [127:0] nc_data,

    output        busy,
    output [31:0] sat_count,
    output        sat_first
);

  wire issue_read = issue && issue_range;

  // ---------------------------------------------------------------------------
  // coherent and non-coherent RAMs
  // ---------------------------------------------------------------------------
  wire coh_en;
  wire coh_we;
  wire [12:0] coh_addr;
  wire [127:0] coh_wdata;
  wire [127:0] coh_rdata;
  wire nc_en;
  wire nc_we;
  wire [12:0] nc_addr;
  wire [127:0] nc_wdata;
  wire [127:0] nc_rdata;

  cpg_ram_sp #(
      .WIDTH (128),
      .DEPTH (8192),
      .ADDR_W(13)
  ) u_coherent (
      .clk  (clk),
      .en   (coh_en),
      .we   (coh_we),
      .addr (coh_addr),
      .wdata(coh_wdata),
      .rdata(coh_rdata)
  );

  cpg_ram_sp #(
      .WIDTH (128),
      .DEPTH (8192),
      .ADDR_W(13)
  ) u_noncoherent (
      .clk  (clk),
      .en   (nc_en),
      .we   (nc_we),
      .addr (nc_addr),
      .wdata(nc_wdata),
      .rdata(nc_rdata)
  );

  // stage 1: products
  reg s1_valid_reg;
  reg s1_range_reg;
  reg s1_first_reg;
  reg s1_end_reg;
  reg s1_emit_reg;
  reg [12:0] s1_addr_reg;
  reg [15:0] s1_cos_reg;
  reg [15:0] s1_sin_reg;
  reg [15:0] s1_cos_n_reg;
  reg [15:0] s1_sin_n_reg;
  reg [1:0] s1_offset_reg;
  reg [6:0] s1_nc_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= issue;
    end
    s1_range_reg   <= issue_range;
    s1_first_reg   <= first_ps;
    s1_end_reg     <= block_end;
    s1_emit_reg    <= emit;
    s1_addr_reg    <= issue_addr;
    s1_cos_reg     <= tw_cos;
    s1_sin_reg     <= tw_sin;
    s1_cos_n_reg   <= ~tw_cos;
    s1_sin_n_reg   <= ~tw_sin;
    s1_offset_reg  <= offset;
    s1_nc_word_reg <= nc_word;
  end

  reg s2_valid_reg;
  reg s2_range_reg;
  reg s2_first_reg;
  reg s2_end_reg;
  reg s2_emit_reg;
  reg [12:0] s2_addr_reg;
  reg [1:0] s2_offset_reg;
  reg [6:0] s2_nc_word_reg;
  reg [47:0] s2_ic_reg[0:3];
  reg [47:0] s2_qs_reg[0:3];
  reg [47:0] s2_qc_reg[0:3];
  reg [47:0] s2_is_reg[0:3];
  reg [127:0] s2_coh_reg;

  integer c;

  // Each twiddle is held twice, as it is and inverted, and each copy feeds the
  // products of two of the four lanes. Synthesis merges registers that hold
  // equal values, so the second copy is stored inverted to halve the fan-out.
  wire [15:0] cos_copy = ~s1_cos_n_reg;
  wire [15:0] sin_copy = ~s1_sin_n_reg;
  wire [31:0] cos_pair = {cos_copy, s1_cos_reg};
  wire [31:0] sin_pair = {sin_copy, s1_sin_reg};

  // A product is kept as two partial products, by the twiddle's signed upper
  // byte and by its unsigned lower byte, and stage 3 adds them into the
  // rotated sum. A whole 16 x 16 product with the twiddle's fan-out does not
  // fit in one cycle.
  function [47:0] split_product;
    input [15:0] part;
    input [15:0] twiddle;
    reg [23:0] high;
    reg [23:0] low;
    begin
      high = $signed(part) * $signed(twiddle[15:8]);
      low = $signed(part) * $signed({1'b0, twiddle[7:0]});
      split_product = {high, low};
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
    s2_range_reg   <= s1_range_reg;
    s2_first_reg   <= s1_first_reg;
    s2_end_reg     <= s1_end_reg;
    s2_emit_reg    <= s1_emit_reg;
    s2_addr_reg    <= s1_addr_reg;
    s2_offset_reg  <= s1_offset_reg;
    s2_nc_word_reg <= s1_nc_word_reg;
    s2_coh_reg     <= coh_rdata;
    for (c = 0; c < 4; c = c + 1) begin
      s2_ic_reg[c] <= split_product(ps_rdata[32*c+:16], cos_pair[16*(c>>1)+:16]);
      s2_qs_reg[c] <= split_product(ps_rdata[32*c+16+:16], sin_pair[16*(c>>1)+:16]);
      s2_qc_reg[c] <= split_product(ps_rdata[32*c+16+:16], cos_pair[16*(c>>1)+:16]);
      s2_is_reg[c] <= split_product(ps_rdata[32*c+:16], sin_pair[16*(c>>1)+:16]);
    end
  end

  // stage 3: rotated partial sums
  reg s3_valid_reg;
  reg s3_range_reg;
  reg s3_first_reg;
  reg s3_end_reg;
  reg s3_emit_reg;
  reg [12:0] s3_addr_reg;
  reg [1:0] s3_offset_reg;
  reg [6:0] s3_nc_word_reg;
  reg [18:0] s3_vi_reg[0:3];
  reg [18:0] s3_vq_reg[0:3];
  reg [127:0] s3_coh_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
    s3_range_reg   <= s2_range_reg;
    s3_first_reg   <= s2_first_reg;
    s3_end_reg     <= s2_end_reg;
    s3_emit_reg    <= s2_emit_reg;
    s3_addr_reg    <= s2_addr_reg;
    s3_offset_reg  <= s2_offset_reg;
    s3_nc_word_reg <= s2_nc_word_reg;
    s3_coh_reg     <= s2_coh_reg;
    for (c = 0; c < 4; c = c + 1) begin
      s3_vi_reg[c] <= rotate_sum(s2_ic_reg[c], s2_qs_reg[c], 1'b0);
      s3_vq_reg[c] <= rotate_sum(s2_qc_reg[c], s2_is_reg[c], 1'b1);
    end
  end

  // (a +/- b + 2^13) >>> 14, a and b products of 16-bit values in their two
  // partial products. The low bits of the sums below are shifted out by design.
  // verilator lint_off UNUSEDSIGNAL
  function [18:0] rotate_sum;
    input [47:0] a;
    input [47:0] b;
    input subtract;
    reg [32:0] a_high;
    reg [32:0] a_low;
    reg [32:0] b_high;
    reg [32:0] b_low;
    reg [32:0] total;
    begin
      a_high = {a[47], a[47:24], 8'd0};
      a_low  = {{9{a[23]}}, a[23:0]};
      b_high = {b[47], b[47:24], 8'd0};
      b_low  = {{9{b[23]}}, b[23:0]};
      if (subtract) begin
        total = a_high + a_low - b_high - b_low + 33'h2000;
      end else begin
        total = a_high + a_low + b_high + b_low + 33'h2000;
      end
      rotate_sum = total[32:14];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function [16:0] add_sat;
    input [15:0] base;
    input [18:0] value;
    input first;
    reg [19:0] total;
    begin
      total = first ? {value[18], value} : ({{4{base[15]}}, base} + {value[18], value});
      if (!total[19] && (total[18:15] != 4'd0)) begin
        add_sat = {1'b1, 16'h7fff};
      end else if (total[19] && (total[18:15] != 4'hf)) begin
        add_sat = {1'b1, 16'h8000};
      end else begin
        add_sat = {1'b0, total[15:0]};
      end
    end
  endfunction

  // stage 4: coherent cells
  reg s4_valid_reg;
  reg s4_range_reg;
  reg s4_end_reg;
  reg s4_emit_reg;
  reg [12:0] s4_addr_reg;
  reg [1:0] s4_offset_reg;
  reg [6:0] s4_nc_word_reg;
  reg [127:0] s4_cell_reg;
  reg [2:0] s4_sat_reg;

  reg [127:0] cell_next;
  reg [2:0] cell_sat_next;
  reg [16:0] part;

  always @(*) begin
    cell_sat_next = 3'd0;
    for (c = 0; c < 4; c = c + 1) begin
      part = add_sat(s3_coh_reg[32*c+:16], s3_vi_reg[c], s3_first_reg);
      cell_next[32*c+:16] = part[15:0];
      cell_sat_next = cell_sat_next + {2'd0, part[16]};
      part = add_sat(s3_coh_reg[32*c+16+:16], s3_vq_reg[c], s3_first_reg);
      cell_next[32*c+16+:16] = part[15:0];
      cell_sat_next = cell_sat_next + {2'd0, part[16]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
    end
    s4_range_reg   <= s3_range_reg;
    s4_end_reg     <= s3_end_reg;
    s4_emit_reg    <= s3_emit_reg;
    s4_addr_reg    <= s3_addr_reg;
    s4_offset_reg  <= s3_offset_reg;
    s4_nc_word_reg <= s3_nc_word_reg;
    s4_cell_reg    <= cell_next;
    s4_sat_reg     <= s3_range_reg ? cell_sat_next : 3'd0;
  end

  // stage 5: write back, or squares at the end of a block
  reg s5_valid_reg;
  reg s5_write_reg;
  reg s5_range_reg;
  reg s5_emit_reg;
  reg [12:0] s5_addr_reg;
  reg [1:0] s5_offset_reg;
  reg [6:0] s5_nc_word_reg;
  reg [127:0] s5_cell_reg;
  reg [31:0] s5_ii_reg[0:3];
  reg [31:0] s5_qq_reg[0:3];

  always @(posedge clk) begin
    if (!rst_n) begin
      s5_valid_reg <= 1'b0;
      s5_write_reg <= 1'b0;
    end else begin
      s5_valid_reg <= s4_valid_reg && s4_end_reg;
      s5_write_reg <= s4_valid_reg && !s4_end_reg && s4_range_reg;
    end
    s5_range_reg   <= s4_range_reg;
    s5_emit_reg    <= s4_emit_reg;
    s5_addr_reg    <= s4_addr_reg;
    s5_offset_reg  <= s4_offset_reg;
    s5_nc_word_reg <= s4_nc_word_reg;
    s5_cell_reg    <= s4_cell_reg;
    for (c = 0; c < 4; c = c + 1) begin
      s5_ii_reg[c] <= $signed(s4_cell_reg[32*c+:16]) * $signed(s4_cell_reg[32*c+:16]);
      s5_qq_reg[c] <= $signed(s4_cell_reg[32*c+16+:16]) * $signed(s4_cell_reg[32*c+16+:16]);
    end
  end

  // (I^2 + Q^2) >> 6, both squares at most 2^30
  // verilator lint_off UNUSEDSIGNAL
  function [31:0] power_of;
    input [31:0] ii;
    input [31:0] qq;
    reg [32:0] total;
    begin
      total    = {1'b0, ii} + {1'b0, qq};
      power_of = {6'd0, total[31:6]};
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // stage 6: power of the four cells, zero outside the hypothesis range
  reg s6_valid_reg;
  reg s6_emit_reg;
  reg [1:0] s6_offset_reg;
  reg [6:0] s6_nc_word_reg;
  reg [12:0] s6_group_reg;
  reg [127:0] s6_power_reg;
  reg [127:0] s6_prev_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s6_valid_reg <= 1'b0;
    end else begin
      s6_valid_reg <= s5_valid_reg;
    end
    if (s5_valid_reg) begin
      s6_emit_reg    <= s5_emit_reg;
      s6_offset_reg  <= s5_offset_reg;
      s6_nc_word_reg <= s5_nc_word_reg;
      s6_group_reg   <= s5_addr_reg;
      s6_prev_reg    <= s6_power_reg;
      for (c = 0; c < 4; c = c + 1) begin
        s6_power_reg[32*c+:32] <= s5_range_reg ? power_of(s5_ii_reg[c], s5_qq_reg[c]) : 32'd0;
      end
    end
  end

  // stage 7: line up the non-coherent word and read it
  reg [127:0] aligned;
  reg [  2:0] pick;

  always @(*) begin
    for (c = 0; c < 4; c = c + 1) begin
      pick = c[2:0] + {1'b0, s6_offset_reg};
      aligned[32*c+:32] = pick[2] ? s6_power_reg[32*pick[1:0]+:32] : s6_prev_reg[32*pick[1:0]+:32];
    end
  end

  reg s7_valid_reg;
  reg s7_block0_reg;
  reg [12:0] s7_addr_reg;
  reg [127:0] s7_add_reg;
  wire s6_emit = s6_valid_reg && s6_emit_reg;
  wire [12:0] s6_nc_addr = {s6_group_reg[12:7], s6_nc_word_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      s7_valid_reg <= 1'b0;
    end else begin
      s7_valid_reg <= s6_emit;
    end
    s7_block0_reg <= first_block;
    s7_addr_reg   <= s6_nc_addr;
    s7_add_reg    <= aligned;
  end

  // stage 8: saturating sum, stage 9: write
  reg s8_valid_reg;
  reg [12:0] s8_addr_reg;
  reg [127:0] s8_sum_reg;
  reg [2:0] s8_sat_reg;
  reg [32:0] nc_total;
  reg [127:0] nc_next;
  reg [2:0] nc_sat_next;

  always @(*) begin
    nc_sat_next = 3'd0;
    for (c = 0; c < 4; c = c + 1) begin
      nc_total = s7_block0_reg ? {1'b0, s7_add_reg[32*c+:32]} :
          ({1'b0, nc_rdata[32*c+:32]} + {1'b0, s7_add_reg[32*c+:32]});
      nc_next[32*c+:32] = nc_total[32] ? 32'hffff_ffff : nc_total[31:0];
      nc_sat_next = nc_sat_next + {2'd0, nc_total[32]};
    end
  end

  reg s9_valid_reg;
  reg [12:0] s9_addr_reg;
  reg [127:0] s9_sum_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s8_valid_reg <= 1'b0;
      s9_valid_reg <= 1'b0;
    end else begin
      s8_valid_reg <= s7_valid_reg;
      s9_valid_reg <= s8_valid_reg;
    end
    s8_addr_reg <= s7_addr_reg;
    s8_sum_reg  <= nc_next;
    s8_sat_reg  <= s7_valid_reg ? nc_sat_next : 3'd0;
    s9_addr_reg <= s8_addr_reg;
    s9_sum_reg  <= s8_sum_reg;
  end

  // RAM ports: the engine's reads on even cycles, its writes on odd ones, and the
  // scan alone at the end
  assign coh_en = (issue_read && !first_ps) || s5_write_reg;
  assign coh_we = s5_write_reg;
  assign coh_addr = s5_write_reg ? s5_addr_reg : issue_addr;
  assign coh_wdata = s5_cell_reg;

  assign nc_en = (s6_emit && !first_block) || s9_valid_reg || scan_read;
  assign nc_we = s9_valid_reg;
  assign nc_addr = s9_valid_reg ? s9_addr_reg : (scan_read ? scan_addr : s6_nc_addr);
  assign nc_wdata = s9_sum_reg;

  // cell saturations
  reg [31:0] sat_count_reg;
  reg sat_seen_reg;
  reg sat_first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sat_count_reg <= 32'd0;
      sat_seen_reg  <= 1'b0;
      sat_first_reg <= 1'b0;
    end else begin
      sat_first_reg <= 1'b0;
      if (start) begin
        sat_count_reg <= 32'd0;
        sat_seen_reg  <= 1'b0;
      end else if (s4_valid_reg || s8_valid_reg) begin
        sat_count_reg <= sat_count_reg + {29'd0, s4_valid_reg ? s4_sat_reg : 3'd0} +
            {29'd0, s8_valid_reg ? s8_sat_reg : 3'd0};
        if (((s4_valid_reg && s4_sat_reg != 3'd0) || (s8_valid_reg && s8_sat_reg != 3'd0))) begin
          sat_seen_reg  <= 1'b1;
          sat_first_reg <= !sat_seen_reg;
        end
      end
    end
  end

  assign busy = s1_valid_reg || s2_valid_reg || s3_valid_reg || s4_valid_reg || s5_valid_reg ||
      s5_write_reg || s6_valid_reg || s7_valid_reg || s8_valid_reg || s9_valid_reg;
  assign nc_data = nc_rdata;
  assign sat_count = sat_count_reg;
  assign sat_first = sat_first_reg;

  // the group bits of the address of a word carry its rate and bin only
  // verilator lint_off UNUSEDSIGNAL
  wire unused_bits = ^s6_group_reg[6:0];
  // verilator lint_on UNUSEDSIGNAL

endmodule
