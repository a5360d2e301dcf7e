// Test sequences. Each one ends with the RESULT line.

int errors = 0;
bit check_statistic = 1'b1;
int irq_count[20] = '{default: 0};
longint cycle_limit = CYCLE_LIMIT_DEFAULT;
string test_name = "case";

// Count only out of reset. At the first edge of the reset the interrupt
// register still shows its power-up value, which is not an event.
always @(posedge clk) begin
  if (rst_n) begin
    for (int b = 0; b < 20; b++) begin
      if (irq_event[b]) irq_count[b]++;
    end
  end
end

task automatic fail(input string message);
  $error("%s", message);
  errors++;
endtask

// watchdog
initial begin
  void'($value$plusargs("cycles=%d", cycle_limit));
  wait (cycle >= cycle_limit);
  $error("watchdog: %0d cycles", cycle_limit);
  $display("RESULT: FAIL");
  $finish;
end

function automatic logic [15:0] slot_base(int slot);
  return 16'h0800 + 16'(slot * 64);
endfunction

task automatic configure(input int slot, input longint start_block);
  logic [15:0] base;
  logic [31:0] config_word;
  logic [39:0] frac;
  base = slot_base(slot);
  config_word = 32'(get(slot, "band")) | (32'(get(slot, "assist_en")) << 1) |
      (32'(get(slot, "map_en")) << 2) | (32'(get(slot, "coh_log2")) << 4) |
      (32'(get(slot, "noncoh")) << 8) | (32'(get(slot, "mf_shift")) << 16) |
      (32'(get(slot, "fe_shift")) << 24);
  frac = 40'(get(slot, "code_frac"));
  reg_write(base + 16'h08, config_word);
  reg_write(base + 16'h0c, 32'(start_block));
  reg_write(base + 16'h10, 32'(get(slot, "bin")));
  reg_write(base + 16'h14, 32'(get(slot, "rate_step")));
  reg_write(base + 16'h18, 32'(get(slot, "freq_o")));
  reg_write(base + 16'h1c, 32'(get(slot, "freq_o") >>> 32));
  reg_write(base + 16'h20, 32'(get(slot, "rate_o")));
  reg_write(base + 16'h24, 32'(get(slot, "rate_o") >>> 32));
  reg_write(base + 16'h28, frac[31:0]);
  reg_write(base + 16'h2c, {2'd0, 14'(get(slot, "code_chip")), 8'd0, frac[39:32]});
  reg_write(base + 16'h30, 32'(get(slot, "code_period")));
  reg_write(base + 16'h34, {3'd0, 5'(get(slot, "sym_phase")), 3'd0, 5'(get(slot, "sym_len")),
                            5'd0, 11'(get(slot, "code_sec"))});
  assist_next[slot] = 0;
  assist_limit[slot] = 64;
endtask

task automatic start_search(input int slot);
  reg_write(slot_base(slot), 32'd1);
endtask

task automatic slot_status(input int slot, output logic [31:0] status);
  reg_read(slot_base(slot) + 16'h04, status);
endtask

task automatic wait_idle(input int slot);
  logic [31:0] status;
  do begin
    repeat (2000) @(posedge clk);
    slot_status(slot, status);
  end while (status[2:0] != 3'd0);
endtask

function automatic logic [31:0] rec_word(logic [1023:0] record, int w);
  return record[32*w+:32];
endfunction

// find the record of a slot with the given result number (or the last one)
function automatic int find_record(int slot);
  int found;
  logic [31:0] w0;
  found = -1;
  foreach (records[i]) begin
    w0 = rec_word(records[i], 0);
    if (w0[20] == slot[0]) found = i;
  end
  return found;
endfunction

// every cell of the map against the bit-exact model's map of the case
task automatic check_model_map(input int slot);
  string model;
  string command;
  string file_name;
  int status;
  int differ;
  logic [127:0] expected[8192];
  void'($value$plusargs("model=%s", model));
  file_name = $sformatf("model_map%0d.hex", slot);
  command = {"python3 ", model, "/acq_map.py ", case_path[slot], " ", file_name};
  status = $system(command);
  if (status != 0) begin
    fail($sformatf("%s exited with %0d", command, status));
    return;
  end
  for (int a = 0; a < 8192; a++) expected[a] = 'x;
  $readmemh(file_name, expected);
  differ = 0;
  for (int a = 0; a < 8192; a++) begin
    for (int i = 0; i < 4; i++) begin
      if (map_beats[slot][a][32*i+:32] !== expected[a][32*i+:32]) begin
        if (differ < 8) begin
          fail($sformatf("slot %0d map rate %0d bin %0d hypothesis %0d: %h, model %h", slot,
                         a / 2048, (a / 128) % 16, 4 * (a % 128) + i, map_beats[slot][a][32*i+:32],
                         expected[a][32*i+:32]));
        end
        differ++;
      end
    end
  end
  if (differ > 8) fail($sformatf("slot %0d map: %0d cells differ from the model", slot, differ));
  $display("slot %0d map compared with the model: %0d of 32768 cells differ", slot, differ);
endtask

// the map of a record: its sum gives the floor and its cells the peaks
task automatic check_map(input int slot, input logic [1023:0] record);
  logic [31:0] w0;
  longint total;
  logic [14:0] field;
  logic [31:0] cell_value;
  w0 = rec_word(record, 0);
  if (!w0[22] || map_records[slot] == 0) begin
    fail($sformatf("slot %0d wrote no map", slot));
    return;
  end
  total = 0;
  for (int a = 0; a < 8192; a++) begin
    for (int i = 0; i < 4; i++) total += longint'(map_beats[slot][a][32*i+:32]);
  end
  if ((total >>> 15) != longint'(rec_word(record, 3))) begin
    fail($sformatf("map of slot %0d sums to floor %0d, record %0d", slot, total >>> 15,
                   rec_word(record, 3)));
  end
  for (int p = 0; p < 8; p++) begin
    field = 15'(rec_word(record, 28 + p / 2) >> (16 * (p % 2)));
    cell_value = map_beats[slot][field[14:2]][32*field[1:0]+:32];
    if (cell_value != rec_word(record, 20 + p)) fail($sformatf("map cell of peak %0d differs", p));
  end
  if ($test$plusargs("model")) check_model_map(slot);
endtask

// record against the bit-exact fields and the detector
task automatic check_record(input int slot);
  int index;
  logic [1023:0] beats;
  longint floor_value;
  longint peak;
  real rtl_db;
  real det_db;
  real diff;
  logic [31:0] w0;
  logic [31:0] sat_word;
  index = find_record(slot);
  if (index < 0) begin
    fail($sformatf("slot %0d wrote no record", slot));
    return;
  end
  beats = records[index];
  w0 = rec_word(beats, 0);
  if (w0[19:16] != 4'd0) fail($sformatf("slot %0d status %0d", slot, w0[19:16]));
  floor_value = longint'(rec_word(beats, 3));
  if (floor_value != ex[slot]["fix_floor"]) begin
    fail($sformatf("slot %0d floor %0d, model %0d", slot, floor_value, ex[slot]["fix_floor"]));
  end
  for (int p = 0; p < 8; p++) begin
    logic [31:0] index_word;
    logic [15:0] field;
    index_word = rec_word(beats, 28 + p / 2);
    field = (p % 2 == 1) ? index_word[31:16] : index_word[15:0];
    if (longint'(rec_word(beats, 20 + p)) != ex[slot][$sformatf("fix_peak_power%0d", p)] ||
        longint'(field) != ex[slot][$sformatf("fix_peak_index%0d", p)]) begin
      fail($sformatf("slot %0d peak %0d: %0d at %h, model %0d at %h", slot, p, rec_word(
                     beats, 20 + p), field, ex[slot][$sformatf("fix_peak_power%0d", p)],
                     ex[slot][$sformatf("fix_peak_index%0d", p)]));
    end
  end
  sat_word = rec_word(beats, 6);
  if (sat_word[15:0] != 16'((ex[slot]["fix_sat_mf"] > 65535) ? 65535 : ex[slot]["fix_sat_mf"]) ||
      sat_word[31:16] != 16'((ex[slot]["fix_sat_cell"] > 65535) ? 65535 :
                             ex[slot]["fix_sat_cell"])) begin
    fail($sformatf("slot %0d saturations %0d and %0d, model %0d and %0d", slot, sat_word[15:0],
                   sat_word[31:16], ex[slot]["fix_sat_mf"], ex[slot]["fix_sat_cell"]));
  end
  peak = longint'(rec_word(beats, 20));
  if (get(slot, "map_en") != 0) check_map(slot, beats);
  if (!check_statistic) begin
    $display("statistic not compared: the case saturates by design");
  end else if (floor_value > 0 && peak > 0) begin
    rtl_db = 10.0 * $log10(real'(peak) / real'(floor_value));
    det_db = real'(ex[slot]["det_stat_mdb"]) / 1000.0;
    diff = rtl_db - det_db;
    $display("statistic %s: block %.3f dB, detector %.3f dB, difference %.3f dB", case_path[slot],
             rtl_db, det_db, diff);
    if (diff > 1.0 || diff < -1.0) fail("statistic more than 1 dB from the detector");
  end else begin
    fail($sformatf("slot %0d has no peak or floor", slot));
  end
endtask

task automatic load_case(input int slot, input string path);
  string expect_path;
  case_path[slot] = path;
  read_pairs(path, cs[slot]);
  expect_path = {path.substr(0, path.len() - 6), ".expect"};
  read_pairs(expect_path, ex[slot]);
  make_codes(slot);
  case_on[slot] = 1'b1;
endtask

task automatic reset_dut();
  rst_n <= 1'b0;
  repeat (10) @(posedge clk);
  rst_n <= 1'b1;
  repeat (5) @(posedge clk);
endtask

// ---------------------------------------------------------------------------
// tests
// ---------------------------------------------------------------------------
task automatic run_cases();
  for (int s = 0; s < 2; s++) begin
    if (case_on[s]) begin
      configure(s, get(s, "start_block"));
      start_search(s);
    end
  end
  for (int s = 0; s < 2; s++) begin
    if (case_on[s]) begin
      stream_run[s] = 1'b1;
      fork
        automatic int slot = s;
        drive_stream(slot);
      join_none
    end
  end
  for (int s = 0; s < 2; s++) begin
    if (case_on[s]) wait_idle(s);
  end
  for (int s = 0; s < 2; s++) begin
    if (case_on[s]) check_record(s);
  end
endtask

task automatic test_case();
  logic [31:0] busy_before;
  logic [31:0] busy_after;
  longint ms;
  real per_ms;
  reg_read(16'h0880, busy_before);
  run_cases();
  reg_read(16'h0880, busy_after);
  if (case_on[0] && case_on[1]) begin
    ms = ((get(0, "noncoh") + 1) << get(0, "coh_log2"));
    per_ms = real'(busy_after - busy_before) / real'(ms);
    $display("matched filter: %0d busy cycles for %0d ms of both slots, %.1f per ms (%.2f %%)",
             busy_after - busy_before, ms, per_ms, per_ms / 3600.0);
    if (per_ms > 180048.0) fail("matched filter above 50 % of the cycles");
  end
  if (irq_count[10] == 0) fail("no SEARCH_DONE interrupt");
endtask

task automatic test_late();
  logic [31:0] status;
  stream_run[0] = 1'b1;
  fork
    drive_stream(0);
  join_none
  wait (stream_t[0] > get(0, "start_block") * 1024 - get(0, "first_index") + 10);
  configure(0, get(0, "start_block"));
  start_search(0);
  repeat (50) @(posedge clk);
  slot_status(0, status);
  if (status[2:0] != 3'd0 || status[7:4] != 4'd4 || !status[8]) begin
    fail($sformatf("late start not refused, status %h", status));
  end
  if (irq_count[11] != 1) fail("no SEARCH_ERROR interrupt for the late start");
  if (slot_enable != 2'b00) fail("refused slot enabled");
  // a start one block ahead is taken
  configure(0, (l1_stream_index >> 10) + 2);
  start_search(0);
  repeat (100) @(posedge clk);
  slot_status(0, status);
  if (status[2:0] == 3'd0) fail($sformatf("search ahead of the stream refused, status %h",
                                          status));
  reg_write(slot_base(0), 32'd2);
  wait_idle(0);
  stream_run[0] = 1'b0;
  if (records.size() != 0) fail("a refused or aborted search wrote a record");
endtask

task automatic test_abort();
  logic [31:0] status;
  // slot 1 runs the same search and is aborted in the middle of a pass
  cs[1] = cs[0];
  ex[1] = ex[0];
  make_codes(1);
  case_on[1] = 1'b1;
  // two L1 searches share the matched filter, so the stream comes at half speed
  cs[0]["feed_gap"] = 2;
  configure(0, get(0, "start_block"));
  configure(1, get(1, "start_block"));
  start_search(0);
  start_search(1);
  stream_run[0] = 1'b1;
  fork
    drive_stream(0);
  join_none
  wait (u_dut.u_mf.u_filter.cur_valid_reg && u_dut.u_mf.u_filter.cur_slot_reg &&
        u_dut.u_mf.u_filter.cur_count_reg > 300 && u_dut.u_mf.u_filter.cur_pass_reg == 4'd7);
  reg_write(slot_base(1), 32'd2);
  wait_idle(1);
  slot_status(1, status);
  if (status[7:4] != 4'd3) fail($sformatf("aborted slot status %h", status));
  if (u_dut.u_post.g_slot[1].u_slot.state_reg != 4'd0) begin
    fail("post-processing of the aborted slot not idle");
  end
  wait_idle(0);
  check_record(0);
  foreach (records[i]) begin
    logic [31:0] w0;
    w0 = rec_word(records[i], 0);
    if (w0[20]) fail("the aborted search wrote a record");
  end
  if (irq_count[11] != 0) fail("SEARCH_ERROR for an abort");
endtask

// the same search on both slots from one stream
task automatic test_pair();
  cs[1] = cs[0];
  ex[1] = ex[0];
  case_path[1] = case_path[0];
  make_codes(1);
  case_on[1] = 1'b1;
  // two L1 searches share the matched filter, so the stream comes at half speed
  cs[0]["feed_gap"] = 2;
  configure(0, get(0, "start_block"));
  configure(1, get(1, "start_block"));
  start_search(0);
  start_search(1);
  stream_run[0] = 1'b1;
  fork
    drive_stream(0);
  join_none
  wait_idle(0);
  wait_idle(1);
  stream_run[0] = 1'b0;
  check_record(0);
  check_record(1);
  if (records.size() != 2) fail($sformatf("%0d records for two searches", records.size()));
  if (irq_count[10] != 2) fail($sformatf("%0d SEARCH_DONE interrupts", irq_count[10]));
endtask

task automatic test_gap();
  int index;
  logic [31:0] status;
  gap_at[0] = get(0, "start_block") * 1024 - get(0, "first_index") + 5000;
  // the result ring is full at first, so the record waits for room
  refuse_results = 1'b1;
  configure(0, get(0, "start_block"));
  start_search(0);
  fork
    begin
      repeat (40000) @(posedge clk);
      slot_status(0, status);
      if (status[2:0] == 3'd0 || records.size() != 0) begin
        fail("the slot did not wait for room in the result ring");
      end
      refuse_results = 1'b0;
    end
  join_none
  stream_run[0] = 1'b1;
  fork
    drive_stream(0);
  join_none
  wait_idle(0);
  index = find_record(0);
  if (index < 0) begin
    fail("no record after DATA_LOST");
  end else begin
    logic [31:0] w0;
    w0 = rec_word(records[index], 0);
    if (w0[19:16] != 4'd1) fail("record status is not DATA_LOST");
    if (rec_word(records[index], 3) != 0 || rec_word(records[index], 20) != 0) begin
      fail("a DATA_LOST record holds a floor or peaks");
    end
  end
  if (irq_count[11] != 1) fail("no SEARCH_ERROR interrupt for DATA_LOST");
endtask

task automatic test_saturate();
  logic [31:0] value;
  logic [31:0] w0;
  check_statistic = 1'b0;
  // the map ring refuses, so the record goes out without its map
  refuse_map = 1'b1;
  cs[0]["map_en"] = 0;
  run_cases();
  w0 = rec_word(records[0], 0);
  if (w0[22] || map_records[0] != 0) fail("a refused map was written");
  // An L1 partial sum stays below 2,046 x 15, so the cells saturate first
  reg_read(slot_base(0) + 16'h38, value);
  if (longint'(value) != ex[0]["fix_sat_mf"]) begin
    fail($sformatf("SAT_MF %0d, model %0d", value, ex[0]["fix_sat_mf"]));
  end
  reg_read(slot_base(0) + 16'h3c, value);
  if (value == 0 || longint'(value) != ex[0]["fix_sat_cell"]) begin
    fail($sformatf("SAT_CELL %0d, model %0d", value, ex[0]["fix_sat_cell"]));
  end
  if (irq_count[17] == 0) fail("no ACQ_SAT interrupt");
  $display("saturations: matched filter %0d, cells %0d", ex[0]["fix_sat_mf"],
           ex[0]["fix_sat_cell"]);
endtask

// a time break in the middle of a search
task automatic test_break();
  int index;
  logic [31:0] w0;
  configure(0, get(0, "start_block"));
  start_search(0);
  stream_run[0] = 1'b1;
  fork
    drive_stream(0);
  join_none
  wait (stream_t[0] > get(0, "start_block") * 1024 - get(0, "first_index") + 30000);
  @(posedge clk);
  time_break <= 1'b1;
  @(posedge clk);
  time_break <= 1'b0;
  wait_idle(0);
  stream_run[0] = 1'b0;
  index = find_record(0);
  if (index < 0) begin
    fail("no record after a time break");
  end else begin
    w0 = rec_word(records[index], 0);
    if (w0[19:16] != 4'd5) fail($sformatf("record status %0d after a time break", w0[19:16]));
  end
  if (irq_count[11] != 1) fail("no SEARCH_ERROR interrupt for the time break");
endtask

// The stream restarts at count 11 in the middle of the search, as after an fe
// reset, or skips one index with no time break
task automatic test_restart(input bit with_break);
  int index;
  logic [31:0] w0;
  logic [31:0] status;
  longint expected;
  restart_at[0] = get(0, "start_block") * 1024 - get(0, "first_index") + 30000;
  restart_break[0] = with_break;
  if (with_break) begin
    restart_index[0] = (get(0, "band") != 0) ? 11 : 5;
    expected = 5;
  end else begin
    restart_index[0] = get(0, "first_index") + restart_at[0] + 1;
    expected = 1;
  end
  configure(0, get(0, "start_block"));
  start_search(0);
  stream_run[0] = 1'b1;
  fork
    drive_stream(0);
  join_none
  wait_idle(0);
  stream_run[0] = 1'b0;
  if (stream_t[0] <= restart_at[0]) fail("the search ended before the stream restarted");
  slot_status(0, status);
  if (status[7:4] != 4'(expected) || status[9]) begin
    fail($sformatf("slot status %h, expected code %0d and no overrun", status, expected));
  end
  index = find_record(0);
  if (index < 0) begin
    fail("no record after the restart");
  end else begin
    w0 = rec_word(records[index], 0);
    if (w0[19:16] != 4'(expected)) begin
      fail($sformatf("record status %0d, expected %0d", w0[19:16], expected));
    end
    if (rec_word(records[index], 3) != 0 || rec_word(records[index], 20) != 0) begin
      fail("a record of a search ended early holds a floor or peaks");
    end
  end
  if (records.size() != 1) fail($sformatf("%0d records for one search", records.size()));
  if (irq_count[11] != 1) fail($sformatf("%0d SEARCH_ERROR interrupts", irq_count[11]));
endtask

// The stream restarts as after an fe reset while the slot waits for block S,
// with the restarted index at m_S or past it
task automatic test_restart_wait(input longint past);
  int index;
  logic [31:0] w0;
  logic [31:0] status;
  longint start_index;
  start_index = get(0, "start_block") * 1024;
  restart_at[0] = start_index - get(0, "first_index") - 100;
  restart_break[0] = 1'b1;
  restart_index[0] = start_index + past;
  configure(0, get(0, "start_block"));
  start_search(0);
  stream_run[0] = 1'b1;
  fork
    drive_stream(0);
  join_none
  wait (stream_t[0] >= restart_at[0] - 50);
  slot_status(0, status);
  if (status[2:0] != 3'd2) begin
    fail($sformatf("slot status %h before the restart, not waiting", status));
  end
  wait_idle(0);
  stream_run[0] = 1'b0;
  if (stream_t[0] <= restart_at[0]) fail("the search ended before the stream restarted");
  slot_status(0, status);
  if (status[7:4] != 4'd5 || status[8] || status[9]) begin
    fail($sformatf("slot status %h, expected code 5, no refusal and no overrun", status));
  end

  // An L5 search at m_S takes its first sample before the break and writes a
  // record, the others stop before sampling and write none. Either must say TIME_BREAK.
  index = find_record(0);
  if (index >= 0) begin
    w0 = rec_word(records[index], 0);
    if (w0[19:16] != 4'd5) fail($sformatf("record status %0d, expected 5", w0[19:16]));
    if (rec_word(records[index], 3) != 0 || rec_word(records[index], 20) != 0) begin
      fail("a record of a search ended early holds a floor or peaks");
    end
  end
  $display("restart at index %0d, m_S %0d: status %h, %0d records", restart_index[0], start_index,
           status, records.size());
  if (records.size() > 1) fail($sformatf("%0d records for one search", records.size()));
  if (irq_count[11] != 1) fail($sformatf("%0d SEARCH_ERROR interrupts", irq_count[11]));
endtask

// assistance that runs out: one word of symbols one period long
task automatic test_underrun();
  int index;
  logic [31:0] w0;
  cs[0]["sym_len"] = 1;
  cs[0]["sym_phase"] = 31;
  configure(0, get(0, "start_block"));
  assist_limit[0] = 1;
  start_search(0);
  stream_run[0] = 1'b1;
  fork
    drive_stream(0);
  join_none
  wait_idle(0);
  stream_run[0] = 1'b0;
  index = find_record(0);
  if (index < 0) begin
    fail("no record after an assistance underrun");
  end else begin
    w0 = rec_word(records[index], 0);
    if (w0[19:16] != 4'd2) fail($sformatf("record status %0d after an underrun", w0[19:16]));
  end
  if (irq_count[11] != 1) fail("no SEARCH_ERROR interrupt for the underrun");
endtask

// five searches on one slot: the first result leaves the table
task automatic test_evict();
  longint block;
  logic [31:0] value;
  int count;
  count = 5;
  stream_run[0] = 1'b1;
  cs[0]["n_samples"] = cs[0]["n_samples"] + 4 * 240 * 1024;
  fork
    drive_stream(0);
  join_none
  for (int i = 0; i < count; i++) begin
    block = get(0, "start_block") + 240 * i;
    configure(0, block);
    start_search(0);
    wait_idle(0);
    slot_status(0, value);
    $display("search %0d from block %0d: status %h, %0d records", i, block, value,
             records.size());
  end
  stream_run[0] = 1'b0;
  if (records.size() != count) fail($sformatf("%0d records for %0d searches", records.size(),
                                              count));
  for (int i = 0; i < count; i++) begin
    for (int p = 0; p < 8; p += 7) begin
      @(posedge clk);
      ho_req_valid <= 1'b1;
      ho_req_result <= 16'(i);
      ho_req_peak <= 3'(p);
      do @(posedge clk); while (!ho_req_ready);
      ho_req_valid <= 1'b0;
      while (!ho_rsp_valid) @(posedge clk);
      if (i == 0) begin
        if (ho_rsp_ok) fail("evicted result 0 still handed over");
      end else if (!ho_rsp_ok) begin
        fail($sformatf("result %0d not held", i));
      end else begin
        for (int w = 0; w < 20; w++) begin
          if (ho_rsp_seed[32*w+:32] != rec_word(records[i], w)) begin
            fail($sformatf("seed of result %0d word %0d differs from the record", i, w));
          end
        end
        if (ho_rsp_seed[671:640] != rec_word(records[i], 20 + p) ||
            ho_rsp_seed[687:672] != 16'(rec_word(records[i], 28 + p / 2) >> (16 * (p % 2))) ||
            ho_rsp_seed[690:688] != 3'(p)) begin
          fail($sformatf("seed of result %0d peak %0d", i, p));
        end
      end
    end
  end
  reg_read(16'h0900, value);
  if (value != count) fail($sformatf("RESULT_NEXT %0d", value));
  reg_read(16'h0920, value);
  if (value[31] != 1'b1 || value[15:0] != 16'd4) fail($sformatf("TABLE0 %h", value));
  reg_write(16'h0940, 32'd1);
  reg_read(16'h0980 + 16'd12, value);
  if (value != rec_word(records[1], 3)) fail("view of entry 1 differs from record 1");
endtask

initial begin
  string path;
  void'($value$plusargs("test=%s", test_name));
  case_on = '{1'b0, 1'b0};
  if ($value$plusargs("case0=%s", path)) load_case(0, path);
  if ($value$plusargs("case1=%s", path)) load_case(1, path);
  reset_dut();
  case (test_name)
    "case": test_case();
    "late": test_late();
    "abort": test_abort();
    "pair": test_pair();
    "gap": test_gap();
    "saturate": test_saturate();
    "evict": test_evict();
    "break": test_break();
    "underrun": test_underrun();
    "restart": test_restart(1'b1);
    "skip": test_restart(1'b0);
    "restart_wait": test_restart_wait(7);
    "restart_wait_at": test_restart_wait(0);
    default: fail({"unknown test ", test_name});
  endcase
  repeat (20) @(posedge clk);
  if (errors == 0) $display("RESULT: PASS");
  else $display("RESULT: FAIL");
  $finish;
end
