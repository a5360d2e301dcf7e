// PPS, event tags and front-end statistics tests, included inside tb_top

localparam [15:0] REG_TIME_CTRL = 16'h0100;
localparam [15:0] REG_TIME_STATUS = 16'h0104;
localparam [15:0] REG_COUNT_LO = 16'h0120;
localparam [15:0] REG_COUNT_HI = 16'h0124;
localparam [15:0] REG_TIME_SEC = 16'h0128;
localparam [15:0] REG_TIME_FRAC = 16'h012C;
localparam [15:0] REG_TIME_SAMPLES = 16'h0130;
localparam [15:0] REG_CHANGE_COUNT_LO = 16'h0140;
localparam [15:0] REG_CHANGE_COUNT_HI = 16'h0144;
localparam [15:0] REG_CHANGE_SEC = 16'h0148;
localparam [15:0] REG_CHANGE_FRAC = 16'h014C;
localparam [15:0] REG_CHANGE_SAMPLES = 16'h0150;
localparam [15:0] REG_CHANGE_RATE = 16'h0154;
localparam [15:0] REG_CHANGE_CMD = 16'h0158;
localparam [15:0] REG_PPS_WIDTH = 16'h0160;
localparam [15:0] REG_PPS_SEC = 16'h0164;
localparam [15:0] REG_PPS_COUNT_LO = 16'h0168;
localparam [15:0] REG_PPS_COUNT_HI = 16'h016C;
localparam [15:0] REG_PPS_FRAC = 16'h0170;
localparam [15:0] REG_PPS_SAMPLES = 16'h0174;
localparam [15:0] REG_PPS_SKIPPED = 16'h0178;
localparam [15:0] REG_PPS_FLAGS = 16'h017C;
localparam [15:0] REG_EVENT_STATUS = 16'h0180;
localparam [15:0] REG_EVENT_COUNT_LO = 16'h0184;
localparam [15:0] REG_EVENT_COUNT_HI = 16'h0188;
localparam [15:0] REG_EVENT_SEC = 16'h018C;
localparam [15:0] REG_EVENT_FRAC = 16'h0190;
localparam [15:0] REG_EVENT_SAMPLES = 16'h0194;
localparam [15:0] REG_EVENT_FLAGS = 16'h0198;
localparam [15:0] REG_EVENT_POP = 16'h019C;
localparam [15:0] REG_FE_STATS_CTRL = 16'h0220;
localparam [15:0] REG_FE_STATS_HELD = 16'h0224;
localparam [15:0] REG_FE_STATS_LOST_L1 = 16'h0228;
localparam [15:0] REG_FE_STATS_LOST_L5 = 16'h022C;

localparam longint NOMINAL_SAMPLES = 40920000;
localparam logic [127:0] SAMPLE_ONE = 128'h1_0000_0000;
localparam logic [127:0] SECOND_T = 128'd40920000 << 32;
localparam integer BANK_WORDS = 43;
localparam integer PPS_WIDTH_TEST = 1000;

localparam [31:0] IRQ_PPS_BIT = 32'h1 << `CPG_IRQ_PPS;
localparam [31:0] IRQ_EVENT_BIT = 32'h1 << `CPG_IRQ_EVENT;
localparam [31:0] IRQ_STATS_BIT = 32'h1 << `CPG_IRQ_FE_STATS;

integer time_log = 0;
integer stats_log = 0;

task automatic log_time(input string line);
  if (time_log != 0) begin
    $fdisplay(time_log, "%s", line);
    $fflush(time_log);
  end
endtask

// ---------------------------------------------------------------------
// Pin and interrupt monitors
// ---------------------------------------------------------------------

// At a falling edge the band port holds the sample the next rising edge
// captures, so a rise seen here was raised by the edge that captured the
// count kept at the previous falling edge.
longint pin_next_capture = -1000;
longint pin_count = -1;
integer pin_high = 0;
integer pin_rises = 0;
longint pin_rise_cycle = 0;
bit     pin_last = 1'b0;

always @(negedge fe_clk) begin
  if (pps && !pin_last) begin
    pin_count = pin_next_capture;
    pin_high  = 1;
    pin_rises++;
    pin_rise_cycle = core_cycles;
  end else if (pps) begin
    pin_high++;
  end else if (pin_last) begin
    log_time($sformatf("pin %0d %0d", pin_count, pin_high));
  end
  pin_last = pps;
  pin_next_capture = u_l1.count;
end

longint irq_rise_cycle = 0;
longint irq_rise_count = 0;
integer irq_rises = 0;
bit     irq_last = 1'b0;

