// Handover engine testbench with stubs of the result table, pred and the target table
`include "cpg_defs.vh"

module tb_handover #(
    parameter L5_EN = 0
) ();

  localparam SW = `CPG_NCO_STATE_W;
  localparam [3:0] REASON_NONE = 4'd0;
  localparam [3:0] REASON_SEG_LATE = 4'd9;
  localparam [3:0] REASON_TIME_BREAK = 4'd5;
  localparam [3:0] REASON_NOT_HELD = 4'd6;
  localparam [3:0] REASON_BAD_BAND = 4'd7;
  localparam [3:0] REASON_BAD_CHANNEL = 4'd8;
  localparam integer MAX_SEGMENTS = 8192;
  localparam integer MAX_EXPECTED = 64;

  reg clk;
  reg rst_n;
  reg time_break;
  integer cycles;
  integer max_cycles;
  integer errors;
  integer checks;

  // ---------------------------------------------------------------------
  // Case
  // ---------------------------------------------------------------------
  reg [`CPG_CH_W-1:0] case_channel;
  reg case_band;
  reg [15:0] case_result;
  reg [3:0] case_reason;
  reg [63:0] case_index;
  reg [`CPG_SEED_W-1:0] case_seed;
  reg [`CPG_TCFG_W-1:0] case_tcfg;
  integer case_segments;
  reg [`CPG_SEG_W-1:0] ring[MAX_SEGMENTS];
  reg [31:0] case_first;
  integer case_expected;
  reg [SW-1:0] expected[MAX_EXPECTED];

  task automatic fail(input string message);
    errors = errors + 1;
    $error("%s", message);
  endtask

  task automatic check(input bit condition, input string message);
    checks = checks + 1;
    if (!condition) fail(message);
  endtask

  task automatic load_case(input string name);
    string root;
    string path;
    integer file;
    integer count;
    integer index;
    reg [31:0] channel_word;
    reg [31:0] band_word;
    reg [31:0] result_word;
    reg [31:0] reason_word;
    if (!$value$plusargs("root=%s", root)) root = ".";
    path = {name, ".case"};
    if ($system({"python3 ", root, "/dv/unit/handover/handover_case.py ", name, " ", path}) != 0)
      begin
      $display("RESULT: FAIL");
      $fatal(1, "case script failed for %s", name);
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("RESULT: FAIL");
      $fatal(1, "cannot open %s", path);
    end
    count = $fscanf(file, "%h %h %h %h %h\n", channel_word, band_word, result_word, case_index,
                    reason_word);
    case_reason = reason_word[3:0];
    case_channel = channel_word[`CPG_CH_W-1:0];
    case_band = band_word[0];
    case_result = result_word[15:0];
    count = $fscanf(file, "%h\n", case_seed);
    count = $fscanf(file, "%h\n", case_tcfg);
    count = $fscanf(file, "%h\n", case_segments);
    if (case_segments > MAX_SEGMENTS) begin
      $display("RESULT: FAIL");
      $fatal(1, "%0d segments, more than the testbench holds", case_segments);
    end
    for (index = 0; index < case_segments; index = index + 1) begin
      count = $fscanf(file, "%h\n", ring[index]);
    end
    count = $fscanf(file, "%h %h\n", case_first, case_expected);
    for (index = 0; index < case_expected; index = index + 1) begin
      count = $fscanf(file, "%h\n", expected[index]);
    end
    if (count != 1) begin
      $display("RESULT: FAIL");
      $fatal(1, "case file %s is short", path);
    end
    $fclose(file);
    $display("case %s: channel %0d, band %0d, %0d segments, first candidate block %0d", name,
             case_channel, case_band, case_segments, case_first);
  endtask

  // ---------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------
  reg ff_req_valid;
  wire ff_req_ready;
  reg [`CPG_CH_W-1:0] ff_req_channel;
  reg [15:0] ff_req_result;
  reg [2:0] ff_req_peak;
  wire ff_done_valid;
  wire [`CPG_CH_W-1:0] ff_done_channel;
  wire ff_done_ok;
  wire [3:0] ff_done_reason;
  wire [`CPG_BLOCK_W-1:0] ff_done_block;
  wire [SW-1:0] ff_done_state;
  wire [31:0] ff_done_cycles;

  reg l1_stream_valid;
  reg [63:0] l1_stream_index;
  reg l5_stream_valid;
  reg [63:0] l5_stream_index;

  wire ho_req_valid;
  reg ho_req_ready;
  wire [15:0] ho_req_result;
  wire [2:0] ho_req_peak;
  reg ho_rsp_valid;
  reg ho_rsp_ok;
  reg [`CPG_SEED_W-1:0] ho_rsp_seed;

  wire tcfg_req_valid;
  reg tcfg_req_ready;
  wire [`CPG_TARGET_W-1:0] tcfg_req_target;
  reg tcfg_rsp_valid;
  reg [`CPG_TCFG_W-1:0] tcfg_rsp_data;

  wire seg_req_valid;
  reg seg_req_ready;
  wire [`CPG_TARGET_W-1:0] seg_req_target;
  reg seg_rsp_valid;
  reg seg_rsp_present;
  reg [`CPG_SEG_W-1:0] seg_rsp_data;
  wire seg_pop_valid;
  wire [`CPG_TARGET_W-1:0] seg_pop_target;

  cpg_chan_ff #(
      .L5_EN(L5_EN)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .time_break     (time_break),
      .ff_req_valid   (ff_req_valid),
      .ff_req_ready   (ff_req_ready),
      .ff_req_channel (ff_req_channel),
      .ff_req_result  (ff_req_result),
      .ff_req_peak    (ff_req_peak),
      .ff_done_valid  (ff_done_valid),
      .ff_done_channel(ff_done_channel),
      .ff_done_ok     (ff_done_ok),
      .ff_done_reason (ff_done_reason),
      .ff_done_block  (ff_done_block),
      .ff_done_state  (ff_done_state),
      .ff_done_cycles (ff_done_cycles),
      .l1_stream_valid(l1_stream_valid),
      .l1_stream_index(l1_stream_index),
      .l5_stream_valid(l5_stream_valid),
      .l5_stream_index(l5_stream_index),
      .ho_req_valid   (ho_req_valid),
      .ho_req_ready   (ho_req_ready),
      .ho_req_result  (ho_req_result),
      .ho_req_peak    (ho_req_peak),
      .ho_rsp_valid   (ho_rsp_valid),
      .ho_rsp_ok      (ho_rsp_ok),
      .ho_rsp_seed    (ho_rsp_seed),
      .tcfg_req_valid (tcfg_req_valid),
      .tcfg_req_ready (tcfg_req_ready),
      .tcfg_req_target(tcfg_req_target),
      .tcfg_rsp_valid (tcfg_rsp_valid),
      .tcfg_rsp_data  (tcfg_rsp_data),
      .seg_req_valid  (seg_req_valid),
      .seg_req_ready  (seg_req_ready),
      .seg_req_target (seg_req_target),
      .seg_rsp_valid  (seg_rsp_valid),
      .seg_rsp_present(seg_rsp_present),
      .seg_rsp_data   (seg_rsp_data),
      .seg_pop_valid  (seg_pop_valid),
      .seg_pop_target (seg_pop_target)
  );

  // ---------------------------------------------------------------------
  // Clock, watchdog, streams
  // ---------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1.389 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > max_cycles) begin
      $display("RESULT: FAIL");
      $fatal(1, "watchdog after %0d cycles", cycles);
    end
  end

  // One L1 tracking sample in 17.6 core cycles, one L5 sample in 8.8
  integer l1_phase;
  integer l5_phase;

  always @(posedge clk) begin
    if (!rst_n) begin
      l1_phase <= 0;
      l5_phase <= 0;
      l1_stream_valid <= 1'b0;
      l5_stream_valid <= 1'b0;
    end else begin
      l1_phase <= (l1_phase == 17) ? 0 : l1_phase + 1;
      l5_phase <= (l5_phase == 8) ? 0 : l5_phase + 1;
      l1_stream_valid <= l1_phase == 17;
      l5_stream_valid <= l5_phase == 8;
      if (l1_phase == 17) l1_stream_index <= l1_stream_index + 64'd1;
      if (l5_phase == 8) l5_stream_index <= l5_stream_index + 64'd1;
    end
  end

  wire [31:0] current_block = case_band ? l5_stream_index[41:10] : l1_stream_index[41:10];

  // ---------------------------------------------------------------------
  // Result table stub: one record held, answered ten cycles after the request
  // ---------------------------------------------------------------------
  reg table_holds;
  integer ho_wait;
  reg [15:0] ho_asked;

  always @(posedge clk) begin
    if (!rst_n) begin
      ho_req_ready <= 1'b0;
      ho_rsp_valid <= 1'b0;
      ho_wait <= 0;
    end else begin
      ho_req_ready <= ho_wait == 0 && ($urandom % 3 != 0);
      ho_rsp_valid <= 1'b0;
      if (ho_req_valid && ho_req_ready) begin
        ho_wait  <= 10;
        ho_asked <= ho_req_result;
        if (ho_req_peak != 3'd2) fail("handover asked for the wrong peak");
      end else if (ho_wait > 1) begin
        ho_wait <= ho_wait - 1;
      end else if (ho_wait == 1) begin
        ho_wait <= 0;
        ho_rsp_valid <= 1'b1;
        ho_rsp_ok <= table_holds && ho_asked == case_result;
        ho_rsp_seed <= (table_holds && ho_asked == case_result) ? case_seed : {`CPG_SEED_W{1'b0}};
      end
    end
  end

  // ---------------------------------------------------------------------
  // Target table stub
  // ---------------------------------------------------------------------
  reg tcfg_flip_band;
  reg [1:0] tcfg_pipe;

  always @(posedge clk) begin
    if (!rst_n) begin
      tcfg_req_ready <= 1'b0;
      tcfg_pipe <= 2'd0;
      tcfg_rsp_valid <= 1'b0;
    end else begin
      tcfg_req_ready <= $urandom % 2 == 0;
      tcfg_pipe <= {tcfg_pipe[0], tcfg_req_valid && tcfg_req_ready};
      tcfg_rsp_valid <= tcfg_pipe[1];
      tcfg_rsp_data <= case_tcfg ^ (tcfg_flip_band ? (`CPG_TCFG_W'(1) << 27) : `CPG_TCFG_W'(0));
      if (tcfg_req_valid && tcfg_req_ready && tcfg_req_target != case_channel)
        fail("configuration lookup of the wrong target");
    end
  end

  // ---------------------------------------------------------------------
  // Prediction stub: a four-entry queue filled by bursts from the ring
  // ---------------------------------------------------------------------
  integer queue[$];
  integer ring_next;
  integer fetch_timer;
  integer fetch_count;
  integer popped;
  integer last_popped;
  reg pred_flush;
  reg seg_pipe_valid;
  reg seg_pipe_present;
  reg [`CPG_SEG_W-1:0] seg_pipe_data;

  always @(posedge clk) begin
    if (!rst_n || pred_flush) begin
      queue = {};
      ring_next = 0;
      fetch_timer = 0;
      popped = 0;
      last_popped = -1;
      seg_req_ready <= 1'b0;
      seg_pipe_valid <= 1'b0;
      seg_rsp_valid <= 1'b0;
    end else begin
      if (seg_pop_valid) begin
        if (seg_pop_target != case_channel) fail("pop of the wrong target");
        if (queue.size() == 0) begin
          fail("pop of an empty queue");
        end else begin
          last_popped = queue.pop_front();
          popped = popped + 1;
        end
      end
      if (fetch_timer > 1) begin
        fetch_timer = fetch_timer - 1;
      end else if (fetch_timer == 1) begin
        fetch_timer = 0;
        while (fetch_count > 0 && ring_next < case_segments) begin
          queue.push_back(ring_next);
          ring_next = ring_next + 1;
          fetch_count = fetch_count - 1;
        end
      end else if (queue.size() < 4 && ring_next < case_segments) begin
        fetch_count = 4 - queue.size();
        fetch_timer = 24 + $urandom % 40;
      end
      seg_pipe_valid <= seg_req_valid && seg_req_ready;
      if (seg_req_valid && seg_req_ready) begin
        if (seg_req_target != case_channel) fail("segment lookup of the wrong target");
        seg_pipe_present <= queue.size() != 0;
        seg_pipe_data <= (queue.size() != 0) ? ring[queue[0]] : {`CPG_SEG_W{1'b0}};
      end
      seg_rsp_valid <= seg_pipe_valid;
      seg_rsp_present <= seg_pipe_present;
      seg_rsp_data <= seg_pipe_data;
      seg_req_ready <= $urandom % 4 != 0;
    end
  end

  // ---------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------
  reg done_seen;
  reg done_ok;
  reg [3:0] done_reason;
  reg [31:0] done_block;
  reg [SW-1:0] done_state;
  reg [31:0] done_cycles;
  reg [`CPG_CH_W-1:0] done_channel;
  integer done_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_count <= 0;
    end else if (ff_done_valid) begin
      done_seen <= 1'b1;
      done_ok <= ff_done_ok;
      done_reason <= ff_done_reason;
      done_block <= ff_done_block;
      done_state <= ff_done_state;
      done_cycles <= ff_done_cycles;
      done_channel <= ff_done_channel;
      done_count <= done_count + 1;
    end
  end

  reg [31:0] accept_block;

  // cycles from the engine reaching its last block to the answer
  localparam ANSWER_CYCLES = 16;
  reg [31:0] last_block;
  integer block_cycle;
  integer answer_cycles;

  always @(posedge clk) begin
    last_block <= dut.blk_reg;
    if (dut.blk_reg != last_block) block_cycle <= cycles;
    if (ff_done_valid) answer_cycles <= cycles - block_cycle;
  end

  task automatic request(input [`CPG_CH_W-1:0] channel, input [15:0] result);
    @(negedge clk);
    done_seen = 1'b0;
    ff_req_valid = 1'b1;
    ff_req_channel = channel;
    ff_req_result = result;
    ff_req_peak = 3'd2;
    @(posedge clk);
    while (!ff_req_ready) @(posedge clk);
    accept_block = current_block;
    @(negedge clk);
    ff_req_valid = 1'b0;
    check(!ff_req_ready, "ready high again right after the request");
  endtask

  task automatic wait_done();
    while (!done_seen) @(posedge clk);
    @(negedge clk);
  endtask

  task automatic print_fields(input [SW-1:0] got, input [SW-1:0] want);
    $display("  P      %h %h", got[`CPG_NCO_PHASE], want[`CPG_NCO_PHASE]);
    $display("  F_p    %h %h", got[`CPG_NCO_FREQ_P], want[`CPG_NCO_FREQ_P]);
    $display("  F_o    %h %h", got[`CPG_NCO_FREQ_O], want[`CPG_NCO_FREQ_O]);
    $display("  R_p    %h %h", got[`CPG_NCO_RATE_P], want[`CPG_NCO_RATE_P]);
    $display("  R_o    %h %h", got[`CPG_NCO_RATE_O], want[`CPG_NCO_RATE_O]);
    $display("  J      %h %h", got[`CPG_NCO_JERK], want[`CPG_NCO_JERK]);
    $display("  G_seg  %h %h", got[`CPG_NCO_CODE_SEG], want[`CPG_NCO_CODE_SEG]);
    $display("  period %h %h", got[`CPG_NCO_CODE_PERIOD], want[`CPG_NCO_CODE_PERIOD]);
    $display("  chip   %h %h", got[`CPG_NCO_CODE_CHIP], want[`CPG_NCO_CODE_CHIP]);
    $display("  frac   %h %h", got[`CPG_NCO_CODE_FRAC], want[`CPG_NCO_CODE_FRAC]);
    $display("  sec    %h %h", got[`CPG_NCO_SEC_INDEX], want[`CPG_NCO_SEC_INDEX]);
  endtask

  // switch sample of a ring entry in tracking samples
  function automatic [63:0] switch_sample(input integer index);
    reg [63:0] start;
    start = ring[index][`CPG_SEG_START];
    switch_sample = case_band ? start : start >> 1;
  endfunction

  // One handover of the case, checked against the model's states
  task automatic handover_checked();
    reg [31:0] start_block;
    integer slot;
    integer blocks;
    request(case_channel, case_result);
    wait_done();
    start_block = case_seed[63:32];
    check(done_ok, $sformatf("handover refused with reason %0d", done_reason));
    check(done_reason == case_reason, $sformatf("reason %0d, not %0d", done_reason, case_reason));
    check(done_channel == case_channel, "answer for the wrong channel");
    check(done_block >= accept_block + 2, "armed block less than two ahead at the request");
    check(done_block <= current_block + 2, "armed block later than needed");
    slot = done_block - case_first;
    if (slot < 0 || slot >= case_expected) begin
      fail($sformatf("armed block %0d outside the model's candidates", done_block));
    end else begin
      check(done_state == expected[slot], $sformatf("state at block %0d differs", done_block));
      if (done_state != expected[slot]) print_fields(done_state, expected[slot]);
    end

    // every segment before A was applied and popped, the rest left for the lane
    if (last_popped >= 0)
      check(switch_sample(last_popped) < 64'd1024 * done_block, "popped a segment of block A or later");
    if (queue.size() != 0)
      check(switch_sample(queue[0]) >= 64'd1024 * done_block, "left a segment before block A");
    check(answer_cycles == ANSWER_CYCLES,
          $sformatf("answer %0d cycles after the last block, not %0d", answer_cycles, ANSWER_CYCLES));
    blocks = done_block - start_block;
    $display("handover of %0d blocks in %0d cycles, %0.3f cycles per block, %0d segments popped",
             blocks, done_cycles, (1.0 * done_cycles) / blocks, popped);
    if (case_reason == REASON_NONE)
      check(done_cycles <= 4 * blocks + 200, "slower than four cycles per block");
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------
  task automatic test_run();
    handover_checked();
  endtask

  task automatic test_refused();
    // result no longer held
    table_holds = 1'b0;
    request(case_channel, case_result);
    wait_done();
    check(!done_ok && done_reason == REASON_NOT_HELD, "evicted result not refused as NOT_HELD");
    check(done_state == {SW{1'b0}}, "refusal carries a state");
    table_holds = 1'b1;
    request(case_channel, case_result + 16'd1);
    wait_done();
    check(!done_ok && done_reason == REASON_NOT_HELD, "unknown result not refused as NOT_HELD");

    // channel beyond the build
    request(L5_EN != 0 ? 6'd40 : 6'd30, case_result);
    wait_done();
    check(!done_ok && done_reason == REASON_BAD_CHANNEL, "channel beyond the build not refused");

    // target of the other band
    tcfg_flip_band = 1'b1;
    request(case_channel, case_result);
    wait_done();
    check(!done_ok && done_reason == REASON_BAD_BAND, "band mismatch not refused");
    tcfg_flip_band = 1'b0;
    check(popped == 0, "a refused handover popped segments");

    handover_checked();
  endtask

  task automatic test_time_break();
    integer gap;
    request(case_channel, case_result);
    repeat (3000) @(posedge clk);
    check(!done_seen, "handover ended before the time break");
    @(negedge clk);
    time_break = 1'b1;
    pred_flush = 1'b1;
    @(negedge clk);
    time_break = 1'b0;
    pred_flush = 1'b0;
    wait_done();
    check(!done_ok && done_reason == REASON_TIME_BREAK, "time break did not end the handover");
    gap = 0;
    while (!ff_req_ready && gap < 200) begin
      @(negedge clk);
      gap = gap + 1;
    end
    check(ff_req_ready, "engine not ready after the time break");

    // a request right after a time break, and a full handover after it
    @(negedge clk);
    time_break = 1'b1;
    request(case_channel, case_result);
    time_break = 1'b0;
    wait_done();
    check(!done_ok && done_reason == REASON_TIME_BREAK, "request with a time break not refused");
    handover_checked();
  endtask

  initial begin
    string test_name;
    string case_name;
    errors = 0;
    checks = 0;
    cycles = 0;
    rst_n = 1'b0;
    time_break = 1'b0;
    ff_req_valid = 1'b0;
    ff_req_channel = 0;
    ff_req_result = 0;
    ff_req_peak = 0;
    table_holds = 1'b1;
    tcfg_flip_band = 1'b0;
    pred_flush = 1'b0;
    done_seen = 1'b0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 1000000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "run";
    if (!$value$plusargs("case=%s", case_name)) begin
      $display("RESULT: FAIL");
      $fatal(1, "no +case= given");
    end
    load_case(case_name);
    l1_stream_index = case_band ? 64'd77 << 10 : case_index;
    l5_stream_index = case_band ? case_index : 64'd91 << 10;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    case (test_name)
      "run": test_run();
      "refused": test_refused();
      "time_break": test_time_break();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (20) @(posedge clk);
    check(done_count == 0 || !ff_done_valid, "answer after the test");
    $display("test %s: %0d checks, %0d errors, %0d cycles", test_name, checks, errors, cycles);
    if (errors == 0 && checks > 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL");
    end
    $finish;
  end

endmodule

// L1/L5 build of the same testbench
module tb_handover_l1l5;
  tb_handover #(.L5_EN(1)) u_tb ();
endmodule
