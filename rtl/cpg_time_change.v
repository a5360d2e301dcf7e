// Scheduled time changes (set and steering step).
//
// A command is checked and turned into increments over three cycles, then
// stays pending until the last integrator, the trailing one, has applied it.
// A command is refused while another is pending, before the count is known,
// for a step while time is not valid, and when its count is less than two
// blocks ahead of the live count. The look-ahead integrator stays closer than
// that to the live count, so no integrator has passed an accepted change.
`include "cpg_defs.vh"
`include "cpg_time_defs.vh"

module cpg_time_change (
    input clk,
    input rst_n,

    input                       clear,
    input                       cmd_valid,
    input                       cmd_is_set,
    input [   `CPG_COUNT_W-1:0] cmd_count,
    input [`CPG_TIME_SEC_W-1:0] cmd_sec,
    input [`CPG_TIME_SUB_W-1:0] cmd_sub,
    input [               31:0] cmd_rate,

    input                    count_known,
    input [`CPG_COUNT_W-1:0] live_count,
    input                    live_valid,
    input                    trail_stepped,

    output                       busy,
    output                       refused,
    output                       change_valid,
    output                       change_is_set,
    output [   `CPG_COUNT_W-1:0] change_before,
    output [   `CPG_COUNT_W-1:0] change_before2,
    output [`CPG_TIME_SEC_W-1:0] change_sec,
    output [`CPG_TIME_SUB_W-1:0] change_sub,
    output [`CPG_TIME_SUB_W-1:0] change_sub_less,
    output [`CPG_TIME_SUB_W-1:0] change_sub_room,
    output [`CPG_TIME_SUB_W-1:0] change_rate,
    output [`CPG_TIME_SUB_W-1:0] change_rate_less,
    output [`CPG_TIME_SUB_W-1:0] change_rate_room
);

  localparam SW = `CPG_TIME_SUB_W;
  localparam TW = `CPG_TIME_SEC_W;
  localparam [SW-1:0] SECOND = `CPG_TIME_SECOND;
  localparam [`CPG_COUNT_W-1:0] AHEAD = `CPG_TIME_CHANGE_AHEAD;

  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_SUM = 2'd1;
  localparam [1:0] S_NORM = 2'd2;
  localparam [1:0] S_ROOM = 2'd3;

  reg  [             1:0] state_reg;
  reg                     pending_reg;
  reg                     refused_reg;
  reg                     is_set_reg;
  reg  [`CPG_COUNT_W-1:0] count_reg;
  reg  [`CPG_COUNT_W-1:0] ahead_reg;
  reg                     ahead_ok_reg;
  reg  [`CPG_COUNT_W-1:0] before_reg;
  reg  [`CPG_COUNT_W-1:0] before2_reg;
  reg                     before_borrow_reg;
  reg                     before2_borrow_reg;
  reg  [          TW-1:0] sec_reg;
  reg  [          SW-1:0] sub_reg;
  reg  [            SW:0] total_reg;
  reg  [          SW-1:0] sub_less_reg;
  reg  [          SW-1:0] sub_room_reg;
  reg  [          SW-1:0] rate_reg;
  reg  [          SW-1:0] rate_less_reg;
  reg  [          SW-1:0] rate_room_reg;

  wire [          SW-1:0] rate_word;
  wire                    acceptable;
  wire                    total_wraps;

  // rate word: one sample per sample plus the signed offset
  assign rate_word   = `CPG_TIME_RATE_ONE + {{(SW - 32) {cmd_rate[31]}}, cmd_rate};
  assign acceptable  = !pending_reg & count_known & (cmd_is_set | live_valid);
  assign total_wraps = (total_reg >= {1'b0, SECOND});

  always @(posedge clk) begin
    if (!rst_n | clear) begin
      state_reg   <= S_IDLE;
      pending_reg <= 1'b0;
      refused_reg <= 1'b0;
    end else begin
      refused_reg <= 1'b0;
      case (state_reg)
        S_IDLE: begin
          if (cmd_valid) begin
            if (acceptable) begin
              state_reg <= S_SUM;
            end else begin
              refused_reg <= 1'b1;
            end
          end
        end
        S_SUM:  state_reg <= S_NORM;
        S_NORM: state_reg <= S_ROOM;
        default: begin
          state_reg <= S_IDLE;
          if (ahead_ok_reg) begin
            pending_reg <= 1'b1;
          end else begin
            refused_reg <= 1'b1;
          end
        end
      endcase
      if (pending_reg & trail_stepped) begin
        pending_reg <= 1'b0;
      end
    end
  end

  // The counts before the change are formed in two halves, the low one in
  // S_SUM and the high one in S_NORM, well before the change is pending.
  wire [32:0] before_low = {1'b0, count_reg[31:0]} - 33'd1;
  wire [32:0] before2_low = {1'b0, count_reg[31:0]} - 33'd2;
  wire [`CPG_COUNT_W-33:0] count_high = count_reg[`CPG_COUNT_W-1:32];

  // command capture and increments
  always @(posedge clk) begin
    case (state_reg)
      S_IDLE: begin
        if (cmd_valid & acceptable) begin
          is_set_reg    <= cmd_is_set;
          count_reg     <= cmd_count;
          ahead_reg     <= cmd_count - live_count;
          sec_reg       <= cmd_sec;
          sub_reg       <= cmd_sub;
          total_reg     <= {1'b0, cmd_sub} + {1'b0, rate_word};
          rate_reg      <= rate_word;
          rate_less_reg <= rate_word - SECOND;
          rate_room_reg <= SECOND - rate_word;
        end
      end
      S_SUM: begin
        ahead_ok_reg <= !ahead_reg[`CPG_COUNT_W-1] & (ahead_reg >= AHEAD);
        before_reg[31:0] <= before_low[31:0];
        before2_reg[31:0] <= before2_low[31:0];
        before_borrow_reg <= before_low[32];
        before2_borrow_reg <= before2_low[32];
        // a step also carries the new rate of its own sample
        if (!is_set_reg) begin
          sec_reg <= sec_reg + {{(TW - 1) {1'b0}}, total_wraps};
          sub_reg <= total_wraps ? total_reg[SW-1:0] - SECOND : total_reg[SW-1:0];
        end
      end
      S_NORM: begin
        before_reg[`CPG_COUNT_W-1:32] <= count_high - {31'd0, before_borrow_reg};
        before2_reg[`CPG_COUNT_W-1:32] <= count_high - {31'd0, before2_borrow_reg};
        sub_less_reg <= sub_reg - SECOND;
        sub_room_reg <= SECOND - sub_reg;
      end
      default: ;
    endcase
  end

  assign busy             = pending_reg | (state_reg != S_IDLE);
  assign refused          = refused_reg;
  assign change_valid     = pending_reg;
  assign change_is_set    = is_set_reg;
  assign change_before    = before_reg;
  assign change_before2   = before2_reg;
  assign change_sec       = sec_reg;
  assign change_sub       = sub_reg;
  assign change_sub_less  = sub_less_reg;
  assign change_sub_room  = sub_room_reg;
  assign change_rate      = rate_reg;
  assign change_rate_less = rate_less_reg;
  assign change_rate_room = rate_room_reg;

endmodule
