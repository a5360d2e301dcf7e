// Assertions for cpg_pred
`include "cpg_defs.vh"
`include "cpg_pred_defs.vh"

module cpg_pred_chk #(
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,

    input        reg_req_valid,
    input        reg_rsp_valid,
    input [19:0] irq_event,
    input        time_break,
    input [37:0] target_enable,

    input       rd_req_valid,
    input       rd_req_ready,
    input [7:0] rd_req_ring,
    input [4:0] rd_req_count,
    input       rd_data_valid,
    input       rd_data_last,
    input       rd_done_valid,
    input [4:0] rd_done_count,
    input       rd_done_error,

    input [  `CPG_NUM_SEG_CLIENTS-1:0] seg_req_valid,
    input [  `CPG_NUM_SEG_CLIENTS-1:0] seg_req_ready,
    input [`CPG_NUM_SEG_CLIENTS*6-1:0] seg_req_target,
    input [  `CPG_NUM_SEG_CLIENTS-1:0] seg_rsp_valid,

    input       flush_valid,
    input [5:0] flush_target,
    input       flush_done,
    input       skip_req_valid,
    input       skip_req_ready,
    input [7:0] skip_req_ring,

    input [37*3+2:0] queue_count
);

  localparam NT = (L5_EN ? 36 : 24) + 2;
  localparam DEPTH = 4;

  // register port: one answer the next cycle
  register_answer :
  assert property (@(posedge clk) disable iff (!rst_n) reg_req_valid |=> reg_rsp_valid)
  else $error("register request not answered the next cycle");

  register_answer_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_valid |-> $past(reg_req_valid))
  else $error("register answer without a request");

  no_interrupts :
  assert property (@(posedge clk) disable iff (!rst_n) irq_event == '0)
  else $error("pred raised an interrupt");

  // DMA read client: held requests, up to four in flight for different
  // targets, beats and dones in request order. Beats move on to the next
  // request at the last mark, or at the done of a request that read nothing.
  localparam LIST = `CPG_PRED_INFLIGHT;

  logic       rd_was_waiting;
  logic [7:0] rd_last_ring;
  logic [4:0] rd_last_count;
  logic [7:0] open_ring      [LIST];
  logic [4:0] open_count     [LIST];
  int         open_beats     [LIST];
  int         open_head;
  int         open_size;
  int         beat_at;
  int         beat_entry;
  int         beat_offset;
  int         done_beats;
  bit         empty_done;
  bit         ring_open;
  bit         too_many;

  always @(*) begin
    empty_done = rd_done_valid && beat_at == open_head && open_beats[open_head] == 0 &&
        !(rd_data_valid && rd_data_last);
    beat_entry = empty_done ? (open_head + 1) % LIST : beat_at;
    beat_offset = (beat_entry - open_head + LIST) % LIST;
    done_beats = open_beats[open_head] +
        int'(rd_data_valid && rd_data_last && beat_entry == open_head);
    ring_open = 1'b0;
    for (int n = 0; n < LIST; n++) begin
      if (n < open_size && open_ring[(open_head+n)%LIST] == rd_req_ring) ring_open = 1'b1;
    end
    too_many = open_size >= LIST;
  end

  always @(posedge clk) begin
    rd_was_waiting <= rst_n && rd_req_valid && !rd_req_ready;
    rd_last_ring   <= rd_req_ring;
    rd_last_count  <= rd_req_count;
    if (!rst_n) begin
      open_head <= 0;
      open_size <= 0;
      beat_at   <= 0;
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        open_ring[(open_head+open_size)%LIST]  <= rd_req_ring;
        open_count[(open_head+open_size)%LIST] <= rd_req_count;
        open_beats[(open_head+open_size)%LIST] <= 0;
      end
      open_size <= open_size + int'(rd_req_valid && rd_req_ready) - int'(rd_done_valid);
      if (rd_done_valid) open_head <= (open_head + 1) % LIST;
      if (rd_data_valid) begin
        open_beats[beat_entry] <= open_beats[beat_entry] + 1;
        beat_at <= rd_data_last ? (beat_entry + 1) % LIST : beat_entry;
      end else if (empty_done) begin
        beat_at <= beat_entry;
      end
    end
  end

  read_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_was_waiting |-> rd_req_valid && rd_req_ring == rd_last_ring && rd_req_count == rd_last_count)
  else $error("DMA read request dropped or changed while waiting");

  read_request_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid |-> rd_req_count >= 1 && rd_req_count <= DEPTH && rd_req_ring < NT)
  else $error("DMA read request for ring %0d, %0d entries", rd_req_ring, rd_req_count);

  read_at_most_four :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid |-> !too_many)
  else $error("DMA read request with %0d requests in flight", open_size);

  read_distinct_targets :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid |-> !ring_open)
  else $error("DMA read request for ring %0d, which has one in flight", rd_req_ring);

  read_done_in_request :
  assert property (@(posedge clk) disable iff (!rst_n) rd_done_valid |-> open_size > 0)
  else $error("DMA read done outside a request");

  read_data_in_request :
  assert property (@(posedge clk) disable iff (!rst_n) rd_data_valid |-> beat_offset < open_size)
  else $error("DMA read beat outside a request");

  read_done_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_done_valid |-> rd_done_count <= open_count[open_head] && done_beats == 2 * rd_done_count)
  else
    $error(
        "DMA read done with %0d entries, %0d beats, %0d asked",
        rd_done_count,
        done_beats,
        open_count[open_head]
    );

  read_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_data_valid && rd_data_last |-> open_beats[beat_entry] % 2 == 1)
  else $error("last beat in the middle of an entry");

  // flushes: one at a time, the ring move asked for in the next cycle and held
  // until taken or cut short, and one answer per flush. With the bus's table
  // arbitration the move is taken at most MOVE_MAX cycles after flush_valid.
  localparam MOVE_MAX = 34;

  logic       flush_pending;
  int         flush_age;
  logic [5:0] flush_pending_target;
  logic       skip_was_waiting;
  logic [7:0] skip_last_ring;
  logic       done_due;

  always @(posedge clk) begin
    skip_was_waiting <= rst_n && skip_req_valid && !skip_req_ready;
    skip_last_ring   <= skip_req_ring;
    flush_age        <= flush_valid ? 1 : flush_age + 1;
    if (!rst_n) begin
      flush_pending <= 1'b0;
      done_due      <= 1'b0;
    end else begin
      done_due <= (flush_pending && ((skip_req_valid && skip_req_ready) || time_break)) ||
          (flush_valid && time_break);
      if (flush_valid) begin
        flush_pending        <= !time_break;
        flush_pending_target <= flush_target;
      end else if ((skip_req_valid && skip_req_ready) || time_break) begin
        flush_pending <= 1'b0;
      end
    end
  end

  flush_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) flush_valid |-> !flush_pending)
  else $error("flush while another one is pending");

  flush_answered_once :
  assert property (@(posedge clk) disable iff (!rst_n) flush_done == done_due)
  else $error("flush_done %0d, expected %0d", flush_done, done_due);

  skip_for_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      skip_req_valid |-> flush_pending && skip_req_ring == {2'b00, flush_pending_target})
  else $error("ring move of ring %0d without its flush", skip_req_ring);

  skip_at_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_valid && !time_break |=> skip_req_valid || time_break)
  else $error("ring move not asked for in the cycle after the flush");

  flush_answer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) flush_pending |-> flush_age <= MOVE_MAX)
  else $error("ring move not taken %0d cycles after the flush", MOVE_MAX);

  // The bus never answers a request and a move in one cycle, so a request is
  // plainly before or after the move
  move_apart_from_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      skip_req_valid && skip_req_ready |-> !(rd_req_valid && rd_req_ready))
  else $error("ring move and a read request taken in one cycle");

  no_fetch_while_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_was_waiting && flush_pending |->
          rd_req_ring != {2'b00, flush_pending_target})
  else $error("new read request of ring %0d while its flush holds it", rd_req_ring);

  skip_held :
  assert property (@(posedge clk) disable iff (!rst_n) skip_was_waiting && !$past(
      time_break
  ) |-> skip_req_valid && skip_req_ring == skip_last_ring)
  else $error("ring move dropped or changed while waiting");

  // lookups: held requests, bounded wait, answered two cycles after acceptance
  genvar c;
  generate
    for (c = 0; c < `CPG_NUM_SEG_CLIENTS; c = c + 1) begin : g_client
      wire        valid = seg_req_valid[c];
      wire        ready = seg_req_ready[c];
      wire  [5:0] target = seg_req_target[c*6+:6];
      logic       was_waiting;
      logic [5:0] last_target;
      logic [1:0] accepted;
      int         wait_cycles;

      always @(posedge clk) begin
        was_waiting <= rst_n && valid && !ready;
        last_target <= target;
        if (!rst_n) begin
          accepted    <= 2'b00;
          wait_cycles <= 0;
        end else begin
          accepted    <= {accepted[0], valid && ready};
          wait_cycles <= (valid && !ready) ? wait_cycles + 1 : 0;
        end
      end

      lookup_held :
      assert property (@(posedge clk) disable iff (!rst_n) was_waiting |-> valid && target == last_target)
      else $error("segment client %0d dropped or changed a waiting lookup", c);

      lookup_ready_with_request :
      assert property (@(posedge clk) disable iff (!rst_n) ready |-> valid)
      else $error("segment client %0d ready without a lookup", c);

      lookup_wait_bound :
      assert property (@(posedge clk) disable iff (!rst_n) wait_cycles < `CPG_NUM_SEG_CLIENTS)
      else $error("segment client %0d waited %0d cycles", c, wait_cycles);

      lookup_answered :
      assert property (@(posedge clk) disable iff (!rst_n) seg_rsp_valid[c] == accepted[1])
      else $error("segment client %0d answer %0d, expected %0d", c, seg_rsp_valid[c], accepted[1]);
    end
  endgenerate

  // queue levels
  genvar t;
  generate
    for (t = 0; t < NT; t = t + 1) begin : g_target
      wire  [2:0] level = queue_count[t*3+:3];
      logic       was_flushed;

      always @(posedge clk) begin
        was_flushed <= rst_n && (!target_enable[t] || time_break);
      end

      level_in_range :
      assert property (@(posedge clk) disable iff (!rst_n) level <= DEPTH)
      else $error("target %0d holds %0d segments", t, level);

      flushed_when_disabled :
      assert property (@(posedge clk) disable iff (!rst_n) was_flushed |-> level == 0)
      else $error("target %0d holds %0d segments after a flush", t, level);
    end
  endgenerate

endmodule

bind cpg_pred cpg_pred_chk #(
    .L5_EN(L5_EN)
) u_cpg_pred_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .reg_req_valid (reg_req_valid),
    .reg_rsp_valid (reg_rsp_valid),
    .irq_event     (irq_event),
    .time_break    (time_break),
    .target_enable (target_enable),
    .rd_req_valid  (rd_req_valid),
    .rd_req_ready  (rd_req_ready),
    .rd_req_ring   (rd_req_ring),
    .rd_req_count  (rd_req_count),
    .rd_data_valid (rd_data_valid),
    .rd_data_last  (rd_data_last),
    .rd_done_valid (rd_done_valid),
    .rd_done_count (rd_done_count),
    .rd_done_error (rd_done_error),
    .seg_req_valid (seg_req_valid),
    .seg_req_ready (seg_req_ready),
    .seg_req_target(seg_req_target),
    .seg_rsp_valid (seg_rsp_valid),
    .flush_valid   (flush_valid),
    .flush_target  (flush_target),
    .flush_done    (flush_done),
    .skip_req_valid(skip_req_valid),
    .skip_req_ready(skip_req_ready),
    .skip_req_ring (skip_req_ring),
    .queue_count   ({{(38 - NT) * 3{1'b0}}, queue_count})
);
