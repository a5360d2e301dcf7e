// Pulse blanker of one band.
//
// We register each count that enters, test its levels against the threshold
// and step the window state machine, then push the count into a delay line of
// CPG_MIT_DELAY entries. A window that opens marks the present entries within
// PRE counts behind it, back to the nearest barrier, so every count leaves the
// line with its final blank mark. The line and the state move on counts only,
// so the spacing of the counts never matters.
`include "cpg_fe_mit_defs.vh"

module cpg_fe_blank #(
    parameter SIDE_W = 1
) (
    input clk,
    input rst_n,

    input                       in_valid,
    input                       in_present,
    input [`CPG_MIT_CODE_W-1:0] in_i,
    input [`CPG_MIT_CODE_W-1:0] in_q,
    input                       in_restart,
    input                       in_switch,
    input [         SIDE_W-1:0] in_side,

    input                            cfg_enable,
    input [      `CPG_MIT_PRE_W-1:0] cfg_pre,
    input [     `CPG_MIT_POST_W-1:0] cfg_post,
    input [`CPG_MIT_THRESHOLD_W-1:0] cfg_threshold,
    input [      `CPG_MIT_RUN_W-1:0] cfg_max_run,
    input [      `CPG_MIT_RUN_W-1:0] cfg_release,

    output                       out_valid,
    output                       out_present,
    output [`CPG_MIT_CODE_W-1:0] out_i,
    output [`CPG_MIT_CODE_W-1:0] out_q,
    output                       out_blanked,
    output                       out_overload,
    output [         SIDE_W-1:0] out_side,

    output pulse_event,
    output overload_event,
    output blanked_event,
    output window_open,
    output hold
);

  localparam DEPTH = `CPG_MIT_DELAY;
  localparam CW = `CPG_MIT_CODE_W;
  localparam MAG_W = `CPG_MIT_MAG_W;
  localparam PRE_W = `CPG_MIT_PRE_W;
  localparam POST_W = `CPG_MIT_POST_W;
  localparam THRESHOLD_W = `CPG_MIT_THRESHOLD_W;
  localparam RUN_W = `CPG_MIT_RUN_W;
  localparam STATE_W = `CPG_MIT_BLANK_STATE_W;
  localparam FILL_W = `CPG_MIT_DELAY_W;
  localparam [FILL_W-1:0] FILL_FULL = DEPTH;
  localparam [RUN_W-1:0] RUN_FIRST = 1;

  // entering count and the configuration in force for it
  reg                        enter_valid_reg;
  reg                        enter_present_reg;
  reg     [          CW-1:0] enter_i_reg;
  reg     [          CW-1:0] enter_q_reg;
  reg                        enter_restart_reg;
  reg                        enter_switch_reg;
  reg     [      SIDE_W-1:0] enter_side_reg;
  reg                        enable_reg;
  reg     [       PRE_W-1:0] pre_reg;
  reg     [      POST_W-1:0] post_limit_reg;
  reg     [ THRESHOLD_W-1:0] threshold_reg;
  reg     [       RUN_W-1:0] max_run_reg;
  reg     [       RUN_W-1:0] release_limit_reg;

  // window state
  reg     [     STATE_W-1:0] state_reg;
  reg     [      POST_W-1:0] post_reg;
  reg     [       RUN_W-1:0] run_reg;
  reg     [       RUN_W-1:0] release_reg;
  reg     [     STATE_W-1:0] state_next;
  reg     [      POST_W-1:0] post_next;
  reg     [       RUN_W-1:0] run_next;
  reg     [       RUN_W-1:0] release_next;

  // delay line, entry 0 the newest
  reg     [       DEPTH-1:0] line_present_reg;
  reg     [       DEPTH-1:0] line_blanked_reg;
  reg     [       DEPTH-1:0] line_overload_reg;
  reg     [       DEPTH-1:0] line_barrier_reg;
  reg     [    DEPTH*CW-1:0] line_i_reg;
  reg     [    DEPTH*CW-1:0] line_q_reg;
  reg     [DEPTH*SIDE_W-1:0] line_side_reg;
  reg     [      FILL_W-1:0] fill_reg;

  // leaving entry
  reg                        out_valid_reg;
  reg                        out_present_reg;
  reg     [          CW-1:0] out_i_reg;
  reg     [          CW-1:0] out_q_reg;
  reg                        out_blanked_reg;
  reg                        out_overload_reg;
  reg     [      SIDE_W-1:0] out_side_reg;
  reg                        pulse_event_reg;
  reg                        overload_event_reg;

  wire    [       MAG_W-2:0] square_i;
  wire    [       MAG_W-2:0] square_q;
  wire    [       MAG_W-1:0] magnitude;
  wire                       handled;
  wire                       pulse;
  wire                       clear;
  wire    [     STATE_W-1:0] state_now;
  wire    [       RUN_W-1:0] release_step;
  reg                        blank;
  reg                        force_close;
  reg                        opening;
  reg     [       DEPTH-1:0] reach;
  reg                        blocked;
  wire    [       DEPTH-1:0] reached;
  wire                       full;
  integer                    index;

  // The level of code c is 2c + 1, so its magnitude is 2m + 1 with m the low
  // code bits, inverted for a negative code.
  function automatic [MAG_W-2:0] level_square(input [CW-1:0] code);
    reg [CW-2:0] magnitude_bits;
    begin
      magnitude_bits = code[CW-1] ? ~code[CW-2:0] : code[CW-2:0];
      case (magnitude_bits)
        3'd0: level_square = 8'd1;
        3'd1: level_square = 8'd9;
        3'd2: level_square = 8'd25;
        3'd3: level_square = 8'd49;
        3'd4: level_square = 8'd81;
        3'd5: level_square = 8'd121;
        3'd6: level_square = 8'd169;
        default: level_square = 8'd225;
      endcase
    end
  endfunction

  // input register
  always @(posedge clk) begin
    if (!rst_n) begin
      enter_valid_reg <= 1'b0;
    end else begin
      enter_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      enter_present_reg <= in_present;
      enter_i_reg       <= in_i;
      enter_q_reg       <= in_q;
      enter_restart_reg <= in_restart;
      enter_switch_reg  <= in_switch;
      enter_side_reg    <= in_side;
      enable_reg        <= cfg_enable;
      pre_reg           <= cfg_pre;
      post_limit_reg    <= cfg_post;
      threshold_reg     <= cfg_threshold;
      max_run_reg       <= cfg_max_run;
      release_limit_reg <= cfg_release;
    end
  end

  // detector
  assign square_i     = level_square(enter_i_reg);
  assign square_q     = level_square(enter_q_reg);
  assign magnitude    = {1'b0, square_i} + {1'b0, square_q};
  assign handled      = enter_present_reg & enable_reg;
  assign pulse        = handled & (magnitude >= threshold_reg);

  // window state machine
  assign clear        = enter_restart_reg | enter_switch_reg;
  assign state_now    = clear ? `CPG_MIT_BLANK_CLOSED : state_reg;
  assign release_step = pulse ? {RUN_W{1'b0}} : release_reg + 1'b1;

  always @* begin
    state_next   = state_now;
    post_next    = post_reg;
    run_next     = run_reg;
    release_next = release_reg;
    blank        = 1'b0;
    force_close  = 1'b0;
    opening      = 1'b0;
    if (!enable_reg) begin
      state_next = `CPG_MIT_BLANK_CLOSED;
    end else if (handled) begin
      case (state_now)
        `CPG_MIT_BLANK_HOLD: begin
          release_next = release_step;
          if (release_step >= release_limit_reg) begin
            state_next = `CPG_MIT_BLANK_CLOSED;
          end
        end
        `CPG_MIT_BLANK_OPEN: begin
          if (run_reg >= max_run_reg) begin
            state_next   = `CPG_MIT_BLANK_HOLD;
            release_next = {RUN_W{1'b0}};
            force_close  = 1'b1;
          end else if (pulse) begin
            post_next = post_limit_reg;
            run_next  = run_reg + 1'b1;
            blank     = 1'b1;
          end else if (post_reg != {POST_W{1'b0}}) begin
            post_next = post_reg - 1'b1;
            run_next  = run_reg + 1'b1;
            blank     = 1'b1;
          end else begin
            state_next = `CPG_MIT_BLANK_CLOSED;
          end
        end
        default: begin
          if (pulse) begin
            state_next = `CPG_MIT_BLANK_OPEN;
            post_next  = post_limit_reg;
            run_next   = RUN_FIRST;
            blank      = 1'b1;
            opening    = 1'b1;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg   <= `CPG_MIT_BLANK_CLOSED;
      post_reg    <= {POST_W{1'b0}};
      run_reg     <= {RUN_W{1'b0}};
      release_reg <= {RUN_W{1'b0}};
    end else if (enter_valid_reg) begin
      state_reg   <= state_next;
      post_reg    <= post_next;
      run_reg     <= run_next;
      release_reg <= release_next;
    end
  end

  // reach-back, newest entry first, up to the first barrier
  always @* begin
    blocked = clear;
    for (index = 0; index < DEPTH; index = index + 1) begin
      reach[index] = opening & !blocked & (index < pre_reg);
      blocked      = blocked | line_barrier_reg[index];
    end
  end

  assign reached = reach & line_present_reg;

  // delay line
  assign full = (fill_reg == FILL_FULL);

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_reg          <= {FILL_W{1'b0}};
      line_present_reg  <= {DEPTH{1'b0}};
      line_blanked_reg  <= {DEPTH{1'b0}};
      line_overload_reg <= {DEPTH{1'b0}};
      line_barrier_reg  <= {DEPTH{1'b0}};
    end else if (enter_valid_reg) begin
      if (!full) begin
        fill_reg <= fill_reg + 1'b1;
      end
      line_present_reg  <= {line_present_reg[DEPTH-2:0], enter_present_reg};
      line_blanked_reg  <= {line_blanked_reg[DEPTH-2:0] | reached[DEPTH-2:0], blank};
      line_overload_reg <= {line_overload_reg[DEPTH-2:0], force_close};
      line_barrier_reg  <= {line_barrier_reg[DEPTH-2:0], clear | force_close};
    end
  end

  always @(posedge clk) begin
    if (enter_valid_reg) begin
      line_i_reg    <= {line_i_reg[(DEPTH-1)*CW-1:0], enter_i_reg};
      line_q_reg    <= {line_q_reg[(DEPTH-1)*CW-1:0], enter_q_reg};
      line_side_reg <= {line_side_reg[(DEPTH-1)*SIDE_W-1:0], enter_side_reg};
    end
  end

  // leaving entry and events
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg      <= 1'b0;
      out_present_reg    <= 1'b0;
      out_blanked_reg    <= 1'b0;
      out_overload_reg   <= 1'b0;
      pulse_event_reg    <= 1'b0;
      overload_event_reg <= 1'b0;
    end else begin
      out_valid_reg      <= enter_valid_reg & full;
      pulse_event_reg    <= enter_valid_reg & opening;
      overload_event_reg <= enter_valid_reg & force_close;
      // The entry pushed out is still in reach of the count that pushes it,
      // so a window with PRE = 15 blanks it on its way out.
      if (enter_valid_reg & full) begin
        out_present_reg  <= line_present_reg[DEPTH-1];
        out_blanked_reg  <= line_blanked_reg[DEPTH-1] | reached[DEPTH-1];
        out_overload_reg <= line_overload_reg[DEPTH-1];
      end
    end
  end

  always @(posedge clk) begin
    if (enter_valid_reg & full) begin
      out_i_reg    <= line_i_reg[DEPTH*CW-1-:CW];
      out_q_reg    <= line_q_reg[DEPTH*CW-1-:CW];
      out_side_reg <= line_side_reg[DEPTH*SIDE_W-1-:SIDE_W];
    end
  end

  assign out_valid      = out_valid_reg;
  assign out_present    = out_present_reg;
  assign out_i          = out_i_reg;
  assign out_q          = out_q_reg;
  assign out_blanked    = out_blanked_reg;
  assign out_overload   = out_overload_reg;
  assign out_side       = out_side_reg;
  assign pulse_event    = pulse_event_reg;
  assign overload_event = overload_event_reg;
  assign blanked_event  = out_valid_reg & out_present_reg & out_blanked_reg;
  assign window_open    = (state_reg == `CPG_MIT_BLANK_OPEN);
  assign hold           = (state_reg == `CPG_MIT_BLANK_HOLD);

endmodule
