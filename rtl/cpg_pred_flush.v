// Queue flush and ring move.
//
// We keep the switch block of every queued segment in four small RAMs, one per
// queue slot, so a flush reads all four of its target at once and marks the
// slots whose segment switches at or after the flush block in the next cycle.
// The target is held from fetching and we ask the bus at once to move the
// ring's HEAD to its TAIL. The flush is done when the bus takes the move, or
// at once on a time break.
`include "cpg_defs.vh"
`include "cpg_pred_defs.vh"

module cpg_pred_flush #(
    parameter NT    = 26,
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,

    input time_break,

    // flush from channel control
    input                          flush_valid,
    input      [`CPG_TARGET_W-1:0] flush_target,
    input      [ `CPG_BLOCK_W-1:0] flush_block,
    output reg                     flush_done,

    // ring move
    output reg                   skip_req_valid,
    input                        skip_req_ready,
    output     [`CPG_RING_W-1:0] skip_req_ring,

    // segment writes of the fetch engine
    input                                          ram_wr_en,
    input [`CPG_TARGET_W+`CPG_PRED_QUEUE_LOG2-1:0] ram_wr_addr,
    input [                                  63:0] ram_wr_start,

    // queue trim and fetch hold
    output reg                             trim_valid,
    output     [        `CPG_TARGET_W-1:0] trim_target,
    output     [`CPG_PRED_QUEUE_DEPTH-1:0] trim_after,
    output reg                             hold,
    output     [        `CPG_TARGET_W-1:0] hold_target
);

  localparam TW = `CPG_TARGET_W;
  localparam QL = `CPG_PRED_QUEUE_LOG2;
  localparam BW = `CPG_BLOCK_W;
  localparam RAM_AW = $clog2(NT);
  localparam SLOTS = `CPG_PRED_QUEUE_DEPTH;
  localparam NUM_CH = L5_EN ? (`CPG_NUM_L1_CH + `CPG_NUM_L5_CH) : `CPG_NUM_L1_CH;
  localparam [TW-1:0] FIRST_L5 = `CPG_NUM_L1_CH;
  localparam [TW-1:0] LAST_L5 = NUM_CH - 1;

  // Only the block number of START is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] unused_start = ram_wr_start;
  /* verilator lint_on UNUSEDSIGNAL */

  // The switch sample is START >> 1 on L1 and START on L5. Search slots take
  // the L1 reading, as no flush names them.
  wire [TW-1:0] write_target = ram_wr_addr[QL+:TW];
  wire [QL-1:0] write_slot = ram_wr_addr[QL-1:0];
  wire write_l5 = (L5_EN != 0) && (write_target >= FIRST_L5) && (write_target <= LAST_L5);
  wire [BW-1:0] write_block = write_l5 ? ram_wr_start[`CPG_BLOCK_LOG2+:BW] :
      ram_wr_start[`CPG_BLOCK_LOG2+1+:BW];

  // Only the block number within a wrap of 2^32 blocks is kept, and a segment
  // is at or after the flush block when the difference is below 2^31
  reg [BW-1:0] block_reg;
  reg [TW-1:0] target_reg;

  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      localparam [QL-1:0] THIS_SLOT = s;
      wire [BW-1:0] switch_block;
      wire [BW-1:0] distance = switch_block - block_reg;

      cpg_ram_1r1w #(
          .WIDTH (BW),
          .DEPTH (NT),
          .ADDR_W(RAM_AW)
      ) u_ram (
          .clk    (clk),
          .wr_en  (ram_wr_en && (write_slot == THIS_SLOT)),
          .wr_addr(write_target[RAM_AW-1:0]),
          .wr_data(write_block),
          .rd_en  (flush_valid),
          .rd_addr(flush_target[RAM_AW-1:0]),
          .rd_data(switch_block)
      );

      assign trim_after[s] = !distance[BW-1];
    end
  endgenerate

  // flush state
  wire move_taken = skip_req_valid && skip_req_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      trim_valid     <= 1'b0;
      target_reg     <= {TW{1'b0}};
      block_reg      <= {BW{1'b0}};
      hold           <= 1'b0;
      skip_req_valid <= 1'b0;
      flush_done     <= 1'b0;
    end else begin
      trim_valid <= flush_valid && !time_break;
      flush_done <= (hold && (move_taken || time_break)) || (flush_valid && time_break);

      if (flush_valid) begin
        target_reg <= flush_target;
        block_reg  <= flush_block;
        hold       <= !time_break;
      end else if (move_taken || time_break) begin
        hold <= 1'b0;
      end

      if (flush_valid) begin
        skip_req_valid <= !time_break;
      end else if (move_taken || time_break) begin
        skip_req_valid <= 1'b0;
      end
    end
  end

  assign trim_target   = target_reg;
  assign hold_target   = target_reg;
  assign skip_req_ring = `CPG_RING_PRED_BASE + {{(`CPG_RING_W - TW) {1'b0}}, target_reg};

endmodule
