// Assertions for cpg_time
`include "cpg_defs.vh"

module cpg_time_chk (
    input clk,
    input rst_n,

    input        reg_req_valid,
    input        reg_req_write,
    input [15:0] reg_req_addr,
    input [31:0] reg_req_wdata,
    input        reg_rsp_valid,
    input        reg_rsp_error,
    input [`CPG_IRQ_W-1:0] irq_event,

    input        fe_restart,
    input        time_break,
    input        count_valid,
    input [63:0] count,
    input        init,

    input        epoch_en,
    input        epoch_valid,
    input [31:0] epoch_number,
    input [63:0] epoch_count,

    input        pps_req_valid,
    input        pps_req_ready,
    input [63:0] pps_req_count,
    input [31:0] pps_req_width,
    input [31:0] target_sec,

    input [15:0] ahead_distance,
    input [15:0] lag_distance,
    input [63:0] live_count,
    input [63:0] ahead_count,
    input        ahead_changed,
    input [57:0] live_sub,
    input [57:0] ahead_sub,
    input [57:0] trail_sub,
    input        change_valid,
    input [63:0] change_before
);

  localparam logic [57:0] SECOND = 58'd40920000 << 32;

  // Register port
  logic reg_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_open <= 1'b0;
    end else if (reg_req_valid) begin
      reg_open <= 1'b1;
    end else if (reg_rsp_valid) begin
      reg_open <= 1'b0;
    end
  end

  reg_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_valid |-> reg_open || $past(reg_req_valid))
  else $error("register response without a request");

  reg_answers :
  assert property (@(posedge clk) disable iff (!rst_n) reg_req_valid |-> ##[1:64] reg_rsp_valid)
  else $error("register request not answered");

  localparam [`CPG_IRQ_W-1:0] OWN_IRQS = (1 << `CPG_IRQ_TIME_BREAK) | (1 << `CPG_IRQ_PPS) |
      (1 << `CPG_IRQ_EVENT) | (1 << `CPG_IRQ_STEER);

  irq_own_bits :
  assert property (@(posedge clk) disable iff (!rst_n) (irq_event & ~OWN_IRQS) == 0)
  else $error("interrupt outside the time bits");

  // Time break follows the restart by one cycle
  break_after_restart :
  assert property (@(posedge clk) disable iff (!rst_n) fe_restart |=> time_break)
  else $error("fe_restart without time_break");

  break_only_after_restart :
  assert property (@(posedge clk) disable iff (!rst_n) time_break |-> $past(fe_restart))
  else $error("time_break without fe_restart");

  // The live integrator follows the count
  live_follows_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_valid |=> live_count == $past(count))
  else $error("live integrator at %0d, count was %0d", live_count, $past(count));

  // Integrator windows: the look-ahead never passes its window, the trailing
  // copy never overtakes the live one
  ahead_window :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(ahead_distance) <= 4080)
  else $error("look-ahead %0d counts ahead", $signed(ahead_distance));

  trail_behind :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(lag_distance) >= 0)
  else $error("trailing integrator ahead of the live one");

  ahead_position :
  assert property (@(posedge clk) disable iff (!rst_n || init)
      ahead_count == live_count + {{48{ahead_distance[15]}}, ahead_distance})
  else $error("look-ahead count and distance disagree");

  // No integrator has passed a change when it is scheduled
  change_in_future :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(change_valid) |-> ahead_count < change_before)
  else $error("change scheduled at or behind the look-ahead");

  sub_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_sub < SECOND && ahead_sub < SECOND && trail_sub < SECOND)
  else $error("sub-second time out of range");

  // Epochs in order between breaks. Numbers start again at 0 when the
  // trackers are started again, counts never go back.
  logic        epoch_seen;
  logic        number_seen;
  logic [31:0] last_number;
  logic [63:0] last_count;

  always @(posedge clk) begin
    if (!rst_n || time_break) begin
      epoch_seen  <= 1'b0;
      number_seen <= 1'b0;
    end else if (epoch_valid) begin
      epoch_seen  <= 1'b1;
      number_seen <= 1'b1;
      last_number <= epoch_number;
      last_count  <= epoch_count;
    end else if (!epoch_en) begin
      number_seen <= 1'b0;
    end
  end

  epoch_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      epoch_valid && epoch_seen && !time_break |-> epoch_count > last_count &&
          (!number_seen || epoch_number > last_number))
  else $error("epoch %0d at %0d after %0d at %0d", epoch_number, epoch_count, last_number, last_count);

  // The change schedule as the register port shows it. We follow the CHANGE_*
  // fields and PPS_EN through the writes that were answered without an error,
  // decide for every CHANGE_CMD whether it was taken or refused, and expect the
  // STEER interrupt when the count Nc of a taken change arrives. A command is
  // taken a few cycles after its write, so where the rules cannot tell within
  // DECIDE_CYCLES, the STEER interrupt of the refusal decides.
  localparam logic [7:0] R_CTRL = 8'h00;
  localparam logic [7:0] R_CHANGE_COUNT_LO = 8'h40;
  localparam logic [7:0] R_CHANGE_COUNT_HI = 8'h44;
  localparam logic [7:0] R_CHANGE_SEC = 8'h48;
  localparam logic [7:0] R_CHANGE_FRAC = 8'h4C;
  localparam logic [7:0] R_CHANGE_SAMPLES = 8'h50;
  localparam logic [7:0] R_CHANGE_RATE = 8'h54;
  localparam logic [7:0] R_CHANGE_CMD = 8'h58;
  localparam logic [31:0] CMD_SET = 32'd1;
  localparam logic [31:0] CMD_STEER = 32'd2;

  // A change stays pending until about 64 counts after Nc, so we take it as
  // pending below Nc + PENDING_MIN and as over from Nc + PENDING_MAX.
  localparam longint CHANGE_AHEAD = 4096;
  localparam longint LOOKAHEAD_MARGIN = 4096;
  localparam longint DECIDE_CYCLES = 8;
  localparam longint STEER_CYCLES = 16;
  localparam longint PENDING_MIN = 40;
  localparam longint PENDING_MAX = 128;
  localparam logic [63:0] RATE_ONE = 64'h1_0000_0000;

  // First count after a set at which T reaches the next second, from
  // T(Nc + k) = value + k * r
  function automatic logic [63:0] first_pulse(input logic [63:0] change_count,
                                              input logic [31:0] samples, input logic [31:0] frac,
                                              input logic [31:0] rate);
    logic [63:0] need;
    logic [63:0] step;
    need = 64'(SECOND) - {samples, frac};
    step = RATE_ONE + {{32{rate[31]}}, rate};
    return change_count + (need + step - 1) / step;
  endfunction

  longint cycle;
  wire steer_irq = irq_event[`CPG_IRQ_STEER];

  // requests waiting for their response
  typedef struct packed {
    bit          write;
    logic [7:0]  offset;
    logic [31:0] wdata;
    bit          locked;
  } request_t;
  request_t request_q[$];

  // Fields and PPS_EN as written. PPS_EN counts as clear from the request
  // that clears it and as set only from the answer of the write that sets it.
  logic [63:0] field_count;
  logic [31:0] field_sec;
  logic [31:0] field_frac;
  logic [31:0] field_samples;
  logic [31:0] field_rate;
  bit pps_en_known;

  // live count from the count port
  bit count_known;
  logic [63:0] live;

  // a command between its write and the decision
  bit command_open;
  bit command_answered;
  longint command_cycle;
  bit command_known;
  logic [63:0] command_live;
  bit command_free;
  bit command_valid_time;
  bit command_is_set;
  logic [63:0] command_count;
  logic [31:0] command_sec;
  logic [31:0] command_frac;
  logic [31:0] command_samples;
  logic [31:0] command_rate;
  bit command_refused;
  bit command_overlap;

  // the change taken last, and its STEER interrupt
  bit change_known;
  bit change_due;
  bit change_set;
  logic [63:0] change_count;
  bit set_taken;
  bit time_valid;
  bit steer_open;
  longint steer_deadline;

  // Sets whose first pulse has not been requested yet, the newest in slot 1.
  // The first request at or after Nc must be above the set second, and
  // exactly for the next second at first_pulse() while nothing else can move
  // it: no later change at or before that count, and PPS_EN set from before
  // the look-ahead can reach it.
  bit armed[2];
  logic [63:0] armed_count[2];
  logic [31:0] armed_sec[2];
  logic [63:0] armed_pulse[2];
  bit armed_exact[2];

  bit order_known;
  logic [31:0] order_sec;
  bit request_seen;
  logic [63:0] request_count;

  // Set when a command could not be decided, until the next restart or reset
  bit untracked;

  // Reset and restart both drop the schedule and the PPS order
  function automatic void forget_schedule();
    command_open = 1'b0;
    change_known = 1'b0;
    change_due = 1'b0;
    set_taken = 1'b0;
    time_valid = 1'b0;
    steer_open = 1'b0;
    armed = '{1'b0, 1'b0};
    order_known = 1'b0;
    request_seen = 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      request_q.delete();
      field_count = '0;
      field_sec = '0;
      field_frac = '0;
      field_samples = '0;
      field_rate = '0;
      pps_en_known = 1'b0;
      count_known = 1'b0;
      live = '0;
      forget_schedule();
      untracked = 1'b0;
    end else begin
      bit locked;
      cycle++;
      locked = change_known && $signed(live - change_count) < PENDING_MIN;

      // responses, in request order
      if (reg_rsp_valid && request_q.size() > 0) begin
        request_t request;
        bit write;
        logic [7:0] offset;
        logic [31:0] wdata;
        request = request_q.pop_front();
        write = request.write;
        offset = request.offset;
        wdata = request.wdata;
        if (request.locked && write && !untracked && offset >= R_CHANGE_COUNT_LO &&
            offset <= R_CHANGE_RATE) begin
          change_fields_locked :
          assert (reg_rsp_error)
          else $error("CHANGE field 0x%02h written while the change at %0d is pending", offset,
                      change_count);
        end
        if (write && !reg_rsp_error) begin
          case (offset)
            R_CTRL: pps_en_known = wdata[1];
            R_CHANGE_COUNT_LO: field_count[31:0] = wdata;
            R_CHANGE_COUNT_HI: field_count[63:32] = wdata;
            R_CHANGE_SEC: field_sec = wdata;
            R_CHANGE_FRAC: field_frac = wdata;
            R_CHANGE_SAMPLES: field_samples = wdata;
            R_CHANGE_RATE: field_rate = wdata;
            default: ;
          endcase
        end
        if (write && offset == R_CHANGE_CMD && command_open && !command_answered) begin
          if (reg_rsp_error) begin
            command_open = 1'b0;
          end else begin
            command_answered = 1'b1;
            command_is_set = wdata == CMD_SET;
            command_count = field_count;
            command_sec = field_sec;
            command_frac = field_frac;
            command_samples = field_samples;
            command_rate = field_rate;
          end
        end
      end

      // requests
      if (reg_req_valid) begin
        request_q.push_back('{reg_req_write, reg_req_addr[7:0], reg_req_wdata, locked});
        if (reg_req_write && reg_req_addr[7:0] == R_CTRL && !reg_req_wdata[1]) pps_en_known = 1'b0;
        if (reg_req_write && reg_req_addr[7:0] == R_CHANGE_CMD &&
            (reg_req_wdata == CMD_SET || reg_req_wdata == CMD_STEER)) begin
          if (command_open && !untracked) begin
            untracked = 1'b1;
            $display("%m: CHANGE_CMD at cycle %0d before the last was decided, untracked until a restart",
                     cycle);
          end
          command_open = 1'b1;
          command_answered = 1'b0;
          command_cycle = cycle;
          command_known = count_known;
          command_live = live;
          command_free = !change_known || $signed(live - change_count) >= PENDING_MAX;
          command_valid_time = time_valid;
          command_refused = 1'b0;
          command_overlap = steer_open;
        end
      end

      // STEER interrupts: the change due first, then a refusal
      if (steer_open) command_overlap = command_overlap || command_open;
      if (steer_irq) begin
        if (steer_open) begin
          steer_open = 1'b0;
        end else if (command_open && !command_refused) begin
          command_refused = 1'b1;
        end else begin
          steer_explained :
          assert (untracked)
          else $error("STEER interrupt with no change due and no command written");
        end
      end
      if (steer_open && cycle > steer_deadline) begin
        steer_open = 1'b0;
        change_takes_effect :
        assert (untracked)
        else $error("no STEER interrupt within %0d cycles of the count %0d of a change", STEER_CYCLES,
                    change_count);
      end

      // decision on a command
      if (command_open && command_answered && cycle >= command_cycle + DECIDE_CYCLES) begin
        bit must_refuse;
        bit must_take;
        bit taken;
        must_refuse = !count_known || $signed(command_count - command_live) < CHANGE_AHEAD ||
            locked || (!command_is_set && !set_taken);
        must_take = command_known && $signed(command_count - live) >= CHANGE_AHEAD &&
            command_free && (command_is_set || command_valid_time);
        command_open = 1'b0;
        taken = !command_refused;
        if (!untracked) begin
          if (must_refuse) begin
            change_refused_by_rule :
            assert (command_refused || command_overlap)
            else $error("%s for count %0d taken at live count %0d, the rules refuse it",
                        command_is_set ? "set" : "step", command_count, live);
            taken = 1'b0;
          end else if (must_take) begin
            change_taken_by_rule :
            assert (!command_refused)
            else $error("%s for count %0d refused at live count %0d", command_is_set ? "set" : "step",
                        command_count, live);
            taken = 1'b1;
          end else if (command_overlap) begin
            untracked = 1'b1;
            $display("%m: %s for count %0d undecided next to a STEER interrupt, untracked until a restart",
                     command_is_set ? "set" : "step", command_count);
          end
        end
        if (taken) begin
          change_known = 1'b1;
          change_due = 1'b1;
          change_set = command_is_set;
          change_count = command_count;
          if (command_is_set) set_taken = 1'b1;
          for (int i = 0; i < 2; i++) begin
            if (armed[i] && command_count <= armed_pulse[i]) armed_exact[i] = 1'b0;
          end
          if (command_is_set) begin
            if (armed[1]) begin
              armed[0] = 1'b1;
              armed_count[0] = armed_count[1];
              armed_sec[0] = armed_sec[1];
              armed_pulse[0] = armed_pulse[1];
              armed_exact[0] = armed_exact[1];
            end
            armed[1] = 1'b1;
            armed_count[1] = command_count;
            armed_sec[1] = command_sec;
            armed_pulse[1] = first_pulse(command_count, command_samples, command_frac, command_rate);
            armed_exact[1] = 1'b1;
          end
        end
      end

      // PPS_EN must hold from before the look-ahead can reach an exact pulse
      for (int i = 0; i < 2; i++) begin
        if (armed[i] && !pps_en_known && live + LOOKAHEAD_MARGIN >= armed_pulse[i])
          armed_exact[i] = 1'b0;
      end

      // PPS requests
      if (pps_req_valid && pps_req_ready && !untracked) begin
        int slot;
        slot = armed[1] && pps_req_count >= armed_count[1] ? 1 :
            armed[0] && pps_req_count >= armed_count[0] ? 0 : -1;
        pps_counts_increase :
        assert (!request_seen || pps_req_count > request_count)
        else $error("PPS request at count %0d after one at %0d", pps_req_count, request_count);
        if (slot >= 0) begin
          pps_above_set :
          assert (target_sec > armed_sec[slot])
          else $error("first PPS second %0d after the set to second %0d at count %0d", target_sec,
                      armed_sec[slot], armed_count[slot]);
          if (armed_exact[slot]) begin
            pps_first_after_set :
            assert (pps_req_count == armed_pulse[slot] && target_sec == armed_sec[slot] + 1)
            else
              $error("set to second %0d at %0d: first PPS second %0d at %0d, expected %0d at %0d",
                     armed_sec[slot], armed_count[slot], target_sec, pps_req_count,
                     armed_sec[slot] + 1, armed_pulse[slot]);
          end
          armed[slot] = 1'b0;
          armed[0] = 1'b0;
        end else begin
          pps_after_set :
          assert (order_known)
          else $error("PPS request at count %0d before a set took effect", pps_req_count);
          pps_seconds_increase :
          assert (!order_known || target_sec > order_sec)
          else $error("PPS second %0d after %0d", target_sec, order_sec);
        end
        order_known = 1'b1;
        order_sec = target_sec;
        request_seen = 1'b1;
        request_count = pps_req_count;
      end

      // a change takes effect when its count arrives
      if (count_valid && !fe_restart && change_due && count == change_count) begin
        change_due = 1'b0;
        steer_open = 1'b1;
        steer_deadline = cycle + STEER_CYCLES;
        if (change_set) time_valid = 1'b1;
      end
      if (count_valid) begin
        count_known = 1'b1;
        live = count;
      end

      // A restart drops the change, the sets and the order. A command not yet
      // decided may be dropped or taken on the new count.
      if (fe_restart) begin
        untracked = command_open;
        if (command_open)
          $display("%m: restart at cycle %0d with a command open, untracked until the next restart",
                   cycle);
        forget_schedule();
      end
    end
  end

  // PPS requests held until taken
  pps_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || fe_restart)
      pps_req_valid && !pps_req_ready |=> pps_req_valid && $stable(pps_req_count)
          && $stable(pps_req_width))
  else $error("PPS request dropped or changed while waiting");

  // A request that does not follow a look-ahead step is a second kept while
  // PPS_EN was clear. Its hand-over is decided one cycle after the live count
  // is sampled, and that count must still be short of the second.
  pps_pending_in_time :
  assert property (@(posedge clk) disable iff (!rst_n || fe_restart)
      $rose(pps_req_valid) && !$past(ahead_changed) |-> $past(live_count, 2) < pps_req_count)
  else $error("pending PPS second at %0d handed over at live count %0d", pps_req_count, $past(live_count, 2));

