// Testbench for cpg_loop_record
`timescale 1ns / 1ps
`include "cpg_defs.vh"

module tb_loop_record #(
    parameter NUM_CH = 24
);

  localparam RW = `CPG_DREC_W;
  localparam DW = `CPG_AXI_DATA_W;
  localparam BEATS = `CPG_DREC_BEATS;
  localparam DEPTH = `CPG_DREC_FIFO_DEPTH;
  localparam LOST_MAX = 65535;

  string test_name;
  integer max_cycles;
  integer cycles;
  integer errors;
  reg clk;
  reg rst_n;

  // DUT ports
  reg rec_valid;
  reg [RW-1:0] rec_data;
  wire wr_req_valid;
  reg wr_req_ready;
  reg wr_req_accept;
  wire [`CPG_RING_W-1:0] wr_req_ring;
  wire [`CPG_WR_BEATS_W-1:0] wr_req_beats;
  wire wr_data_valid;
  reg wr_data_ready;
  wire [DW-1:0] wr_data;
  reg wr_done_valid;
  reg wr_done_error;
  wire irq_record;
  wire [31:0] records_count;
  wire [31:0] records_lost;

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

  initial begin
    clk = 1'b0;
    forever #1.389 clk = ~clk;
  end

  // Bus responder settings, in percent
  integer ready_wait_max;
  integer refuse_pct;
  integer error_pct;
  integer data_ready_pct;
  integer done_wait_max;

  // Reference model: records held, loss counts, counters
  typedef struct {
    logic [RW-1:0] data;
    int channel;
    int lost;
  } record_t;

  record_t held[$];
  int loss[64];
  int true_lost[64];
  int reported_lost[64];
  logic saturated[64];
  int model_count;
  int model_lost;
  int irq_count;
  int written;
  int refused;
  int failed;
  int fifo_drops;
  int max_lost_seen;
  int same_channel_meets;
  int resets_streaming;
  int resets_busy;

  record_t r;
  record_t popped;

  // responder state
  int req_wait;
  logic in_record;
  int beats_seen;
  int done_wait;
  logic [RW-1:0] expect_image;

  task automatic model_clear();
    held.delete();
    for (int c = 0; c < 64; c++) begin
      loss[c] = 0;
      true_lost[c] = 0;
      reported_lost[c] = 0;
      saturated[c] = 1'b0;
    end
    model_count = 0;
    model_lost = 0;
    in_record = 1'b0;
    beats_seen = 0;
    req_wait = -1;
    done_wait = -1;
  endtask

  function automatic int add_sat(int a, int b);
    return (a + b > LOST_MAX) ? LOST_MAX : a + b;
  endfunction

  // Record as it must reach the ring
  function automatic logic [RW-1:0] image(record_t entry);
    logic [RW-1:0] x = entry.data;
    x[`CPG_DREC_LOST] = entry.lost[15:0];
    x[7:6] = 2'b00;
    x[47:40] = 8'd0;
    x[RW-1:832] = '0;
    return x;
  endfunction

  task automatic lose(record_t entry, int amount);
    true_lost[entry.channel] += 1;
    if (loss[entry.channel] + amount > LOST_MAX) saturated[entry.channel] = 1'b1;
    loss[entry.channel] = add_sat(loss[entry.channel], amount);
    model_lost++;
  endtask

  // Model and responder. Each edge takes the record, then the answer of the
  // bus, in the order the unit applies them to the loss counts.
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > max_cycles) begin
      $display("RESULT: FAIL");
      $fatal(1, "watchdog after %0d cycles", cycles);
    end
    if (!rst_n) begin
      model_clear();
      wr_req_ready  <= 1'b0;
      wr_data_ready <= 1'b0;
      wr_done_valid <= 1'b0;
    end else begin
      // record intake
      if (rec_valid) begin
        r.data = rec_data;
        r.channel = int'(rec_data[`CPG_DREC_CHANNEL]);
        if (held.size() == DEPTH) begin
          if (r.channel >= NUM_CH) begin
            errors++;
            $error("record for channel %0d", r.channel);
          end
          true_lost[r.channel] += 1;
          if (loss[r.channel] + 1 > LOST_MAX) saturated[r.channel] = 1'b1;
          loss[r.channel] = add_sat(loss[r.channel], 1);
          model_lost++;
          fifo_drops++;
        end else begin
          r.lost = loss[r.channel];
          loss[r.channel] = 0;
          held.push_back(r);
        end
      end

      // request
      wr_req_ready <= 1'b0;
      if (wr_req_valid) begin
        if (in_record || held.size() == 0) begin
          errors++;
          $error("request while a record is in flight or none is held");
        end
        if (wr_req_ring !== `CPG_RING_DISC || wr_req_beats !== BEATS) begin
          errors++;
          $error("request for ring %0d with %0d beats", wr_req_ring, wr_req_beats);
        end
        if (wr_req_ready) begin
          if (wr_req_accept) begin
            in_record = 1'b1;
            beats_seen = 0;
            expect_image = image(held[0]);
          end else begin
            popped = held.pop_front();
            lose(popped, 1 + popped.lost);
            refused++;
          end
          req_wait = -1;
        end else begin
          if (req_wait < 0) req_wait = $urandom_range(0, ready_wait_max);
          if (req_wait == 0) begin
            wr_req_ready  <= 1'b1;
            wr_req_accept <= ($urandom_range(0, 99) >= refuse_pct);
          end
          req_wait--;
        end
      end

      // beats
      if (wr_data_valid && wr_data_ready) begin
        if (!in_record || beats_seen >= BEATS) begin
          errors++;
          $error("beat outside an accepted record");
        end else if (wr_data !== expect_image[beats_seen*DW+:DW]) begin
          errors++;
          $error("beat %0d of channel %0d: %h, expected %h", beats_seen, held[0].channel, wr_data,
                 expect_image[beats_seen*DW+:DW]);
        end
        beats_seen++;
        if (beats_seen == BEATS) done_wait = $urandom_range(1, done_wait_max);
      end
      wr_data_ready <= ($urandom_range(0, 99) < data_ready_pct);

      // done
      wr_done_valid <= 1'b0;
      if (wr_done_valid) begin
        popped = held.pop_front();
        in_record = 1'b0;
        if (wr_done_error) begin
          lose(popped, 1 + popped.lost);
          failed++;
        end else begin
          reported_lost[popped.channel] += popped.lost;
          if (popped.lost > max_lost_seen) max_lost_seen = popped.lost;
          model_count++;
          written++;
        end
      end else if (done_wait > 0) begin
        done_wait--;
        if (done_wait == 0) begin
          wr_done_valid <= 1'b1;
          wr_done_error <= ($urandom_range(0, 99) < error_pct);
          done_wait = -1;
        end
      end

      if (irq_record) irq_count++;
      if (u_dut.in_push_reg && u_dut.bus_drop_reg && u_dut.in_channel_reg == u_dut.bus_channel_reg)
        same_channel_meets++;
    end
  end

  task automatic set_bus(int wait_max, int refuse, int error, int ready, int done_max);
    ready_wait_max = wait_max;
    refuse_pct = refuse;
    error_pct = error;
    data_ready_pct = ready;
    done_wait_max = done_max;
  endtask

  task automatic do_reset(int length);
    if (u_dut.state_reg == 2'd2) resets_streaming++;
    if (u_dut.state_reg != 2'd0) resets_busy++;
    rst_n <= 1'b0;
    rec_valid <= 1'b0;
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
    irq_count = 0;
  endtask

  task automatic random_record(int ch);
    logic [RW-1:0] x;
    for (int w = 0; w < RW / 32; w++) x[w*32+:32] = $urandom;
    x[`CPG_DREC_CHANNEL] = 6'(ch);
    rec_data <= x;
  endtask

  task automatic send_record(int ch);
    rec_valid <= 1'b1;
    random_record(ch);
    @(posedge clk);
    rec_valid <= 1'b0;
  endtask

  task automatic wait_cycles(int count);
    for (int i = 0; i < count; i++) @(posedge clk);
  endtask

  // Back-to-back records on channels 0 to last_channel
  task automatic send_burst(int count, int last_channel);
    for (int i = 0; i < count; i++) begin
      rec_valid <= 1'b1;
      random_record($urandom_range(0, last_channel));
      @(posedge clk);
    end
    rec_valid <= 1'b0;
  endtask

  // Wait until the unit is idle and compare the counters
  task automatic drain_and_check(string what);
    int quiet = 0;
    rec_valid <= 1'b0;
    while (quiet < 40) begin
      @(posedge clk);
      if (held.size() == 0 && !wr_req_valid && !wr_data_valid) quiet++;
      else quiet = 0;
    end
    if (records_count !== model_count || records_lost !== model_lost) begin
      errors++;
      $error("%s: RECORDS %0d RECORDS_LOST %0d, expected %0d and %0d", what, records_count,
             records_lost, model_count, model_lost);
    end
    if (irq_count != model_count) begin
      errors++;
      $error("%s: %0d RECORD interrupts for %0d records", what, irq_count, model_count);
    end
  endtask

  // Bursts of records on a few channels, with the bus settings changing
  task automatic test_bursts(int bursts);
    for (int i = 0; i < bursts; i++) begin
      int length = $urandom_range(1, 30);
      int gap_max = $urandom_range(0, 40);
      set_bus($urandom_range(0, 20), $urandom_range(0, 30), $urandom_range(0, 20), $urandom_range(
              10, 100), $urandom_range(1, 30));
      for (int k = 0; k < length; k++) begin
        rec_valid <= 1'b1;
        random_record(($urandom_range(0, 3) == 0) ? $urandom_range(0, NUM_CH - 1) : $urandom_range(
                      0, 2));
        @(posedge clk);
        rec_valid <= 1'b0;
        if ($urandom_range(0, 2) == 0) wait_cycles($urandom_range(0, gap_max));
      end
      wait_cycles($urandom_range(0, 200));
    end
  endtask

  // One record per channel through a bus that takes everything, so that
  // every count still held shows in LOST
  task automatic flush_counts(string what);
    set_bus(2, 0, 0, 100, 3);
    drain_and_check(what);
    for (int c = 0; c < NUM_CH; c++) begin
      send_record(c);
      repeat (30) @(posedge clk);
    end
    drain_and_check(what);
    for (int c = 0; c < NUM_CH; c++) begin
      if (!saturated[c] && reported_lost[c] != true_lost[c]) begin
        errors++;
        $error("%s: channel %0d reported %0d lost records of %0d", what, c, reported_lost[c],
               true_lost[c]);
      end
    end
  endtask

  // Back-to-back records against a slow bus that refuses them all, so that
  // FIFO drops and refusals take one count past 65535
  task automatic test_saturation();
    int ch = NUM_CH - 1;
    set_bus(60, 100, 0, 100, 3);
    rec_valid <= 1'b1;
    for (int i = 0; i < 70000; i++) begin
      random_record((i % 1000 == 999) ? 0 : ch);
      @(posedge clk);
    end
    rec_valid <= 1'b0;
    set_bus(3, 100, 0, 100, 3);
    drain_and_check("saturation");
    flush_counts("saturation");
    if (max_lost_seen != LOST_MAX) begin
      errors++;
      $error("largest LOST %0d, expected %0d", max_lost_seen, LOST_MAX);
    end
  endtask

  // FIFO full with back-to-back records and a slow bus
  task automatic test_full();
    set_bus(30, 10, 10, 30, 20);
    for (int round = 0; round < 20; round++) begin
      send_burst($urandom_range(9, 40), 3);
      wait_cycles($urandom_range(0, 300));
    end
    flush_counts("full");
  endtask

  // Reset while a record is requested or streamed, then a record in the
  // first cycle after the reset
  task automatic test_reset();
    for (int i = 0; i < 40; i++) begin
      set_bus($urandom_range(0, 10), 10, 10, $urandom_range(10, 100), 10);
      send_burst($urandom_range(1, 12), NUM_CH - 1);
      wait_cycles($urandom_range(0, 60));
      do_reset($urandom_range(1, 3));
      set_bus(2, 0, 0, 100, 3);
      send_record($urandom_range(0, NUM_CH - 1));
      drain_and_check("after reset");
      if (written == 0) begin
        errors++;
        $error("no record written after reset");
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "bursts";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    cycles = 0;
    errors = 0;
    irq_count = 0;
    written = 0;
    refused = 0;
    failed = 0;
    fifo_drops = 0;
    max_lost_seen = 0;
    same_channel_meets = 0;
    resets_streaming = 0;
    resets_busy = 0;
    rec_valid = 1'b0;
    rec_data = '0;
    wr_req_accept = 1'b0;
    wr_done_error = 1'b0;
    set_bus(0, 0, 0, 100, 1);
    model_clear();
    do_reset(3);

    if (test_name == "bursts") begin
      test_bursts(300);
      flush_counts("bursts");
      if (fifo_drops == 0 || refused == 0 || failed == 0 || same_channel_meets == 0) begin
        errors++;
        $error("no FIFO drop, refusal, error or push meeting a drop of its channel");
      end
    end else if (test_name == "full") begin
      test_full();
      if (fifo_drops < 100) begin
        errors++;
        $error("only %0d FIFO drops", fifo_drops);
      end
    end else if (test_name == "saturation") begin
      test_saturation();
    end else if (test_name == "reset") begin
      test_reset();
      $display("resets with a record on the bus %0d, while streaming %0d", resets_busy,
               resets_streaming);
      if (resets_streaming < 5) begin
        errors++;
        $error("only %0d resets while a record was streamed", resets_streaming);
      end
    end else begin
      errors++;
      $error("unknown test %s", test_name);
    end

    $display("written %0d, refused %0d, failed %0d, dropped at the FIFO %0d, largest LOST %0d",
             written, refused, failed, fifo_drops, max_lost_seen);
    $display("pushes meeting a drop of their channel %0d", same_channel_meets);
    if (errors == 0 && written > 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL");
    $finish;
  end

endmodule

module tb_loop_record_l1l5;
  tb_loop_record #(.NUM_CH(36)) u_tb ();
endmodule
