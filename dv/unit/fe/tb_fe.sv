// Unit testbench for cpg_fe
`timescale 1ns / 1ps

module tb_fe #(
    parameter L5_EN = 1
);

  localparam real CLK_HALF = 1.389;
  localparam real FE_HALF = 12.219;
  localparam [15:0] BASE = 16'h0200;
  localparam longint CYCLE_LIMIT = 4_000_000;

  // clocks and resets
  logic clk = 1'b0;
  logic fe_clk = 1'b0;
  logic clk_hold = 1'b0;
  logic rst_n = 1'b0;
  logic fe_rst_n = 1'b0;

  always begin
    #(CLK_HALF);
    if (!clk_hold) clk = ~clk;
  end

  always #(FE_HALF) fe_clk = ~fe_clk;

  // DUT ports
  logic l1_valid = 1'b0;
  logic [3:0] l1_i = '0;
  logic [3:0] l1_q = '0;
  logic l5_valid = 1'b0;
  logic [3:0] l5_i = '0;
  logic [3:0] l5_q = '0;
  logic event_in = 1'b0;
  wire pps;

  logic reg_req_valid = 1'b0;
  logic reg_req_write = 1'b0;
  logic [15:0] reg_req_addr = '0;
  logic [31:0] reg_req_wdata = '0;
  wire reg_rsp_valid;
  wire [31:0] reg_rsp_rdata;
  wire reg_rsp_error;
  wire [`CPG_IRQ_REG_W-1:0] irq_event;

  wire l1_stream_valid;
  wire [63:0] l1_stream_index;
  wire [5:0] l1_stream_i;
  wire [5:0] l1_stream_q;
  wire l1_stream_ok;
  wire l5_stream_valid;
  wire [63:0] l5_stream_index;
  wire [4:0] l5_stream_i;
  wire [4:0] l5_stream_q;
  wire l5_stream_ok;
  wire count_valid;
  wire [63:0] count;
  wire fe_restart;
  wire l1_summary_valid;
  wire [3:0] l1_summary;
  wire l5_summary_valid;
  wire [3:0] l5_summary;

  logic pps_req_valid = 1'b0;
  wire pps_req_ready;
  logic [63:0] pps_req_count = '0;
  logic [31:0] pps_req_width = '0;
  wire pps_done_valid;
  wire pps_done_late;
  wire event_valid;
  wire [63:0] event_count;

  cpg_fe #(
      .L5_EN(L5_EN)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .fe_clk         (fe_clk),
      .fe_rst_n       (fe_rst_n),
      .l1_valid       (l1_valid),
      .l1_i           (l1_i),
      .l1_q           (l1_q),
      .l5_valid       (l5_valid),
      .l5_i           (l5_i),
      .l5_q           (l5_q),
      .pps            (pps),
      .event_in       (event_in),
      .reg_req_valid  (reg_req_valid),
      .reg_req_write  (reg_req_write),
      .reg_req_addr   (reg_req_addr),
      .reg_req_wdata  (reg_req_wdata),
      .reg_rsp_valid  (reg_rsp_valid),
      .reg_rsp_rdata  (reg_rsp_rdata),
      .reg_rsp_error  (reg_rsp_error),
      .irq_event      (irq_event),
      .l1_stream_valid(l1_stream_valid),
      .l1_stream_index(l1_stream_index),
      .l1_stream_i    (l1_stream_i),
      .l1_stream_q    (l1_stream_q),
      .l1_stream_ok   (l1_stream_ok),
      .l5_stream_valid(l5_stream_valid),
      .l5_stream_index(l5_stream_index),
      .l5_stream_i    (l5_stream_i),
      .l5_stream_q    (l5_stream_q),
      .l5_stream_ok   (l5_stream_ok),
      .count_valid    (count_valid),
      .count          (count),
      .fe_restart     (fe_restart),
      .l1_summary_valid(l1_summary_valid),
      .l1_summary     (l1_summary),
      .l5_summary_valid(l5_summary_valid),
      .l5_summary     (l5_summary),
      .pps_req_valid  (pps_req_valid),
      .pps_req_ready  (pps_req_ready),
      .pps_req_count  (pps_req_count),
      .pps_req_width  (pps_req_width),
      .pps_done_valid (pps_done_valid),
      .pps_done_late  (pps_done_late),
      .event_valid    (event_valid),
      .event_count    (event_count)
  );

  // -------------------------------------------------------------------------
  // Errors and watchdog
  // -------------------------------------------------------------------------
  int errors = 0;
  longint core_cycles = 0;
  logic [31:0] dropped_base = 0;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  always @(posedge clk) begin
    core_cycles <= core_cycles + 1;
    if (core_cycles > CYCLE_LIMIT) begin
      $display("RESULT: FAIL");
      $fatal(1, "watchdog: %0d core cycles", core_cycles);
    end
  end

  // -------------------------------------------------------------------------
  // Band port driver. Each fe_clk edge has an index, and hist[k] holds what
  // the DUT samples at edge k. edge0 is the edge of count 0.
  // -------------------------------------------------------------------------
  typedef struct packed {
    logic       l1_valid;
    logic [3:0] l1_i;
    logic [3:0] l1_q;
    logic       l5_valid;
    logic [3:0] l5_i;
    logic [3:0] l5_q;
  } sample_t;

  longint fe_edge = 0;
  sample_t hist[longint];
  longint edge0 = -1;
  longint edge0_next = -1;
  int drop_pct = 0;
  int l1_missing_driven = 0;
  int l5_missing_driven = 0;
  bit capture_started = 1'b0;

  // Each fe reset release starts an epoch; epoch_edge0 is its edge of count 0
  int fe_epoch = 0;
  longint epoch_edge0[int];

  always @(posedge fe_clk) begin
    sample_t s;
    s.l1_valid = ($urandom_range(99) >= drop_pct);
    s.l1_i = 4'($urandom);
    s.l1_q = 4'($urandom);
    s.l5_valid = ($urandom_range(99) >= drop_pct);
    s.l5_i = 4'($urandom);
    s.l5_q = 4'($urandom);
    hist[fe_edge+1] = s;
    l1_valid <= s.l1_valid;
    l1_i <= s.l1_i;
    l1_q <= s.l1_q;
    l5_valid <= s.l5_valid;
    l5_i <= s.l5_i;
    l5_q <= s.l5_q;
    if (edge0 >= 0 && fe_edge + 1 >= edge0 && fe_rst_n) begin
      if (!s.l1_valid) l1_missing_driven++;
      if (!s.l5_valid) l5_missing_driven++;
    end
    fe_edge <= fe_edge + 1;
  end

  function automatic logic signed [4:0] level(input logic [3:0] code);
    return $signed({code, 1'b1});
  endfunction

  // -------------------------------------------------------------------------
  // Stream scoreboard
  // -------------------------------------------------------------------------
  bit sb_known = 1'b0;
  longint sb_expected = 0;
  longint samples_seen = 0;
  longint l1_seen = 0;
  longint l5_fills = 0;
  longint l1_pairs_lost = 0;
  int restarts_seen = 0;
  longint last_count_seen = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      sb_known <= 1'b0;
    end else begin
      if (count_valid) begin
        longint c;
        sample_t s;
        c = count;
        if (fe_restart) begin
          restarts_seen++;
          if (edge0_next < 0) fail("restart without an fe reset");
          edge0 = edge0_next;
          edge0_next = -1;
        end else if (sb_known && c != sb_expected) begin
          fail($sformatf("count %0d, expected %0d", c, sb_expected));
        end
        sb_known <= 1'b1;
        sb_expected = c + 1;
        last_count_seen = c;
        samples_seen++;
        if (!hist.exists(edge0 + c)) begin
          fail($sformatf("count %0d has no driven sample", c));
        end else if (L5_EN != 0) begin
          s = hist[edge0+c];
          if (!l5_stream_valid || l5_stream_index != c) begin
            fail($sformatf("L5 sample missing for count %0d", c));
          end else if (l5_stream_ok) begin
            if (!s.l5_valid) fail($sformatf("L5 count %0d ok but driven missing", c));
            if ($signed(l5_stream_i) != level(s.l5_i) || $signed(l5_stream_q) != level(s.l5_q))
              fail($sformatf("L5 count %0d level %0d/%0d, driven code %0d/%0d", c,
                             $signed(l5_stream_i), $signed(l5_stream_q), $signed(s.l5_i),
                             $signed(s.l5_q)));
          end else begin
            if (l5_stream_i != 0 || l5_stream_q != 0) fail("L5 missing sample with a level");
            if (s.l5_valid) l5_fills++;
          end
        end
      end else if (l5_stream_valid) begin
        fail("L5 sample without count_valid");
      end

      if (l1_stream_valid) begin
        longint m;
        sample_t even_half;
        sample_t odd_half;
        m = l1_stream_index;
        l1_seen++;
        if (!hist.exists(edge0 + 2 * m + 1)) begin
          fail($sformatf("L1 index %0d has no driven sample", m));
        end else begin
          odd_half  = hist[edge0+2*m+1];
          even_half = hist.exists(edge0 + 2 * m) ? hist[edge0+2*m] : '0;
          if (l1_stream_ok) begin
            if (!even_half.l1_valid || !odd_half.l1_valid)
              fail($sformatf("L1 index %0d ok but a half was driven missing", m));
            if ($signed(l1_stream_i) != level(even_half.l1_i) + level(odd_half.l1_i) ||
                $signed(l1_stream_q) != level(even_half.l1_q) + level(odd_half.l1_q))
              fail($sformatf("L1 index %0d sum %0d/%0d wrong", m, $signed(l1_stream_i),
                             $signed(l1_stream_q)));
          end else begin
            if (l1_stream_i != 0 || l1_stream_q != 0) fail("L1 missing sample with a level");
            if (even_half.l1_valid && odd_half.l1_valid) l1_pairs_lost++;
          end
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Register access
  // -------------------------------------------------------------------------
  int last_wait_cycles = 0;

  task automatic reg_access(input bit write, input [7:0] offset, input [31:0] wdata,
                            output [31:0] rdata, output bit error);
    reg_access_at(write, BASE + {8'd0, offset}, wdata, rdata, error);
  endtask

  task automatic reg_access_at(input bit write, input [15:0] addr, input [31:0] wdata,
                               output [31:0] rdata, output bit error);
    int wait_cycles;
    reg_req_valid <= 1'b1;
    reg_req_write <= write;
    reg_req_addr  <= addr;
    reg_req_wdata <= wdata;
    @(posedge clk);
    reg_req_valid <= 1'b0;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > 64) begin
        fail("register response missing");
        break;
      end
    end while (!reg_rsp_valid);
    last_wait_cycles = wait_cycles;
    rdata = reg_rsp_rdata;
    error = reg_rsp_error;
  endtask

  task automatic reg_read(input [7:0] offset, output [31:0] rdata);
    bit error;
    @(posedge clk);
    reg_access(1'b0, offset, 32'd0, rdata, error);
    if (error) fail($sformatf("read of 0x%02h answered with an error", offset));
  endtask

  task automatic reg_write(input [7:0] offset, input [31:0] wdata);
    bit error;
    logic [31:0] rdata;
    @(posedge clk);
    reg_access(1'b1, offset, wdata, rdata, error);
    if (error) fail($sformatf("write of 0x%02h answered with an error", offset));
  endtask

  task automatic expect_error(input bit write, input [7:0] offset);
    bit error;
    logic [31:0] rdata;
    @(posedge clk);
    reg_access(write, offset, 32'h1, rdata, error);
    if (!error) fail($sformatf("access to 0x%02h (write %0d) not refused", offset, write));
  endtask

  // -------------------------------------------------------------------------
  // Resets
  // -------------------------------------------------------------------------
  // Release fe_rst_n; count 0 is the sample of edge 3 after the release edge
  task automatic fe_release();
    @(posedge fe_clk);
    fe_rst_n <= 1'b1;
    edge0_next = fe_edge + 1 + 3;
    fe_epoch++;
    epoch_edge0[fe_epoch] = edge0_next;
  endtask

  task automatic fe_reset_pulse(input int cycles);
    @(posedge fe_clk);
    fe_rst_n <= 1'b0;
    repeat (cycles) @(posedge fe_clk);
    fe_release();
  endtask

  // Core reset with a register read in the first cycle after the release
  task automatic core_reset_pulse(input int cycles);
    logic [31:0] rdata;
    bit error;
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    reg_access(1'b0, 8'h00, 32'd0, rdata, error);
    if (error || rdata != 0) fail("FE_CTRL after a core reset");
  endtask

  // -------------------------------------------------------------------------
  // Checks on the registers at the end of a run
  // -------------------------------------------------------------------------
  task automatic settle_and_check_counters(input bit exact_drops);
    logic [31:0] gap, dropped, missing_l1, missing_l5, count_lo, count_hi, status;
    int saved_drop_pct;
    saved_drop_pct = drop_pct;
    drop_pct = 0;
    repeat (40) @(posedge fe_clk);
    reg_read(8'h10, gap);
    reg_read(8'h14, dropped);
    reg_read(8'h08, missing_l1);
    reg_read(8'h0c, missing_l5);
    reg_read(8'h04, status);
    reg_read(8'h18, count_lo);
    reg_read(8'h1c, count_hi);
    $display("gap %0d dropped %0d missing %0d/%0d, L5 fills %0d, L1 pairs lost %0d", gap, dropped,
             missing_l1, missing_l5, l5_fills, l1_pairs_lost);
    if (status[0] !== 1'b1 || status[2] !== 1'b1) fail($sformatf("FE_STATUS %h", status));
    if ({count_hi, count_lo} > last_count_seen || {count_hi, count_lo} + 64 < last_count_seen)
      fail($sformatf("FE_COUNT %0d, stream at %0d", {count_hi, count_lo}, last_count_seen));
    if (exact_drops) begin
      if (gap != dropped - dropped_base) fail($sformatf("FE_GAP and FE_DROPPED differ, %0d at start", dropped_base));
      if (L5_EN != 0 && longint'(gap) != l5_fills) fail("FE_GAP differs from the L5 fills");
      if (missing_l1 != l1_missing_driven) fail($sformatf("FE_MISSING_L1, driven %0d", l1_missing_driven));
      if (missing_l5 != (L5_EN != 0 ? l5_missing_driven : 0))
        fail($sformatf("FE_MISSING_L5, driven %0d", l5_missing_driven));
    end
    drop_pct = saved_drop_pct;
  endtask

  // -------------------------------------------------------------------------
  // Tests
  // -------------------------------------------------------------------------
  task automatic start_capture();
    logic [31:0] status_before;
    // enable while the fe side is held, so count 0 is at a known edge
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    reg_write(8'h00, 32'h1);
    repeat (3) @(posedge fe_clk);
    // no entry has reached the core since its reset
    reg_read(8'h04, status_before);
    if (status_before[2] !== 1'b0) fail($sformatf("COUNT_KNOWN before any sample, FE_STATUS %h", status_before));
    fe_release();
    edge0 = edge0_next;
    edge0_next = -1;
    l1_missing_driven = 0;
    l5_missing_driven = 0;
    // entries dropped while the crossing leaves reset are not gaps
    while (samples_seen == 0) @(posedge clk);
    reg_read(8'h14, dropped_base);
  endtask

  task automatic hold_core_clock(input int ns);
    @(negedge clk);
    clk_hold = 1'b1;
    #(ns);
    clk_hold = 1'b0;
  endtask

  task automatic test_traffic();
    bit error;
    logic [31:0] rdata;
    start_capture();
    drop_pct = 5;
    repeat (2000) @(posedge fe_clk);
    // the missing-sample counters do not move while the clock is held
    drop_pct = 0;
    repeat (8) @(posedge fe_clk);
    for (int i = 0; i < 6; i++) begin
      hold_core_clock(1000 + $urandom_range(3000));
      repeat (500 + $urandom_range(500)) @(posedge fe_clk);
    end
    drop_pct = 5;
    repeat (1500) @(posedge fe_clk);
    settle_and_check_counters(1'b1);
    if (l5_fills == 0 && L5_EN != 0) fail("the FIFO never overflowed");
    // register map rules
    expect_error(1'b1, 8'h04);
    expect_error(1'b1, 8'h18);
    expect_error(1'b0, 8'h30);
    expect_error(1'b0, 8'h40);
    expect_error(1'b0, 8'h80);
    expect_error(1'b1, 8'hfc);
  endtask

  task automatic test_fe_reset();
    start_capture();
    drop_pct = 3;
    repeat (800) @(posedge fe_clk);
    for (int i = 0; i < 4; i++) begin
      fe_reset_pulse(1 + $urandom_range(12));
      repeat (300 + $urandom_range(500)) @(posedge fe_clk);
      if (restarts_seen != i + 1) fail($sformatf("%0d restarts seen after %0d fe resets", restarts_seen, i + 1));
    end
  endtask

  task automatic test_core_reset();
    longint count_before;
    start_capture();
    drop_pct = 3;
    repeat (800) @(posedge fe_clk);
    for (int i = 0; i < 4; i++) begin
      count_before = samples_seen;
      core_reset_pulse(2 + $urandom_range(i == 0 ? 4 : 400));
      repeat (300 + $urandom_range(500)) @(posedge fe_clk);
      if (samples_seen <= count_before) fail("no samples after a core reset");
    end
    if (restarts_seen != 0) fail("restart after a core reset alone");
    // both resets together, the core released first
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge fe_clk);
    fe_rst_n <= 1'b0;
    repeat (4) @(posedge fe_clk);
    @(posedge clk);
    rst_n <= 1'b1;
    reg_write(8'h00, 32'h1);
    repeat (3) @(posedge fe_clk);
    fe_release();
    edge0 = edge0_next;
    edge0_next = -1;
    repeat (400) @(posedge fe_clk);
    if (restarts_seen != 0) fail("restart pulse right after a core reset");
  endtask

  // PPS: the pin rises on the edge that captures the target sample
  longint pps_rise_edge = -1;
  int pps_high_cycles = 0;
  int pps_rises = 0;
  logic pps_last = 1'b0;
  int dones = 0;
  bit last_late = 1'b0;

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      pps_high_cycles = 0;
    end else if (pps && !pps_last) begin
      pps_rise_edge = fe_edge - 1;
      pps_rises++;
      pps_high_cycles = 1;
    end else if (pps) begin
      pps_high_cycles++;
    end
    pps_last <= pps;
  end

  always @(posedge clk) begin
    if (rst_n && pps_done_valid) begin
      dones++;
      last_late = pps_done_late;
    end
  end

  task automatic pps_request(input longint target, input int width);
    @(posedge clk);
    pps_req_valid <= 1'b1;
    pps_req_count <= target;
    pps_req_width <= width;
    do @(posedge clk); while (!pps_req_ready);
    pps_req_valid <= 1'b0;
  endtask

  task automatic test_pps();
    longint target;
    int rises, done_before;
    start_capture();
    repeat (100) @(posedge fe_clk);
    // on time
    for (int i = 0; i < 3; i++) begin
      target = last_count_seen + 200 + longint'($urandom_range(100));
      done_before = dones;
      pps_request(target, 5 + i);
      while (last_count_seen < target + 20) @(posedge clk);
      if (pps_rise_edge != edge0 + target) fail($sformatf("PPS rose at edge %0d, target edge %0d", pps_rise_edge, edge0 + target));
      if (pps_high_cycles != 5 + i) fail($sformatf("PPS width %0d", pps_high_cycles));
      if (dones != done_before + 1 || last_late) fail("PPS done missing or late");
    end
    // late
    target = last_count_seen - 10;
    done_before = dones;
    rises = pps_rises;
    pps_request(target, 3);
    repeat (20) @(posedge fe_clk);
    if (pps_rises != rises + 1 || dones != done_before + 1 || !last_late) fail("late PPS not flagged");
    // a core reset clears the target
    target = last_count_seen + 400;
    rises = pps_rises;
    pps_request(target, 3);
    repeat (20) @(posedge fe_clk);
    core_reset_pulse(3);
    reg_write(8'h00, 32'h1);
    while (last_count_seen < target + 50) @(posedge clk);
    if (pps_rises != rises) fail("PPS fired after a core reset");
    // an fe reset clears it as well
    target = last_count_seen + 400;
    pps_request(target, 3);
    repeat (20) @(posedge fe_clk);
    fe_reset_pulse(2);
    repeat (20) @(posedge fe_clk);
    while (last_count_seen < target + 50) @(posedge clk);
    if (pps_rises != rises) fail("PPS fired after an fe reset");
  endtask

  // Events: the tag is the count of the sample captured with the first high
  longint events_seen[$];

  always @(posedge clk) begin
    if (rst_n && event_valid) events_seen.push_back(event_count);
  end

  task automatic test_event();
    longint expected[$];
    start_capture();
    repeat (50) @(posedge fe_clk);
    for (int i = 0; i < 6; i++) begin
      @(posedge fe_clk);
      event_in <= 1'b1;
      expected.push_back(fe_edge + 1 - edge0);
      repeat (2 + $urandom_range(6)) @(posedge fe_clk);
      event_in <= 1'b0;
      repeat (3 + $urandom_range(20)) @(posedge fe_clk);
    end
    repeat (20) @(posedge fe_clk);
    if (events_seen.size() != expected.size()) fail($sformatf("%0d events, expected %0d", events_seen.size(), expected.size()));
    foreach (expected[k]) begin
      if (k < events_seen.size() && events_seen[k] != expected[k])
        fail($sformatf("event %0d tagged %0d, expected %0d", k, events_seen[k], expected[k]));
    end
  endtask

  `include "tb_fe_stats.svh"
  `include "tb_fe_mit.svh"

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "traffic";
    $display("tb_fe L5_EN=%0d test %s", L5_EN, test);
    case (test)
      "traffic": test_traffic();
      "fe_reset": test_fe_reset();
      "core_reset": test_core_reset();
      "pps": test_pps();
      "event": test_event();
      "stats_windows": test_stats_windows();
      "stats_hold": test_stats_hold();
      "stats_resets": test_stats_resets();
      "stats_ctrl_edges": test_stats_ctrl_edges();
      "stats_restart_ready": test_stats_restart_ready();
      "stats_release_edges": test_stats_release_edges();
      "stats_held_read": test_stats_held_read();
      "mit_off": test_mit_off();
      default: fail($sformatf("unknown test %s", test));
    endcase
    repeat (20) @(posedge fe_clk);
    $display("%0d counts, %0d L1 samples, %0d restarts", samples_seen, l1_seen, restarts_seen);
    if (samples_seen == 0) fail("no samples seen");
    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule

module tb_fe_l1;
  tb_fe #(.L5_EN(0)) u_tb ();
endmodule