endmodule

bind cpg_time cpg_time_chk u_cpg_time_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .reg_req_valid  (reg_req_valid),
    .reg_req_write  (reg_req_write),
    .reg_req_addr   (reg_req_addr),
    .reg_req_wdata  (reg_req_wdata),
    .reg_rsp_valid  (reg_rsp_valid),
    .reg_rsp_error  (reg_rsp_error),
    .irq_event      (irq_event),
    .fe_restart     (fe_restart),
    .time_break     (time_break),
    .count_valid    (count_valid),
    .count          (count),
    .init           (init),
    .epoch_en       (epoch_en),
    .epoch_valid    (epoch_valid),
    .epoch_number   (epoch_data[31:0]),
    .epoch_count    (epoch_data[95:32]),
    .pps_req_valid  (pps_req_valid),
    .pps_req_ready  (pps_req_ready),
    .pps_req_count  (pps_req_count),
    .pps_req_width  (pps_req_width),
    .target_sec     (u_pps.target_sec_reg),
    .ahead_distance (ahead_reg),
    .lag_distance   (lag_reg),
    .live_count     (live_count),
    .ahead_count    (ahead_count),
    .ahead_changed  (ahead_changed),
    .live_sub       (live_sub),
    .ahead_sub      (ahead_sub),
    .trail_sub      (trail_sub),
    .change_valid   (change_valid),
    .change_before  (change_before)
);

