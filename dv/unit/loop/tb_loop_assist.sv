// Unit testbench for cpg_loop_assist: random lookups against a buffer model
`timescale 1ns / 1ps
`include "cpg_defs.vh"

module tb_loop_assist;

  localparam int NUM_CH = 24;
  localparam int CW = 6;

  // A lookup takes effect in the cycle after its request and is answered
  // three cycles after it
  localparam int SERVE_DELAY = 1;
  localparam int ANSWER_DELAY = 3;

  // Settings
  int   cycles_to_run;
  int   lookup_percent;
  int   errors = 0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.389 clk = ~clk;

  // DUT ports
  logic [NUM_CH-1:0] active = '0;
  logic [NUM_CH-1:0] assist_en = '0;
  logic flush_valid = 1'b0;
  logic [CW-1:0] flush_channel = '0;
  logic lookup_valid = 1'b0;
  logic [CW-1:0] lookup_channel = '0;
  logic [31:0] lookup_symbol = '0;
  wire lookup_done;
  wire lookup_found;
  wire lookup_bit;
  logic seen_valid = 1'b0;
  logic [CW-1:0] seen_channel = '0;
  wire fetch_error;
  wire rd_req_valid;
  logic rd_req_ready = 1'b0;
  wire [7:0] rd_req_ring;
  wire [4:0] rd_req_count;
  logic rd_data_valid = 1'b0;
  logic [127:0] rd_data = '0;
  logic rd_data_last = 1'b0;
  logic rd_done_valid = 1'b0;
  logic [4:0] rd_done_count = '0;
  logic rd_done_error = 1'b0;

  cpg_loop_assist #(
      .NUM_CH(NUM_CH)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .active        (active),
      .assist_en     (assist_en),
      .flush_valid   (flush_valid),
      .flush_channel (flush_channel),
      .lookup_valid  (lookup_valid),
      .lookup_channel(lookup_channel),
      .lookup_symbol (lookup_symbol),
      .lookup_done   (lookup_done),
      .lookup_found  (lookup_found),
      .lookup_bit    (lookup_bit),
      .seen_valid    (seen_valid),
      .seen_channel  (seen_channel),
      .fetch_error   (fetch_error),
      .rd_req_valid  (rd_req_valid),
      .rd_req_ready  (rd_req_ready),
      .rd_req_ring   (rd_req_ring),
      .rd_req_count  (rd_req_count),
      .rd_data_valid (rd_data_valid),
      .rd_data       (rd_data),
      .rd_data_last  (rd_data_last),
      .rd_done_valid (rd_done_valid),
      .rd_done_count (rd_done_count),
      .rd_done_error (rd_done_error)
  );

  task automatic fail(input string message);
    errors++;
    $display("ERROR: %0t: %s", $time, message);
    if (errors > 20) begin
      $display("RESULT: FAIL");
      $fatal(1, "too many errors");
    end
  endtask

  // Stream word of a channel, by its position since the channel's last flush
  int epoch[NUM_CH];

  function automatic logic [127:0] stream_word(int c, int e, int position);
    logic [127:0] value;
    value = {32'(c * 7919 + e * 104729), 32'(position), 32'(position * 40503), 32'(e)};
    return value ^ {4{32'(c + e * 31 + position * 17) * 32'h9e3779b9}};
  endfunction

  // Buffer model: the stream position of the oldest held word and how many are held
  int model_index[NUM_CH];
  int model_count[NUM_CH];

  // Lookups waiting to be served and answers waiting to come out
  typedef struct {
    bit valid;
    int channel;
    logic [31:0] symbol;
  } request_t;

  typedef struct {
    bit valid;
    bit found;
    bit value;
    int channel;
    int word;
  } answer_t;

  request_t requests[$];
  answer_t answers[$];

  // Ring reader: one request at a time, data beats, then the done
  int fetch_channel;
  int fetch_words;
  bit fetch_open = 1'b0;
  bit fetch_flushed;
  int fetch_errors = 0;
  int fetch_error_pulses = 0;

  // Statistics
  int lookups = 0;
  int found_count = 0;
  int missed_count = 0;
  int same_in_a_row = 0;
  int switch_in_a_row = 0;
  int fetches = 0;
  int flushes = 0;
  int refill_at_request = 0;
  int flush_at_request = 0;

  // Model step at each rising edge, from the values driven before it. The
  // answers are compared here too, so that no two processes share an edge.
  always @(posedge clk) begin
    request_t served;
    answer_t answer;
    answer_t expected;
    int drop;
    int ahead;
    int word;
    int watch;
    bit flush_now;
    int commit_channel;
    int commit_words;
    if (!rst_n) begin
      requests.delete();
      answers.delete();
      fetch_flushed = 1'b0;
      for (int c = 0; c < NUM_CH; c++) begin
        model_index[c] = 0;
        model_count[c] = 0;
      end
    end else begin
      // the lookup served in this cycle
      requests.push_back('{valid: lookup_valid, channel: int'(lookup_channel),
                         symbol: lookup_symbol});
      served = '{valid: 1'b0, channel: 0, symbol: '0};
      if (requests.size() > SERVE_DELAY) served = requests.pop_front();
      answer = '{
          valid: served.valid,
          found: 1'b0,
          value: 1'b0,
          channel: served.channel,
          word: int'(served.symbol[31:7])
      };
      drop = 0;
      if (served.valid) begin
        word = int'(served.symbol[31:7]);
        if (word >= model_index[served.channel]) begin
          ahead = word - model_index[served.channel];
          if (ahead < model_count[served.channel]) begin
            answer.found = 1'b1;
            answer.value =
                stream_word(served.channel, epoch[served.channel], word) [served.symbol[6:0]];
            drop = ahead;
          end else begin
            drop = model_count[served.channel];
          end
        end
      end

      // refill completed in this cycle, unless a flush came since its request
      watch = rd_req_valid ? int'(rd_req_ring) - 64 : fetch_open ? fetch_channel : -1;
      flush_now = flush_valid && watch >= 0 && int'(flush_channel) == watch;
      commit_channel = -1;
      commit_words = 0;
      if (rd_done_valid && !rd_done_error && !fetch_flushed) begin
        commit_channel = fetch_channel;
        commit_words   = int'(rd_done_count);
      end
      if (rd_done_valid) fetch_flushed = 1'b0;
      else if (flush_now) fetch_flushed = 1'b1;

      // a flush comes before the lookup and the refill of its channel
      for (int c = 0; c < NUM_CH; c++) begin
        if (flush_valid && int'(flush_channel) == c) begin
          model_index[c] = 0;
          model_count[c] = 0;
          epoch[c]++;
        end else begin
          if (served.valid && served.channel == c) begin
            model_index[c] += drop;
            model_count[c] -= drop;
          end
          if (commit_channel == c) begin
            model_count[c] += commit_words;
          end
        end
      end

      // requests that meet a refill or a flush of their channel
      if (lookup_valid && commit_channel == int'(lookup_channel)) refill_at_request++;
      if (lookup_valid && flush_valid && flush_channel == lookup_channel) flush_at_request++;

      // the answer due in this cycle
      answers.push_back(answer);
      if (answers.size() > ANSWER_DELAY - SERVE_DELAY) begin
        expected = answers.pop_front();
        if (lookup_done !== expected.valid) begin
          fail($sformatf("lookup_done %b, expected %b", lookup_done, expected.valid));
        end else if (expected.valid) begin
          if (lookup_found !== expected.found) begin
            fail($sformatf(
                 "channel %0d word %0d: lookup_found %b, expected %b",
                 expected.channel,
                 expected.word,
                 lookup_found,
                 expected.found
                 ));
          end else if (expected.found && lookup_bit !== expected.value) begin
            fail($sformatf(
                 "channel %0d word %0d: lookup_bit %b, expected %b",
                 expected.channel,
                 expected.word,
                 lookup_bit,
                 expected.value
                 ));
          end
          if (expected.found) found_count++;
          else missed_count++;
        end
      end else if (lookup_done) begin
        fail("lookup_done without a lookup");
      end
      if (fetch_error) fetch_error_pulses++;
    end
  end

  // Ring reader
  initial begin
    int give;
    int gap;
    forever begin
      @(negedge clk);
      rd_done_valid = 1'b0;
      rd_done_error = 1'b0;
      fetch_open = 1'b0;
      if (rst_n && rd_req_valid && ($urandom % 3 == 0)) begin
        fetch_channel = int'(rd_req_ring) - 64;
        fetch_words   = int'(rd_req_count);
        if (fetch_channel < 0 || fetch_channel >= NUM_CH || !(fetch_words inside {1, 2})) begin
          fail($sformatf("request of %0d words from ring %0d", fetch_words, rd_req_ring));
        end
        rd_req_ready = 1'b1;
        fetch_open   = 1'b1;
        fetches++;
        @(negedge clk);
        rd_req_ready = 1'b0;
        give = fetch_words;
        if ($urandom % 8 == 0) give = fetch_words - 1;
        for (int b = 0; b < give; b++) begin
          gap = $urandom % 4;
          repeat (gap) @(negedge clk);
          rd_data_valid = 1'b1;
          rd_data = stream_word(
              fetch_channel,
              epoch[fetch_channel],
              model_index[fetch_channel] + model_count[fetch_channel] + b
          );
          rd_data_last = (b == give - 1);
          @(negedge clk);
          rd_data_valid = 1'b0;
          rd_data_last  = 1'b0;
        end
        repeat ($urandom % 3) @(negedge clk);
        rd_done_valid = 1'b1;
        rd_done_error = ($urandom % 16 == 0);
        rd_done_count = rd_done_error ? 5'd0 : 5'(give);
        if (rd_done_error) fetch_errors++;
      end
    end
  end

  // Lookups, flushes and seen pulses
  int cursor[NUM_CH];
  int previous_channel;
  bit previous_valid;

  initial begin
    int c;
    int step;
    if (!$value$plusargs("cycles=%d", cycles_to_run)) cycles_to_run = 200000;
    if (!$value$plusargs("lookup_percent=%d", lookup_percent)) lookup_percent = 60;
    for (int k = 0; k < NUM_CH; k++) begin
      epoch[k]  = 0;
      cursor[k] = 0;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // seven channels take lookups, five of them with assistance on
    active[5:0] = 6'b111111;
    assist_en[5:0] = 6'b011110;
    assist_en[20] = 1'b1;
    active[20] = 1'b1;

    for (int cycle = 0; cycle < cycles_to_run; cycle++) begin
      @(negedge clk);
      lookup_valid = 1'b0;
      flush_valid  = 1'b0;
      seen_valid   = 1'b0;

      // flushes are rare and restart the channel's stream
      if ($urandom % 400 == 0) begin
        c = ($urandom % 2) ? 20 : int'($urandom % 6);
        flush_valid = 1'b1;
        flush_channel = 6'(c);
        cursor[c] = 0;
        flushes++;
      end

      if ($urandom % 16 == 0) begin
        seen_valid   = 1'b1;
        seen_channel = 6'(($urandom % 2) ? 20 : $urandom % 6);
      end

      if (int'($urandom % 100) < lookup_percent) begin
        // mostly the channel of the last lookup, so that lookups of one channel
        // come back to back, otherwise channel 20 or one of 0 to 5
        if (previous_valid && ($urandom % 2)) c = previous_channel;
        else if ($urandom % 4 == 0) c = 20;
        else c = int'($urandom % 6);
        step = int'($urandom % 48);
        if ($urandom % 50 == 0) step = 128 + int'($urandom % 512);
        if ($urandom % 60 == 0 && cursor[c] > 300) step = -int'($urandom % 300);
        cursor[c] += step;
        lookup_valid   = 1'b1;
        lookup_channel = 6'(c);
        lookup_symbol  = 32'(cursor[c]);
        lookups++;
        if (previous_valid && previous_channel == c) same_in_a_row++;
        if (previous_valid && previous_channel != c) switch_in_a_row++;
        previous_valid   = 1'b1;
        previous_channel = c;
      end else begin
        previous_valid = 1'b0;
      end
    end

    @(negedge clk);
    lookup_valid = 1'b0;
    flush_valid  = 1'b0;
    seen_valid   = 1'b0;
    repeat (20) @(negedge clk);

    $display("%0d lookups (%0d found, %0d missed), %0d back to back on one channel, %0d on two",
             lookups, found_count, missed_count, same_in_a_row, switch_in_a_row);
    $display("%0d fetches, %0d with an error, %0d flushes", fetches, fetch_errors, flushes);
    $display("%0d lookups with a refill and %0d with a flush of their channel in the same cycle",
             refill_at_request, flush_at_request);
    if (found_count + missed_count != lookups) begin
      fail($sformatf("%0d lookups, %0d answers", lookups, found_count + missed_count));
    end
    if (fetch_error_pulses != fetch_errors) begin
      fail($sformatf("%0d fetch errors, %0d fetch_error pulses", fetch_errors, fetch_error_pulses));
    end
    if (found_count < lookups / 20 || missed_count < lookups / 50 || same_in_a_row < lookups / 10 ||
        switch_in_a_row < lookups / 10 || refill_at_request < 10 || flush_at_request < 10) begin
      fail("the lookups did not meet every case");
    end
    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
