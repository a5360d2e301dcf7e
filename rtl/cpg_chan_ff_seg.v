// Head segment of a channel's queue for the handover engine.
//
// We look up the head of the channel's queue in cpg_pred, keep a copy, and
// work out the values a split block needs at the block's end: F_p + n2 * r_p
// and R_p + J of the segment, and the offset frequency's advance n1 * r_o up to
// the switch. The engine pops the head once it has applied it, and the next
// lookup goes out in the same cycle. An absent head is looked up again after a
// short pause, because cpg_pred may still be fetching.
`include "cpg_defs.vh"

module cpg_chan_ff_seg (
    input clk,
    input rst_n,

    input                     enable,
    input                     band,
    input [`CPG_TARGET_W-1:0] target,
    input [             55:0] rate_o_step,
    input                     consume,

    output                     seg_req_valid,
    input                      seg_req_ready,
    output [`CPG_TARGET_W-1:0] seg_req_target,
    input                      seg_rsp_valid,
    input                      seg_rsp_present,
    input  [   `CPG_SEG_W-1:0] seg_rsp_data,
    output                     seg_pop_valid,
    output [`CPG_TARGET_W-1:0] seg_pop_target,

    output                        head_ready,
    output                        busy,
    output [    `CPG_BLOCK_W-1:0] head_block,
    output [                 9:0] head_offset,
    output [     `CPG_FREQ_W-1:0] head_freq,
    output [     `CPG_RATE_W-1:0] head_rate,
    output [     `CPG_JERK_W-1:0] head_jerk,
    output [`CPG_CODE_CORR_W-1:0] head_code,
    output [     `CPG_FREQ_W-1:0] head_freq_end,
    output [     `CPG_RATE_W-1:0] head_rate_end,
    output [     `CPG_FREQ_W-1:0] head_offset_step
);

  localparam FW = `CPG_FREQ_W;
  localparam RW = `CPG_RATE_W;

  `include "cpg_gen_add.vh"

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LOOKUP = 3'd1;
  localparam [2:0] ST_WAIT = 3'd2;
  localparam [2:0] ST_PAUSE = 3'd3;
  localparam [2:0] ST_PRODUCT = 3'd4;
  localparam [2:0] ST_SUM = 3'd5;
  localparam [2:0] ST_READY = 3'd6;

  localparam [3:0] PAUSE_CYCLES = 4'd15;

  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [3:0] pause_reg;

  // head copy
  reg [`CPG_BLOCK_W-1:0] block_reg;
  reg [9:0] offset_reg;
  reg [10:0] rest_reg;
  reg [FW-1:0] freq_reg;
  reg [RW-1:0] rate_reg;
  reg [`CPG_JERK_W-1:0] jerk_reg;
  reg [`CPG_CODE_CORR_W-1:0] code_reg;

  // products and sums
  reg [35:0] freq_low_low_reg;
  reg [34:0] freq_low_high_reg;
  reg [34:0] freq_high_low_reg;
  reg [29:0] freq_high_high_reg;
  reg [35:0] offset_low_low_reg;
  reg [34:0] offset_low_high_reg;
  reg [34:0] offset_high_low_reg;
  reg [29:0] offset_high_high_reg;
  reg [FW-1:0] freq_end_reg;
  reg [RW-1:0] rate_end_reg;
  reg [FW-1:0] offset_step_reg;

  // switch sample in tracking samples; bits above the block number drop out
  wire [63:0] seg_start = seg_rsp_data[`CPG_SEG_START];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] switch_sample = band ? seg_start : {1'b0, seg_start[63:1]};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE: if (enable) state_next = ST_LOOKUP;
      ST_LOOKUP: if (seg_req_ready) state_next = ST_WAIT;
      ST_WAIT: begin
        if (seg_rsp_valid) begin
          if (!enable) state_next = ST_IDLE;
          else if (seg_rsp_present) state_next = ST_PRODUCT;
          else state_next = ST_PAUSE;
        end
      end
      ST_PAUSE: begin
        if (!enable) state_next = ST_IDLE;
        else if (pause_reg == PAUSE_CYCLES) state_next = ST_LOOKUP;
      end
      ST_PRODUCT: state_next = enable ? ST_SUM : ST_IDLE;
      ST_SUM: state_next = enable ? ST_READY : ST_IDLE;
      ST_READY: begin
        if (!enable) state_next = ST_IDLE;
        else if (consume) state_next = ST_LOOKUP;
      end
      default: state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      pause_reg <= 4'd0;
    end else begin
      state_reg <= state_next;
      pause_reg <= (state_reg == ST_PAUSE) ? pause_reg + 4'd1 : 4'd0;
    end
  end

  // capture
  always @(posedge clk) begin
    if (state_reg == ST_WAIT && seg_rsp_valid) begin
      block_reg  <= switch_sample[41:10];
      offset_reg <= switch_sample[9:0];
      rest_reg   <= 11'd1024 - {1'b0, switch_sample[9:0]};
      freq_reg   <= seg_rsp_data[`CPG_SEG_FREQ];
      rate_reg   <= seg_rsp_data[`CPG_SEG_RATE];
      jerk_reg   <= seg_rsp_data[`CPG_SEG_JERK];
      code_reg   <= seg_rsp_data[`CPG_SEG_CODE];
    end
  end

  // n2 = 1024 - n1 samples run on the new segment, n1 on the old offset rate
  wire [10:0] rest = rest_reg;
  wire signed [55:0] rate_step = rate_reg[RW-1:`CPG_RATE_SHIFT];
  wire signed [55:0] offset_rate = rate_o_step;
  wire signed [6:0] rest_low = {1'b0, rest[5:0]};
  wire signed [5:0] rest_high = {1'b0, rest[10:6]};
  wire signed [6:0] before_low = {1'b0, offset_reg[5:0]};
  wire signed [5:0] before_high = {2'b0, offset_reg[9:6]};

  // Each product is taken in two parts, split at bit 28 of the rate, so that no
  // product needs a carry across its full width. The sum state joins them.
  wire signed [28:0] rate_part_low = {1'b0, rate_step[27:0]};
  wire signed [27:0] rate_part_high = rate_step[55:28];
  wire signed [28:0] offset_part_low = {1'b0, offset_rate[27:0]};
  wire signed [27:0] offset_part_high = offset_rate[55:28];

  always @(posedge clk) begin
    if (state_reg == ST_PRODUCT) begin
      freq_low_low_reg     <= rate_part_low * rest_low;
      freq_low_high_reg    <= rate_part_high * rest_low;
      freq_high_low_reg    <= rate_part_low * rest_high;
      freq_high_high_reg   <= rate_part_high * rest_high;
      offset_low_low_reg   <= offset_part_low * before_low;
      offset_low_high_reg  <= offset_part_high * before_low;
      offset_high_low_reg  <= offset_part_low * before_high;
      offset_high_high_reg <= offset_part_high * before_high;
      rate_end_reg         <= rate_reg + {{(RW - `CPG_JERK_W) {jerk_reg[`CPG_JERK_W-1]}}, jerk_reg};
    end
  end

  // The parts are reduced to two words by carry-save steps before the add
  wire [FW-1:0] end_0 = freq_reg;
  wire [FW-1:0] end_1 = {{(FW - 36) {freq_low_low_reg[35]}}, freq_low_low_reg};
  wire [FW-1:0] end_2 = {{(FW - 63) {freq_low_high_reg[34]}}, freq_low_high_reg, 28'd0};
  wire [FW-1:0] end_3 = {{(FW - 41) {freq_high_low_reg[34]}}, freq_high_low_reg, 6'd0};
  wire [FW-1:0] end_4 = {freq_high_high_reg, 34'd0};
  wire [ 127:0] end_a = save_carry(end_1, end_2, end_3);
  wire [ 127:0] end_b = save_carry(end_a[63:0], end_a[127:64], end_4);
  wire [ 127:0] end_c = save_carry(end_b[63:0], end_b[127:64], end_0);
  wire [FW-1:0] step_1 = {{(FW - 36) {offset_low_low_reg[35]}}, offset_low_low_reg};
  wire [FW-1:0] step_2 = {{(FW - 63) {offset_low_high_reg[34]}}, offset_low_high_reg, 28'd0};
  wire [FW-1:0] step_3 = {{(FW - 41) {offset_high_low_reg[34]}}, offset_high_low_reg, 6'd0};
  wire [FW-1:0] step_4 = {offset_high_high_reg, 34'd0};
  wire [ 127:0] step_a = save_carry(step_1, step_2, step_3);
  wire [ 127:0] step_b = save_carry(step_a[63:0], step_a[127:64], step_4);

  always @(posedge clk) begin
    if (state_reg == ST_SUM) begin
      freq_end_reg    <= add_split(end_c[63:0], end_c[127:64], 1'b0);
      offset_step_reg <= add_split(step_b[63:0], step_b[127:64], 1'b0);
    end
  end

  assign seg_req_valid    = state_reg == ST_LOOKUP;
  assign seg_req_target   = target;
  assign seg_pop_valid    = state_reg == ST_READY && consume;
  assign seg_pop_target   = target;

  assign head_ready       = state_reg == ST_READY;
  assign busy             = state_reg == ST_LOOKUP || state_reg == ST_WAIT;
  assign head_block       = block_reg;
  assign head_offset      = offset_reg;
  assign head_freq        = freq_reg;
  assign head_rate        = rate_reg;
  assign head_jerk        = jerk_reg;
  assign head_code        = code_reg;
  assign head_freq_end    = freq_end_reg;
  assign head_rate_end    = rate_end_reg;
  assign head_offset_step = offset_step_reg;

endmodule
