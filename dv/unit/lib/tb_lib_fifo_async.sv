// Testbench for cpg_fifo_async
`timescale 1ns / 1ps

module tb_lib_fifo_async;

  localparam WIDTH = 20;
  localparam DEPTH_LOG2 = 4;
  localparam SEQ_W = 12;

  // Settings
  string              test_name;
  integer             s_period_ps;
  integer             m_period_ps;
  integer             transfers;
  integer             reset_count;
  integer             max_cycles;
  integer             power_on_cycles;
  bit                 swap;
  real                s_half_ns;
  real                m_half_ns;

  // Design ports
  reg                 s_clk;
  reg                 s_rst_n;
  reg                 s_valid;
  wire                s_ready;
  reg     [WIDTH-1:0] s_data;
  reg                 m_clk;
  reg                 m_rst_n;
  wire                m_valid;
  reg                 m_ready;
  wire    [WIDTH-1:0] m_data;
  wire                s_reset_active;
  wire                m_reset_active;

  // Scoreboard
  logic   [WIDTH-1:0] expected                                     [$];
  integer             errors;
  integer             sent;
  integer             received = 0;
  integer             flushes;
  integer             received_at_flush = 0;
  integer             first_cycle_pushes;
  integer             s_cycles;
  integer             m_cycles;
  integer             valid_pct;
  integer             ready_pct;
  reg     [SEQ_W-1:0] seq;
  reg                 s_hold_seen;
  reg                 m_hold_seen;
  reg                 powered_on = 1'b0;
  integer             unknown_outputs = 0;

  wire                both_held = s_reset_active && m_reset_active;

  cpg_fifo_async #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_dut (
      .s_clk         (s_clk),
      .s_rst_n       (s_rst_n),
      .s_valid       (s_valid),
      .s_ready       (s_ready),
      .s_data        (s_data),
      .m_clk         (m_clk),
      .m_rst_n       (m_rst_n),
      .m_valid       (m_valid),
      .m_ready       (m_ready),
      .m_data        (m_data),
      .s_reset_active(s_reset_active),
      .m_reset_active(m_reset_active)
  );

  function automatic bit chance(input integer percent);
    chance = ($urandom_range(1, 100) <= percent);
  endfunction

  function automatic integer max_of(input integer a, input integer b);
    max_of = (a > b) ? a : b;
  endfunction

  task automatic fail(input string message);
    errors = errors + 1;
    $error("%s", message);
  endtask

  // Clocks
  initial begin
    s_clk = 1'b0;
    #(s_half_ns * ($urandom_range(0, 100) / 100.0));
    forever #(s_half_ns) s_clk = ~s_clk;
  end

  initial begin
    m_clk = 1'b0;
    #(m_half_ns * ($urandom_range(0, 100) / 100.0));
    forever #(m_half_ns) m_clk = ~m_clk;
  end

  // Write side driver
  always @(posedge s_clk) begin
    s_cycles <= s_cycles + 1;
    if (s_valid && s_ready) begin
      expected.push_back(s_data);
      sent <= sent + 1;
      if (s_hold_seen) begin
        first_cycle_pushes <= first_cycle_pushes + 1;
      end
    end

    // A transfer must be taken on the first cycle after the hold ends
    if (s_hold_seen && !s_reset_active) begin
      if (!s_ready) begin
        fail("s_ready low on the first cycle after reset");
      end
      if (!s_valid) begin
        fail("testbench did not offer a transfer after reset");
      end
    end
    s_hold_seen <= s_reset_active;

    if (s_reset_active) begin
      s_valid <= 1'b1;
      s_data  <= {seq, 8'($urandom)};
      seq     <= seq + 1'b1;
    end else if (s_valid && !s_ready) begin
      s_valid <= s_valid;
    end else if (sent + (s_valid && s_ready) < transfers && chance(valid_pct)) begin
      s_valid <= 1'b1;
      s_data  <= {seq, 8'($urandom)};
      seq     <= seq + 1'b1;
    end else begin
      s_valid <= 1'b0;
      s_data  <= WIDTH'($urandom);
    end
  end

  // Read side monitor
  always @(posedge m_clk) begin
    m_cycles <= m_cycles + 1;
    if (m_valid && m_ready) begin
      received <= received + 1;
      if (expected.size() == 0) begin
        fail($sformatf("unexpected entry %h", m_data));
      end else begin
        if (m_data !== expected[0]) begin
          fail($sformatf("entry %h, expected %h", m_data, expected[0]));
        end
        void'(expected.pop_front());
      end
    end
    m_hold_seen <= m_reset_active;
    if (m_reset_active || m_hold_seen) begin
      m_ready <= 1'b1;
    end else begin
      m_ready <= chance(ready_pct);
    end
  end

  // The FIFO drops its contents once both sides are held
  always @(posedge both_held) begin
    expected.delete();
    flushes = flushes + 1;
    received_at_flush = received;
    $display("%t flush", $realtime);
  end

  // Watchdog
  always @(posedge s_clk) begin
    if (s_cycles + m_cycles > max_cycles) begin
      $display("RESULT: FAIL");
      $fatal(1, "watchdog: %0d cycles, sent %0d, received %0d", s_cycles + m_cycles, sent,
             received);
    end
  end

  // From X, every output must be known once both power-on resets are over,
  // and m_data whenever m_valid is high
  wire s_unknown = $isunknown({s_ready, s_reset_active});
  wire m_unknown = $isunknown({m_valid, m_reset_active}) || (m_valid && $isunknown(m_data));

  always @(posedge s_clk) begin
    if (powered_on && s_unknown) begin
      unknown_outputs = unknown_outputs + 1;
      fail($sformatf("s_ready %b, s_reset_active %b", s_ready, s_reset_active));
    end
  end

  always @(posedge m_clk) begin
    if (powered_on && m_unknown) begin
      unknown_outputs = unknown_outputs + 1;
      fail($sformatf("m_valid %b, m_reset_active %b, m_data %h", m_valid, m_reset_active, m_data));
    end
  end

  // Longest hold after the later release, in cycles of each side's own clock
  realtime last_release = 0;
  integer  s_hold_max = 0;
  integer  m_hold_max = 0;

  always @(posedge s_rst_n or posedge m_rst_n) last_release = $realtime;

  always @(posedge s_clk) begin
    if (s_hold_seen && !s_reset_active && s_rst_n && m_rst_n) begin
      s_hold_max = max_of(s_hold_max, $rtoi(($realtime - last_release) * 1000.0 / s_period_ps));
    end
  end

  always @(posedge m_clk) begin
    if (m_hold_seen && !m_reset_active && s_rst_n && m_rst_n) begin
      m_hold_max = max_of(m_hold_max, $rtoi(($realtime - last_release) * 1000.0 / m_period_ps));
    end
  end

  task automatic s_reset(input integer cycles);
    @(posedge s_clk);
    $display("%t s reset %0d", $realtime, cycles);
    s_rst_n <= 1'b0;
    repeat (cycles) @(posedge s_clk);
    s_rst_n <= 1'b1;
  endtask

  task automatic m_reset(input integer cycles);
    @(posedge m_clk);
    $display("%t m reset %0d", $realtime, cycles);
    m_rst_n <= 1'b0;
    repeat (cycles) @(posedge m_clk);
    m_rst_n <= 1'b1;
  endtask

  task automatic wait_released;
    while (s_reset_active || m_reset_active || !s_rst_n || !m_rst_n) begin
      @(posedge s_clk);
    end
  endtask

  // Trade the two clock periods between resets, so one run sees both ratios
  task automatic swap_ratio;
    real    half_ns;
    integer period_ps;
    wait_released();
    half_ns = s_half_ns;
    s_half_ns = m_half_ns;
    m_half_ns = half_ns;
    period_ps = s_period_ps;
    s_period_ps = m_period_ps;
    m_period_ps = period_ps;
    $display("%t periods now %0d ps and %0d ps", $realtime, s_period_ps, m_period_ps);
  endtask

  task automatic new_rates;
    valid_pct = $urandom_range(10, 100);
    ready_pct = $urandom_range(10, 100);
  endtask

  // Resets in mid-traffic, one side at a time
  task automatic run_reset_alone;
    integer i;
    for (i = 0; i < reset_count; i = i + 1) begin
      if (swap && i == reset_count / 2) swap_ratio();
      repeat ($urandom_range(50, 400)) @(posedge m_clk);
      new_rates();
      if (i % 2 == 0) begin
        s_reset((i % (reset_count / 2) < 2) ? 1 : $urandom_range(1, 40));
      end else begin
        m_reset((i % (reset_count / 2) < 4) ? 1 : $urandom_range(1, 12));
      end
      wait_released();
    end
  endtask

  // Both resets with random lengths and offsets
  task automatic run_reset_overlap;
    integer i;
    for (i = 0; i < reset_count; i = i + 1) begin
      if (swap && i == reset_count / 2) swap_ratio();
      repeat ($urandom_range(20, 300)) @(posedge m_clk);
      new_rates();
      fork
        begin
          #($urandom_range(0, 4 * m_period_ps) / 1000.0);
          s_reset($urandom_range(1, 40));
        end
        begin
          #($urandom_range(0, 4 * m_period_ps) / 1000.0);
          m_reset($urandom_range(1, 12));
        end
      join
      wait_released();
    end
  endtask

  // Bursts of short write-side resets a few cycles apart, so a new reset
  // request can meet the acknowledge of the one before
  task automatic run_reset_burst;
    integer i;
    integer k;
    for (i = 0; i < reset_count; i = i + 1) begin
      repeat ($urandom_range(20, 200)) @(posedge m_clk);
      new_rates();
      for (k = 0; k < 6; k = k + 1) begin
        s_reset(1);
        repeat ($urandom_range(0, 8)) @(posedge s_clk);
      end
      wait_released();
    end
  endtask

  // One reset on each side, a few cycles apart in either order, sometimes
  // overlapping, sometimes with a second reset of the first side
  task automatic run_reset_pairs;
    integer i;
    bit     s_first;
    for (i = 0; i < reset_count; i = i + 1) begin
      if (swap && i == reset_count / 2) swap_ratio();
      repeat ($urandom_range(20, 200)) @(posedge m_clk);
      new_rates();
      s_first = chance(50);
      fork
        begin
          if (!s_first) repeat ($urandom_range(0, 6)) @(posedge m_clk);
          s_reset($urandom_range(1, 3));
          if (s_first && chance(30)) begin
            repeat ($urandom_range(0, 6)) @(posedge s_clk);
            s_reset(1);
          end
        end
        begin
          if (s_first) repeat ($urandom_range(0, 6)) @(posedge s_clk);
          m_reset($urandom_range(1, 3));
          if (!s_first && chance(30)) begin
            repeat ($urandom_range(0, 6)) @(posedge m_clk);
            m_reset(1);
          end
        end
      join
      wait_released();
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "traffic";
    if (!$value$plusargs("s_period_ps=%d", s_period_ps)) s_period_ps = 2778;
    if (!$value$plusargs("m_period_ps=%d", m_period_ps)) m_period_ps = 24438;
    if (!$value$plusargs("transfers=%d", transfers)) transfers = 3000;
    if (!$value$plusargs("resets=%d", reset_count)) reset_count = 12;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    if (!$value$plusargs("power_on_cycles=%d", power_on_cycles)) power_on_cycles = 4;
    swap = $test$plusargs("swap_ratio");
    s_half_ns = s_period_ps / 2000.0;
    m_half_ns = m_period_ps / 2000.0;

    errors = 0;
    sent = 0;
    received = 0;
    flushes = 0;
    received_at_flush = 0;
    first_cycle_pushes = 0;
    s_cycles = 0;
    m_cycles = 0;
    seq = '0;
    s_hold_seen = 1'b0;
    m_hold_seen = 1'b0;
    s_valid = 1'b0;
    s_data = '0;
    m_ready = 1'b0;
    s_rst_n = 1'b0;
    m_rst_n = 1'b0;
    new_rates();

    // Power-on reset of both sides
    fork
      s_reset(power_on_cycles);
      m_reset(power_on_cycles);
    join
    powered_on = 1'b1;
    wait_released();

    case (test_name)
      "traffic": ;
      "reset_mid_traffic": run_reset_alone();
      "reset_overlap": run_reset_overlap();
      "reset_burst": run_reset_burst();
      "reset_pairs": run_reset_pairs();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    // Traffic must still flow after the last reset
    if (transfers < sent + 200) transfers = sent + 200;

    // Drain
    while (sent < transfers || expected.size() != 0) begin
      @(posedge m_clk);
    end
    repeat (8) @(posedge m_clk);
    if (m_valid) fail("m_valid with nothing sent");
    if (received - received_at_flush < 200) begin
      fail($sformatf("only %0d entries after the last reset", received - received_at_flush));
    end
    if (flushes < reset_count && test_name != "traffic") begin
      fail($sformatf("only %0d flushes for %0d resets", flushes, reset_count));
    end

    $display("%s: sent %0d, received %0d, flushes %0d, first-cycle pushes %0d, unknown outputs %0d",
             test_name, sent, received, flushes, first_cycle_pushes, unknown_outputs);
    $display("longest hold after the later release: %0d write-side cycles, %0d read-side cycles",
             s_hold_max, m_hold_max);
    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL");
    end
    $finish;
  end

endmodule
