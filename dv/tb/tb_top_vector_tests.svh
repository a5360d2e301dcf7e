// Vector-tracking aiding tests of tb_top, included inside the module

localparam [15:0] REG_PRED_LEVEL_TARGET = 16'h060C;
localparam [15:0] REG_PRED_LEVEL = 16'h0610;
localparam [15:0] REG_DISC_RECORDS = 16'h0444;
localparam [15:0] REG_DISC_RECORDS_LOST = 16'h0448;
localparam [15:0] REG_BLOCK_L5_VECTOR = 16'h0C44;
localparam [39:0] DISC_RING_BASE = 40'h01_8000_0000;
localparam DISC_RING_SIZE = 512;
localparam DISC_INDEX_W = $clog2(DISC_RING_SIZE);
localparam DISC_WORDS = 32;
localparam [39:0] PRED_RING_BASE = 40'h02_0000_0000;
localparam PRED_RING_SIZE = 16;
// both slots' map rings, as the acquisition tests place them
localparam [39:0] MAPS_BASE = 40'h01_6000_0000;
localparam [39:0] MAPS_END = 40'h01_6200_0000;
localparam [31:0] IRQ_SEG_LATE_BIT = 32'h1 << `CPG_IRQ_SEG_LATE;

// Budget of one fetch: two L5 blocks less a lane turn, in core cycles
localparam longint FETCH_BUDGET = 16900;

// ---------------------------------------------------------------------
// Port probes
// ---------------------------------------------------------------------
// Core cycle at the last sample of every L5-sized block (1024 counts) of
// the band ports. L1 block k ends with L5-sized block 2k + 1.
longint band_block_end[longint];

always @(posedge fe_clk) begin
  if (u_l1.count >= 1023 && u_l1.count % 1024 == 1023)
    band_block_end[u_l1.count/1024] = core_cycles;
end

// Prediction ring reads: a TAIL write stamps its target, and the last beat
// of the first burst that reads the target's entry 0 ends its fetch
longint        fetch_written [64];
longint        fetch_cycles  [64];
bit            fetch_waiting [64];
logic   [39:0] read_addresses[ $];

