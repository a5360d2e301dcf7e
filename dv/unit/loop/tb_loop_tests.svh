// Tests of tb_loop, included in the testbench module

// Register map, reset values and refusals
task automatic test_regs();
  logic [31:0] value;
  reg_expect(GLOBAL + 16'h00, 32'h0000_0355);
  reg_expect(GLOBAL + 16'h04, 32'h0010_0818);
  reg_expect(GLOBAL + 16'h08, 32'd838861);
  reg_expect(GLOBAL + 16'h0c, 32'd6400);
  reg_expect(GLOBAL + 16'h10, 32'd16);
  reg_expect(GLOBAL + 16'h14, 32'h0000_2c80);
  for (int a = 'h20; a <= 'h48; a += 4) reg_expect(GLOBAL + 16'(a), 32'd0);

  // read and write back with the unused bits dropped
  reg_write(GLOBAL + 16'h00, 32'hffff_ffff);
  reg_expect(GLOBAL + 16'h00, 32'h0000_0fff);
  reg_write(GLOBAL + 16'h04, 32'hffff_ffff);
  reg_expect(GLOBAL + 16'h04, 32'h00ff_ffff);
  reg_write(GLOBAL + 16'h08, 32'hffff_ffff);
  reg_expect(GLOBAL + 16'h08, 32'h00ff_ffff);
  reg_write(GLOBAL + 16'h0c, 32'hffff_ffff);
  reg_expect(GLOBAL + 16'h0c, 32'h0000_ffff);
  reg_write(GLOBAL + 16'h10, 32'hffff_ffff);
  reg_expect(GLOBAL + 16'h10, 32'h0000_00ff);
  reg_write(GLOBAL + 16'h14, 32'hffff_ffff);
  reg_expect(GLOBAL + 16'h14, 32'h0000_ffff);

  // counters are read-only, gaps are unmapped
  for (int a = 'h20; a <= 'h48; a += 4) reg_expect_error(1'b1, GLOBAL + 16'(a));
  begin
    int gaps[5] = '{'h18, 'h1c, 'h4c, 'h80, 'hfc};
    foreach (gaps[i]) begin
      reg_expect_error(1'b0, GLOBAL + 16'(gaps[i]));
      reg_expect_error(1'b1, GLOBAL + 16'(gaps[i]));
    end
  end

  // channel registers
  for (int c = 0; c < NUM_CH; c += 7) begin
    logic [15:0] base;
    base = CHANNEL + 16'(64 * c);
    reg_expect(base + 16'h00, 32'h0000_1401);
    reg_expect(base + 16'h04, 32'd0);
    reg_expect(base + 16'h34, 32'd0);
    reg_expect(base + 16'h38, 32'd0);
    reg_write(base + 16'h00, 32'hffff_ffff);
    reg_expect(base + 16'h00, 32'h0001_1f1f);
    reg_write(base + 16'h00, 32'h0000_1401);
    reg_write(base + 16'h04, 32'hdead_beef);
    reg_expect(base + 16'h04, 32'hdead_beef);
    reg_write(base + 16'h08, 32'hffff_8123);
    reg_expect(base + 16'h08, 32'h0000_8123);
    for (int w = 4; w <= 10; w++) begin
      value = $urandom;
      reg_write(base + 16'(4 * w), value);
      reg_expect(base + 16'(4 * w), value);
    end
    reg_write(base + 16'h2c, 32'hffff_ffff);
    reg_expect(base + 16'h2c, 32'h003f_3f3f);
    reg_write(base + 16'h30, 32'hffff_ffff);
    reg_expect(base + 16'h30, 32'h3f3f_3f3f);
    reg_write(base + 16'h34, 32'hffff_ffff);
    reg_expect(base + 16'h34, 32'd0);
    reg_expect_error(1'b0, base + 16'h0c);
    reg_expect_error(1'b1, base + 16'h0c);
    reg_expect(base + 16'h3c, 32'd0);
    reg_expect_error(1'b1, base + 16'h3c);
    reg_expect_error(1'b1, base + 16'h38);
  end
  reg_expect_error(1'b0, CHANNEL + 16'(64 * NUM_CH));
  reg_expect_error(1'b1, CHANNEL + 16'(64 * NUM_CH) + 16'h04);
  reg_expect_error(1'b0, CHANNEL + 16'h0fc0);
endtask

// Any aiding word software may write
function automatic bit [3:0] random_word();
  return {1'($urandom % 2), 2'($urandom % 3), 1'($urandom % 2)};
endfunction

// Random dumps on several channels of every lane, checked bit for bit
task automatic test_random_phase(input int dumps_per_lane, input int channels_per_lane);
  int chans[NL][$];
  bit [7:0] runs[64];
  int periods[64];
  longint k[7];
  int s[7];

  // globals, chosen so that locks, bit sync and mismatches all happen
  model.cn0_avg  = $urandom % 8;
  model.amp_avg  = $urandom % 8;
  model.lock_avg = $urandom % 6;
  reg_write(GLOBAL + 16'h00, {20'd0, 4'(model.lock_avg), 4'(model.amp_avg), 4'(model.cn0_avg)});
  model.pl_ratio = 8 + $urandom % 40;
  model.lock_in  = $urandom % 4;
  model.lock_out = $urandom % 4;
  reg_write(GLOBAL + 16'h04, {8'd0, 8'(model.lock_out), 8'(model.lock_in), 8'(model.pl_ratio)});
  model.fl_thresh = $urandom % 4000000;
  reg_write(GLOBAL + 16'h08, 32'(model.fl_thresh));
  model.cl_thresh = $urandom % 8000;
  reg_write(GLOBAL + 16'h0c, 32'(model.cl_thresh));
  model.bs_thresh = $urandom % 4;
  reg_write(GLOBAL + 16'h10, 32'(model.bs_thresh));
  model.mm_window = $urandom % 12;
  model.mm_thresh = $urandom % 4;
  reg_write(GLOBAL + 16'h14, {16'd0, 8'(model.mm_thresh), 8'(model.mm_window)});
  wr_refuse_percent = ($urandom % 2 == 0) ? 0 : 5;
  wr_error_percent  = ($urandom % 2 == 0) ? 0 : 5;

  // channels
  for (int l = 0; l < NL; l++) begin
    for (int j = 0; j < channels_per_lane; j++) begin
      int c;
      int lengths[6] = '{1, 2, 4, 5, 10, 20};
      c = (l == 0) ? j : (l == 1) ? 12 + j : (l == 2) ? 24 + j : 30 + j;
      if (c >= NUM_CH) continue;
      chans[l].push_back(c);
      for (int i = 0; i < 7; i++) begin
        k[i] = longint'($urandom);
        s[i] = $urandom % 64;
      end
      set_coefficients(c, k, s, $urandom % 65536);
      set_control(c, ($urandom % 8 == 0) ? int'($urandom % 32) : lengths[$urandom%6],
                  ($urandom % 8 == 0) ? int'($urandom % 32) : lengths[$urandom%6], 1'($urandom % 2),
                  32'($urandom % 40));
      begin
        bit [127:0] truth[int];
        for (int w = 0; w < 8; w++) truth[w] = {$urandom, $urandom, $urandom, $urandom};
        load_ring(c, truth, 8, 0);
        if ($urandom % 4 == 0) ring_limit[c] = 1;
        model.words_limit[c] = ring_limit[c];
      end
      runs[c] = 8'($urandom);
      periods[c] = $urandom % 30;
      command(c, runs[c], 1, $urandom % 4, random_word());
    end
  end

  // let every ring fill before the first dump
  repeat (3000) @(posedge clk);

  fork
    begin : stress
      forever begin
        bit [191:0] entry;
        int lane;
        lane = $urandom % NL;
        if (!lane_busy[lane]) ctab_lookup(lane, $urandom % 64, entry, 1'($urandom));
        repeat ($urandom % 40) @(posedge clk);
      end
    end
    begin
      for (int l = 0; l < NL; l++) begin
        automatic int lane = l;
        fork
          begin
            for (int n = 0; n < dumps_per_lane && chans[lane].size() > 0; n++) begin
              int c;
              int roll;
              bit [17:0] flags;
              bit [7:0] rn;
              int ch_field;
              c = chans[lane][$urandom%chans[lane].size()];
              roll = $urandom % 200;
              flags = '0;
              rn = runs[c];
              ch_field = c;
              if (roll < 8) flags[0] = 1'b1;
              else if (roll < 12) flags[2] = 1'b1;
              else if (roll < 16) flags[1] = 1'b1;
              else if (roll < 20) rn = runs[c] + 8'd1;
              else if (roll < 22) ch_field = NUM_CH + $urandom % (64 - NUM_CH);
              else if (roll < 24) periods[c] += 3;
              else if (roll < 26) begin
                // restart or a new mode, with the channel idle in the loop
                repeat (200) @(posedge clk);
                if ($urandom % 2 == 1) begin
                  // a new stream starts at word 0, so the ring is rewound first
                  bit assist;
                  assist = model.assist_en[c];
                  set_control(c, model.int_len[c], model.sym_len[c], 1'b0, model.assist_start[c]);
                  repeat (100) @(posedge clk);
                  ring_head[c] = 0;
                  runs[c] = runs[c] + 8'd3;
                  command(c, runs[c], 1, $urandom % 4, random_word());
                  begin
                    int done_before;
                    done_before = fetch_done[c];
                    set_control(c, model.int_len[c], model.sym_len[c], assist,
                                32'(periods[c] + $urandom % 20));
                    if (assist) while (fetch_done[c] <= done_before) @(negedge clk);
                  end
                  repeat (20) @(posedge clk);
                end else if ($urandom % 2 == 1) begin
                  command(c, runs[c], 0, $urandom % 4);
                end else begin
                  aid_command(c, random_word(), 32'(periods[c] * 20 + 20 * ($urandom % 3)));
                end
                repeat (4) @(posedge clk);
                continue;
              end
              send_dump(lane, random_dump(ch_field, rn, periods[c], periods[c] * 20, flags));
              periods[c]++;
              if ($urandom % 8 == 0) repeat ($urandom % 100) @(posedge clk);
            end
          end
        join_none
      end
      wait fork;
    end
  join_any
  disable stress;
  repeat (300) @(posedge clk);
endtask

task automatic test_random();
  test_random_phase(1500, 3);
  check_counters();
endtask

// Stale, partial and invalid dumps change nothing
task automatic test_stale();
  longint k[7];
  int s[7];
  int lane;
  bit [191:0] entry_before;
  bit [191:0] entry_after;
  for (int i = 0; i < 7; i++) begin
    k[i] = longint'($urandom);
    s[i] = 20 + $urandom % 20;
  end
  set_coefficients(3, k, s, 7680);
  set_control(3, 4, 20, 1'b0, 0);
  command(3, 8'd40, 1, 3);
  lane = lane_of(3);
  for (int p = 0; p < 4; p++) send_dump(lane, random_dump(3, 8'd40, p, 100 + p, 18'd0));
  wait_idle(3);
  ctab_lookup(0, 3, entry_before, model.corr[3][`CPG_CORR_BLOCK_LSB]);

  // each of these falls into the integration of periods 4 to 7
  send_dump(lane, random_dump(3, 8'd41, 4, 104, 18'd0));
  send_dump(lane, random_dump(3, 8'd40, 4, 104, 18'd0));
  send_dump(lane, random_dump(3, 8'd40, 5, 105, 18'd2));
  send_dump(lane, random_dump(3, 8'd40, 6, 106, 18'd1));
  send_dump(lane, random_dump(3, 8'd40, 6, 106, 18'd4));
  send_dump(lane, random_dump(3, 8'd40, 7, 107, 18'd0));
  send_dump(lane, random_dump(60, 8'd40, 7, 107, 18'd0));
  wait_idle(3);
  ctab_lookup(1, 3, entry_after, model.corr[3][`CPG_CORR_BLOCK_LSB]);
  if (entry_after !== entry_before) fail("a discarded integration changed the correction");

  // the next integration is complete again
  for (int p = 8; p < 12; p++) send_dump(lane, random_dump(3, 8'd40, p, 100 + p, 18'd0));
  wait_idle(3);

  // a stopped channel takes nothing
  command(3, 8'd40, 2, 3);
  for (int p = 12; p < 16; p++) send_dump(lane, random_dump(3, 8'd40, p, 100 + p, 18'd0));
  wait_idle(3);
  ctab_lookup(2, 3, entry_after, model.corr[3][`CPG_CORR_BLOCK_LSB]);
  if (entry_after !== model.corr[3]) fail("a stopped channel changed its correction");
  if (model.counters[2] != 6 || model.counters[3] != 1 || model.counters[1] != 2 ||
        model.counters[5] != 1 || model.counters[4] != 2) begin
    fail($sformatf(
         "model counts stale %0d partial %0d invalid %0d discarded %0d",
         model.counters[2],
         model.counters[3],
         model.counters[1],
         model.counters[5]
         ));
  end

  // a START while the closing dump is in the intake or the integration stage
  // drops its integration, and the START leaves both entries zero
  for (int delay = 3; delay <= 43; delay += 40) begin
    int seen_before;
    command(3, 8'(42 + delay), 1, 3);
    for (int p = 0; p < 3; p++) send_dump(lane, random_dump(3, 8'(42 + delay), p, p, 18'd0));
    wait_idle(3);
    seen_before = lstat_seen;
    send_dump(lane, random_dump(3, 8'(42 + delay), 3, 3, 18'd0));
    repeat (delay) @(posedge clk);
    command(3, 8'd43, 1, 3);
    repeat (100) @(posedge clk);
    if (lstat_seen != seen_before) fail("an integration of a restarted channel was finished");
    void'(model.lstat_queue.pop_back());
    void'(model.lstat_channel_queue.pop_back());
    void'(expected_corr_queue.pop_back());
    model.counters[4]--;
    for (int parity = 0; parity < 2; parity++) begin
      ctab_lookup(3, 3, entry_after, 1'(parity));
      if (entry_after !== '0) fail("a dropped integration wrote its correction");
    end
  end

  // a time break stops every channel
  command(5, 8'd7, 1, 2);
  @(negedge clk);
  time_break = 1'b1;
  @(posedge clk);
  model.time_break();
  @(negedge clk);
  time_break = 1'b0;
  send_dump(lane, random_dump(5, 8'd7, 0, 0, 18'd0));
  send_dump(lane, random_dump(3, 8'd43, 0, 0, 18'd0));
  wait_idle(5);
  check_counters();
endtask

// Bit sync on data transitions, then integrations on the bit edge
task automatic test_bitsync();
  longint k[7];
  int s[7];
  int edge_at;
  bit [7:0] rn;
  logic [31:0] status;
  bit databit;
  edge_at = 7;
  rn = 8'd5;
  for (int i = 0; i < 7; i++) begin
    k[i] = 0;
    s[i] = 0;
  end
  model.bs_thresh = 6;
  reg_write(GLOBAL + 16'h10, 32'd6);
  set_coefficients(1, k, s, 7680);
  set_control(1, 1, 20, 1'b0, 0);
  command(1, rn, 1, 3);
  databit = 0;
  for (int p = 0; p < 900; p++) begin
    bit [751:0] d;
    if ((p % 20) == edge_at && $urandom % 2 == 1) databit = !databit;
    d = random_dump(1, rn, p, 3 * p, 18'd0);
    // prompt I carries the data bit, with an occasional noise flip
    d[144+:36] = 36'(databit ^ ($urandom % 40 == 0) ? -(longint'(1) << 30) : (longint'(1) << 30));
    send_dump(0, d);
    if (p == 400) begin
      wait_idle(1);
      reg_read(CHANNEL + 16'(64 * 1) + 16'h34, status);
      if (!status[16] || status[21:17] != 5'(edge_at)) begin
        fail($sformatf("no bit sync at edge %0d, STATUS %h", edge_at, status));
      end
      set_control(1, 20, 20, 1'b0, 0);
    end
  end
  wait_idle(1);
  check_counters();
endtask

// The ring runs dry, then is filled again
task automatic test_underrun();
  longint k[7];
  int s[7];
  bit [127:0] truth[int];
  logic [31:0] status;
  int done_before;
  example_coefficients(k, s);
  set_coefficients(2, k, s, 7680);
  for (int w = 0; w < 6; w++) truth[w] = {$urandom, $urandom, $urandom, $urandom};
  load_ring(2, truth, 6, 0);
  ring_limit[2] = 1;
  model.words_limit[2] = 1;
  set_control(2, 2, 1, 1'b1, 10);
  command(2, 8'd9, 1, 3);
  repeat (500) @(posedge clk);
  for (int p = 0; p < 300; p++) send_dump(0, random_dump(2, 8'd9, p, p, 18'd0));
  wait_idle(2);
  reg_read(CHANNEL + 16'(64 * 2) + 16'h34, status);
  if (!status[24] || irq_underrun_seen != 1) begin
    fail($sformatf("underrun not flagged, STATUS %h, %0d interrupts", status, irq_underrun_seen));
  end
  reg_write(CHANNEL + 16'(64 * 2) + 16'h34, 32'h0100_0000);
  model.underrun_sticky[2] = 0;
  reg_expect(CHANNEL + 16'(64 * 2) + 16'h34, 32'd0, 32'h0100_0000);

  // an error first, then the rest of the stream
  ring_error[2] = 1;
  send_dump(0, random_dump(2, 8'd9, 300, 300, 18'd0));
  wait_idle(2);
  repeat (200) @(posedge clk);
  ring_error[2] = 0;
  ring_limit[2] = 6;
  done_before   = fetch_done[2];
  send_dump(0, random_dump(2, 8'd9, 301, 301, 18'd0));
  while (fetch_done[2] <= done_before) @(negedge clk);
  repeat (50) @(posedge clk);
  model.words_limit[2] = 6;
  for (int p = 302; p < 600; p++) send_dump(0, random_dump(2, 8'd9, p, p, 18'd0));
  wait_idle(2);
  check_counters();
endtask

// Closed loop on the correlator response; returns phase error statistics
task automatic closed_loop(input int c, input real cn0_dbhz, input real run_seconds, input int mode,
                           input int shift, input longint switch_at, input real switch_hz,
                           output real variance, output real max_error, output real last_error);
  loop_corr_model corr;
  longint k[7];
  int s[7];
  bit [127:0] truth[int];
  int words;
  int dumps;
  int lane;
  real sum;
  real sum_sq;
  real integ_error;
  int count;
  int settle;
  bit [7:0] rn;
  rn = 8'(c + 1);
  corr = new(cn0_dbhz, 0.5, 0.05, 0.02, 20, rn);
  corr.switch_sample = switch_at;
  corr.switch_hz = switch_hz;
  dumps = int'(run_seconds * 1000.0);
  words = dumps / 20 / 128 + 3;
  for (int w = 0; w < words + 2; w++) truth[w] = {$urandom, $urandom, $urandom, $urandom};
  corr.words = truth;
  load_ring(c, truth, words, shift);
  example_coefficients(k, s);
  set_coefficients(c, k, s, 7680);
  set_control(c, 20, 20, 1'b1, 0);
  command(c, rn, 1, mode, closed_loop_word);
  while (fetch_done[c] == 0) @(negedge clk);
  lane = lane_of(c);
  sum = 0.0;
  sum_sq = 0.0;
  count = 0;
  max_error = 0.0;
  integ_error = 0.0;
  settle = dumps / 10;
  if (settle > 5000) settle = 5000;
  for (int n = 0; n < dumps; n++) begin
    if (n == closed_loop_aid_at) begin
      aid_command(c, closed_loop_aid_word, 32'((corr.sample >> 10) + 3));
    end
    send_dump(lane, corr.next_dump(c, rn, 18'd0));
    integ_error += corr.mean_error;
    if (n % 20 == 19) begin
      bit [191:0] entry;
      while (entry_of[c].size() == 0) @(negedge clk);
      entry = entry_of[c].pop_front();
      corr.offer(entry);
      integ_error = integ_error / 20.0;
      last_error  = integ_error;
      if (n >= settle) begin
        sum += integ_error;
        sum_sq += integ_error * integ_error;
        count++;
        if ((integ_error < 0 ? -integ_error : integ_error) > max_error) begin
          max_error = integ_error < 0 ? -integ_error : integ_error;
        end
      end
      integ_error = 0.0;
    end
  end
  variance = (sum_sq / count - (sum / count) * (sum / count)) * 4.0 * 3.14159265358979 *
        3.14159265358979;
endtask

// Weak-signal lock settings, as software would set them for 18 dB-Hz
task automatic weak_signal_settings();
  model.lock_avg = 5;
  model.pl_ratio = 20;
  model.lock_out = 32;
  reg_write(GLOBAL + 16'h00, 32'h0000_0555);
  reg_write(GLOBAL + 16'h04, 32'h0020_0814);
endtask

// Carrier jitter at the accumulation interface against thermal-noise theory
task automatic test_jitter();
  real variance;
  real max_error;
  real last_error;
  real theory;
  real ratio;
  real limit;
  weak_signal_settings();
  closed_loop(0, cn0, seconds, 3, 0, -1, 0.0, variance, max_error, last_error);
  theory = 3.0 / (10.0 ** (cn0 / 10.0));
  ratio  = variance / theory;
  limit  = (seconds >= 60.0) ? 0.25 : 0.5;
  $display("jitter at %.1f dB-Hz over %.1f s: sigma^2 %.5f rad^2, theory %.5f, ratio %.3f", cn0,
           seconds, variance, theory, ratio);
  $display("jitter: sigma %.4f rad, theory %.4f rad, largest error %.3f cycle", $sqrt(variance),
           $sqrt(theory), max_error);
  if (ratio > 1.0 + limit || ratio < 1.0 - limit) begin
    fail($sformatf("jitter ratio %.3f outside %.2f", ratio, limit));
  end
  if (max_error >= 0.5) fail($sformatf("cycle slip, error reached %.3f cycle", max_error));
  check_counters();
endtask

// A prediction step at a segment switch, tracked through by the FLL-assisted PLL
task automatic test_switch();
  real variance;
  real max_error;
  real last_error;
  closed_loop(12 % NUM_CH, 30.0, 6.0, 2, 0, 3 * 20460000, 2.0, variance, max_error, last_error);
  $display("switch: largest error %.3f cycle, last %.3f cycle", max_error, last_error);
  if (max_error >= 0.5 || (last_error < 0 ? -last_error : last_error) > 0.1) begin
    fail($sformatf("slip across the switch, error %.3f, last %.3f", max_error, last_error));
  end
  check_counters();
endtask

// Assistance one symbol off: the detector fires and Costas takes over
task automatic test_mismatch();
  real variance;
  real max_error;
  real last_error;
  real folded;
  model.mm_window = 32;
  model.mm_thresh = 8;
  reg_write(GLOBAL + 16'h14, 32'h0000_0820);
  closed_loop(0, 35.0, 4.0, 2, 1, -1, 0.0, variance, max_error, last_error);
  if (irq_mismatch_seen != 1 || !model.fallback[0]) begin
    fail($sformatf("%0d mismatch interrupts, fallback %0d", irq_mismatch_seen, model.fallback[0]));
  end
  if (!lstat_of[0][$][23] || !lstat_of[0][$][21]) begin
    fail($sformatf("last status %h not Costas in fallback", lstat_of[0][$]));
  end
  folded = last_error - $floor(last_error * 2.0 + 0.5) / 2.0;
  $display("mismatch: last error %.3f cycle, %.3f from a half cycle", last_error, folded);
  if ((folded < 0 ? -folded : folded) > 0.1) fail("Costas loop not tracking after fallback");
  check_counters();
endtask

// Reset in mid-traffic, an access in the first cycle after it, then traffic again
task automatic test_reset();
  logic [31:0] rdata;
  fork
    test_random_phase(400, 2);
    begin
      repeat (20000 + $urandom % 4000) @(posedge clk);
    end
  join_any
  disable fork;
  @(negedge clk);
  rst_n = 1'b0;
  epoch++;
  for (int l = 0; l < NL; l++) begin
    lane_dump_valid[l] = 1'b0;
    lane_ctab_valid[l] = 1'b0;
  end
  loop_cmd_valid = 1'b0;
  loop_aid_valid = 1'b0;
  reg_req_valid  = 1'b0;
  repeat (12) @(posedge clk);
  model = new(NUM_CH);
  rec_fifo_expect.delete();
  rec_level = 0;
  records_seen = 0;
  records_dropped = 0;
  records_refused = 0;
  records_failed = 0;
  records_written = 0;
  records_lost_expect = 0;
  irq_record_seen = 0;
  pending_checks.delete();
  pending_expect.delete();
  expected_corr_queue.delete();
  for (int l = 0; l < NL; l++) begin
    lane_busy[l] = 0;
    dump_busy[l] = 0;
  end
  irq_underrun_seen = 0;
  irq_mismatch_seen = 0;
  fetch_errors_seen = 0;
  for (int c = 0; c < 64; c++) begin
    entry_of[c].delete();
    lstat_of[c].delete();
    ring_head[c]  = 0;
    ring_limit[c] = 0;
    rec_loss[c]   = 0;
    rec_written[c].delete();
  end

  // request in the cycle the reset is released
  @(negedge clk);
  rst_n = 1'b1;
  reg_req_valid = 1'b1;
  reg_req_write = 1'b0;
  reg_req_addr = GLOBAL + 16'h20;
  @(negedge clk);
  reg_req_valid = 1'b0;
  while (!reg_rsp_valid) @(negedge clk);
  if (reg_rsp_error || reg_rsp_rdata != 32'd0) begin
    fail($sformatf("first read after reset: %h, error %0d", reg_rsp_rdata, reg_rsp_error));
  end
  repeat (2000) @(posedge clk);
  test_random_phase(600, 2);
  check_counters();
endtask

// Random coefficients with shifts that keep every term visible
task automatic gating_coefficients(input int c);
  longint k[7];
  int s[7];
  for (int i = 0; i < 7; i++) begin
    k[i] = longint'($urandom);
    s[i] = 8 + $urandom % 16;
  end
  set_coefficients(c, k, s, 7680);
endtask

// Waits until every record formed so far has been answered by the bus
task automatic wait_records();
  int waited;
  waited = 0;
  while ((rec_level != 0 || model.rec_queue.size() != 0) && waited < 100000) begin
    @(negedge clk);
    waited++;
  end
endtask

// Every mode with every aiding word, RECORD on and off
task automatic test_gating();
  int combos;
  int gate_seen[8];
  combos = 0;
  foreach (gate_seen[i]) gate_seen[i] = 0;
  for (int mode = 0; mode < 4; mode++) begin
    for (int carrier = 0; carrier < 3; carrier++) begin
      for (int code = 0; code < 2; code++) begin
        for (int record = 0; record < 2; record++) begin
          int c;
          int lane;
          bit [3:0] word;
          bit [7:0] rn;
          int written_before;
          c = combos % NUM_CH;
          lane = lane_of(c);
          word = {1'(record), 2'(carrier), 1'(code)};
          rn = 8'(combos + 1);
          gating_coefficients(c);
          set_control(c, 1 + combos % 3, 20, 1'b0, 0);
          command(c, rn, 1, mode, word);
          written_before = rec_written[c].size();
          for (int p = 0; p < 12; p++) begin
            send_dump(lane, random_dump(c, rn, p, 40 * combos + p, 18'd0));
          end
          wait_idle(c);
          wait_records();
          if (record == 1) begin
            int got;
            got = rec_written[c].size() - written_before;
            if (got == 0) fail($sformatf("no records for mode %0d word %h", mode, word));
            for (int n = written_before; n < rec_written[c].size(); n++) begin
              gate_seen[rec_written[c][n][30:28]]++;
              if (rec_written[c][n][27:24] != word || rec_written[c][n][38:37] != 2'(mode)) begin
                fail($sformatf(
                     "record of mode %0d word %h shows %h", mode, word, rec_written[c][n][39:0]));
              end
            end
          end else if (rec_written[c].size() != written_before) begin
            fail($sformatf("records without RECORD, mode %0d word %h", mode, word));
          end
          command(c, rn, 2, 0);
          combos++;
        end
      end
    end
  end
  $display("gating: %0d combinations, gate patterns seen %p", combos, gate_seen);
  check_counters();
endtask

// Dumps of channel c with block k and period p, one per block
task automatic block_dumps(input int c, input bit [7:0] rn, input int p_first, input int count,
                           input bit [31:0] k_first);
  for (int n = 0; n < count; n++) begin
    send_dump(lane_of(c), random_dump(c, rn, p_first + n, int'(k_first + 32'(n)), 18'd0));
  end
endtask

// The record of channel c whose last dump was in block k
function automatic bit record_at(input int c, input bit [31:0] k, output bit [1023:0] r);
  foreach (rec_written[c][n]) begin
    if (rec_written[c][n][127:96] == k) begin
      r = rec_written[c][n];
      return 1;
    end
  end
  return 0;
endfunction

// An AIDING command takes effect exactly at its block, in each direction and
// across the wrap of the block count
task automatic test_aiding_block();
  bit [3:0] words[7] = '{4'h8, 4'h9, 4'h8, 4'hA, 4'h8, 4'hC, 4'h8};
  bit [31:0] k;
  int p;
  int c;
  bit [7:0] rn;
  c  = 5 % NUM_CH;
  rn = 8'd77;
  k  = 32'hffff_fff0;
  p  = 0;
  gating_coefficients(c);
  set_control(c, 1, 20, 1'b0, 0);
  command(c, rn, 1, 2, words[0]);
  block_dumps(c, rn, p, 4, k);
  p += 4;
  k += 4;
  for (int i = 1; i < 7; i++) begin
    bit   [  31:0] b;
    logic [  31:0] value;
    bit   [1023:0] record_before;
    bit   [1023:0] record_after;
    wait_idle(c);
    b = k + 32'd3;
    aid_command(c, words[i], b);
    reg_expect(CHANNEL + 16'(64 * c) + 16'h3c, {23'd0, 1'b1, words[i], words[i-1]});
    block_dumps(c, rn, p, 6, k);
    p += 6;
    k += 6;
    wait_idle(c);
    wait_records();
    reg_expect(CHANNEL + 16'(64 * c) + 16'h3c, {23'd0, 1'b0, 4'd0, words[i]});
    if (!record_at(c, b - 32'd1, record_before) || !record_at(c, b, record_after)) begin
      fail($sformatf("records around block %h missing", b));
    end else if (record_before[27:24] != words[i-1] || record_after[27:24] != words[i]) begin
      fail($sformatf(
           "word %h for block %h took effect at the wrong block: %h then %h",
           words[i],
           b,
           record_before[27:24],
           record_after[27:24]
           ));
    end
  end
  check_counters();
endtask

// A second AIDING replaces a pending one; START, STOP and a time break clear
// the pending word
task automatic test_aiding_pending();
  int c;
  bit [7:0] rn;
  bit [1023:0] r;
  c  = 3;
  rn = 8'd20;
  gating_coefficients(c);
  set_control(c, 1, 20, 1'b0, 0);
  command(c, rn, 1, 3, 4'h8);

  // replaced before its block
  block_dumps(c, rn, 0, 2, 100);
  wait_idle(c);
  aid_command(c, 4'hA, 104);
  aid_command(c, 4'h9, 106);
  reg_expect(CHANNEL + 16'(64 * c) + 16'h3c, {23'd0, 1'b1, 4'h9, 4'h8});
  block_dumps(c, rn, 2, 8, 102);
  wait_idle(c);
  wait_records();
  if (!record_at(c, 104, r) || r[27:24] != 4'h8) fail("the replaced word took effect");
  if (!record_at(c, 106, r) || r[27:24] != 4'h9) fail("the replacing word missed its block");

  // START before the block: the word of the START holds
  aid_command(c, 4'hC, 120);
  rn = rn + 8'd1;
  command(c, rn, 1, 3, 4'hB);
  reg_expect(CHANNEL + 16'(64 * c) + 16'h3c, {23'd0, 1'b0, 4'h0, 4'hB});
  block_dumps(c, rn, 0, 10, 114);
  wait_idle(c);
  wait_records();
  if (!record_at(c, 121, r) || r[27:24] != 4'hB) fail("an AIDING pending at START took effect");

  // STOP clears both words
  aid_command(c, 4'hC, 140);
  command(c, rn, 2, 3);
  reg_expect(CHANNEL + 16'(64 * c) + 16'h3c, 32'd0);

  // a time break as well
  rn = rn + 8'd1;
  command(c, rn, 1, 3, 4'h9);
  aid_command(c, 4'hC, 160);
  @(negedge clk);
  time_break = 1'b1;
  @(posedge clk);
  model.time_break();
  @(negedge clk);
  time_break = 1'b0;
  reg_expect(CHANNEL + 16'(64 * c) + 16'h3c, 32'd0);
  check_counters();
endtask

// An externally held carrier through wipe-mismatch detections: counted and
// flagged, with no fallback, until the word returns to scalar
task automatic test_aided_mismatch();
  int c;
  int lane;
  int p;
  bit [7:0] rn;
  bit [127:0] truth[int];
  int fired;
  c = 2;
  lane = lane_of(c);
  rn = 8'd31;
  model.mm_window = 8;
  model.mm_thresh = 1;
  reg_write(GLOBAL + 16'h14, 32'h0000_0108);
  gating_coefficients(c);
  for (int w = 0; w < 8; w++) truth[w] = {$urandom, $urandom, $urandom, $urandom};
  load_ring(c, truth, 8, 0);
  set_control(c, 2, 2, 1'b1, 0);
  command(c, rn, 1, 2, 4'h4);
  while (fetch_done[c] == 0) @(negedge clk);
  for (p = 0; p < 400; p++) send_dump(lane, random_dump(c, rn, p, p, 18'd0));
  wait_idle(c);
  fired = irq_mismatch_seen;
  if (fired < 2 || model.fallback[c] || !model.mismatch_sticky[c]) begin
    fail($sformatf(
         "aided channel: %0d detections, fallback %0d, MISMATCH %0d",
         fired,
         model.fallback[c],
         model.mismatch_sticky[c]
         ));
  end
  if (lstat_of[c][$][21] || lstat_of[c][$][23] || !lstat_of[c][$][24]) begin
    fail($sformatf("aided channel status %h", lstat_of[c][$]));
  end
  check_counters();

  // MISMATCH cleared by software, then back to scalar: the next detection
  // enters the fallback
  reg_write(CHANNEL + 16'(64 * c) + 16'h34, 32'h0200_0000);
  model.mismatch_sticky[c] = 0;
  model.fallback[c] = 0;
  aid_command(c, 4'h0, 32'(p + 4));
  for (; p < 800; p++) send_dump(lane, random_dump(c, rn, p, p, 18'd0));
  wait_idle(c);
  if (!model.fallback[c] || irq_mismatch_seen == fired) fail("no fallback after aiding ended");
  check_counters();
endtask

// LOST reported while the word has AIDED set
task automatic test_aided_lost();
  int c;
  int lane;
  bit [7:0] rn;
  bit seen;
  c = 7 % NUM_CH;
  lane = lane_of(c);
  rn = 8'd9;
  model.cn0_avg = 0;
  model.lock_in = 2;
  model.lock_out = 2;
  model.cl_thresh = 9216;
  reg_write(GLOBAL + 16'h00, 32'h0000_0350);
  reg_write(GLOBAL + 16'h04, 32'h0002_0218);
  reg_write(GLOBAL + 16'h0c, 32'd9216);
  gating_coefficients(c);
  set_control(c, 1, 20, 1'b0, 0);
  command(c, rn, 1, 3, 4'h9);
  for (int p = 0; p < 60; p++) begin
    bit [751:0] d;
    d = random_dump(c, rn, p, p, 18'd0);
    if (p >= 30) begin
      // no prompt power, so C/N0 reads 0
      d[144+:72] = '0;
    end
    send_dump(lane, d);
  end
  wait_idle(c);
  seen = 0;
  foreach (lstat_of[c][n]) if (lstat_of[c][n][20] && lstat_of[c][n][24]) seen = 1;
  if (!seen) fail("no status word with LOST and AIDED");
  check_counters();
endtask

// Records of a closed loop carry the offset part of their dumps. Halfway the
// carrier is taken over, after which R_o must hold and F_o go on growing.
task automatic test_records();
  real variance;
  real max_error;
  real last_error;
  int c;
  int external;
  bit [1023:0] first;
  c = 0;
  closed_loop_word = 4'h8;
  closed_loop_aid_at = 1000;
  closed_loop_aid_word = 4'hC;
  closed_loop(c, 30.0, 2.0, 2, 0, -1, 0.0, variance, max_error, last_error);
  wait_records();
  if (rec_written[c].size() != 100) begin
    fail($sformatf("%0d records of 100 integrations", rec_written[c].size()));
  end
  external = 0;
  foreach (rec_written[c][n]) begin
    bit [1023:0] r;
    r = rec_written[c][n];
    if (r[27:24] != 4'hC) continue;
    if (external == 0) first = r;
    external++;
    if (r[30:28] != 3'b100 || r[639:576] != 64'd0) begin
      fail($sformatf(
           "record %0d with the carrier external: gates %b, DRATE %h", n, r[30:28], r[639:576]));
    end
    if (external > 1 && (r[831:768] != first[831:768] || r[767:704] == first[767:704])) begin
      fail($sformatf(
           "record %0d: RATE_O %h, FREQ_O %h after the take-over", n, r[831:768], r[767:704]));
    end
  end
  if (external < 40 || first[831:768] == 64'd0) begin
    fail($sformatf("%0d records after the take-over, RATE_O %h", external, first[831:768]));
  end
  check_counters();
endtask

// Records lost at a full FIFO, refused by the ring and ended with an error
task automatic test_record_loss();
  int c;
  int lane;
  bit [7:0] rn;
  int p;
  int lost_sum;
  c = 1;
  lane = lane_of(c);
  rn = 8'd3;
  gating_coefficients(c);
  set_control(c, 1, 20, 1'b0, 0);
  command(c, rn, 1, 1, 4'h8);

  // the bus takes nothing, so the FIFO fills
  wr_stall = 1;
  for (p = 0; p < 12; p++) send_dump(lane, random_dump(c, rn, p, p, 18'd0));
  wait_idle(c);
  if (records_dropped != 4) fail($sformatf("%0d records dropped at the FIFO", records_dropped));
  wr_stall = 0;
  wait_records();
  send_dump(lane, random_dump(c, rn, p, p, 18'd0));
  p++;
  wait_idle(c);
  wait_records();
  if (rec_written[c][$][63:48] != 16'd4) fail($sformatf("LOST %0d", rec_written[c][$][63:48]));

  // refusals and error responses
  wr_refuse_percent = 50;
  wr_error_percent  = 30;
  for (int n = 0; n < 60; n++) begin
    send_dump(lane, random_dump(c, rn, p, p, 18'd0));
    p++;
    repeat ($urandom % 300) @(posedge clk);
  end
  wait_idle(c);
  wait_records();
  wr_refuse_percent = 0;
  wr_error_percent  = 0;
  send_dump(lane, random_dump(c, rn, p, p, 18'd0));
  wait_idle(c);
  wait_records();
  lost_sum = rec_loss[c];
  foreach (rec_written[c][n]) lost_sum += int'(rec_written[c][n][63:48]);
  if (lost_sum != records_lost_expect || records_refused == 0 || records_failed == 0) begin
    fail($sformatf(
         "LOST sums to %0d, %0d lost, %0d refused, %0d failed",
         lost_sum,
         records_lost_expect,
         records_refused,
         records_failed
         ));
  end
  check_counters();
endtask

// Two entries per channel, by the parity of the due block. Integrations that end
// in consecutive blocks keep both corrections, a STOP keeps them and a START
// clears both.
task automatic test_ctab_start();
  longint k[7];
  int s[7];
  int c;
  int lane;
  bit [7:0] rn;
  bit [191:0] got;
  c  = 7;
  rn = 8'd90;
  lane = lane_of(c);
  for (int i = 0; i < 7; i++) begin
    k[i] = longint'($urandom) | 64'd1;
    s[i] = $urandom % 16;
  end
  set_coefficients(c, k, s, 512);
  set_control(c, 1, 20, 1'b0, 0);

  for (int round = 0; round < 3; round++) begin
    int first;
    first = 200 + 10 * round;
    command(c, rn, 1, 3);
    for (int parity = 0; parity < 2; parity++) begin
      ctab_lookup(parity, c, got, 1'(parity));
      if (got !== '0) fail($sformatf("round %0d: START left entry %0d as %h", round, parity, got));
    end

    // integrations of one period each, ending in blocks first and first + 1
    send_dump(lane, random_dump(c, rn, 0, first, 18'd0));
    send_dump(lane, random_dump(c, rn, 1, first + 1, 18'd0));
    wait_idle(c);
    for (int parity = 0; parity < 2; parity++) begin
      bit [31:0] due;
      due = 32'(first + 2 + (parity != (first % 2)));
      ctab_lookup(parity, c, got, 1'(parity));
      if (got !== model.entry[c][parity] || got[`CPG_CORR_BLOCK] !== due ||
          got[`CPG_CORR_RUN] !== rn) begin
        fail($sformatf("round %0d: entry %0d is %h, model %h, due %0d", round, parity, got,
                       model.entry[c][parity], due));
      end
    end

    // a STOP keeps the entries, the next START clears them
    if (round == 1) begin
      command(c, rn, 2, 3);
      for (int parity = 0; parity < 2; parity++) begin
        ctab_lookup(parity, c, got, 1'(parity));
        if (got !== model.entry[c][parity]) fail($sformatf("STOP changed entry %0d", parity));
      end
    end
    rn = rn + 8'd1;
  end

  // the other channels' entries are left alone
  command(c + 1, 8'd5, 1, 3);
  for (int parity = 0; parity < 2; parity++) begin
    ctab_lookup(parity, c, got, 1'(parity));
    if (got !== model.entry[c][parity]) fail($sformatf("a START of channel %0d cleared channel %0d",
                                                      c + 1, c));
  end
  check_counters();
endtask

// The loop misses its budget: the lane looks up block b before the dump that ends in
// block b - 2 reaches the loop. The late entry stays in the table until the
// channel's next correction of that parity, due b + 2, replaces it.
task automatic test_ctab_late();
  longint k[7];
  int s[7];
  int c;
  int lane;
  int first;
  bit [7:0] rn;
  bit [191:0] got;
  bit [191:0] late;
  bit [31:0] due;
  bit parity;
  c  = 9;
  rn = 8'd40;
  lane = lane_of(c);
  for (int i = 0; i < 7; i++) begin
    k[i] = longint'($urandom) | 64'd1;
    s[i] = $urandom % 16;
  end
  set_coefficients(c, k, s, 512);
  set_control(c, 1, 20, 1'b0, 0);
  command(c, rn, 1, 3);
  first  = 301;
  due    = 32'(first + 2);
  parity = due[0];

  // lookup of block b with the dump still held
  ctab_lookup(lane, c, got, parity);
  if (got !== '0) fail($sformatf("entry %0d before the late dump: %h", parity, got));

  // the late correction, due b
  send_dump(lane, random_dump(c, rn, 0, first, 18'd0));
  wait_idle(c);
  ctab_lookup(lane, c, late, parity);
  if (late !== model.entry[c][parity] || late[`CPG_CORR_BLOCK] !== due ||
      late[`CPG_CORR_SEQ] !== 8'd1 || late[`CPG_CORR_RUN] !== rn) begin
    fail($sformatf("late entry %h, model %h, due %0d", late, model.entry[c][parity], due));
  end

  // the other parity's correction, due b + 1, leaves it alone
  send_dump(lane, random_dump(c, rn, 1, first + 1, 18'd0));
  wait_idle(c);
  ctab_lookup(lane, c, got, parity);
  if (got !== late) fail($sformatf("entry %0d changed by the other parity: %h", parity, got));
  ctab_lookup(lane, c, got, !parity);
  if (got !== model.entry[c][!parity] || got[`CPG_CORR_BLOCK] !== due + 32'd1 ||
      got[`CPG_CORR_SEQ] !== 8'd2) begin
    fail($sformatf("entry %0d is %h, model %h", !parity, got, model.entry[c][!parity]));
  end

  // the next correction of that parity, due b + 2, replaces the late one
  send_dump(lane, random_dump(c, rn, 2, first + 2, 18'd0));
  wait_idle(c);
  ctab_lookup(lane, c, got, parity);
  if (got !== model.entry[c][parity] || got[`CPG_CORR_BLOCK] !== due + 32'd2 ||
      got[`CPG_CORR_SEQ] !== 8'd3 || got[`CPG_CORR_RUN] !== rn) begin
    fail($sformatf("replacing entry %h, model %h, due %0d", got, model.entry[c][parity],
                   due + 32'd2));
  end
  ctab_lookup(lane, c, got, !parity);
  if (got[`CPG_CORR_BLOCK] !== due + 32'd1 || got[`CPG_CORR_SEQ] !== 8'd2) begin
    fail($sformatf("entry %0d changed by the replacement: %h", !parity, got));
  end
  check_counters();
endtask
