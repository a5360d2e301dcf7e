// Formal harness of the record path cpg_loop_record. The bus is free within
// the write client protocol: it answers a request at any time, takes beats
// at any rate and sends one done after the last beat of an accepted record.
// Every record that comes in is written, counted as lost or still held, the
// FIFO neither overflows nor underflows, and every accepted record sends
// exactly its eight beats without waiting on the unit.
`include "cpg_defs.vh"

module cpg_loop_record_fv #(
    parameter NUM_CH = 24
) (
    input                   clk,
    input                   rst_n,
    input                   rec_valid,
    input [`CPG_DREC_W-1:0] rec_data,
    input                   wr_req_ready,
    input                   wr_req_accept,
    input                   wr_data_ready,
    input                   wr_done_valid,
    input                   wr_done_error
);

  localparam DEPTH = `CPG_DREC_FIFO_DEPTH;
  localparam BEATS = `CPG_DREC_BEATS;

  wire                       wr_req_valid;
  wire [    `CPG_RING_W-1:0] wr_req_ring;
  wire [`CPG_WR_BEATS_W-1:0] wr_req_beats;
  wire                       wr_data_valid;
  wire [`CPG_AXI_DATA_W-1:0] wr_data;
  wire                       irq_record;
  wire [               31:0] records_count;
  wire [               31:0] records_lost;

  cpg_loop_record #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rec_valid    (rec_valid),
      .rec_data     (rec_data),
      .wr_req_valid (wr_req_valid),
      .wr_req_ready (wr_req_ready),
      .wr_req_accept(wr_req_accept),
      .wr_req_ring  (wr_req_ring),
      .wr_req_beats (wr_req_beats),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .wr_data      (wr_data),
      .wr_done_valid(wr_done_valid),
      .wr_done_error(wr_done_error),
      .irq_record   (irq_record),
      .records_count(records_count),
      .records_lost (records_lost)
  );

  // reset in the first cycle only
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  // Record on the bus
  reg        in_flight_reg;
  reg  [3:0] beats_reg;
  reg  [2:0] wait_reg;

  wire       accepted = wr_req_valid && wr_req_ready && wr_req_accept;
  wire       beat = wr_data_valid && wr_data_ready;

  always @(*) begin
    assume (rst_n == started_reg);
    // one done per accepted record, after its last beat
    if (wr_done_valid) assume (in_flight_reg && beats_reg == BEATS);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight_reg <= 1'b0;
      beats_reg     <= 4'd0;
      wait_reg      <= 3'd0;
    end else begin
      if (accepted) begin
        in_flight_reg <= 1'b1;
        beats_reg     <= 4'd0;
      end
      if (beat) beats_reg <= beats_reg + 4'd1;
      if (wr_done_valid) in_flight_reg <= 1'b0;
      if (in_flight_reg && beats_reg < BEATS && !wr_data_valid) wait_reg <= wait_reg + 3'd1;
      else wait_reg <= 3'd0;
    end
  end

  // Records in, against records written, lost and held
  reg [31:0] records_in_reg;

  always @(posedge clk) begin
    if (!rst_n) records_in_reg <= 32'd0;
    else if (rec_valid) records_in_reg <= records_in_reg + 32'd1;
  end

  wire [3:0] level = u_dut.level_reg;
  wire [31:0] held = {28'd0, level} + {31'd0, u_dut.in_drop_reg} + {31'd0, u_dut.bus_drop_reg} +
      {31'd0, u_dut.done_ok_reg};

  always @(posedge clk) begin
    if (rst_n) begin
      // nothing lost silently
      assert (records_in_reg == records_count + records_lost + held);

      // FIFO bounds: a record is dropped only at eight held, and one is
      // released only while held
      assert (level <= DEPTH);
      if (u_dut.in_drop_reg) assert (u_dut.in_push_reg == 1'b0);
      if (wr_req_valid || in_flight_reg) assert (level != 4'd0);

      // write client protocol
      if (wr_req_valid) begin
        assert (!in_flight_reg);
        assert (wr_req_ring == `CPG_RING_DISC && wr_req_beats == BEATS);
      end
      if (wr_data_valid) assert (in_flight_reg);
      if (beat) assert (beats_reg < BEATS);

      // the beats of an accepted record never wait on the unit for long
      assert (wait_reg < 3'd4);
    end
  end

  // The unit's own state agrees with the harness, which lets the proof close
  // by induction
  wire [1:0] state = u_dut.state_reg;
  wire streaming = (state == 2'd2);
  wire answering = (state == 2'd3);
  wire [3:0] issued = u_dut.issue_index_reg;
  wire [3:0] queued = {1'b0, u_dut.fifo_count} + {3'd0, u_dut.stage_valid_reg};
  wire [2:0] held_slots = u_dut.alloc_ptr_reg - u_dut.head_ptr_reg;

  always @(posedge clk) begin
    if (rst_n) begin
      assert (held_slots == level[2:0]);
      assert (!(u_dut.in_push_reg && level == 4'd0));
      assert (!(u_dut.bus_drop_reg && u_dut.done_ok_reg));
      if (state != 2'd0) assert (level > {3'd0, u_dut.in_push_reg});
      assert (in_flight_reg == (streaming || answering));
      assert (u_dut.fifo_count <= 3'd4);
      if (streaming) begin
        assert (beats_reg < BEATS && u_dut.sent_reg == beats_reg[2:0]);
        assert (issued <= BEATS && issued == beats_reg + queued);
        if (u_dut.stage_valid_reg) assert (u_dut.stage_beat_reg == issued[2:0] - 3'd1);
      end else begin
        assert (queued == 4'd0);
      end
      if (answering) assert (beats_reg == BEATS);
    end
  end

  // A record is dropped only when eight are held, so the FIFO is never
  // written full, and a refusal or a done releases a held record
  reg [3:0] level_before_reg;
  reg       rec_before_reg;
  reg       running_reg;

  always @(posedge clk) begin
    level_before_reg <= level;
    rec_before_reg   <= rec_valid;
    running_reg      <= rst_n;
  end

  always @(posedge clk) begin
    if (rst_n && running_reg) begin
      if (rec_before_reg) assert (u_dut.in_push_reg != u_dut.in_drop_reg);
      if (u_dut.in_drop_reg) assert (level_before_reg == DEPTH);
    end
  end

endmodule
