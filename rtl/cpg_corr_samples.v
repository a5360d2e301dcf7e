// Ring word prefetch and sample serializer for one lane.
//
// A turn of block k correlates samples 1024k - 31 to 1024k + 992, which are the 129
// ring words from 128k - 4 on, starting at position 1 of the first word. The ring
// grants this lane one read every four cycles and a word lasts eight samples, so a
// four-word buffer never runs dry once two words are in.
`include "cpg_defs.vh"
`include "cpg_corr_defs.vh"

module cpg_corr_samples #(
    parameter SAMPLE_W = 6
) (
    input clk,
    input rst_n,

    input       start,
    input       flush,
    input [1:0] block_slot,

    output                             rd_want,
    output [`CPG_CORR_RING_ADDR_W-1:0] rd_addr,
    input                              rd_accept,
    input                              rd_data_valid,
    input  [          16*SAMPLE_W-1:0] rd_data,

    input                 pop,
    output                ready,
    output                avail,
    output [SAMPLE_W-1:0] sample_i,
    output [SAMPLE_W-1:0] sample_q
);

  localparam AW = `CPG_CORR_RING_ADDR_W;
  localparam WORD_W = 16 * SAMPLE_W;
  localparam DEPTH = 4;
  localparam [7:0] TURN_WORDS = 8'd129;

  reg active_reg;
  reg [AW-1:0] addr_reg;
  reg [7:0] left_reg;
  reg drop_reg;
  reg inflight_reg;
  reg [WORD_W-1:0] word_reg[0:DEPTH-1];
  reg [1:0] head_reg;
  reg [1:0] tail_reg;
  reg [2:0] count_reg;
  reg [2:0] pos_reg;

  wire [AW-1:0] first_addr = {block_slot, 7'd0} - 9'd4;
  wire               want = active_reg && (left_reg != 8'd0) &&
      (count_reg + (inflight_reg ? 3'd1 : 3'd0) < DEPTH);
  wire take = rd_data_valid && !drop_reg && active_reg;
  wire pop_word = pop && (count_reg != 3'd0) && (pos_reg == 3'd7);
  wire [2*SAMPLE_W-1:0] sample = word_reg[head_reg][pos_reg*2*SAMPLE_W+:2*SAMPLE_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg   <= 1'b0;
      left_reg     <= 8'd0;
      drop_reg     <= 1'b0;
      inflight_reg <= 1'b0;
      head_reg     <= 2'd0;
      tail_reg     <= 2'd0;
      count_reg    <= 3'd0;
    end else if (flush || start) begin
      active_reg   <= start;
      left_reg     <= start ? TURN_WORDS : 8'd0;
      drop_reg     <= rd_accept;
      inflight_reg <= 1'b0;
      head_reg     <= 2'd0;
      tail_reg     <= 2'd0;
      count_reg    <= 3'd0;
    end else begin
      drop_reg     <= 1'b0;
      inflight_reg <= rd_accept;
      if (rd_accept) begin
        left_reg <= left_reg - 1'b1;
      end
      if (take) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (pop_word) begin
        head_reg <= head_reg + 1'b1;
      end
      count_reg <= count_reg + (take ? 3'd1 : 3'd0) - (pop_word ? 3'd1 : 3'd0);
    end
  end

  always @(posedge clk) begin
    if (start) begin
      addr_reg <= first_addr;
    end else if (rd_accept) begin
      addr_reg <= addr_reg + 1'b1;
    end
    if (start) begin
      pos_reg <= 3'd1;
    end else if (pop && count_reg != 3'd0) begin
      pos_reg <= pos_reg + 1'b1;
    end
    if (take) begin
      word_reg[tail_reg] <= rd_data;
    end
  end

  assign rd_want  = want;
  assign rd_addr  = addr_reg;
  assign ready    = (count_reg >= 3'd2);
  assign avail    = (count_reg != 3'd0);
  assign sample_i = sample[2*SAMPLE_W-1:SAMPLE_W];
  assign sample_q = sample[SAMPLE_W-1:0];

endmodule
