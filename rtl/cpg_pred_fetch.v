// Segment fetch engine.
//
// We pick enabled targets with room in their queue round-robin and ask the DMA
// reader for as many entries as fit, one request at a time. Entries are written
// behind the queue's committed entries as they arrive and only become visible
// when the request ends without an error. A target that was disabled, or a time
// break, during the request drops it, and a target whose ring came back short
// rests until the retry timer runs out, so empty rings don't hog the reader.
`include "cpg_defs.vh"
`include "cpg_pred_defs.vh"

module cpg_pred_fetch #(
    parameter NT = 26
) (
    input clk,
    input rst_n,

    input                               time_break,
    input [                     NT-1:0] target_enable,
    input [   NT*`CPG_PRED_COUNT_W-1:0] queue_count,
    input [NT*`CPG_PRED_QUEUE_LOG2-1:0] queue_head,

    // DMA read client
    output                       rd_req_valid,
    input                        rd_req_ready,
    output [    `CPG_RING_W-1:0] rd_req_ring,
    output [`CPG_RD_COUNT_W-1:0] rd_req_count,
    input                        rd_data_valid,
    input  [`CPG_AXI_DATA_W-1:0] rd_data,
    input                        rd_data_last,
    input                        rd_done_valid,
    input  [`CPG_RD_COUNT_W-1:0] rd_done_count,
    input                        rd_done_error,

    // segment writes and commits
    output reg                                          ram_wr_en,
    output reg [`CPG_TARGET_W+`CPG_PRED_QUEUE_LOG2-1:0] ram_wr_addr,
    output reg [                        `CPG_SEG_W-1:0] ram_wr_data,
    output reg                                          commit_valid,
    output reg [                     `CPG_TARGET_W-1:0] commit_target,
    output reg [                 `CPG_PRED_COUNT_W-1:0] commit_count,

    // status
    output                         busy,
    output     [`CPG_TARGET_W-1:0] busy_target,
    output     [           NT-1:0] resting,
    output                         fetch_pulse,
    output reg                     error_pulse
);

  localparam TW = `CPG_TARGET_W;
  localparam QL = `CPG_PRED_QUEUE_LOG2;
  localparam CW = `CPG_PRED_COUNT_W;
  localparam [CW-1:0] DEPTH = `CPG_PRED_QUEUE_DEPTH;
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_REQUEST = 2'd1;
  localparam [1:0] STATE_DATA = 2'd2;

  // one bit of a per-target vector
  function pick_bit;
    input [NT-1:0] bits;
    input [TW-1:0] index;
    integer k;
    begin
      pick_bit = 1'b0;
      for (k = 0; k < NT; k = k + 1) begin
        if (index == k[TW-1:0]) begin
          pick_bit = bits[k];
        end
      end
    end
  endfunction

  reg     [                     1:0] state_reg;
  reg     [                  TW-1:0] target_reg;
  reg     [                  CW-1:0] room_reg;
  reg     [                  QL-1:0] slot_reg;
  reg                                dropped_reg;
  reg                                odd_beat_reg;
  reg     [     `CPG_AXI_DATA_W-1:0] first_beat_reg;
  reg     [                  NT-1:0] resting_reg;
  reg     [`CPG_PRED_RETRY_LOG2-1:0] retry_reg;

  // candidates
  reg     [                  NT-1:0] has_room;
  integer                            t;

  always @(*) begin
    for (t = 0; t < NT; t = t + 1) begin
      has_room[t] = (queue_count[t*CW+:CW] < DEPTH);
    end
  end

  // The choice is made on the enables of the cycle before and offered for one
  // cycle. The offer is taken only if its target is still enabled and no time
  // break is high, so those ports reach no round-robin logic. Its queue can
  // only have gained room since, and the room is read again as it is taken.
  // No choice is made while a commit is being added, as its level is not yet
  // counted and the target could be asked for more than it has room for.
  reg  [NT-1:0] enable_reg;
  reg           offer_reg;
  reg  [TW-1:0] offer_target_reg;
  wire [NT-1:0] eligible = enable_reg & has_room & ~resting_reg;
  wire [NT-1:0] grant;
  reg  [TW-1:0] grant_target;
  reg  [CW-1:0] offer_count;
  reg  [QL-1:0] offer_head;
  wire          take_offer = offer_reg && pick_bit(target_enable, offer_target_reg) && !time_break;

  cpg_gen_arbiter #(
      .N(NT)
  ) u_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(eligible),
      .enable ((state_reg == STATE_IDLE) && !commit_valid && !offer_reg),
      .grant  (grant)
  );

  always @(*) begin
    grant_target = {TW{1'b0}};
    offer_count  = {CW{1'b0}};
    offer_head   = {QL{1'b0}};
    for (t = 0; t < NT; t = t + 1) begin
      if (grant[t]) begin
        grant_target = t[TW-1:0];
      end
      if (offer_target_reg == t[TW-1:0]) begin
        offer_count = queue_count[t*CW+:CW];
        offer_head  = queue_head[t*QL+:QL];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg       <= {NT{1'b0}};
      offer_reg        <= 1'b0;
      offer_target_reg <= {TW{1'b0}};
    end else begin
      enable_reg       <= target_enable;
      offer_reg        <= |grant;
      offer_target_reg <= grant_target;
    end
  end

  wire target_live = pick_bit(target_enable, target_reg) && !time_break;
  wire [`CPG_RD_COUNT_W-1:0] room_wide = {{(`CPG_RD_COUNT_W - CW) {1'b0}}, room_reg};
  wire short_fetch = rd_done_error || (rd_done_count < room_wide);
  wire [CW-1:0] done_entries = (rd_done_count > room_wide) ? room_reg : rd_done_count[CW-1:0];

  // The entry count comes from rd_done_count, so the last-beat mark adds nothing
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_last = rd_data_last;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fetch_pulse = (state_reg == STATE_REQUEST) && rd_req_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= STATE_IDLE;
      target_reg    <= {TW{1'b0}};
      room_reg      <= {CW{1'b0}};
      slot_reg      <= {QL{1'b0}};
      dropped_reg   <= 1'b0;
      odd_beat_reg  <= 1'b0;
      resting_reg   <= {NT{1'b0}};
      retry_reg     <= {`CPG_PRED_RETRY_LOG2{1'b0}};
      ram_wr_en     <= 1'b0;
      commit_valid  <= 1'b0;
      commit_target <= {TW{1'b0}};
      commit_count  <= {CW{1'b0}};
      error_pulse   <= 1'b0;
    end else begin
      ram_wr_en    <= 1'b0;
      commit_valid <= 1'b0;
      error_pulse  <= 1'b0;
      retry_reg    <= retry_reg + 1'b1;

      resting_reg <= resting_reg & target_enable &
          {NT{retry_reg != {`CPG_PRED_RETRY_LOG2{1'b1}}}};

      case (state_reg)
        STATE_IDLE: begin
          if (take_offer) begin
            state_reg    <= STATE_REQUEST;
            target_reg   <= offer_target_reg;
            room_reg     <= DEPTH - offer_count;
            slot_reg     <= offer_head + offer_count[QL-1:0];
            dropped_reg  <= 1'b0;
            odd_beat_reg <= 1'b0;
          end
        end
        STATE_REQUEST: begin
          if (rd_req_ready) begin
            state_reg <= STATE_DATA;
          end
        end
        default: begin
          if (rd_data_valid) begin
            odd_beat_reg <= !odd_beat_reg;
            if (odd_beat_reg) begin
              slot_reg <= slot_reg + 1'b1;
            end
          end
          if (rd_done_valid) begin
            state_reg     <= STATE_IDLE;
            commit_valid  <= !rd_done_error && !dropped_reg && target_live;
            commit_target <= target_reg;
            commit_count  <= done_entries;
            error_pulse   <= rd_done_error;
            for (t = 0; t < NT; t = t + 1) begin
              if (short_fetch && (target_reg == t[TW-1:0])) begin
                resting_reg[t] <= 1'b1;
              end
            end
          end
        end
      endcase

      if ((state_reg != STATE_IDLE) && !target_live) begin
        dropped_reg <= 1'b1;
      end

      if ((state_reg == STATE_DATA) && rd_data_valid && odd_beat_reg) begin
        ram_wr_en <= 1'b1;
      end
    end
  end

  // beat pairing
  always @(posedge clk) begin
    if ((state_reg == STATE_DATA) && rd_data_valid) begin
      if (!odd_beat_reg) begin
        first_beat_reg <= rd_data;
      end
      ram_wr_addr <= {target_reg, slot_reg};
      ram_wr_data <= {rd_data, first_beat_reg};
    end
  end

  assign rd_req_valid = (state_reg == STATE_REQUEST);
  assign rd_req_ring  = `CPG_RING_PRED_BASE + {{(`CPG_RING_W - TW) {1'b0}}, target_reg};
  assign rd_req_count = room_wide;
  assign busy         = (state_reg != STATE_IDLE);
  assign busy_target  = target_reg;
  assign resting      = resting_reg;

endmodule