always @(posedge clk) begin
  logic   [39:0] address;
  integer        target;
  if (!rst_n) read_addresses.delete();
  else begin
    if (m_axi_arvalid && m_axi_arready) read_addresses.push_back(40'(m_axi_araddr));
    if (m_axi_rvalid && m_axi_rready && m_axi_rlast && read_addresses.size() > 0) begin
      address = read_addresses.pop_front();
      if (address >= PRED_RING_BASE && address < PRED_RING_BASE + 40'h40_0000) begin
        target = integer'((address - PRED_RING_BASE) >> 16);
        if (fetch_waiting[target] && address[15:0] == 16'h0) begin
          fetch_cycles[target]  = core_cycles - fetch_written[target];
          fetch_waiting[target] = 1'b0;
        end
      end
    end
  end
end

// Record writes: the core cycle of the write response of every ring 132
// entry, and the first and last write response of the acquisition maps
longint        map_first_done = -1;
longint        map_last_done = -1;
longint        disc_done           [DISC_RING_SIZE];
logic   [39:0] write_addresses     [             $];

always @(posedge clk) begin
  logic [39:0] address;
  if (!rst_n) write_addresses.delete();
  else begin
    if (m_axi_awvalid && m_axi_awready) write_addresses.push_back(40'(m_axi_awaddr));
    if (m_axi_bvalid && m_axi_bready && write_addresses.size() > 0) begin
      address = write_addresses.pop_front();
      if (address >= DISC_RING_BASE && address < DISC_RING_BASE + 40'(128 * DISC_RING_SIZE))
        disc_done[DISC_INDEX_W'((address - DISC_RING_BASE) / 128)] = core_cycles;
      if (address >= MAPS_BASE && address < MAPS_END) begin
        if (map_first_done < 0) map_first_done = core_cycles;
        map_last_done = core_cycles;
      end
    end
  end
end

// ---------------------------------------------------------------------
// Discriminator records
// ---------------------------------------------------------------------
logic   [31:0] disc_words              [DISC_WORDS];
integer        disc_head = 0;
integer        disc_seen = 0;
integer        disc_file = 0;
longint        disc_latency_worst = 0;
string         disc_latency_where = "";
longint        disc_latency_sum = 0;
integer        disc_latency_count = 0;
integer        disc_by_channel         [        64];
longint        disc_last_period        [        64];
bit            disc_channel_seen       [        64];
logic   [ 3:0] disc_word_expected      [        64];

task automatic open_disc_ring;
  integer ring;
  ring = integer'(`CPG_RING_DISC);
  u_axil.write(ring_reg(ring, 0), DISC_RING_BASE[31:0]);
  u_axil.write(ring_reg(ring, 1), 32'(DISC_RING_BASE[39:32]));
  u_axil.write(ring_reg(ring, RING_SIZE), DISC_RING_SIZE);
  u_axil.write(ring_reg(ring, RING_CTRL), 32'h1);
  disc_head = 0;
  disc_seen = 0;
  for (integer channel = 0; channel < 64; channel++) begin
    disc_by_channel[channel]   = 0;
    disc_channel_seen[channel] = 1'b0;
  end
  if (disc_file == 0) disc_file = $fopen("disc_records.hex", "w");
  if (disc_file == 0) fail("cannot write disc_records.hex");
endtask

function automatic longint disc_pair(input integer word);
  return longint'({disc_words[word+1], disc_words[word]});
endfunction

// One record's own checks: channel, aiding word, no loss, one period on
// from the channel's last record, and its latency to the write response
task automatic check_disc_record(input integer entry);
  integer channel;
  longint period;
  longint block;
  longint band_block;
  longint latency;
  channel = integer'(disc_words[0][5:0]);
  period  = longint'(disc_words[6]);
  block   = longint'(disc_words[3]);
  if (channel >= NUM_CH) begin
    fail($sformatf("record %0d names channel %0d", disc_seen, channel));
    return;
  end
  if (disc_words[0][27:24] !== disc_word_expected[channel])
    fail($sformatf(
         "channel %0d record at block %0d: aiding word %h, expected %h",
         channel,
         block,
         disc_words[0][27:24],
         disc_word_expected[channel]
         ));
  if (disc_words[1][31:16] != 0)
    fail($sformatf("channel %0d record at block %0d: LOST %0d", channel, block, disc_words[1][31:16]
         ));
  if (disc_words[1][4:0] != 1)
    fail($sformatf(
         "channel %0d record at block %0d: INT_LEN %0d", channel, block, disc_words[1][4:0]));
  if (disc_channel_seen[channel] && ((period - disc_last_period[channel]) & 64'hFFFF_FFFF) != 1)
    fail($sformatf(
         "channel %0d record at block %0d: period %0d after %0d",
         channel,
         block,
         period,
         disc_last_period[channel]
         ));
  disc_channel_seen[channel] = 1'b1;
  disc_last_period[channel]  = period;
  disc_by_channel[channel]++;

  // the last sample of the integration at the band port to the write response
  band_block = channel < 24 ? 2 * block + 1 : block;
  if (!band_block_end.exists(band_block)) fail($sformatf("no band time for block %0d", block));
  else begin
    latency = disc_done[entry] - band_block_end[band_block];
    if (latency <= 0)
      fail($sformatf("channel %0d record at block %0d written before its block", channel, block));
    if (latency > disc_latency_worst) begin
      disc_latency_worst = latency;
      disc_latency_where = $sformatf("channel %0d, block %0d, written at core cycle %0d", channel,
                                     block, disc_done[entry]);
    end
    disc_latency_sum += latency;
    disc_latency_count++;
  end
endtask

// Copy every new record to disc_records.hex, check it and hand its entry back.
// process_record is the closed loop's hook.
task automatic collect_disc(input bit steer);
  logic   [31:0] tail;
  logic   [39:0] entry;
  integer        ring;
  ring = integer'(`CPG_RING_DISC);
  u_axil.read(ring_reg(ring, RING_TAIL), tail);
  if (tail == disc_head) return;
  while (disc_head != tail) begin
    entry = DISC_RING_BASE + 40'(128 * disc_head);
    for (integer word = 0; word < DISC_WORDS; word++)
    disc_words[word] = u_mem.peek32(entry + 40'(4 * word));
    for (integer word = 0; word < DISC_WORDS; word++)
    $fwrite(disc_file, "%08h%s", disc_words[word], word == DISC_WORDS - 1 ? "\n" : " ");
    check_disc_record(disc_head);
    if (steer) steer_channel();
    disc_head = (disc_head + 1) % DISC_RING_SIZE;
    disc_seen++;
  end
  $fflush(disc_file);
  u_axil.write(ring_reg(ring, RING_HEAD), disc_head);
endtask

// RECORDS equal to the records seen, nothing lost, and every recording
// channel with a record for each millisecond since its first
task automatic check_disc_totals(input longint first_count, input longint last_count);
  logic   [31:0] written;
  logic   [31:0] after;
  logic   [31:0] lost;
  integer        wanted;
  u_axil.read(REG_DISC_RECORDS, written);
  collect_disc(1'b0);
  u_axil.read(REG_DISC_RECORDS_LOST, lost);
  u_axil.read(REG_DISC_RECORDS, after);
  if (lost != 0) fail($sformatf("RECORDS_LOST %0d", lost));
  if (written > disc_seen || after < disc_seen)
    fail($sformatf(
         "%0d records read from the ring, RECORDS %0d before and %0d after",
         disc_seen,
         written,
         after
         ));
  wanted = integer'((last_count - first_count) / 40920) - 2;
  for (integer channel = 0; channel < NUM_CH; channel++) begin
    if (disc_word_expected[channel] == 0) continue;
    if (disc_by_channel[channel] < wanted)
      fail($sformatf(
           "channel %0d wrote %0d records, expected at least %0d",
           channel,
           disc_by_channel[channel],
           wanted
           ));
  end
  $display("%t records: %0d written, RECORDS %0d, RECORDS_LOST %0d", $realtime, disc_seen, written,
           lost);
  if (disc_latency_count > 0)
    $display(
        "%t record latency: worst %0d core cycles (%s), mean %0d, over %0d records",
        $realtime,
        disc_latency_worst,
        disc_latency_where,
        disc_latency_sum / longint'(disc_latency_count),
        disc_latency_count
    );
  else fail("no record latency measured");
endtask

// Scenario, setup and START from the vector model
task automatic vector_start(input string kind, output longint start_block);
  logic [31:0] block;
  integer length_ms;
  string length;
  length = "";
  if ($value$plusargs("scenario_ms=%d", length_ms)) length = $sformatf(" --ms %0d", length_ms);
  run_model($sformatf("vector --kind %s --build %s --out .%s", kind, L5_EN ? "l1l5" : "l1", length
            ));
  u_l1.open_file("band_l1.hex");
  if (L5_EN) u_l5.open_file("band_l5.hex");
  if (total_errors() != 0) finish();
  power_on();
  run_script("setup.txt");
  wait_core(16);
  u_axil.read(REG_EPOCH_NUMBER, first_epoch);
  open_measurement_ring();
  u_axil.read(REG_BLOCK_L1, block);
  start_block = longint'(block) + 4;
  run_model($sformatf("vector-start --dir . --block %0d", start_block));
  run_script("start.txt");
endtask

task automatic run_until(input longint count, input bit records, input bit steer);
  while (u_l1.count < count) begin
    wait_core(2000);
    if (records) collect_disc(steer);
    collect_records();
  end
endtask

task automatic check_no_seg_late;
  logic [31:0] status;
  u_axil.read(REG_IRQ_STATUS, status);
  if ((status & IRQ_SEG_LATE_BIT) != 0) fail($sformatf("SEG_LATE raised, IRQ_STATUS %08h", status));
endtask

// ---------------------------------------------------------------------
// Fetch deadline
// ---------------------------------------------------------------------
// Core cycles per block of the tightest band
localparam integer BLOCK_CYCLES = L5_EN ? 9009 : 18018;

// Software's worst moment: the tightest band's BLOCK read just before it
// moves on. We time one step of the register, then read the other band
// and this one again a little before the next step.
task automatic read_block_late(output logic [31:0] block_l1, output logic [31:0] block_l5);
  logic   [15:0] tight;
  logic   [15:0] other;
  logic   [31:0] first;
  logic   [31:0] value;
  logic   [31:0] again;
  longint        stepped;
  integer        margin;
  tight  = L5_EN ? REG_BLOCK_L5_VECTOR : REG_BLOCK_L1;
  other  = L5_EN ? REG_BLOCK_L1 : REG_BLOCK_L5_VECTOR;
  margin = 60;
  u_axil.read(tight, first);
  value = first;
  while (value == first) u_axil.read(tight, value);
  forever begin
    first   = value;
    stepped = core_cycles;
    while (core_cycles < stepped + longint'(BLOCK_CYCLES) - longint'(margin)) @(posedge clk);
    u_axil.read(other, again);
    u_axil.read(tight, value);
    if (value == first) break;

    // the register stepped before our read: wait for its next step and read earlier
    margin = margin + 40;
    first  = value;
    while (value == first) u_axil.read(tight, value);
  end
  if (L5_EN) begin
    block_l5 = value;
    block_l1 = again;
  end else begin
    block_l1 = value;
    block_l5 = again;
  end
  $display("%t BLOCK read %0d cycles before its step (margin), L1 %0d, L5 %0d", $realtime, margin,
           block_l1, block_l5);
endtask

// ---------------------------------------------------------------------
// Fetch all
// ---------------------------------------------------------------------
// Every channel tracks with an empty prediction ring. One segment per
// channel then goes into entry 0 of its ring, switching three blocks of
// its band after the BLOCK register read just before the TAIL writes.
task automatic test_fetch_all;
  longint        start_block;
  longint        end_count;
  longint        last_count;
  longint        worst;
  longint        switch_count;
  integer        worst_target;
  longint        block_read;
  longint        from_read;
  logic   [31:0] block_l1;
  logic   [31:0] block_l5;
  logic   [31:0] level;

  vector_start("fetch_all", start_block);
  run_until(2 * 1024 * start_block + 2 * 40920, 1'b0, 1'b0);
  for (integer channel = 0; channel < NUM_CH; channel++) begin
    u_axil.write(REG_PRED_LEVEL_TARGET, channel);
    u_axil.read_check(REG_PRED_LEVEL, 32'h0, 32'h107);
  end
  u_axil.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);

  // BLOCK read at the last moment before it moves on, then every TAIL at once
  read_block_late(block_l1, block_l5);
  run_model($sformatf("vector-segments --dir . --block-l1 %0d --block-l5 %0d", block_l1, block_l5));
  run_script("segments.txt");
  block_read = core_cycles;
  for (integer channel = 0; channel < NUM_CH; channel++) begin
    fetch_written[channel] = core_cycles;
    fetch_waiting[channel] = 1'b1;
    u_axil.write(ring_reg(channel, RING_TAIL), 32'd1);
  end
  mark_rate("tails");

  // every segment fetched, and held until its switch
  for (longint waited = 0; waited < FETCH_BUDGET; waited += 16) begin
    bit pending;
    pending = 1'b0;
    for (integer channel = 0; channel < NUM_CH; channel++) pending |= fetch_waiting[channel];
    if (!pending) break;
    wait_core(16);
  end
  worst = 0;
  worst_target = -1;
  for (integer channel = 0; channel < NUM_CH; channel++) begin
    if (fetch_waiting[channel])
      fail($sformatf("target %0d: no fetch within %0d cycles", channel, FETCH_BUDGET));
    else if (fetch_cycles[channel] > worst) begin
      worst = fetch_cycles[channel];
      worst_target = channel;
    end
  end
  switch_count = L5_EN ? 1024 * (longint'(block_l5) + 3) : 2048 * (longint'(block_l1) + 3);
  for (integer channel = 0; channel < NUM_CH; channel++) begin
    u_axil.write(REG_PRED_LEVEL_TARGET, channel);
    u_axil.read(REG_PRED_LEVEL, level);
    if (u_l1.count >= switch_count) begin
      fail("queue levels read after the first switch");
      break;
    end
    if (level[2:0] != 1)
      fail($sformatf("target %0d LEVEL %03h before its switch, expected one entry", channel, level
           ));
  end
  from_read = worst + fetch_written[worst_target] - block_read;
  $display(
      "%t fetch: worst %0d core cycles (target %0d) from its TAIL write to the entry's last beat, %0d from the BLOCK read, budget %0d",
      $realtime, worst, worst_target, from_read, FETCH_BUDGET);
  if (from_read > FETCH_BUDGET)
    fail($sformatf(
         "fetch ended %0d cycles after the BLOCK read, budget %0d", from_read, FETCH_BUDGET));

  // every switch on its sample
  end_count = 2 * 1024 * (longint'(block_l1) + 3) + 3 * 40920;
  run_until(end_count, 1'b0, 1'b0);
  check_no_seg_late();
  last_count = u_l1.count - 3 * 2048;
  wait_core(20000);
  collect_records();
  $fclose(records_file);
  run_model($sformatf(
            "vector-check --dir . --records records.hex --last-count %0d --first-epoch %0d",
            last_count,
            first_epoch
            ));
  finish();
endtask

// ---------------------------------------------------------------------
// Record load
// ---------------------------------------------------------------------
// Every channel writes a record per millisecond beside the measurement
// records, and a search on slot 0 writes its map to ring 130 meanwhile.
task automatic test_record_load;
  longint        start_block;
  longint        first_count;
  longint        end_count;
  logic   [31:0] block;
  logic   [31:0] tail;
  logic   [31:0] dropped;

  for (integer channel = 0; channel < 64; channel++) disc_word_expected[channel] = 4'h8;
  vector_start("record_load", start_block);
  open_disc_ring();
  open_result_rings(1'b1);
  first_count = 2 * 1024 * start_block;

  // the search starts once every channel records
  run_until(first_count + 40920, 1'b1, 1'b0);
  u_axil.read(REG_BLOCK_L1, block);
  run_model($sformatf("vector-search --dir . --block %0d", block + 8));
  run_script("search.txt");
  mark_rate("search");

  if (!$value$plusargs("end_count=%d", end_count)) end_count = first_count + 12 * 40920;
  run_until(end_count, 1'b1, 1'b0);
  mark_rate("end");
  wait_core(20000);
  check_disc_totals(first_count, end_count);
  collect_records();
  u_axil.read(ring_reg(integer'(`CPG_RING_ACQ_RESULT), RING_TAIL), tail);
  if (tail != 1) fail($sformatf("result ring TAIL %0d after the search", tail));
  u_axil.read(ring_reg(integer'(`CPG_RING_ACQ_MAP0), RING_TAIL), tail);
  if (tail != 1) fail($sformatf("map ring TAIL %0d after the search", tail));
  u_axil.read(REG_MEAS_DROPPED, dropped);
  if (dropped != 0) fail($sformatf("%0d measurement records dropped", dropped));
  $display("%t map written from core cycle %0d to %0d", $realtime, map_first_done, map_last_done);
  finish();
endtask

// ---------------------------------------------------------------------
// Closed vector loop
// ---------------------------------------------------------------------
// The testbench plays flight software and reads only the records. For the
// first 20 ms it fits a line to every channel's Costas phase and takes the
// mean slope, in L1 cycles, as the receiver clock frequency. From then on a
// PLL closes through the segments: a common part on the mean phase drives
// the clock term and a part of its own on the rest of each channel's phase
// drives that channel's frequency term. Both are second-order loops of 3 Hz,
// on the phase less the fitted phase at the end of the window, so the pull-in
// leaves no phase step behind. A PLL alone at this C/N0 pulls a 5 Hz clock
// error in with an overshoot that lasts tens of milliseconds. The code loop
// starts as a running mean of the code error that DISC_CODE shows, taking
// out 1/(n + 2) of it at the channel's record n, and settles at a fiftieth.
// The code error of a channel at 45 dB-Hz then has a standard deviation of
// 0.005 to 0.01 chip and changes over some 50 ms, so over the judged half it
// looks like an offset of its own. The mean DISC_CODE of those records stays
// near zero all the same, because the code errors it shows add up to 50 times
// the change of the error across the records, whatever the error itself.
localparam real L1_CARRIER_HZ = 1575.42e6;
localparam real L5_CARRIER_HZ = 1176.45e6;
localparam real PI = 3.14159265358979;
localparam real LOOP_ZETA = 0.707;
localparam real LOOP_HZ = 3.0;
localparam integer LOOP_FIT_MS = 20;
// smallest share of the code error taken out per record
localparam real CODE_GAIN_MIN = 0.02;

integer vector_count = 0;
integer vector_channel[64];
integer vector_band[64];
longint vector_start_sample[64];
longint vector_freq[64];
longint vector_rate[64];
longint vector_jerk[64];
longint vector_code[64];
longint vector_freq_o[64];
real vector_slope[64];
integer vector_records[64];
integer vector_tail[64];
longint vector_switch[64];
real vector_phase[64];
real vector_reference[64];
real vector_own_hz[64];
integer vector_of_channel[64];
real fit_count[64];
real fit_time[64];
real fit_time2[64];
real fit_phase[64];
real fit_cross[64];
bit loop_closed = 1'b0;
real clock_hz = 0.0;
real fitted_clock_hz = 0.0;
longint loop_first_count = 0;

task automatic read_loop_start;
  integer file;
  integer got;
  integer channel;
  integer band;
  longint block;
  longint freq;
  longint rate;
  longint jerk;
  longint code;
  longint freq_o;
  real    slope;
  for (integer channel = 0; channel < 64; channel++) vector_of_channel[channel] = -1;
  file = $fopen("loop_start.txt", "r");
  if (file == 0) begin
    fail("cannot open loop_start.txt");
    return;
  end
  vector_count = 0;
  while (!$feof(
      file
  )) begin
    got = $fscanf(
        file,
        "%d %d %d %d %d %d %d %d %f\n",
        channel,
        band,
        block,
        freq,
        rate,
        jerk,
        code,
        freq_o,
        slope
    );
    if (got != 9) break;
    vector_channel[vector_count] = channel;
    vector_band[vector_count] = band;
    vector_start_sample[vector_count] = 1024 * block;
    vector_freq[vector_count] = freq;
    vector_rate[vector_count] = rate;
    vector_jerk[vector_count] = jerk;
    vector_code[vector_count] = code;
    vector_freq_o[vector_count] = freq_o;
    vector_slope[vector_count] = slope;
    vector_records[vector_count] = 0;
    vector_tail[vector_count] = 0;
    vector_switch[vector_count] = 0;
    vector_phase[vector_count] = 0.0;
    vector_reference[vector_count] = 0.0;
    vector_own_hz[vector_count] = 0.0;
    fit_count[vector_count] = 0.0;
    fit_time[vector_count] = 0.0;
    fit_time2[vector_count] = 0.0;
    fit_phase[vector_count] = 0.0;
    fit_cross[vector_count] = 0.0;
    vector_of_channel[channel] = vector_count;
    vector_count++;
  end
  $fclose(file);
  if (vector_count == 0) fail("loop_start.txt names no channel");
endtask

function automatic real track_rate(input integer band);
  return band == 0 ? 20.46e6 : 40.92e6;
endfunction

function automatic real carrier_ratio(input integer band);
  return band == 0 ? 1.0 : L5_CARRIER_HZ / L1_CARRIER_HZ;
endfunction

// Costas phase folded into half a cycle
function automatic real fold(input real cycles);
  real value;
  value = cycles;
  while (value >= 0.25) value -= 0.5;
  while (value < -0.25) value += 0.5;
  return value;
endfunction

// End of the fit: clock from the mean slope, and each channel's phase
// reference at the time of its last record
task automatic close_loop(input real seconds);
  real slope;
  real offset;
  real det;
  clock_hz = 0.0;
  for (integer number = 0; number < vector_count; number++) begin
    det = fit_count[number] * fit_time2[number] - fit_time[number] * fit_time[number];
    if (fit_count[number] < 3.0 || det == 0.0) begin
      fail($sformatf(
           "channel %0d: %0.0f records for the fit", vector_channel[number], fit_count[number]));
      slope  = 0.0;
      offset = 0.0;
    end else begin
      slope  = (fit_count[number] * fit_cross[number] - fit_time[number] * fit_phase[number]) / det;
      offset = (fit_phase[number] - slope * fit_time[number]) / fit_count[number];
    end
    vector_reference[number] = offset + slope * seconds;
    clock_hz += slope / carrier_ratio(vector_band[number]) / vector_count;
  end
  fitted_clock_hz = clock_hz;
  loop_closed = 1'b1;
  $display("%t loop closed: clock term %.3f Hz at L1 from the fit", $realtime, clock_hz);
endtask

// Update the channel's terms from the record in disc_words, then write its next segment
task automatic steer_channel;
  integer number;
  integer band;
  integer scale;
  real prompt_i;
  real prompt_q;
  real phase;
  real seconds;
  real mean_phase;
  real omega;
  real gain_phase;
  real gain_freq;
  real code_chips;
  real code_gain;
  real freq_hz;
  real ratio;
  logic [31:0] block;
  longint switch_block;
  longint switch_sample;
  longint steps;
  longint record_sample;
  longint freq_total;
  longint freq_o;
  longint rate_o;
  longint freq_p;
  longint code_seg;
  logic [39:0] address;
  logic [255:0] segment;

  number = vector_of_channel[integer'(disc_words[0][5:0])];
  if (number < 0) return;
  band = vector_band[number];
  scale = band == 0 ? 2 : 1;
  ratio = carrier_ratio(band);
  seconds = real'(disc_pair(4) - loop_first_count) / 40.92e6;

  // Costas phase, cycles, the signal ahead of the replica when positive
  prompt_i = real'(disc_pair(10));
  prompt_q = real'(disc_pair(12));
  phase = prompt_i == 0.0 ? 0.0 : $atan(prompt_q / prompt_i) / (2.0 * PI);

  freq_hz = 0.0;
  if (!loop_closed) begin
    fit_count[number] += 1.0;
    fit_time[number] += seconds;
    fit_time2[number] += seconds * seconds;
    fit_phase[number] += phase;
    fit_cross[number] += seconds * phase;
    if (seconds >= LOOP_FIT_MS * 1.0e-3) close_loop(seconds);
  end
  if (loop_closed) begin
    vector_phase[number] = fold(phase - vector_reference[number]);
    omega = LOOP_HZ / 0.53;
    gain_phase = 2.0 * LOOP_ZETA * omega;
    gain_freq = omega * omega * 1.0e-3;
    mean_phase = 0.0;
    for (integer other = 0; other < vector_count; other++)
    mean_phase += vector_phase[other] / carrier_ratio(vector_band[other]);
    mean_phase = mean_phase / vector_count;
    clock_hz += gain_freq * vector_phase[number] / ratio / vector_count;
    vector_own_hz[number] += gain_freq * (vector_phase[number] - mean_phase * ratio);
    freq_hz = clock_hz * ratio + vector_own_hz[number] + gain_phase * vector_phase[number];
  end

  // code rate that takes out a share of the error over the next millisecond
  code_chips = real'(longint'($signed(disc_words[9]))) / 65536.0 * vector_slope[number];
  code_gain  = 1.0 / (vector_records[number] + 2);
  if (code_gain < CODE_GAIN_MIN) code_gain = CODE_GAIN_MIN;
  vector_records[number]++;
  code_seg = vector_code[number] +
      longint'(code_gain * code_chips / (track_rate(band) * 1.0e-3) * 2.0 ** 40);

  // switch three blocks after BLOCK, and after the channel's last switch
  u_axil.read(band == 0 ? REG_BLOCK_L1 : REG_BLOCK_L5_VECTOR, block);
  switch_block = longint'(block) + 3;
  if (switch_block <= vector_switch[number]) switch_block = vector_switch[number] + 1;
  vector_switch[number] = switch_block;
  switch_sample = 1024 * switch_block;

  // prediction from the start state, less the offset part the record reports
  steps = switch_sample - vector_start_sample[number];
  freq_total = vector_freq[number] + vector_freq_o[number] + steps * (vector_rate[number] >>> 8) +
      longint'(freq_hz / track_rate(band) * 2.0 ** 64);
  freq_o = disc_pair(22);
  rate_o = disc_pair(24);
  record_sample = disc_pair(4) / longint'(scale);
  freq_p = freq_total - freq_o - (switch_sample - record_sample) * (rate_o >>> 8);

  segment = {
    code_seg[31:0], vector_jerk[number][31:0], vector_rate[number], freq_p, scale * switch_sample
  };
  address = PRED_RING_BASE + 40'h1_0000 * 40'(vector_channel[number]) + 40'(32 * vector_tail[number]);
  u_mem.poke(address, segment[127:0]);
  u_mem.poke(address + 40'd16, segment[255:128]);
  vector_tail[number] = (vector_tail[number] + 1) % PRED_RING_SIZE;
  u_axil.write(ring_reg(vector_channel[number], RING_TAIL), vector_tail[number]);
endtask

task automatic test_vector_loop;
  longint start_block;
  longint end_count;
  longint last_count;
  longint half_count;

  vector_start("vector_loop", start_block);
  read_loop_start();
  for (integer channel = 0; channel < 64; channel++)
    disc_word_expected[channel] = vector_of_channel[channel] >= 0 ? 4'hD : 4'h0;
  open_disc_ring();
  u_axil.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  loop_first_count = 2 * 1024 * start_block;
  if (!$value$plusargs("end_count=%d", end_count)) end_count = 40920 * 78;
  half_count = (loop_first_count + end_count) / 2;

  mark_rate("loop");
  run_until(end_count, 1'b1, 1'b1);
  mark_rate("end");
  if (!loop_closed) fail("the loop never closed");
  check_no_seg_late();
  last_count = u_l1.count - 3 * 2048;
  wait_core(20000);
  check_disc_totals(loop_first_count, last_count);
  collect_records();
  $fclose(records_file);
  $display(
      "%t closed loop from count %0d, judged from count %0d to %0d, clock term %.3f Hz (fit %.3f Hz)",
      $realtime, loop_first_count, half_count, last_count, clock_hz, fitted_clock_hz);
  run_model($sformatf(
            "vector-check --dir . --records records.hex --last-count %0d --from-count %0d",
            last_count,
            half_count
            ));
  finish();
endtask