// Assertions for the mitigation flags of one band
module cpg_time_mit_chk (
    input clk,
    input rst_n,

    input        clear,
    input        epoch_valid,
    input [31:0] epoch_block,
    input        waiting,
    input [31:0] wait_block,
    input        closes,
    input        shared,
    input        mit_valid
);

  // Two epochs wait at once only inside one block
  shared_in_block :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      epoch_valid && waiting |-> epoch_block == wait_block)
  else $error("epoch of block %0d reported while block %0d still waits", epoch_block, wait_block);

  one_report_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !(closes && shared))
  else $error("a close and a shared epoch in one cycle");

  // One report for every epoch taken, none without an epoch
  integer owed;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      owed <= 0;
    end else begin
      owed <= owed + (epoch_valid ? 1 : 0) - (mit_valid ? 1 : 0);
    end
  end

  reports_owed :
  assert property (@(posedge clk) disable iff (!rst_n || clear) owed >= 0 && owed <= 2)
  else $error("%0d mitigation reports owed", owed);

endmodule

bind cpg_time_mit cpg_time_mit_chk u_cpg_time_mit_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .epoch_valid(epoch_valid),
    .epoch_block(epoch_block),
    .waiting    (wait_reg),
    .wait_block (wait_block_reg),
    .closes     (closes),
    .shared     (shared),
    .mit_valid  (mit_valid)
);
