// Unit testbench for cpg_time
`timescale 1ns / 1ps
`include "cpg_defs.vh"

module tb_time #(
    parameter L5_EN = 1
);

  localparam [15:0] BASE = 16'h0100;
  localparam longint CYCLE_LIMIT = 6_000_000;
  localparam longint SAMPLES_PER_SECOND = 40920000;
  localparam logic [127:0] SECOND = 128'(SAMPLES_PER_SECOND) << 32;
  localparam logic [127:0] ONE = 128'h1_0000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.389 clk = ~clk;

  // DUT ports
  logic reg_req_valid = 1'b0;
  logic reg_req_write = 1'b0;
  logic [15:0] reg_req_addr = '0;
  logic [31:0] reg_req_wdata = '0;
  wire reg_rsp_valid;
  wire [31:0] reg_rsp_rdata;
  wire reg_rsp_error;
  wire [`CPG_IRQ_W-1:0] irq_event;

  logic l1_stream_valid = 1'b0;
  logic [63:0] l1_stream_index = '0;
  logic l5_stream_valid = 1'b0;
  logic [63:0] l5_stream_index = '0;
  logic count_valid = 1'b0;
  logic [63:0] count = '0;
  logic fe_restart = 1'b0;
  wire time_break;
  logic l1_summary_valid = 1'b0;
  logic [3:0] l1_summary = '0;
  logic l5_summary_valid = 1'b0;
  logic [3:0] l5_summary = '0;
  wire [63:0] l1_epoch_index;
  wire [31:0] l1_epoch_number;
  wire [63:0] l5_epoch_index;
  wire [31:0] l5_epoch_number;
  wire epoch_enable;
  wire epoch_valid;
  wire [`CPG_EPOCH_W-1:0] epoch_data;
  wire l1_mit_valid;
  wire [31:0] l1_mit_number;
  wire [3:0] l1_mit_flags;
  wire l5_mit_valid;
  wire [31:0] l5_mit_number;
  wire [3:0] l5_mit_flags;
  wire pps_req_valid;
  logic pps_req_ready = 1'b0;
  wire [63:0] pps_req_count;
  wire [31:0] pps_req_width;
  logic pps_done_valid = 1'b0;
  logic pps_done_late = 1'b0;
  logic event_valid = 1'b0;
  logic [63:0] event_count = '0;

  cpg_time #(
      .L5_EN(L5_EN)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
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
      .l5_stream_valid(l5_stream_valid),
      .l5_stream_index(l5_stream_index),
      .count_valid    (count_valid),
      .count          (count),
      .fe_restart     (fe_restart),
      .time_break     (time_break),
      .l1_summary_valid(l1_summary_valid),
      .l1_summary     (l1_summary),
      .l5_summary_valid(l5_summary_valid),
      .l5_summary     (l5_summary),
      .l1_epoch_index (l1_epoch_index),
      .l1_epoch_number(l1_epoch_number),
      .l5_epoch_index (l5_epoch_index),
      .l5_epoch_number(l5_epoch_number),
      .epoch_enable   (epoch_enable),
      .epoch_valid    (epoch_valid),
      .epoch_data     (epoch_data),
      .l1_mit_valid   (l1_mit_valid),
      .l1_mit_number  (l1_mit_number),
      .l1_mit_flags   (l1_mit_flags),
      .l5_mit_valid   (l5_mit_valid),
      .l5_mit_number  (l5_mit_number),
      .l5_mit_flags   (l5_mit_flags),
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
  longint cycles = 0;
  int break_pulses = 0;
  int break_irqs = 0;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLE_LIMIT) begin
      $display("RESULT: FAIL");
      $fatal(1, "watchdog: %0d cycles", cycles);
    end
  end

  // -------------------------------------------------------------------------
  // Reference time model: T in units of 2^-32 nominal sample
  // -------------------------------------------------------------------------
  typedef struct {
    longint count;
    bit is_set;
    logic [127:0] value;  // set: absolute T; step: signed step
    logic [127:0] rate;
  } change_t;

  typedef struct {
    longint count;
    longint sec;
    logic [127:0] residual;
    longint skipped;
  } pulse_t;

  change_t changes[$];
  pulse_t expected_pulses[$];
  logic [127:0] model_t;
  logic [127:0] model_rate = ONE;
  bit model_valid = 1'b0;
  longint model_base = 0;
  logic [127:0] t_at[longint];
  bit valid_at[longint];

  // one model step per count, following the rules of the specification
  task automatic model_count(input longint n, input bit init);
    if (init) begin
      model_valid = 1'b0;
      changes.delete();
    end else if (changes.size() > 0 && changes[0].count == n) begin
      change_t c;
      c = changes.pop_front();
      model_rate = c.rate;
      if (c.is_set) begin
        // a set only moves the base second
        model_t = c.value;
        model_valid = 1'b1;
        model_base = longint'(model_t / SECOND);
      end else begin
        model_t = model_t + c.rate + c.value;
        if (model_valid && longint'(model_t / SECOND) > model_base) add_pulse(n);
      end
    end else begin
      model_t = model_t + model_rate;
      if (model_valid && longint'(model_t / SECOND) > model_base) add_pulse(n);
    end
    t_at[n] = model_t;
    valid_at[n] = model_valid;
  endtask

  task automatic add_pulse(input longint n);
    pulse_t p;
    p.count = n;
    p.sec = longint'(model_t / SECOND);
    p.residual = model_t % SECOND;
    p.skipped = p.sec - model_base - 1;
    model_base = p.sec;
    expected_pulses.push_back(p);
  endtask

  // -------------------------------------------------------------------------
  // Block summaries and the mitigation flags of each epoch report
  // -------------------------------------------------------------------------
  logic [3:0] l1_table[longint];
  logic [3:0] l5_table[longint];

  function automatic logic [3:0] summary_of(input int band, input longint block);
    if (band == 0) return l1_table.exists(block) ? l1_table[block] : 4'd0;
    return l5_table.exists(block) ? l5_table[block] : 4'd0;
  endfunction

  typedef struct {
    longint number;
    logic [3:0] flags;
  } report_t;

  // the gathering rule of the specification, per band
  bit model_enable = 1'b0;
  logic [3:0] pool[2] = '{4'd0, 4'd0};
  bit open[2] = '{1'b0, 1'b0};
  longint open_number[2];
  longint open_block[2];
  logic [3:0] open_flags[2];
  bit last_seen[2] = '{1'b0, 1'b0};
  longint last_block[2];
  report_t wanted[2][$];
  int reports_checked = 0;
  int nonzero_reports = 0;

  task automatic want_report(input int band, input longint number, input logic [3:0] flags);
    report_t r;
    r.number = number;
    r.flags  = flags;
    wanted[band].push_back(r);
  endtask

  task automatic model_epoch(input int band, input longint number, input longint block);
    if (open[band]) begin
      // the block already belongs to the epoch that waits for it
      want_report(band, number, 4'd0);
    end else if (last_seen[band] && last_block[band] >= block) begin
      want_report(band, number, pool[band]);
      pool[band] = 4'd0;
    end else begin
      open[band] = 1'b1;
      open_number[band] = number;
      open_block[band] = block;
      open_flags[band] = pool[band];
      pool[band] = 4'd0;
    end
  endtask

  task automatic model_summary(input int band, input longint block, input logic [3:0] value);
    last_seen[band]  = 1'b1;
    last_block[band] = block;
    if (open[band] && block >= open_block[band]) begin
      want_report(band, open_number[band], open_flags[band] | value);
      open[band] = 1'b0;
    end else if (model_enable || open[band]) begin
      pool[band] |= value;
    end
  endtask

  task automatic check_report(input int band, input longint number, input logic [3:0] flags);
    int found;
    found = -1;
    for (int k = 0; k < wanted[band].size(); k++) begin
      if (found < 0 && wanted[band][k].number == number) found = k;
    end
    if (found < 0) begin
      fail($sformatf("band %0d: mitigation report for epoch %0d not expected", band, number));
    end else begin
      if (flags != wanted[band][found].flags)
        fail($sformatf("band %0d epoch %0d: mitigation flags %b, expected %b", band, number, flags,
                       wanted[band][found].flags));
      if (flags != 0) nonzero_reports++;
      reports_checked++;
      wanted[band].delete(found);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (epoch_valid && !time_break) begin
        longint n;
        n = epoch_data[95:32];
        if (epoch_data[199:192] != 0) fail($sformatf("epoch at %0d carries flags %h", n, epoch_data[199:192]));
        model_epoch(0, longint'(epoch_data[31:0]), n / 2048);
        if (L5_EN != 0) model_epoch(1, longint'(epoch_data[31:0]), n / 1024);
      end
      if (count_valid && fe_restart) begin
        for (int band = 0; band < 2; band++) begin
          pool[band] = 4'd0;
          open[band] = 1'b0;
          last_seen[band] = 1'b0;
        end
      end
      if (l1_summary_valid) model_summary(0, count / 2048, l1_summary);
      if (l5_summary_valid) model_summary(1, count / 1024, l5_summary);
      if (!model_enable) begin
        for (int band = 0; band < 2; band++) if (!open[band]) pool[band] = 4'd0;
      end
      if (reg_req_valid && reg_req_write && reg_req_addr == BASE) model_enable = reg_req_wdata[0];
      if (l1_mit_valid) check_report(0, longint'(l1_mit_number), l1_mit_flags);
      if (l5_mit_valid) begin
        if (L5_EN == 0) fail("L5 mitigation report in the L1 build");
        else check_report(1, longint'(l5_mit_number), l5_mit_flags);
      end
    end
  end

  task automatic check_reports_done();
    repeat (10) @(posedge clk);
    for (int band = 0; band < 2; band++) begin
      for (int k = 0; k < wanted[band].size(); k++)
        fail($sformatf("band %0d: no mitigation report for epoch %0d", band, wanted[band][k].number));
    end
  endtask

  // -------------------------------------------------------------------------
  // Stream driver, shaped like the front end's core side: L5 with the count,
  // L1 one cycle after the odd count
  // -------------------------------------------------------------------------
  longint next_count = 0;
  longint live = -1;
  int density = 50;
  bit streaming = 1'b0;
  bit restart_request = 1'b0;
  longint restart_count = 0;
  bit stream_known = 1'b0;
  bit l1_pending = 1'b0;
  longint l1_pending_index;
  bit hold_stream = 1'b0;
  longint hold_count = 0;
  bit step_now = 1'b0;
  wire stream_held = hold_stream && next_count >= hold_count;

  always @(posedge clk) begin
    count_valid <= 1'b0;
    l5_stream_valid <= 1'b0;
    l1_stream_valid <= 1'b0;
    fe_restart <= 1'b0;
    l1_summary_valid <= 1'b0;
    l5_summary_valid <= 1'b0;
    if (l1_pending) begin
      l1_stream_valid <= 1'b1;
      l1_stream_index <= l1_pending_index;
      l1_pending = 1'b0;
    end
    if (!rst_n) begin
      stream_known = 1'b0;
    end else if (streaming && (step_now || (!stream_held && $urandom_range(99) < density))) begin
      bit init;
      step_now = 1'b0;
      init = !stream_known || restart_request;
      if (restart_request) begin
        next_count = restart_count;
        fe_restart <= stream_known;
        restart_request = 1'b0;
      end
      stream_known = 1'b1;
      count_valid <= 1'b1;
      count <= next_count;
      if (L5_EN != 0) begin
        l5_stream_valid <= 1'b1;
        l5_stream_index <= next_count;
      end
      if (next_count % 2 == 1) begin
        l1_pending = 1'b1;
        l1_pending_index = next_count / 2;
      end
      // block summaries with the last count of each block
      if (next_count % 2048 == 2047) begin
        l1_summary_valid <= 1'b1;
        l1_summary <= summary_of(0, next_count / 2048);
      end
      if (L5_EN != 0 && next_count % 1024 == 1023) begin
        l5_summary_valid <= 1'b1;
        l5_summary <= summary_of(1, next_count / 1024);
      end
      model_count(next_count, init);
      live = next_count;
      next_count++;
    end
  end

  // -------------------------------------------------------------------------
  // Front end PPS stage model
  // -------------------------------------------------------------------------
  longint fe_target = -1;
  bit fe_late = 1'b0;
  int pulses_requested = 0;
  longint request_counts[$];

  always @(posedge clk) begin
    pps_done_valid <= 1'b0;
    if (!rst_n) begin
      fe_target = -1;
      pps_req_ready <= 1'b0;
    end else begin
      pps_req_ready <= (fe_target < 0) && ($urandom_range(3) == 0);
      if (pps_req_valid && pps_req_ready) begin
        fe_target = pps_req_count;
        fe_late = (live > fe_target);
        pulses_requested++;
        request_counts.push_back(pps_req_count);
        if (pps_req_width != 32'd1234) fail($sformatf("PPS width %0d", pps_req_width));
      end else if (fe_target >= 0 && live >= fe_target) begin
        pps_done_valid <= 1'b1;
        pps_done_late <= fe_late;
        fe_target = -1;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Epoch monitor
  // -------------------------------------------------------------------------
  longint epoch_start = 0;
  longint epoch_period = 40920;
  longint l1_marks[$];
  longint l5_marks[$];
  int epochs_seen = 0;
  longint epoch_numbers[$];
  logic [5:0] epoch_flags[$];
  bit check_epoch_time = 1'b1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (epoch_enable && l1_stream_valid && l1_stream_index == l1_epoch_index) begin
        longint e;
        e = longint'(l1_epoch_number);
        l1_marks.push_back(l1_stream_index);
        if (epoch_start + e * epoch_period != 2 * longint'(l1_epoch_index))
          fail($sformatf("L1 epoch %0d at index %0d", e, l1_epoch_index));
      end
      if (L5_EN != 0 && epoch_enable && l5_stream_valid && l5_stream_index == l5_epoch_index) begin
        longint e;
        e = longint'(l5_epoch_number);
        l5_marks.push_back(l5_stream_index);
        if (epoch_start + e * epoch_period != longint'(l5_epoch_index))
          fail($sformatf("L5 epoch %0d at index %0d", e, l5_epoch_index));
      end
      if (L5_EN == 0 && (l5_epoch_index != 0 || l5_epoch_number != 0)) fail("L5 epoch outputs in the L1 build");
      if (epoch_valid) begin
        longint e, n;
        logic [127:0] t;
        e = longint'(epoch_data[31:0]);
        n = epoch_data[95:32];
        epochs_seen++;
        epoch_numbers.push_back(e);
        epoch_flags.push_back(epoch_data[191:186]);
        if (n != epoch_start + e * epoch_period) fail($sformatf("epoch %0d count %0d", e, n));
        if (!t_at.exists(n)) begin
          fail($sformatf("epoch %0d at count %0d never streamed", e, n));
        end else if (check_epoch_time) begin
          t = 128'(epoch_data[127:96]) * SECOND + 128'(epoch_data[185:128]);
          if (epoch_data[186] != valid_at[n]) fail($sformatf("epoch %0d time valid flag", e));
          if (valid_at[n] && t != t_at[n]) fail($sformatf("epoch %0d time %0h, model %0h", e, t, t_at[n]));
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Register access
  // -------------------------------------------------------------------------
  task automatic reg_access(input bit write, input [7:0] offset, input [31:0] wdata,
                            output [31:0] rdata, output bit error);
    int wait_cycles;
    @(posedge clk);
    reg_req_valid <= 1'b1;
    reg_req_write <= write;
    reg_req_addr  <= BASE + {8'd0, offset};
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
    rdata = reg_rsp_rdata;
    error = reg_rsp_error;
  endtask

  task automatic reg_read(input [7:0] offset, output [31:0] rdata);
    bit error;
    reg_access(1'b0, offset, 32'd0, rdata, error);
    if (error) fail($sformatf("read of 0x%02h refused", offset));
  endtask

  task automatic reg_write(input [7:0] offset, input [31:0] wdata);
    bit error;
    logic [31:0] rdata;
    reg_access(1'b1, offset, wdata, rdata, error);
    if (error) fail($sformatf("write of 0x%02h refused", offset));
  endtask

  task automatic expect_write_error(input [7:0] offset, input [31:0] wdata);
    bit error;
    logic [31:0] rdata;
    reg_access(1'b1, offset, wdata, rdata, error);
    if (!error) fail($sformatf("write of %0h to 0x%02h not refused", wdata, offset));
  endtask

  // -------------------------------------------------------------------------
  // Time changes
  // -------------------------------------------------------------------------
  task automatic wait_count(input longint n);
    while (live < n) @(posedge clk);
  endtask

  task automatic write_change(input longint n, input logic [127:0] value, input int rate_offset);
    longint sec;
    logic [127:0] sub;
    sec = longint'(value / SECOND);
    sub = value % SECOND;
    reg_write(8'h40, n[31:0]);
    reg_write(8'h44, n[63:32]);
    reg_write(8'h48, sec[31:0]);
    reg_write(8'h4c, sub[31:0]);
    reg_write(8'h50, sub[63:32]);
    reg_write(8'h54, rate_offset);
  endtask

  function automatic logic [127:0] rate_word(input int rate_offset);
    return ONE + {{96{rate_offset[31]}}, rate_offset};
  endfunction

  task automatic status_check(input bit refused_expected, input string what);
    logic [31:0] status;
    reg_read(8'h04, status);
    if (status[3] != refused_expected) fail($sformatf("%s: REFUSED is %0d", what, status[3]));
    if (status[3]) reg_write(8'h04, 32'h8);
  endtask

  // time set at count n to T = value
  task automatic time_set(input longint n, input logic [127:0] value, input int rate_offset);
    change_t c;
    write_change(n, value, rate_offset);
    c.count = n;
    c.is_set = 1'b1;
    c.value = value;
    c.rate = rate_word(rate_offset);
    changes.push_back(c);
    reg_write(8'h58, 32'd1);
    repeat (6) @(posedge clk);
    status_check(1'b0, "time set");
  endtask

  // steering step at count n: signed step in 2^-32 sample, new rate
  task automatic time_steer(input longint n, input longint step_samples, input int rate_offset);
    change_t c;
    logic [127:0] step;
    step = {{64{step_samples[63]}}, step_samples} << 32;
    // the register form is whole seconds (two's complement) and a positive part
    write_change(n, (step + (SECOND << 32)) % (SECOND << 32), rate_offset);
    c.count = n;
    c.is_set = 1'b0;
    c.value = step;
    c.rate = rate_word(rate_offset);
    changes.push_back(c);
    reg_write(8'h58, 32'd2);
    repeat (6) @(posedge clk);
    status_check(1'b0, "steering");
  endtask

  task automatic wait_change_done();
    logic [31:0] status;
    do begin
      reg_read(8'h04, status);
    end while (status[2]);
  endtask

  // predicted first count where T reaches second k, at a constant rate
  function automatic longint crossing(input longint from_count, input logic [127:0] from_t,
                                     input logic [127:0] rate, input longint k);
    logic [127:0] need;
    need = k * SECOND - from_t;
    return from_count + longint'((need + rate - 1) / rate);
  endfunction

  // -------------------------------------------------------------------------
  // PPS checks through the registers
  // -------------------------------------------------------------------------
  int pulses_checked = 0;

  task automatic check_pulses();
    logic [31:0] sec, count_lo, count_hi, frac, samples, skipped, flags;
    // every expected pulse before the live count must have been reported
    while (expected_pulses.size() > 0 && expected_pulses[0].count + 200 < live) begin
      pulse_t p;
      p = expected_pulses.pop_front();
      if (request_counts.size() == 0) begin
        fail($sformatf("no PPS request for count %0d (second %0d)", p.count, p.sec));
        continue;
      end
      if (request_counts[0] != p.count)
        fail($sformatf("PPS request at %0d, expected %0d", request_counts[0], p.count));
      void'(request_counts.pop_front());
      pulses_checked++;
      if (expected_pulses.size() == 0 || expected_pulses[0].count + 200 >= live) begin
        reg_read(8'h64, sec);
        reg_read(8'h68, count_lo);
        reg_read(8'h6c, count_hi);
        reg_read(8'h70, frac);
        reg_read(8'h74, samples);
        reg_read(8'h78, skipped);
        reg_read(8'h7c, flags);
        if (sec != p.sec[31:0] || {count_hi, count_lo} != p.count ||
            {samples, frac} != p.residual[63:0] || skipped != p.skipped[31:0] || flags[0])
          fail($sformatf("PPS report sec %0d count %0d residual %0h skipped %0d late %0d, expected %0d %0d %0h %0d",
                         sec, {count_hi, count_lo}, {samples, frac}, skipped, flags[0], p.sec, p.count,
                         p.residual, p.skipped));
      end
    end
  endtask

  // -------------------------------------------------------------------------
  // Tests
  // -------------------------------------------------------------------------
  task automatic start_stream(input longint first);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    next_count = first;
    streaming = 1'b1;
    wait_count(first + 10);
  endtask

  task automatic program_epochs(input longint start, input longint period);
    epoch_start = start;
    epoch_period = period;
    reg_write(8'h08, start[31:0]);
    reg_write(8'h0c, start[63:32]);
    reg_write(8'h10, period[31:0]);
  endtask

  task automatic test_epochs();
    int count_before;
    logic [31:0] number;
    start_stream(1000);
    // register rules
    expect_write_error(8'h08, 32'd1);
    expect_write_error(8'h10, 32'd40918);
    expect_write_error(8'h10, 32'd40921);
    expect_write_error(8'h50, 32'd40920000);
    expect_write_error(8'h14, 32'd0);
    expect_write_error(8'hfc, 32'd0);
    time_set(live + 5000, 128'd1000 * SECOND + 128'd12345 * ONE + 128'd777, 32'sd1000);
    program_epochs(30000, 40922);
    reg_write(8'h00, 32'h1);
    wait_count(30000 + 3 * 40922 + 100);
    if (epochs_seen != 4) fail($sformatf("%0d epochs, expected 4", epochs_seen));
    if (l1_marks.size() != 4) fail($sformatf("%0d L1 marks", l1_marks.size()));
    if (L5_EN != 0 && l5_marks.size() != 4) fail($sformatf("%0d L5 marks", l5_marks.size()));
    // catch-up: a start far in the past, one period per cycle
    reg_write(8'h00, 32'h0);
    program_epochs(2000, 40920);
    count_before = epochs_seen;
    epoch_numbers.delete();
    epoch_flags.delete();
    reg_write(8'h00, 32'h1);
    repeat (10) @(posedge clk);
    reg_read(8'h14, number);
    if (longint'(number) != (live - 2000) / 40920 + 1 && longint'(number) != (live - 2000) / 40920 + 2)
      fail($sformatf("catch-up to epoch %0d at count %0d", number, live));
    wait_count(2000 + longint'(number) * 40920 + 2 * 40920 + 10);
    if (epochs_seen != count_before + 3 || epoch_numbers[0] != longint'(number))
      fail($sformatf("after catch-up: %0d epochs, first number %0d", epochs_seen - count_before,
                     epoch_numbers.size() > 0 ? epoch_numbers[0] : -1));
    else if (epoch_flags[0] != 6'b000111 || epoch_flags[1] != 6'b000001)
      fail($sformatf("epoch flags after catch-up %b %b", epoch_flags[0], epoch_flags[1]));
  endtask

  task automatic test_break();
    logic [31:0] status, number;
    int breaks;
    start_stream(500);
    time_set(live + 4500, 128'd77 * SECOND, 0);
    program_epochs(20000, 40920);
    reg_write(8'h00, 32'h1);
    wait_count(20000 + 40920 + 50);
    if (epochs_seen != 2) fail($sformatf("%0d epochs before the break", epochs_seen));
    reg_read(8'h04, status);
    if (status[0] || !status[1]) fail($sformatf("TIME_STATUS %h before the break", status));
    // restart the count behind the tracker's back
    breaks = break_pulses;
    restart_count = 300;
    restart_request = 1'b1;
    while (restart_request) @(posedge clk);
    repeat (4) @(posedge clk);
    if (break_pulses != breaks + 1 || break_irqs != breaks + 1) fail("time break not signalled");
    reg_read(8'h04, status);
    if (!status[0] || status[1]) fail($sformatf("TIME_STATUS %h after the break", status));
    reg_read(8'h14, number);
    if (number != 0) fail($sformatf("epoch number %0d after the break", number));
    reg_write(8'h04, 32'h1);
    reg_read(8'h04, status);
    if (status[0]) fail("TIME_BREAK not cleared");
    // epochs resume on the new count, without time
    wait_count(20000 + 40920 + 50);
    if (epochs_seen != 4) fail($sformatf("%0d epochs after the break", epochs_seen));
    if (epoch_numbers[2] != 0 || epoch_numbers[3] != 1) fail("epoch numbers after the break");
    // a step while time is not valid is refused
    write_change(live + 5000, 0, 0);
    reg_write(8'h58, 32'd2);
    repeat (6) @(posedge clk);
    status_check(1'b1, "step without time");
  endtask

  always @(posedge clk) begin
    if (rst_n && time_break) break_pulses++;
    if (rst_n && irq_event[0]) break_irqs++;
    if (rst_n && (irq_event & ~`CPG_IRQ_W'h1c001) != 0) fail($sformatf("interrupt bits %h", irq_event));
  end

  // PPS with steering steps next to the pulse
  task automatic pps_case(input int offset, input longint step, input int new_rate, input string name,
                          input int rate_offset = 32'sd87654321, input int fraction = 12345);
    longint n_set, n_pps, k;
    logic [127:0] t_set;
    n_set = live + 4500;
    k = 500 + longint'(pulses_checked);
    t_set = k * SECOND - 128'd9000 * ONE + 128'(fraction);
    time_set(n_set, t_set, rate_offset);
    n_pps = crossing(n_set, t_set, rate_word(rate_offset), k);
    wait_count(n_set + 10);
    wait_change_done();
    time_steer(n_pps + longint'(offset), step, new_rate);
    wait_count(n_pps + 4 * 4096);
    check_pulses();
    $display("%s: pulse expected near %0d, %0d pulses checked", name, n_pps, pulses_checked);
  endtask

  task automatic test_pps();
    logic [31:0] status;
    start_stream(100);
    reg_write(8'h60, 32'd1234);
    reg_write(8'h00, 32'h2);
    // steps of 200 samples at N_pps - 1, N_pps and N_pps + 1
    pps_case(-1, 200, 0, "forward at N-1");
    pps_case(0, 200, -5000, "forward at N");
    pps_case(1, 200, 0, "forward at N+1");
    pps_case(-1, -200, 0, "backward at N-1");
    pps_case(0, -200, 1000, "backward at N");
    pps_case(1, -200, 0, "backward at N+1");
    // nominal rate and whole samples, so T lands exactly on the second
    pps_case(-2000, 0, 0, "exact second", 0, 0);
    // a forward step over two and a half seconds fires once, with two skipped
    pps_case(-3000, SAMPLES_PER_SECOND * 5 / 2, 0, "forward over seconds");
    // a step too close is refused, and so is one while another is pending
    write_change(live + 4000, 0, 0);
    reg_write(8'h58, 32'd2);
    repeat (6) @(posedge clk);
    status_check(1'b1, "step too close");
    time_steer(live + 9000, 5, 0);
    expect_write_error(8'h40, 32'd0);
    reg_write(8'h58, 32'd2);
    repeat (6) @(posedge clk);
    reg_read(8'h04, status);
    if (!status[3]) fail("second step while one is pending not refused");
    reg_write(8'h04, 32'h8);
    wait_change_done();
    wait_count(live + 8 * 4096);
    check_pulses();
    if (pulses_checked != 8) fail($sformatf("%0d pulses checked, expected 8", pulses_checked));
    if (expected_pulses.size() != 0 || request_counts.size() != 0)
      fail($sformatf("%0d pulses expected and %0d requested left over", expected_pulses.size(),
                     request_counts.size()));
  endtask

  // A set to an earlier second than the last pulse starts the order again
  int pps_irqs = 0;

  always @(posedge clk) begin
    if (rst_n && irq_event[`CPG_IRQ_PPS]) pps_irqs++;
  end

  task automatic set_back_case(input longint k, input longint back);
    longint n_set, n_pps, j;
    logic [127:0] t_set;
    int checked, irqs;
    checked = pulses_checked;
    irqs = pps_irqs;

    // second K + 1 fires
    n_set = live + 4500;
    t_set = 128'(k + 1) * SECOND - 128'd9000 * ONE + 128'd777;
    time_set(n_set, t_set, 32'sd4321);
    n_pps = crossing(n_set, t_set, rate_word(32'sd4321), k + 1);
    wait_count(n_pps + 4 * 4096);
    wait_change_done();
    check_pulses();

    // set to second J, then J + 1 fires
    j = k - back;
    n_set = live + 4500;
    t_set = 128'(j + 1) * SECOND - 128'd7000 * ONE + 128'd31;
    time_set(n_set, t_set, -32'sd6789);
    n_pps = crossing(n_set, t_set, rate_word(-32'sd6789), j + 1);
    wait_count(n_pps + 4 * 4096);
    wait_change_done();
    check_pulses();

    if (pulses_checked != checked + 2)
      fail($sformatf("K %0d, J %0d: %0d pulses checked, expected 2", k, j, pulses_checked - checked));
    if (pps_irqs != irqs + 2)
      fail($sformatf("K %0d, J %0d: %0d PPS interrupts, expected 2", k, j, pps_irqs - irqs));
    $display("K %0d, J %0d: second %0d at %0d after second %0d", k, j, j + 1, n_pps, k + 1);
  endtask

  task automatic test_pps_set_back();
    start_stream(100);
    reg_write(8'h60, 32'd1234);
    reg_write(8'h00, 32'h2);
    set_back_case(700, 1);
    set_back_case(900, 500);
    if (pulses_checked != 4) fail($sformatf("%0d pulses checked, expected 4", pulses_checked));
    if (expected_pulses.size() != 0 || request_counts.size() != 0)
      fail($sformatf("%0d pulses expected and %0d requested left over", expected_pulses.size(),
                     request_counts.size()));
  endtask

  // PPS_EN set again near a second the look-ahead found while it was clear
  task automatic enable_case(input int offset, input longint k, input string name);
    longint n_set, n_pps;
    logic [127:0] t_set;
    reg_write(8'h00, 32'h0);
    n_set = live + 4500;
    t_set = k * SECOND - 128'd9000 * ONE + 128'd5;
    time_set(n_set, t_set, -32'sd20000);
    n_pps = crossing(n_set, t_set, rate_word(-32'sd20000), k);
    wait_count(n_pps - longint'(offset));
    if (request_counts.size() != 0) fail($sformatf("%s: PPS request while PPS_EN was clear", name));
    reg_write(8'h00, 32'h2);
    wait_count(n_pps + 4 * 4096);
    if (offset > 0) begin
      check_pulses();
    end else begin
      if (expected_pulses.size() != 1 || expected_pulses[0].count != n_pps)
        fail($sformatf("%s: model has %0d pulses, expected one at %0d", name, expected_pulses.size(), n_pps));
      expected_pulses.delete();
      if (request_counts.size() != 0)
        fail($sformatf("%s: PPS request at %0d for a second already passed", name, request_counts[0]));
    end
    $display("%s: second %0d at %0d, %0d pulses checked", name, k, n_pps, pulses_checked);
  endtask

  task automatic test_pps_enable();
    start_stream(100);
    reg_write(8'h60, 32'd1234);
    enable_case(3980, 500, "set 3980 before the second");
    enable_case(200, 501, "set 200 before the second");
    enable_case(-20, 502, "set 20 after the second");
    enable_case(-3000, 503, "set 3000 after the second");
    if (pulses_checked != 2) fail($sformatf("%0d pulses checked, expected 2", pulses_checked));
    if (pulses_requested != 2) fail($sformatf("%0d pulses requested, expected 2", pulses_requested));
  endtask

  // PPS_EN set within a cycle of a pending second's count. The stream stops
  // short of the second, and the write request and the count are then placed
  // on chosen cycles, the count `lead` cycles after the write request.
  task automatic enable_edge_case(input int lead, input longint k);
    longint n_set, n_pps;
    logic [127:0] t_set;
    int write_at, step_at;
    bit answered;
    reg_write(8'h00, 32'h0);
    n_set = live + 4500;
    t_set = k * SECOND - 128'd9000 * ONE + 128'd5;
    time_set(n_set, t_set, -32'sd20000);
    n_pps = crossing(n_set, t_set, rate_word(-32'sd20000), k);
    hold_count = n_pps;
    hold_stream = 1'b1;
    wait_count(n_pps - 1);
    repeat (64) @(posedge clk);
    if (request_counts.size() != 0) fail($sformatf("lead %0d: PPS request while PPS_EN was clear", lead));

    // write request sampled at the edge after negedge write_at, the count at
    // the edge after negedge step_at + 1
    write_at = 4;
    step_at  = write_at + lead - 1;
    answered = 1'b0;
    for (int t = 0; t <= write_at + 8; t++) begin
      @(negedge clk);
      reg_req_valid = (t == write_at);
      reg_req_write = 1'b1;
      reg_req_addr  = BASE;
      reg_req_wdata = 32'h2;
      if (t == step_at) step_now = 1'b1;
      if (reg_rsp_valid) begin
        answered = 1'b1;
        if (reg_rsp_error) fail($sformatf("lead %0d: TIME_CTRL write refused", lead));
      end
    end
    if (!answered) fail($sformatf("lead %0d: TIME_CTRL write not answered", lead));
    if (live != n_pps) fail($sformatf("lead %0d: live count %0d, expected %0d", lead, live, n_pps));

    // the fe side takes the target while the count stands at the second
    repeat (64) @(posedge clk);
    hold_stream = 1'b0;
    wait_count(n_pps + 300);
    if (lead >= 0) begin
      check_pulses();
    end else begin
      if (expected_pulses.size() != 1 || expected_pulses[0].count != n_pps)
        fail($sformatf("lead %0d: model has %0d pulses, expected one at %0d", lead,
                       expected_pulses.size(), n_pps));
      expected_pulses.delete();
      if (request_counts.size() != 0) begin
        fail($sformatf("lead %0d: PPS request at %0d for a second already reached", lead,
                       request_counts[0]));
        request_counts.delete();
      end
    end
    $display("lead %0d: second %0d at %0d, %0d pulses checked", lead, k, n_pps, pulses_checked);
  endtask

  task automatic test_pps_enable_edge();
    start_stream(100);
    reg_write(8'h60, 32'd1234);
    for (int lead = -3; lead <= 2; lead++) enable_edge_case(lead, 600 + longint'(lead));
    if (pulses_checked != 3) fail($sformatf("%0d pulses checked, expected 3", pulses_checked));
    if (pulses_requested != 3) fail($sformatf("%0d pulses requested, expected 3", pulses_requested));
  endtask

  // events are tagged a little behind the live count, as the crossing does
  task automatic test_events();
    longint tags[$];
    logic [31:0] ready, lo, hi, sec, frac, samples, flags;
    start_stream(4000);
    time_set(live + 5000, 128'd3 * SECOND + 128'd5 * ONE, -32'sd3000);
    wait_count(live + 5100);
    for (int i = 0; i < 10; i++) begin
      longint tag;
      wait_count(live + 20 + longint'($urandom_range(200)));
      @(posedge clk);
      tag = live - 3 - longint'($urandom_range(6));
      event_valid <= 1'b1;
      event_count <= tag;
      @(posedge clk);
      event_valid <= 1'b0;
      if (i < 8) tags.push_back(tag);
    end
    wait_count(live + 200);
    reg_read(8'h80, ready);
    if (ready[3:0] != 8 || !ready[8]) fail($sformatf("EVENT_STATUS %h", ready));
    foreach (tags[k]) begin
      reg_read(8'h84, lo);
      reg_read(8'h88, hi);
      reg_read(8'h8c, sec);
      reg_read(8'h90, frac);
      reg_read(8'h94, samples);
      reg_read(8'h98, flags);
      if ({hi, lo} != tags[k]) fail($sformatf("event %0d count %0d, expected %0d", k, {hi, lo}, tags[k]));
      if (!flags[0] || 128'(sec) * SECOND + 128'({samples, frac}) != t_at[tags[k]])
        fail($sformatf("event %0d time wrong", k));
      reg_write(8'h9c, 32'd1);
    end
    reg_read(8'h80, ready);
    if (ready[3:0] != 0) fail("events left after popping");
    reg_write(8'h04, 32'h10);
    reg_read(8'h80, ready);
    if (ready[8]) fail("event overflow not cleared");
  endtask

  // registers read time at the latched count
  task automatic test_snapshot();
    logic [31:0] lo, hi, sec, frac, samples;
    start_stream(100);
    time_set(live + 5000, 128'd42 * SECOND + 128'd40919990 * ONE, 32'sd123456);
    wait_count(live + 5100);
    for (int i = 0; i < 5; i++) begin
      reg_read(8'h20, lo);
      reg_read(8'h24, hi);
      reg_read(8'h28, sec);
      reg_read(8'h2c, frac);
      reg_read(8'h30, samples);
      if (!t_at.exists({hi, lo}) || 128'(sec) * SECOND + 128'({samples, frac}) != t_at[{hi, lo}])
        fail($sformatf("time at count %0d: %0d s %0h, model %0h", {hi, lo}, sec, {samples, frac},
                       t_at[{hi, lo}]));
      wait_count(live + 17);
    end
  endtask

  // Summaries around epochs at the end, middle and start of their blocks, the
  // trackers set again inside a waiting epoch's block, and a time break while
  // an epoch waits
  task automatic wait_offset(input longint low, input longint high);
    while (live % 2048 < low || live % 2048 > high) @(posedge clk);
  endtask

  task automatic test_mitigation();
    longint first, n_a, n_b, period;
    int seen;
    density = 80;
    start_stream(100);
    for (longint b = 0; b < 200; b++) begin
      l1_table[b] = ($urandom_range(2) == 0) ? 4'd0 : 4'($urandom_range(1, 15));
      l5_table[2*b] = ($urandom_range(2) == 0) ? 4'd0 : 4'($urandom_range(1, 15));
      l5_table[2*b+1] = ($urandom_range(2) == 0) ? 4'd0 : 4'($urandom_range(1, 15));
    end

    // the first epoch ends its block, so its summary comes before the report
    first = (live / 2048 + 5) * 2048 + 2046;
    period = 41944;
    l1_table[first / 2048] = 4'b0001;
    l1_table[first / 2048 - 1] = 4'b0010;
    l1_table[(first + period) / 2048] = 4'b0000;
    l1_table[(first + period) / 2048 + 1] = 4'b1000;
    program_epochs(first, period);
    wait_offset(900, 1100);
    reg_write(8'h00, 32'h1);
    wait_count(first + 3 * period + 8);
    seen = epochs_seen;
    if (seen != 4) fail($sformatf("%0d epochs before the restart of the trackers", seen));

    // EPOCH_EN set again while epoch 3 waits, with the next epoch in its blocks
    n_a = first + 3 * period;
    n_b = n_a + 96;
    if (n_a % 2048 + 96 >= 2048 || n_a % 1024 + 96 >= 1024) fail("epoch 3 too close to its block end");
    reg_write(8'h00, 32'h0);
    program_epochs(n_b, 40920);
    reg_write(8'h00, 32'h1);
    wait_count(n_b + 2 * 40920 + 8);
    if (epochs_seen != seen + 3) fail($sformatf("%0d epochs after the restart", epochs_seen - seen));

    // a time break while epoch 2 of the new series waits for its block
    if ((n_b + 2 * 40920) % 2048 > 1900) fail("epoch before the break too close to its block end");
    program_epochs(3 * 2048, 40920);
    restart_count = 300;
    restart_request = 1'b1;
    while (restart_request) @(posedge clk);
    wait_count(3 * 2048 + 40920 + 2048 + 16);
    if (epochs_seen != seen + 5) fail($sformatf("%0d epochs in all after the break", epochs_seen - seen));
    check_reports_done();
    // eight epochs are closed on both bands, and the one cut by the break may
    // have closed on L5 already
    if (reports_checked < (L5_EN != 0 ? 16 : 8) || reports_checked > (L5_EN != 0 ? 17 : 8))
      fail($sformatf("%0d mitigation reports checked", reports_checked));
    if (nonzero_reports == 0) fail("no mitigation report with a flag set");
    $display("%0d mitigation reports checked, %0d with flags", reports_checked, nonzero_reports);
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "epochs";
    $display("tb_time L5_EN=%0d test %s", L5_EN, test);
    case (test)
      "epochs": test_epochs();
      "break": test_break();
      "pps": test_pps();
      "pps_enable": test_pps_enable();
      "pps_set_back": test_pps_set_back();
      "pps_enable_edge": test_pps_enable_edge();
      "events": test_events();
      "snapshot": test_snapshot();
      "mitigation": test_mitigation();
      default: fail($sformatf("unknown test %s", test));
    endcase
    check_reports_done();
    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule

module tb_time_l1;
  tb_time #(.L5_EN(0)) u_tb ();
endmodule