always @(posedge clk) begin
  if (irq === 1'b1 && !irq_last) begin
    irq_rise_cycle = core_cycles;
    irq_rise_count = u_l1.count;
    irq_rises++;
  end
  irq_last = (irq === 1'b1);
end

// Wait until the band port reaches a count, or fail after a bound
task automatic wait_count(input longint count);
  longint deadline;
  deadline = core_cycles + 20 * (count - u_l1.count) + 20000;
  while (u_l1.count < count && core_cycles < deadline) wait_core(16);
  if (u_l1.count < count) fail($sformatf("count %0d never reached", count));
endtask

// ---------------------------------------------------------------------
// Time changes
// ---------------------------------------------------------------------
task automatic time_change(input integer command, input longint count, input longint seconds,
                           input longint samples, input logic [31:0] frac, input integer rate);
  logic [31:0] status;
  u_axil.write(REG_CHANGE_COUNT_LO, count[31:0]);
  u_axil.write(REG_CHANGE_COUNT_HI, count[63:32]);
  u_axil.write(REG_CHANGE_SEC, seconds[31:0]);
  u_axil.write(REG_CHANGE_FRAC, frac);
  u_axil.write(REG_CHANGE_SAMPLES, samples[31:0]);
  u_axil.write(REG_CHANGE_RATE, rate);
  u_axil.write(REG_CHANGE_CMD, command);
  wait_core(8);
  u_axil.read(REG_TIME_STATUS, status);
  if (status[3] || !status[2])
    fail($sformatf(
         "change at count %0d: TIME_STATUS %h, expected pending and not refused", count, status));
  log_time($sformatf(
           "%s %0d %0d %0d %0d %0d",
           command == 1 ? "set" : "steer",
           count,
           seconds[31:0],
           samples,
           frac,
           rate
           ));
endtask

task automatic wait_change_done;
  logic   [31:0] status;
  longint        deadline;
  deadline = core_cycles + 200000;
  do begin
    wait_core(32);
    u_axil.read(REG_TIME_STATUS, status);
  end while (status[2] && core_cycles < deadline);
  if (status[2]) fail("change still pending");
endtask

// A step of whole samples, written as two's complement seconds and a
// non-negative part
task automatic time_step(input longint count, input longint step_samples, input integer rate);
  longint seconds;
  seconds = step_samples / NOMINAL_SAMPLES;
  if (step_samples % NOMINAL_SAMPLES < 0) seconds--;
  time_change(2, count, seconds, step_samples - seconds * NOMINAL_SAMPLES, 32'h0, rate);
endtask

function automatic logic [127:0] rate_word(input integer rate);
  return SAMPLE_ONE + {{96{rate[31]}}, rate};
endfunction

// First count at which T reaches second k, from a set at a constant rate.
// This only places the stimulus; the model gives the expected pulses.
function automatic longint crossing(input longint n_set, input logic [127:0] t_set,
                                    input integer rate, input longint k);
  logic [127:0] need;
  need = 128'(k) * SECOND_T - t_set;
  return n_set + longint'((need + rate_word(rate) - 1) / rate_word(rate));
endfunction

// Set T to short_by samples (less frac) short of second k, 4,600 counts ahead
task automatic set_near_second(input longint k, input longint short_by, input integer rate,
                               input logic [31:0] frac, output longint n_set, output longint n_pps);
  logic [127:0] t_set;
  n_set = u_l1.count + 4600;
  t_set = 128'(k) * SECOND_T - 128'(short_by) * SAMPLE_ONE + 128'(frac);
  time_change(1, n_set, k - 1, NOMINAL_SAMPLES - short_by, frac, rate);
  n_pps = crossing(n_set, t_set, rate, k);
endtask

// ---------------------------------------------------------------------
// Interrupt service: PPS reports, and statistics banks when enabled
// ---------------------------------------------------------------------
integer pps_reports = 0;
integer pin_rises_reported = 0;
integer pps_irqs_timed = 0;
bit     stats_on = 1'b0;

task automatic read_pps_report;
  logic [31:0] lo, hi, second, frac, samples, skipped, flags;
  u_axil.read(REG_PPS_COUNT_LO, lo);
  u_axil.read(REG_PPS_COUNT_HI, hi);
  u_axil.read(REG_PPS_SEC, second);
  u_axil.read(REG_PPS_FRAC, frac);
  u_axil.read(REG_PPS_SAMPLES, samples);
  u_axil.read(REG_PPS_SKIPPED, skipped);
  u_axil.read(REG_PPS_FLAGS, flags);
  log_time($sformatf(
           "report %0d %0d %0d %0d %0d %0d", second, {hi, lo}, samples, frac, skipped, flags));
  pps_reports++;

  // live time next to it, which the model checks too
  u_axil.read(REG_COUNT_LO, lo);
  u_axil.read(REG_COUNT_HI, hi);
  u_axil.read(REG_TIME_SEC, second);
  u_axil.read(REG_TIME_FRAC, frac);
  u_axil.read(REG_TIME_SAMPLES, samples);
  log_time($sformatf("time %0d %0d %0d %0d", {hi, lo}, second, samples, frac));
endtask

task automatic service_irq;
  logic [31:0] status;
  if (irq !== 1'b1) return;
  u_axil.read(REG_IRQ_STATUS, status);
  if ((status & IRQ_PPS_BIT) != 0) begin
    // the interrupt follows the pin within a few crossing cycles
    if (pin_rises != pin_rises_reported) begin
      pps_irqs_timed++;
      if (irq_rise_cycle < pin_rise_cycle || irq_rise_cycle > pin_rise_cycle + 200)
        fail($sformatf(
             "PPS interrupt at core cycle %0d, pin rose at %0d", irq_rise_cycle, pin_rise_cycle));
      pin_rises_reported = pin_rises;
    end
    read_pps_report();
  end
  if ((status & IRQ_STATS_BIT) != 0) service_stats(1'b1);
  u_axil.write(REG_IRQ_STATUS, status);
  wait_core(3);
  if (irq !== 1'b0) begin
    u_axil.read(REG_IRQ_STATUS, status);
    if ((status & (IRQ_PPS_BIT | IRQ_EVENT_BIT | IRQ_STATS_BIT)) == 0)
      fail($sformatf("irq high after clearing, IRQ_STATUS %h", status));
  end
endtask

task automatic run_to(input longint count);
  longint deadline;
  deadline = core_cycles + 20 * (count - u_l1.count) + 20000;
  while (u_l1.count < count && core_cycles < deadline) begin
    wait_core(40);
    service_irq();
    if (stats_on) service_stats(1'b0);
  end
  if (u_l1.count < count) fail($sformatf("count %0d never reached", count));
endtask

task automatic open_time_log;
  time_log = $fopen("time.log", "w");
  if (time_log == 0) fail("cannot write time.log");
  log_time("era");
endtask

task automatic close_time_log;
  log_time($sformatf("end %0d", u_l1.count));
  if (pin_last) log_time($sformatf("pin %0d -1", pin_count));
  $fclose(time_log);
  time_log = 0;
  run_model("time-check --log time.log");
endtask

// ---------------------------------------------------------------------
// PPS seconds, residuals, widths and the output gate
// ---------------------------------------------------------------------
task automatic test_pps;
  longint n_set, n_pps, k, first_pin;
  integer rises;

  power_on();
  open_time_log();
  u_axil.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  u_axil.write(REG_IRQ_ENABLE, IRQ_PPS_BIT);
  u_axil.read_check(REG_PPS_WIDTH, 32'd4092000);
  u_axil.write(REG_PPS_WIDTH, PPS_WIDTH_TEST);
  log_time($sformatf("width %0d %0d", PPS_WIDTH_TEST, u_l1.count));
  u_axil.write(REG_TIME_CTRL, 32'h2);
  log_time($sformatf("pps_en 1 %0d", u_l1.count));
  k = 1000;

  // a fast clock, a fraction, then an exact second at the nominal rate
  set_near_second(k, 9000, 32'sd87654321, 32'd12345, n_set, n_pps);
  run_to(n_pps + 2500);
  if (pps_reports != 1) fail($sformatf("%0d PPS reports after the first second", pps_reports));
  k++;
  set_near_second(k, 5000, 0, 32'd0, n_set, n_pps);
  run_to(n_pps + 2500);
  k++;
  set_near_second(k, 7000, -32'sd50000000, 32'hFFFF_FFFF, n_set, n_pps);
  run_to(n_pps + 2500);

  // a width of 0 reports without a pulse, and PPS_EN clear keeps the pin low
  k++;
  u_axil.write(REG_PPS_WIDTH, 32'd0);
  log_time($sformatf("width 0 %0d", u_l1.count));
  rises = pin_rises;
  set_near_second(k, 6000, 32'sd1000, 32'd99, n_set, n_pps);
  run_to(n_pps + 2500);
  if (pin_rises != rises) fail("pin rose with PPS_WIDTH 0");
  u_axil.write(REG_PPS_WIDTH, PPS_WIDTH_TEST);
  log_time($sformatf("width %0d %0d", PPS_WIDTH_TEST, u_l1.count));
  k++;
  u_axil.write(REG_TIME_CTRL, 32'h0);
  log_time($sformatf("pps_en 0 %0d", u_l1.count));
  set_near_second(k, 6000, -32'sd1000, 32'd0, n_set, n_pps);
  run_to(n_pps + 2500);
  if (pin_rises != rises) fail("pin rose with PPS_EN clear");
  u_axil.write(REG_TIME_CTRL, 32'h2);
  log_time($sformatf("pps_en 1 %0d", u_l1.count));

  // a forward step over two and a half seconds fires once, for the last one
  k++;
  set_near_second(k, 20000, 32'sd0, 32'd0, n_set, n_pps);
  wait_count(n_set + 100);
  wait_change_done();
  time_step(u_l1.count + 4600, NOMINAL_SAMPLES * 5 / 2, 32'sd2000);
  run_to(n_pps + 2500);
  k += 2;

  // a second that fires while the pin is still high is reported only
  k++;
  u_axil.write(REG_PPS_WIDTH, 32'd12000);
  log_time($sformatf("width 12000 %0d", u_l1.count));
  set_near_second(k, 3000, 32'sd0, 32'd0, n_set, n_pps);
  run_to(n_pps + 300);
  first_pin = pin_count;
  rises = pin_rises;
  k++;
  set_near_second(k, 2000, 32'sd0, 32'd0, n_set, n_pps);
  if (n_pps > first_pin + 11000) fail("second pulse placed after the first one ends");
  run_to(first_pin + 12000 + 2500);
  if (pin_rises != rises) fail("pin rose again while high");
  if (pps_reports < 7) fail($sformatf("%0d PPS reports, expected 7 or more", pps_reports));
  if (pps_irqs_timed < 5)
    fail($sformatf("%0d PPS interrupts timed against the pin", pps_irqs_timed));

  close_time_log();
  finish();
endtask

// ---------------------------------------------------------------------
// A steering step within one sample of the PPS count
// ---------------------------------------------------------------------
task automatic test_pps_steer;
  longint n_set, n_pps, k;
  integer offsets[6] = '{-1, 0, 1, -1, 0, 1};
  longint steps[6] = '{200, 200, 200, -200, -200, -200};
  integer rates[6] = '{0, -5000, 0, 0, 1000, 0};
  integer reports_before;

  power_on();
  open_time_log();
  u_axil.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  u_axil.write(REG_IRQ_ENABLE, IRQ_PPS_BIT);
  u_axil.write(REG_PPS_WIDTH, PPS_WIDTH_TEST);
  log_time($sformatf("width %0d %0d", PPS_WIDTH_TEST, u_l1.count));
  u_axil.write(REG_TIME_CTRL, 32'h2);
  log_time($sformatf("pps_en 1 %0d", u_l1.count));
  k = 500;
  for (integer number = 0; number < 6; number++) begin
    log_time($sformatf("# step %0d at N_pps %0d", steps[number], offsets[number]));
    reports_before = pps_reports;
    set_near_second(k, 9000, 32'sd87654321, 32'd12345, n_set, n_pps);
    wait_count(n_set + 100);
    wait_change_done();
    time_step(n_pps + longint'(offsets[number]), steps[number], rates[number]);
    run_to(n_pps + 2500);
    if (pps_reports != reports_before + 1)
      fail($sformatf(
           "step %0d at N_pps %0d: %0d reports, expected one",
           steps[number],
           offsets[number],
           pps_reports - reports_before
           ));
    k++;
  end
  close_time_log();
  finish();
endtask

// ---------------------------------------------------------------------
// A target that reaches the fe side after its sample: the core clock
// stops before the look-ahead finds the second and runs again well past it
// ---------------------------------------------------------------------
task automatic test_pps_late;
  longint n_set, n_pps;
  integer reports_before;

  power_on();
  open_time_log();
  u_axil.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  u_axil.write(REG_IRQ_ENABLE, IRQ_PPS_BIT);
  u_axil.write(REG_PPS_WIDTH, PPS_WIDTH_TEST);
  log_time($sformatf("width %0d %0d", PPS_WIDTH_TEST, u_l1.count));
  u_axil.write(REG_TIME_CTRL, 32'h2);
  log_time($sformatf("pps_en 1 %0d", u_l1.count));
  set_near_second(3000, 12000, 32'sd0, 32'd0, n_set, n_pps);
  wait_count(n_set + 100);
  wait_change_done();
  wait_count(n_set + 2000);
  log_time($sformatf("late %0d %0d", n_pps - 100, n_pps + 1000));
  reports_before = pps_reports;
  clk_hold = 1'b1;
  while (u_l1.count < n_pps + 2500) @(posedge fe_clk);
  clk_hold = 1'b0;
  run_to(u_l1.count + 6000);
  if (pps_reports != reports_before + 1)
    fail($sformatf("%0d reports of a late second", pps_reports - reports_before));
  u_axil.read_check(REG_TIME_STATUS, 32'h20, 32'h20);
  u_axil.write(REG_TIME_STATUS, 32'h20);
  u_axil.read_check(REG_TIME_STATUS, 32'h0, 32'h20);
  close_time_log();
  finish();
endtask

// ---------------------------------------------------------------------
// A reset of either domain while the fe side waits for a PPS target
// ---------------------------------------------------------------------
task automatic test_pps_resets;
  longint n_set, n_pps;

  power_on();
  open_time_log();
  u_axil.write(REG_PPS_WIDTH, PPS_WIDTH_TEST);
  log_time($sformatf("width %0d %0d", PPS_WIDTH_TEST, u_l1.count));
  u_axil.write(REG_TIME_CTRL, 32'h2);
  log_time($sformatf("pps_en 1 %0d", u_l1.count));

  // the target is handed over at most 4,080 counts ahead, so by 1,500
  // counts before the pulse the fe side holds it
  set_near_second(2000, 9000, 32'sd0, 32'd0, n_set, n_pps);
  wait_count(n_pps - 1500);
  core_reset(100);
  log_time($sformatf("core_reset %0d", u_l1.count));
  log_time($sformatf("pps_en 0 %0d", u_l1.count));
  wait_core(100);
  u_axil.write(REG_FE_CTRL, 32'h1);
  u_axil.read_check(REG_TIME_STATUS, 32'h0, 32'h6);
  u_axil.read_check(REG_PPS_WIDTH, 32'd4092000);
  wait_count(n_pps + 2500);
  if (pin_rises != 0) fail("PPS pin rose after a core reset dropped its target");

  // the same with an fe reset, which also breaks time
  u_axil.write(REG_PPS_WIDTH, PPS_WIDTH_TEST);
  log_time($sformatf("width %0d %0d", PPS_WIDTH_TEST, u_l1.count));
  u_axil.write(REG_TIME_CTRL, 32'h2);
  log_time($sformatf("pps_en 1 %0d", u_l1.count));
  set_near_second(2001, 9000, 32'sd0, 32'd0, n_set, n_pps);
  wait_count(n_pps - 1500);
  fe_reset(8);
  log_time("era");
  wait_fe(200);
  u_axil.read_check(REG_TIME_STATUS, 32'h1, 32'h7);
  wait_count(n_pps + 2500);
  if (pin_rises != 0) fail("PPS pin rose after an fe reset dropped its target");

  close_time_log();
  finish();
endtask

// ---------------------------------------------------------------------
// PPS_EN cleared and set again around the handover of a second
// ---------------------------------------------------------------------
localparam longint LOOKAHEAD_COUNTS = 4080;
localparam integer CHANGE_SET = 0;
localparam integer CHANGE_STEP = 1;
localparam integer CHANGE_STEP_BELOW = 2;

task automatic pps_enable(input bit enable);
  u_axil.write(REG_TIME_CTRL, enable ? 32'h2 : 32'h0);
  log_time($sformatf("pps_en %0d %0d", enable, u_l1.count));
endtask

task automatic wait_band(input longint count);
  while (u_l1.count < count) @(posedge fe_clk);
endtask

// The cases run one after another, and each task is called from one place,
// because Verilator copies a task's body into every call.
task automatic test_pps_disable(input bit window);
  string label;
  bit enable;
  bit enabled;
  integer change;
  longint amount;
  integer rate;
  logic [31:0] frac;
  longint toggle_at[2];
  integer toggle_to[2];
  longint run_past;
  bit quiet;
  bit registers;
  longint k;
  longint n_set;
  longint short_by;
  longint n_change;
  longint target;
  longint seconds;
  longint samples;
  integer reports;
  integer rises;
  logic [31:0] second, lo, hi;

  power_on();
  open_time_log();
  u_axil.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  u_axil.write(REG_IRQ_ENABLE, IRQ_PPS_BIT);
  u_axil.write(REG_PPS_WIDTH, PPS_WIDTH_TEST);
  log_time($sformatf("width %0d %0d", PPS_WIDTH_TEST, u_l1.count));
  enabled = 1'b0;
  k = window ? 4100 : 4000;
  n_set = 0;
  short_by = 0;

  for (integer number = window ? 9 : 0; number < (window ? 12 : 9); number++) begin
    enable = 1'b1;
    change = CHANGE_SET;
    amount = 9000;
    rate = 0;
    frac = 32'h0;
    toggle_to = '{-1, -1};
    toggle_at = '{0, 0};
    run_past = 2500;
    quiet = 1'b0;
    registers = 1'b0;
    case (number)
      0: begin
        label = "enabled";
        registers = 1'b1;
      end
      1: begin
        label = "cleared long before the second";
        enable = 1'b0;
        rate = 30000;
        frac = 32'd777;
        quiet = 1'b1;
        registers = 1'b1;
      end
      2: begin
        // one skipped, because the second passed with PPS_EN clear was tracked
        label  = "set again, then a step over two seconds";
        change = CHANGE_STEP;
        amount = NOMINAL_SAMPLES * 5 / 2;
        k += 2;
      end
      3: begin
        label = "set again just after the second";
        enable = 1'b0;
        toggle_at[0] = 200;
        toggle_to[0] = 1;
        run_past = 1000;
        quiet = 1'b1;
      end
      4: begin
        label  = "a step to 6,000 samples below the next second";
        change = CHANGE_STEP_BELOW;
        amount = 6000;
      end
      5: begin
        label = "cleared just before the handover";
        toggle_at[0] = -LOOKAHEAD_COUNTS - 24;
        toggle_to[0] = 0;
        quiet = 1'b1;
        registers = 1'b1;
      end
      6: begin
        label = "cleared just after the handover";
        toggle_at[0] = -LOOKAHEAD_COUNTS + 100;
        toggle_to[0] = 0;
        registers = 1'b1;
      end
      7: begin
        label = "cleared just before the pulse";
        toggle_at[0] = -10;
        toggle_to[0] = 0;
      end
      8: begin
        label = "cleared and set again after the handover";
        toggle_at = '{-3000, -1500};
        toggle_to = '{0, 1};
        registers = 1'b1;
      end
      default: begin
        // PPS_EN set again after the look-ahead found the second, which is
        // still the next second that T reaches
        toggle_at[0] = number == 9 ? -LOOKAHEAD_COUNTS + 100 : number == 10 ? -2000 : -200;
        label = $sformatf("set again %0d counts before the second", -toggle_at[0]);
        enable = 1'b0;
        rate = -20000;
        frac = 32'd5;
        toggle_to[0] = 1;
      end
    endcase
    log_time({"# ", label});
    if (enable != enabled) pps_enable(enable);
    enabled  = enable;

    // a set short of second k, or a step from the last set
    n_change = u_l1.count + 4600;
    if (change == CHANGE_SET) begin
      k++;
      n_set = n_change;
      short_by = amount;
      seconds = k - 1;
      samples = NOMINAL_SAMPLES - amount;
      target =
          crossing(n_set, 128'(k) * SECOND_T - 128'(amount) * SAMPLE_ONE + 128'(frac), rate, k);
    end else begin
      if (change == CHANGE_STEP) begin
        target = n_change;
      end else begin
        target = n_change + amount;
        amount = NOMINAL_SAMPLES + short_by - amount - (n_change - n_set);
        k++;
      end
      seconds = amount / NOMINAL_SAMPLES;
      samples = amount - seconds * NOMINAL_SAMPLES;
      rate = 0;
      frac = 32'h0;
    end
    time_change(change == CHANGE_SET ? 1 : 2, n_change, seconds, samples, frac, rate);

    reports = pps_reports;
    rises   = pin_rises;
    for (integer toggle = 0; toggle < 2; toggle++) begin
      if (toggle_to[toggle] < 0) continue;
      wait_band(target + toggle_at[toggle]);
      pps_enable(toggle_to[toggle][0]);
      enabled = toggle_to[toggle][0];
    end
    run_to(target + run_past);

    if (quiet) begin
      if (pps_reports != reports)
        fail($sformatf("%s: %0d PPS reports", label, pps_reports - reports));
      if (pin_rises != rises) fail($sformatf("%s: pin rose %0d times", label, pin_rises - rises));
      u_axil.read_check(REG_IRQ_STATUS, 32'h0, IRQ_PPS_BIT);
    end
    if (registers) begin
      u_axil.read(REG_PPS_COUNT_LO, lo);
      u_axil.read(REG_PPS_COUNT_HI, hi);
      u_axil.read(REG_PPS_SEC, second);
      log_time($sformatf("pps_regs %0d %0d %0d", second, {hi, lo}, u_l1.count));
    end
  end

  close_time_log();
  finish();
endtask

// ---------------------------------------------------------------------
// Event tags
// ---------------------------------------------------------------------
integer events_expected = 0;

// A pulse on event_in at a random phase of fe_clk, high and low for the
// given numbers of edges
task automatic send_event(input integer high_edges, input integer low_edges, input bit expected);
  longint truth;
  @(posedge fe_clk);
  #(0.15 + (2.0 * FE_CLK_HALF_NS - 0.3) * $urandom_range(0, 1000) / 1000.0);
  truth = u_l1.count;
  event_in = 1'b1;
  repeat (high_edges) @(posedge fe_clk);
  #(0.15 + (2.0 * FE_CLK_HALF_NS - 0.3) * $urandom_range(0, 1000) / 1000.0);
  event_in = 1'b0;
  log_time($sformatf("event %0d %s", truth, expected ? "expect" : "lost"));
  if (expected) events_expected++;
  repeat (low_edges - 1) @(posedge fe_clk);
endtask

// overflow: 0 or 1, or -1 where the specification leaves it open
task automatic read_tags(input integer expected_ready, input integer overflow);
  logic [31:0] status, lo, hi, second, frac, samples, flags;
  u_axil.read(REG_EVENT_STATUS, status);
  if (overflow < 0) begin
    $display("%t EVENT_STATUS %h where the overflow bit is left open", $realtime, status);
    overflow = int'(status[8]);
  end
  if (int'(status[3:0]) != expected_ready || status[8] != overflow[0])
    fail($sformatf(
         "EVENT_STATUS %h, expected %0d ready, overflow %0d", status, expected_ready, overflow));
  for (integer tag = 0; tag < status[3:0]; tag++) begin
    u_axil.read(REG_EVENT_COUNT_LO, lo);
    u_axil.read(REG_EVENT_COUNT_HI, hi);
    u_axil.read(REG_EVENT_SEC, second);
    u_axil.read(REG_EVENT_FRAC, frac);
    u_axil.read(REG_EVENT_SAMPLES, samples);
    u_axil.read(REG_EVENT_FLAGS, flags);
    log_time($sformatf("tag %0d %0d %0d %0d %0d", {hi, lo}, second, samples, frac, flags));
    u_axil.write(REG_EVENT_POP, 32'h1);
  end
  u_axil.read_check(REG_EVENT_STATUS, {23'h0, overflow[0], 8'h0});
endtask

// One event with the interrupt timed: the tag completes once the core's
// count is 64 past it, and the core never runs ahead of the band port
task automatic timed_event;
  longint truth;
  integer rises;
  logic [31:0] status;
  u_axil.write(REG_IRQ_STATUS, IRQ_EVENT_BIT);
  rises = irq_rises;
  fork
    send_event(3, 3, 1'b1);
    begin
      wait (event_in === 1'b1);
      truth = u_l1.count;
    end
  join
  wait_count(truth + 300);
  if (irq_rises != rises + 1) begin
    fail($sformatf("%0d interrupts for one event", irq_rises - rises));
  end else if (irq_rise_count < truth + 64 || irq_rise_count > truth + 64 + 100) begin
    fail($sformatf("EVENT interrupt with the band port at %0d, event at %0d", irq_rise_count, truth
         ));
  end
  u_axil.read_check(REG_IRQ_STATUS, IRQ_EVENT_BIT, IRQ_EVENT_BIT);
  u_axil.write(REG_IRQ_STATUS, IRQ_EVENT_BIT);
  wait_core(3);
  if (irq !== 1'b0) fail("irq high after clearing EVENT");
  read_tags(1, 0);
endtask

task automatic test_events;
  longint n_set, n_pps;
  longint at;
  logic [31:0] status;

  power_on();
  open_time_log();
  u_axil.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  u_axil.write(REG_IRQ_ENABLE, IRQ_EVENT_BIT);

  // before time is set: tags without time
  send_event(2, 40, 1'b1);
  wait_count(u_l1.count + 300);
  read_tags(1, 0);
  set_near_second(8, 30000, -32'sd3000, 32'h8000_0001, n_set, n_pps);
  wait_count(n_set + 100);
  wait_change_done();

  // random phases and spacings, in groups the FIFO holds
  for (integer group = 0; group < 3; group++) begin
    for (integer number = 0; number < 6; number++)
    send_event($urandom_range(2, 12), $urandom_range(2, 400), 1'b1);
    wait_count(u_l1.count + 300);
    read_tags(6, 0);
  end
  repeat (3) timed_event();

  // eleven close events: eight kept, three lost
  for (integer number = 0; number < 11; number++)
    send_event($urandom_range(2, 3), $urandom_range(2, 3), number < 8);
  wait_count(u_l1.count + 300);
  u_axil.read_check(REG_TIME_STATUS, 32'h10, 32'h10);
  read_tags(8, 1);
  u_axil.write(REG_TIME_STATUS, 32'h10);
  u_axil.read_check(REG_TIME_STATUS, 32'h0, 32'h10);
  u_axil.read_check(REG_EVENT_STATUS, 32'h0);

  // seven events while the core clock is stopped: the four-entry crossing
  // FIFO keeps the first four, and their counts are still ahead of the
  // trailing integrator when the core resumes
  clk_hold = 1'b1;
  wait_fe(10);
  for (integer number = 0; number < 7; number++) send_event(4, 20, number < 4);
  wait_fe(20);
  clk_hold = 1'b0;
  wait_count(u_l1.count + 2000);
  read_tags(4, -1);
  u_axil.write(REG_TIME_STATUS, 32'h10);

  // a masked EVENT sets its status bit and leaves irq low until enabled
  u_axil.write(REG_IRQ_ENABLE, 32'h0);
  u_axil.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  send_event(2, 30, 1'b1);
  wait_count(u_l1.count + 300);
  u_axil.read_check(REG_IRQ_STATUS, IRQ_EVENT_BIT, IRQ_EVENT_BIT);
  u_axil.read_check(REG_IRQ_PENDING, 32'h0);
  if (irq !== 1'b0) fail("irq high with EVENT masked");
  u_axil.write(REG_IRQ_ENABLE, IRQ_EVENT_BIT);
  wait_core(3);
  if (irq !== 1'b1) fail("irq low with EVENT pending and enabled");
  u_axil.read_check(REG_IRQ_PENDING, IRQ_EVENT_BIT, IRQ_EVENT_BIT);
  read_tags(1, 0);

  // an event while the fe side is in reset is never tagged, and one after
  // it has no time until time is set again
  at = u_l1.count;
  fork
    fe_reset(40);
    begin
      wait (fe_rst_n === 1'b0);
      wait_fe(10);
      send_event(4, 4, 1'b0);
    end
  join
  log_time("era");
  wait_fe(300);
  send_event(3, 30, 1'b1);
  wait_count(u_l1.count + 300);
  u_axil.read_check(REG_TIME_STATUS, 32'h1, 32'h3);
  read_tags(1, 0);
  set_near_second(20, 100000, 32'sd0, 32'd0, n_set, n_pps);
  wait_count(n_set + 100);
  send_event(5, 30, 1'b1);
  wait_count(u_l1.count + 300);
  read_tags(1, 0);

  // an event while the core is in reset is lost with the crossing FIFO
  fork
    core_reset(400);
    begin
      wait (rst_n === 1'b0);
      wait_fe(10);
      send_event(4, 4, 1'b0);
    end
  join
  log_time($sformatf("core_reset %0d", u_l1.count));
  wait_core(100);
  u_axil.write(REG_FE_CTRL, 32'h1);
  u_axil.read_check(REG_EVENT_STATUS, 32'h0);
  u_axil.read_check(REG_TIME_STATUS, 32'h0, 32'h1E);
  send_event(3, 30, 1'b1);
  wait_count(u_l1.count + 300);
  read_tags(1, 0);
  set_near_second(30, 100000, 32'sd500, 32'd7, n_set, n_pps);
  wait_count(n_set + 100);
  for (integer number = 0; number < 4; number++)
    send_event($urandom_range(2, 6), $urandom_range(2, 90), 1'b1);
  wait_count(u_l1.count + 300);
  read_tags(4, 0);

  close_time_log();
  finish();
endtask

// Tags on both sides of a second boundary
task automatic test_events_second;
  longint n_set, n_pps;

  power_on();
  open_time_log();
  set_near_second(50, 3000, 32'sd4000, 32'd0, n_set, n_pps);
  wait_count(n_set + 100);
  for (integer number = 0; number < 6; number++) send_event(3, 600, 1'b1);
  wait_count(u_l1.count + 300);
  read_tags(6, 0);
  close_time_log();
  finish();
endtask

// ---------------------------------------------------------------------
// Front-end statistics
// ---------------------------------------------------------------------
integer        stats_log2 = 12;
bit            stats_hold = 1'b0;
bit            bank_logged            [2] = '{1'b0, 1'b0};
logic   [31:0] last_bank              [2]                 [BANK_WORDS];
integer        windows_read           [2] = '{0, 0};
bit            check_stats_irq = 1'b1;
integer        stats_irqs_timed = 0;

function automatic logic [15:0] bank_base(input integer band);
  return band == 0 ? 16'h0A00 : 16'h0B00;
endfunction

function automatic logic [15:0] bank_offset(input integer word);
  if (word < 11) return 16'(4 * word);
  if (word < 27) return 16'h40 + 16'(4 * (word - 11));
  return 16'h80 + 16'(4 * (word - 27));
endfunction

task automatic read_bank(input integer band, output logic [31:0] words[BANK_WORDS]);
  for (integer word = 0; word < BANK_WORDS; word++)
    u_axil.read(bank_base(band) + bank_offset(word), words[word]);
endtask

task automatic log_stats(input string line);
  if (stats_log != 0) begin
    $fdisplay(stats_log, "%s", line);
    $fflush(stats_log);
  end
endtask

// Read every held bank once, and release it unless the test holds it
task automatic service_stats(input bit from_irq);
  logic [31:0] held;
  logic [31:0] words[BANK_WORDS];
  logic [31:0] lost;
  string line;
  longint last;
  u_axil.read(REG_FE_STATS_HELD, held);
  if (held[31:L5_EN+1] != 0) fail($sformatf("FE_STATS_HELD %h", held));
  for (integer band = 0; band <= L5_EN; band++) begin
    if (!held[band] || bank_logged[band]) continue;
    read_bank(band, words);
    line = $sformatf("bank %s", band == 0 ? "l1" : "l5");
    foreach (words[word]) line = {line, $sformatf(" %08h", words[word])};
    log_stats(line);
    u_axil.read(band == 0 ? REG_FE_STATS_LOST_L1 : REG_FE_STATS_LOST_L5, lost);
    log_stats($sformatf("lost %s %0d %0d", band == 0 ? "l1" : "l5", lost, u_l1.count));
    last_bank[band] = words;
    windows_read[band]++;
    bank_logged[band] = 1'b1;
    // the window's last count reached the core a few cycles before the interrupt
    last = {words[2], words[1]} + (longint'(1) << stats_log2) - 1;
    if (from_irq && check_stats_irq && band == 0) begin
      stats_irqs_timed++;
      if (irq_rise_count < last + 1 || irq_rise_count > last + 40)
        fail(
            $sformatf(
            "FE_STATS interrupt with the band port at %0d, window ends at %0d", irq_rise_count, last
            ));
    end
  end
  if (!stats_hold && (bank_logged[0] || bank_logged[1])) release_banks();
endtask

// Release the banks already read. A window copied since the last look
// stays held until it has been read.
task automatic release_banks;
  logic [31:0] held;
  logic [31:0] release_bits;
  u_axil.read(REG_FE_STATS_HELD, held);
  release_bits = held & {30'h0, bank_logged[1], bank_logged[0]};
  if (release_bits != 0) u_axil.write(REG_FE_STATS_HELD, release_bits);
  for (integer band = 0; band <= L5_EN; band++) if (release_bits[band]) bank_logged[band] = 1'b0;
endtask

task automatic stats_control(input integer log2, input bit enable);
  longint first;
  first = u_l1.count;
  u_axil.write(REG_FE_STATS_CTRL, (log2 << 8) | 32'(enable));
  stats_log2 = log2;
  log_stats($sformatf("ctrl %0d %0d %0d %0d", log2, enable, first, u_l1.count));
endtask

// Somewhere in the middle of a window, away from its completion
task automatic wait_mid_window;
  longint size;
  size = longint'(1) << stats_log2;
  while (u_l1.count % size < size / 4 || u_l1.count % size > size / 2) wait_core(16);
endtask

task automatic windows(input integer count);
  integer target;
  longint deadline;
  target   = windows_read[0] + count;
  deadline = core_cycles + 12 * ((longint'(count) + 2) << stats_log2);
  while (windows_read[0] < target && core_cycles < deadline) run_to(u_l1.count + 512);
  if (windows_read[0] < target)
    fail($sformatf("%0d of %0d windows came", windows_read[0] + count - target, count));
endtask

task automatic compare_bank(input integer band, input string when);
  logic [31:0] words[BANK_WORDS];
  read_bank(band, words);
  foreach (words[word])
    if (words[word] !== last_bank[band][word])
      fail($sformatf(
           "%s: bank %0d word %0d %h, was %h", when, band, word, words[word], last_bank[band][word]
           ));
endtask

task automatic stats_registers;
  logic [31:0] data;
  u_axil.read_check(REG_FE_STATS_CTRL, 32'h0000_0C00);
  u_axil.read_check(REG_FE_STATS_HELD, 32'h0);
  u_axil.read_check(REG_FE_STATS_LOST_L1, 32'h0);
  u_axil.read_check(REG_FE_STATS_LOST_L5, 32'h0);
  u_axil.write(REG_FE_STATS_CTRL, 32'h0000_0B01, SLVERR);
  u_axil.write(REG_FE_STATS_CTRL, 32'h0000_1901, SLVERR);
  u_axil.read_check(REG_FE_STATS_CTRL, 32'h0000_0C00);
  u_axil.write(REG_FE_STATS_LOST_L1, 32'h1, SLVERR);
  u_axil.write(REG_FE_STATS_LOST_L5, 32'h1, SLVERR);
  for (integer band = 0; band < 2; band++) begin
    if (band > L5_EN) begin
      // no L5 bank in the L1 build
      u_axil.read(bank_base(band), data, SLVERR);
      u_axil.read(bank_base(band) + 16'h40, data, SLVERR);
      u_axil.read(bank_base(band) + 16'hBC, data, SLVERR);
      u_axil.write(bank_base(band) + 16'h0C, 32'h0, SLVERR);
      continue;
    end
    for (integer word = 0; word < BANK_WORDS; word++)
    u_axil.read_check(bank_base(band) + bank_offset(word), 32'h0);
    u_axil.write(bank_base(band), 32'h0, SLVERR);
    u_axil.write(bank_base(band) + 16'h40, 32'h0, SLVERR);
    u_axil.read(bank_base(band) + 16'h2C, data, SLVERR);
    u_axil.read(bank_base(band) + 16'h3C, data, SLVERR);
    u_axil.read(bank_base(band) + 16'hC0, data, SLVERR);
    u_axil.read(bank_base(band) + 16'hFC, data, SLVERR);
  end
endtask

task automatic open_stats_log;
  stats_log = $fopen("banks.txt", "w");
  if (stats_log == 0) fail("cannot write banks.txt");
endtask

task automatic close_stats_log;
  $fclose(stats_log);
  stats_log = 0;
  $display("%t statistics: %0d L1 and %0d L5 windows read, %0d interrupts timed", $realtime,
           windows_read[0], windows_read[1], stats_irqs_timed);
  if (stats_irqs_timed == 0) fail("no FE_STATS interrupt was timed");
  run_model("stats-check --dir . --banks banks.txt");
endtask

task automatic test_stats;
  logic   [31:0] data;
  logic   [31:0] lost_before[2];
  logic   [31:0] lost_after [2];
  logic   [31:0] held_seq;
  logic   [31:0] dropped;
  longint        at;

  run_model(
      $sformatf(
      "stats-band --build %s --out . --counts 160000 --seed %0d", L5_EN ? "l1l5" : "l1", 3 + L5_EN
      ));
  u_l1.open_file("band_l1.hex");
  if (L5_EN) u_l5.open_file("band_l5.hex");
  if (total_errors() != 0) finish();
  power_on();
  open_stats_log();
  stats_registers();

  // windows of 2^12, each read and released on its interrupt
  u_axil.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  u_axil.write(REG_IRQ_ENABLE, IRQ_STATS_BIT);
  wait_mid_window();
  stats_control(12, 1'b1);
  stats_on = 1'b1;
  windows(3);

  // hold the banks over three windows: those are lost, and the bank keeps
  // its window. The checks run in the middle of the fourth.
  stats_hold = 1'b1;
  windows(1);
  held_seq = last_bank[0][0];
  for (integer band = 0; band <= L5_EN; band++)
    u_axil.read(band == 0 ? REG_FE_STATS_LOST_L1 : REG_FE_STATS_LOST_L5, lost_before[band]);
  u_axil.write(REG_IRQ_STATUS, IRQ_STATS_BIT);
  wait_count({last_bank[0][2], last_bank[0][1]} + 4 * 4096 + 2048);
  u_axil.read_check(REG_IRQ_STATUS, 32'h0, IRQ_STATS_BIT);
  u_axil.read_check(REG_FE_STATS_HELD, L5_EN ? 32'h3 : 32'h1);
  for (integer band = 0; band <= L5_EN; band++) begin
    compare_bank(band, "held bank");
    u_axil.read(band == 0 ? REG_FE_STATS_LOST_L1 : REG_FE_STATS_LOST_L5, lost_after[band]);
    if (lost_after[band] - lost_before[band] != 3)
      fail($sformatf(
           "band %0d: %0d windows lost while held over three",
           band,
           lost_after[band] - lost_before[band]
           ));
  end
  stats_hold = 1'b0;
  release_banks();
  windows(1);
  if (last_bank[0][0] != held_seq + lost_after[0] - lost_before[0] + 1)
    fail($sformatf(
         "sequence %0d after %0d held and %0d lost",
         last_bank[0][0],
         held_seq,
         lost_after[0] - lost_before[0]
         ));
  if (!L5_EN) u_axil.read_check(REG_FE_STATS_LOST_L5, 32'h0);

  // a new window size restarts the numbering
  wait_mid_window();
  stats_control(13, 1'b1);
  windows(2);

  // disabled: no window, banks kept
  wait_mid_window();
  stats_control(13, 1'b0);
  release_banks();
  // a bank found by polling leaves its interrupt bit behind
  u_axil.write(REG_IRQ_STATUS, IRQ_STATS_BIT);
  wait_count(u_l1.count + 2 * 8192 + 1000);
  u_axil.read_check(REG_FE_STATS_HELD, 32'h0);
  u_axil.read_check(REG_IRQ_STATUS, 32'h0, IRQ_STATS_BIT);
  for (integer band = 0; band <= L5_EN; band++) compare_bank(band, "disabled statistics");
  wait_mid_window();
  stats_control(12, 1'b1);
  windows(2);

  // an fe reset drops the window in progress and keeps the held banks
  stats_hold = 1'b1;
  windows(1);
  wait_mid_window();
  at = u_l1.count;
  fe_reset(8);
  wait_fe(400);
  u_axil.read(REG_FE_DROPPED, dropped);
  log_stats($sformatf("fereset %0d %0d", at, dropped));
  u_axil.read_check(REG_FE_STATS_HELD, L5_EN ? 32'h3 : 32'h1);
  for (integer band = 0; band <= L5_EN; band++) compare_bank(band, "bank held over an fe reset");
  stats_hold = 1'b0;
  release_banks();
  u_axil.write(REG_IRQ_STATUS, IRQ_STATS_BIT);
  windows(3);

  // a core reset clears everything
  wait_mid_window();
  stats_on = 1'b0;
  core_reset(50);
  log_stats("core_reset");
  wait_core(100);
  u_axil.write(REG_FE_CTRL, 32'h1);
  stats_registers();
  wait_count(u_l1.count + 5000);
  u_axil.read_check(REG_FE_STATS_HELD, 32'h0);

  close_stats_log();
  finish();
endtask

// Hold the core clock in the middle of a statistics window, so that the
// sample FIFO overflows there. The mitigation chain takes six cycles for a
// count that pushes a present sample out of its delay line, so once more than
// a few counts were dropped, refilling them overflows the FIFO again and the
// filled counts form two runs, which the model places from the window. A hold
// of 20 fe_clk cycles drops few enough to give one run.
task automatic stats_overflow(input integer hold);
  longint        first;
  logic   [31:0] gap_before;
  logic   [31:0] gap_after;
  logic   [31:0] dropped_before;
  logic   [31:0] dropped_after;
  u_axil.read(REG_FE_GAP, gap_before);
  u_axil.read(REG_FE_DROPPED, dropped_before);
  while (u_l1.count % 4096 != 1000) @(posedge fe_clk);
  first = u_l1.count;
  check_stats_irq = 1'b0;
  clk_hold = 1'b1;
  wait_fe(hold);
  clk_hold = 1'b0;
  wait_core(4000);
  u_axil.read(REG_FE_GAP, gap_after);
  u_axil.read(REG_FE_DROPPED, dropped_after);
  if (gap_after == gap_before) fail("holding the core clock dropped no sample");
  if (gap_after - gap_before != dropped_after - dropped_before)
    fail($sformatf(
         "%0d counts filled for %0d dropped", gap_after - gap_before, dropped_after - dropped_before
         ));
  log_stats($sformatf(
            "overflow %0d %0d %0d %s",
            first,
            u_l1.count,
            gap_after - gap_before,
            hold <= 20 ? "exact" : "cascade"
            ));
  check_options = {check_options, $sformatf(" --lost %0d %0d", first - 64, u_l1.count + 64)};
  windows(1);
  check_stats_irq = 1'b1;
endtask

// Statistics during tracking, with windows spanning FIFO overflows
task automatic test_stats_track;
  longint start_block;
  longint end_count;
  longint last_count;

  run_model($sformatf("scenario --name track_one --build %s --out . --ms 5", L5_EN ? "l1l5" : "l1"
            ));
  u_l1.open_file("band_l1.hex");
  if (L5_EN) u_l5.open_file("band_l5.hex");
  if (!$value$plusargs("end_count=%d", end_count)) end_count = 190000;
  if (total_errors() != 0) finish();

  power_on();
  open_stats_log();
  run_script("setup.txt");
  wait_core(16);
  u_axil.read(REG_EPOCH_NUMBER, first_epoch);
  open_measurement_ring();
  start_channels(start_block);
  u_axil.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  u_axil.write(REG_IRQ_ENABLE, IRQ_STATS_BIT);
  wait_mid_window();
  stats_control(12, 1'b1);
  stats_on = 1'b1;

  while (records_seen < 1) begin
    run_to(u_l1.count + 2000);
    collect_records();
  end
  stats_overflow(20);
  collect_records();
  windows(2);
  collect_records();
  stats_overflow(300);

  while (u_l1.count < end_count) begin
    run_to(u_l1.count + 2000);
    collect_records();
  end
  last_count = u_l1.count - 3 * 2048;
  run_to(u_l1.count + 2000);
  collect_records();
  $fclose(records_file);
  $display("%t %0d records collected up to count %0d", $realtime, records_seen, u_l1.count);
  close_stats_log();
  run_model($sformatf(
            {
              "check --dir . --block %0d --records records.hex --last-count %0d",
              " --first-count 0 --first-epoch %0d%s"
            },
            start_block,
            last_count,
            first_epoch,
            check_options
            ));
  finish();
endtask
