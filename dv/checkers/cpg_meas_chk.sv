// Assertions for cpg_meas
`include "cpg_defs.vh"

module cpg_meas_chk #(
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,

    input reg_req_valid,
    input reg_rsp_valid,
    input [`CPG_IRQ_W-1:0] irq_event,
    input time_break,

    input [`CPG_MAX_LANES-1:0] snap_valid,
    input [`CPG_MAX_LANES-1:0] snap_ready,
    input [`CPG_MAX_LANES*`CPG_SNAP_W-1:0] snap_data,

    input wr_req_valid,
    input wr_req_ready,
    input wr_req_accept,
    input [`CPG_RING_W-1:0] wr_req_ring,
    input [`CPG_WR_BEATS_W-1:0] wr_req_beats,
    input wr_data_valid,
    input wr_data_ready,
    input [`CPG_AXI_DATA_W-1:0] wr_data,
    input wr_done_valid,

    // internal state
    input epoch_take,
    input writer_record,
    input [1:0] buffer_state0,
    input [1:0] buffer_state1,
    input [31:0] records,
    input [31:0] dropped,
    input entry_valid,
    input entry_buffer,
    input beat_push,
    input beat_room,
    input [1:0] mit_done
);

  localparam NUM_CH = L5_EN ? 36 : 24;
  localparam NL = `CPG_MAX_LANES;
  localparam BEATS = 2 + 2 * NUM_CH;

  // register port
  integer outstanding;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + (reg_req_valid ? 1 : 0) - (reg_rsp_valid ? 1 : 0);
    end
  end

  rsp_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_valid |-> outstanding == 1)
  else $error("register response without a request");

  rsp_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) reg_req_valid |=> reg_rsp_valid)
  else $error("register response not in the next cycle");

  irq_own_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (irq_event & ~((1 << `CPG_IRQ_MEAS_RECORD) | (1 << `CPG_IRQ_MEAS_DROP))) == 0)
  else $error("interrupt outside the measurement bits");

  // snapshots
  one_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(snap_ready))
  else $error("more than one snapshot taken in a cycle");

  snap_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (snap_ready & ~snap_valid) == 0)
  else $error("snap_ready without snap_valid");

  genvar lane;
  generate
    for (lane = 0; lane < NL; lane = lane + 1) begin : g_lane
      snap_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          snap_valid[lane] && !snap_ready[lane] |=> snap_valid[lane] &&
          $stable(
          snap_data[lane*`CPG_SNAP_W+:`CPG_SNAP_W]
      ))
      else $error("lane %0d dropped or changed a waiting snapshot", lane);

      // round-robin keeps every lane within three cycles
      snap_served :
      assert property (@(posedge clk) disable iff (!rst_n)
          snap_valid[lane] |-> ##[0:3] snap_ready[lane])
      else $error("lane %0d waited more than three cycles", lane);
    end
  endgenerate

  // write client: request held, one record at a time, exact beat count
  integer beats_left;
  reg     record_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      beats_left  <= 0;
      record_open <= 1'b0;
    end else begin
      if (wr_req_valid && wr_req_ready) begin
        record_open <= wr_req_accept;
        beats_left  <= wr_req_accept ? BEATS : 0;
      end else if (wr_data_valid && wr_data_ready) begin
        beats_left <= beats_left - 1;
      end
      if (wr_done_valid) begin
        record_open <= 1'b0;
      end
    end
  end

  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(
      wr_req_ring
  ) && $stable(
      wr_req_beats
  ))
  else $error("write request dropped or changed while waiting");

  request_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid |-> wr_req_ring == `CPG_RING_MEAS && wr_req_beats == BEATS)
  else $error("write request with ring %0d, %0d beats", wr_req_ring, wr_req_beats);

  one_record :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid |-> !record_open)
  else $error("write request while a record is outstanding");

  beats_in_record :
  assert property (@(posedge clk) disable iff (!rst_n) wr_data_valid |-> beats_left > 0)
  else $error("write beat outside a reserved record");

  beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_data_valid && !wr_data_ready |=> wr_data_valid && $stable(
      wr_data
  ))
  else $error("write beat dropped or changed while stalled");

  done_after_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_done_valid |-> record_open && beats_left == 0)
  else $error("write done before the record's last beat");

  beat_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> beat_room)
  else $error("beat FIFO overflow");

  // entries only land in open buffers, apart from the ones in flight at a break
  wire [1:0] target_state = entry_buffer ? buffer_state1 : buffer_state0;

  entry_into_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid |-> target_state == 2'd1 || $past(
      time_break
  ) || $past(
      time_break, 2
  ))
  else $error("entry written into a buffer that is not open");

  // a record is complete only with the mitigation flags of its epoch
  complete_has_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (buffer_state0 != 2'd2 || mit_done[0]) && (buffer_state1 != 2'd2 || mit_done[1]))
  else $error("record complete without its mitigation flags");

  // every epoch taken is written, dropped or still in a buffer
  integer taken;
  wire [31:0] in_use = {31'd0, buffer_state0 != 2'd0} + {31'd0, buffer_state1 != 2'd0};

  always @(posedge clk) begin
    if (!rst_n) begin
      taken <= 0;
    end else if (epoch_take) begin
      taken <= taken + 1;
    end
  end

  epochs_accounted :
  assert property (@(posedge clk) disable iff (!rst_n) taken == records + dropped + in_use)
  else
    $error(
        "%0d epochs taken, %0d written, %0d dropped, %0d in use", taken, records, dropped, in_use
    );

endmodule

bind cpg_meas cpg_meas_chk #(
    .L5_EN(L5_EN)
) u_cpg_meas_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .reg_req_valid(reg_req_valid),
    .reg_rsp_valid(reg_rsp_valid),
    .irq_event    (irq_event),
    .time_break   (time_break),
    .snap_valid   (snap_valid),
    .snap_ready   (snap_ready),
    .snap_data    (snap_data),
    .wr_req_valid (wr_req_valid),
    .wr_req_ready (wr_req_ready),
    .wr_req_accept(wr_req_accept),
    .wr_req_ring  (wr_req_ring),
    .wr_req_beats (wr_req_beats),
    .wr_data_valid(wr_data_valid),
    .wr_data_ready(wr_data_ready),
    .wr_data      (wr_data),
    .wr_done_valid(wr_done_valid),
    .epoch_take   (epoch_take),
    .writer_record(writer_record),
    .buffer_state0(buffer_state_reg[0]),
    .buffer_state1(buffer_state_reg[1]),
    .records      (records_reg),
    .dropped      (dropped_reg),
    .entry_valid  (entry_valid),
    .entry_buffer (entry_buffer),
    .beat_push    (u_writer.stage_valid_reg),
    .beat_room    (u_writer.fifo_s_ready),
    .mit_done     (mit_done)
);
