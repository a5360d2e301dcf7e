// Assertions for cpg_loop_record
`include "cpg_defs.vh"
module cpg_loop_record_chk (
    input                       clk,
    input                       rst_n,
    input                       rec_valid,
    input                       wr_req_valid,
    input                       wr_req_ready,
    input                       wr_req_accept,
    input [    `CPG_RING_W-1:0] wr_req_ring,
    input [`CPG_WR_BEATS_W-1:0] wr_req_beats,
    input                       wr_data_valid,
    input                       wr_data_ready,
    input                       wr_done_valid,
    input                       wr_done_error,
    input                       irq_record,
    input [               31:0] records_count,
    input [               31:0] records_lost,
    input [                3:0] level,
    input                       in_push,
    input                       in_drop,
    input                       bus_drop,
    input                       done_ok,
    input [      `CPG_CH_W-1:0] in_channel,
    input [      `CPG_CH_W-1:0] bus_channel
);

  localparam DEPTH = `CPG_DREC_FIFO_DEPTH;

  // A reset of one cycle is over before the assertions look at it, so they
  // stay off for three cycles after every reset edge.
  logic [2:0] reset_history;

  always @(posedge clk) reset_history <= {reset_history[1:0], !rst_n};

  wire quiet = !rst_n || (reset_history != 3'b000);
  localparam BEATS = `CPG_DREC_BEATS;

  wire request_taken = wr_req_valid && wr_req_ready;
  wire accepted = request_taken && wr_req_accept;
  wire beat = wr_data_valid && wr_data_ready;

  // Record on the bus
  logic in_flight;
  logic [3:0] beats_sent;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight  <= 1'b0;
      beats_sent <= 4'd0;
    end else begin
      if (accepted) begin
        in_flight  <= 1'b1;
        beats_sent <= 4'd0;
      end
      if (beat) beats_sent <= beats_sent + 4'd1;
      if (wr_done_valid) in_flight <= 1'b0;
    end
  end

  // Every record is pushed or dropped in the next cycle
  record_taken :
  assert property (@(posedge clk) disable iff (quiet) rec_valid |=> in_push != in_drop)
  else $error("record neither pushed nor counted as lost");

  no_record_made_up :
  assert property (@(posedge clk) disable iff (quiet) !rec_valid |=> !in_push && !in_drop)
  else $error("push or drop without a record");

  drop_only_when_full :
  assert property (@(posedge clk) disable iff (quiet) in_drop |-> $past(level) == DEPTH)
  else $error("record dropped with room in the FIFO");

  // FIFO level
  level_in_range :
  assert property (@(posedge clk) disable iff (quiet) level <= DEPTH)
  else $error("FIFO level %0d over the depth", level);

  level_step :
  assert property (@(posedge clk) disable iff (quiet) rst_n |=> level == $past(
      level
  ) + $past(
      rec_valid && level != DEPTH
  ) - $past(
      (request_taken && !wr_req_accept) || (wr_done_valid && in_flight)
  ))
  else $error("FIFO level does not follow pushes and releases");

  // Records in equals records written, lost and still held. The counters
  // wrap together, so the sum is kept modulo 2^32.
  logic [31:0] records_in;

  always @(posedge clk) begin
    if (!rst_n) records_in <= 32'd0;
    else if (rec_valid) records_in <= records_in + 32'd1;
  end

  records_conserved :
  assert property (@(posedge clk) disable iff (quiet)
      records_in == records_count + records_lost + {28'd0, level} + {31'd0, in_drop} +
      {31'd0, bus_drop} + {31'd0, done_ok})
  else
    $error(
        "records in %0d, written %0d, lost %0d, held %0d",
        records_in,
        records_count,
        records_lost,
        level
    );

  // Write client protocol
  request_fields :
  assert property (@(posedge clk) disable iff (quiet)
      wr_req_valid |-> wr_req_ring == `CPG_RING_DISC && wr_req_beats == BEATS)
  else $error("request for ring %0d with %0d beats", wr_req_ring, wr_req_beats);

  request_held :
  assert property (@(posedge clk) disable iff (quiet)
      wr_req_valid && !wr_req_ready |=> wr_req_valid)
  else $error("request dropped before ready");

  request_one_at_a_time :
  assert property (@(posedge clk) disable iff (quiet) wr_req_valid |-> !in_flight)
  else $error("request while a record is in flight");

  request_needs_record :
  assert property (@(posedge clk) disable iff (quiet) wr_req_valid |-> level != 0)
  else $error("request with an empty FIFO");

  beats_only_accepted :
  assert property (@(posedge clk) disable iff (quiet) wr_data_valid |-> in_flight)
  else $error("beat outside an accepted record");

  beats_at_most :
  assert property (@(posedge clk) disable iff (quiet) beat |-> beats_sent < BEATS)
  else $error("more than %0d beats in a record", BEATS);

  beats_complete_at_done :
  assert property (@(posedge clk) disable iff (quiet)
      wr_done_valid && in_flight |-> beats_sent == BEATS)
  else $error("done after %0d beats", beats_sent);

  // Interrupt and counters
  irq_on_good_done :
  assert property (@(posedge clk) disable iff (quiet)
      wr_done_valid && in_flight && !wr_done_error |=> ##1 irq_record)
  else $error("no RECORD interrupt after a done without error");

  irq_only_after_done :
  assert property (@(posedge clk) disable iff (quiet) irq_record |-> $past(
      wr_done_valid && !wr_done_error, 2
  ))
  else $error("RECORD interrupt without a done");

  cover_full_drop :
  cover property (@(posedge clk) disable iff (quiet) in_drop);

  cover_refused :
  cover property (@(posedge clk) disable iff (quiet) request_taken && !wr_req_accept);

  cover_done_error :
  cover property (@(posedge clk) disable iff (quiet) wr_done_valid && wr_done_error);

  cover_push_meets_bus_drop :
  cover property (@(posedge clk) disable iff (quiet)
      in_push && bus_drop && in_channel == bus_channel);

endmodule

bind cpg_loop_record cpg_loop_record_chk u_cpg_loop_record_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rec_valid    (rec_valid),
    .wr_req_valid (wr_req_valid),
    .wr_req_ready (wr_req_ready),
    .wr_req_accept(wr_req_accept),
    .wr_req_ring  (wr_req_ring),
    .wr_req_beats (wr_req_beats),
    .wr_data_valid(wr_data_valid),
    .wr_data_ready(wr_data_ready),
    .wr_done_valid(wr_done_valid),
    .wr_done_error(wr_done_error),
    .irq_record   (irq_record),
    .records_count(records_count),
    .records_lost (records_lost),
    .level        (level_reg),
    .in_push      (in_push_reg),
    .in_drop      (in_drop_reg),
    .bus_drop     (bus_drop_reg),
    .done_ok      (done_ok_reg),
    .in_channel   (in_channel_reg),
    .bus_channel  (bus_channel_reg)
);
