// Assertions for cpg_pred
`include "cpg_defs.vh"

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

    input [ `CPG_NUM_SEG_CLIENTS-1:0] seg_req_valid,
    input [ `CPG_NUM_SEG_CLIENTS-1:0] seg_req_ready,
    input [`CPG_NUM_SEG_CLIENTS*6-1:0] seg_req_target,
    input [ `CPG_NUM_SEG_CLIENTS-1:0] seg_rsp_valid,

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

  // DMA read client: held requests, one at a time, beats and done inside it
  logic       rd_was_waiting;
  logic [7:0] rd_last_ring;
  logic [4:0] rd_last_count;
  logic       rd_open;
  logic [4:0] rd_open_count;
  int         rd_beats;

  always @(posedge clk) begin
    rd_was_waiting <= rst_n && rd_req_valid && !rd_req_ready;
    rd_last_ring   <= rd_req_ring;
    rd_last_count  <= rd_req_count;
    if (!rst_n) begin
      rd_open  <= 1'b0;
      rd_beats <= 0;
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        rd_open       <= 1'b1;
        rd_open_count <= rd_req_count;
        rd_beats      <= 0;
      end else if (rd_done_valid) begin
        rd_open <= 1'b0;
      end
      if (rd_data_valid) begin
        rd_beats <= rd_beats + 1;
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

  read_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid |-> !rd_open)
  else $error("DMA read request while another is outstanding");

  read_data_in_request :
  assert property (@(posedge clk) disable iff (!rst_n) rd_data_valid || rd_done_valid |-> rd_open)
  else $error("DMA read beat or done outside a request");

  read_done_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_done_valid |-> rd_done_count <= rd_open_count && rd_beats == 2 * rd_done_count)
  else
    $error(
        "DMA read done with %0d entries, %0d beats, %0d asked",
        rd_done_count,
        rd_beats,
        rd_open_count
    );

  read_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_data_valid && rd_data_last |-> rd_beats % 2 == 1)
  else $error("last beat in the middle of an entry");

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
    .queue_count   ({{(38 - NT) * 3{1'b0}}, queue_count})
);
