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
  reg [9:0] offset_copy_reg;
  reg [10:0] rest_copy_reg;
  reg [FW-1:0] freq_reg;
  reg [RW-1:0] rate_reg;
  reg [`CPG_JERK_W-1:0] jerk_reg;
  reg [`CPG_CODE_CORR_W-1:0] code_reg;

  // products and sums
  reg [2*FW-1:0] freq_rows_reg;
  reg [2*FW-1:0] offset_rows_reg;
  reg [FW-1:0] freq_end_reg;
  reg [RW-1:0] rate_end_reg;
  reg [FW-1:0] offset_step_reg;
  reg rate_end_carry_reg;
  reg freq_end_carry_reg;
  reg offset_step_carry_reg;
  reg finish_reg;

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
      state_reg  <= ST_IDLE;
      pause_reg  <= 4'd0;
      finish_reg <= 1'b0;
    end else begin
      state_reg  <= state_next;
      pause_reg  <= (state_reg == ST_PAUSE) ? pause_reg + 4'd1 : 4'd0;
      finish_reg <= state_reg == ST_SUM;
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

  // The upper slices of each product take copies of the sample counts. They
  // load in every cycle of ST_WAIT, not only with the response, so synthesis
  // keeps them apart from the counts and each drives half the load.
  always @(posedge clk) begin
    if (state_reg == ST_WAIT) begin
      offset_copy_reg <= switch_sample[9:0];
      rest_copy_reg   <= 11'd1024 - {1'b0, switch_sample[9:0]};
    end
  end

  // n2 = 1024 - n1 samples run on the new segment, n1 on the old offset rate.
  // Each product is formed from the 16-bit slices of the rate step, and the
  // slices of one product are laid side by side in two rows that do not
  // overlap.
  function automatic [2*FW-1:0] step_rows;
    input [55:0] step;
    input [10:0] n;
    input [10:0] n_copy;
    reg [26:0] slice0;
    reg [26:0] slice1;
    reg [26:0] slice2;
    reg signed [15:0] slice3;
    begin
      slice0    = step[15:0] * n;
      slice1    = step[31:16] * n;
      slice2    = step[47:32] * n_copy;
      slice3    = $signed(step[55:48]) * $signed({1'b0, n_copy});
      step_rows = {slice3, 5'd0, slice1, 16'd0, 5'd0, slice2, 5'd0, slice0};
    end
  endfunction

  // The sums take two cycles each, a low word and then a high word with its
  // carry. Their operands hold still from ST_PRODUCT until the next lookup,
  // so the high words of the end values are added in the first cycle of
  // ST_READY. They are read only at the end of a split block, which comes a
  // cycle after the split and so never in that first cycle.
  wire [32:0] rate_end_low = {1'b0, rate_reg[31:0]} + {1'b0, jerk_reg};
  wire [31:0] rate_end_high = rate_reg[63:32] + {32{jerk_reg[`CPG_JERK_W-1]}} +
      {31'd0, rate_end_carry_reg};

  always @(posedge clk) begin
    if (state_reg == ST_PRODUCT) begin
      freq_rows_reg      <= step_rows(rate_reg[RW-1:`CPG_RATE_SHIFT], rest_reg, rest_copy_reg);
      offset_rows_reg    <= step_rows(rate_o_step, {1'b0, offset_reg}, {1'b0, offset_copy_reg});
      rate_end_reg[31:0] <= rate_end_low[31:0];
      rate_end_carry_reg <= rate_end_low[32];
    end
    if (state_reg == ST_SUM) begin
      rate_end_reg[63:32] <= rate_end_high;
    end
  end

  wire [127:0] end_sum = save_carry(freq_reg, freq_rows_reg[FW-1:0], freq_rows_reg[2*FW-1:FW]);
  wire [32:0] freq_end_low = {1'b0, end_sum[31:0]} + {1'b0, end_sum[95:64]};
  wire [31:0] freq_end_high = end_sum[63:32] + end_sum[127:96] + {31'd0, freq_end_carry_reg};
  wire [32:0] offset_step_low = {1'b0, offset_rows_reg[31:0]} + {1'b0, offset_rows_reg[95:64]};
  wire [31:0] offset_step_high = offset_rows_reg[63:32] + offset_rows_reg[127:96] +
      {31'd0, offset_step_carry_reg};

  always @(posedge clk) begin
    if (state_reg == ST_SUM) begin
      freq_end_reg[31:0]    <= freq_end_low[31:0];
      freq_end_carry_reg    <= freq_end_low[32];
      offset_step_reg[31:0] <= offset_step_low[31:0];
      offset_step_carry_reg <= offset_step_low[32];
    end
    if (finish_reg) begin
      freq_end_reg[63:32]    <= freq_end_high;
      offset_step_reg[63:32] <= offset_step_high;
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
