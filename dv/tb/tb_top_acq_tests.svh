// Acquisition tests of tb_top, included inside the module

localparam [15:0] REG_BLOCK_L5 = 16'h0C44;
localparam [15:0] REG_LAST1 = 16'h0908;
localparam [15:0] REG_FLOOR1 = 16'h0910;
localparam [39:0] MAP_RING_BASE = 40'h01_6000_0000;
localparam [39:0] MAP_RING_STRIDE = 40'h00_0100_0000;
localparam MAP_BEATS = 8192;
localparam L5_HANDOVER_CHANNEL = 24;

// 4 s of L1 blocks, the span of the handover_after_4s cover point
localparam longint FOUR_SECONDS_BLOCKS = 79922;

// Raised by cpg_tb_cover.sv when the handover_after_4s condition holds
integer cover_handover_4s = 0;

// Result ring of four entries, and with maps a ring of two maps per slot
task automatic open_result_rings(input bit maps);
  integer ring;
  logic [39:0] base;
  ring = integer'(`CPG_RING_ACQ_RESULT);
  u_axil.write(ring_reg(ring, 0), RESULT_RING_BASE[31:0]);
  u_axil.write(ring_reg(ring, 1), 32'(RESULT_RING_BASE[39:32]));
  u_axil.write(ring_reg(ring, RING_SIZE), 32'd4);
  u_axil.write(ring_reg(ring, RING_CTRL), 32'h1);
  if (maps) begin
    for (integer slot = 0; slot < 2; slot++) begin
      ring = integer'(`CPG_RING_ACQ_MAP0) + slot;
      base = MAP_RING_BASE + MAP_RING_STRIDE * 40'(slot);
      u_axil.write(ring_reg(ring, 0), base[31:0]);
      u_axil.write(ring_reg(ring, 1), 32'(base[39:32]));
      u_axil.write(ring_reg(ring, RING_SIZE), 32'd2);
      u_axil.write(ring_reg(ring, RING_CTRL), 32'h1);
    end
  end
  u_axil.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
endtask

// Searches must be armed before their start block
task automatic check_search_block(input logic [15:0] block_reg);
  logic [31:0] block;
  u_axil.read(block_reg, block);
  if (block + 4 > SEARCH_BLOCK)
    fail($sformatf(
         "setup ended in block %0d of %s, search starts at %0d",
         block,
         block_reg == REG_BLOCK_L5 ? "L5" : "L1",
         SEARCH_BLOCK
         ));
endtask

task automatic wait_results(input integer count);
  logic [31:0] tail;
  logic [31:0] value;
  tail = 0;
  while (tail < count && core_cycles < max_cycles - 20000) begin
    wait_core(4000);
    u_axil.read(ring_reg(integer'(`CPG_RING_ACQ_RESULT), RING_TAIL), tail);
  end
  if (tail != count) begin
    u_axil.read(REG_IRQ_STATUS, value);
    fail($sformatf("result ring tail %0d, waited for %0d, IRQ_STATUS %08h", tail, count, value));
    finish();
  end
endtask

task automatic read_result(input integer entry);
  for (integer word = 0; word < 32; word++)
    result_words[word] = u_mem.peek32(RESULT_RING_BASE + 40'(128 * entry) + 40'(4 * word));
  $display("%t record %0d: header %08h floor %0d peak 0 %0d at %04h", $realtime, entry,
           result_words[0], result_words[3], result_words[20], result_words[28][15:0]);
endtask

task automatic write_result(input string path);
  integer file;
  file = $fopen(path, "w");
  for (integer word = 0; word < 32; word++) $fwrite(file, "%08h\n", result_words[word]);
  $fclose(file);
endtask

// The slot's first map entry, one beat a line
task automatic save_map(input integer slot, input string path);
  integer file;
  logic [39:0] base;
  u_axil.read_check(ring_reg(integer'(`CPG_RING_ACQ_MAP0) + slot, RING_TAIL), 32'd1);
  base = MAP_RING_BASE + MAP_RING_STRIDE * 40'(slot);
  file = $fopen(path, "w");
  for (integer beat = 0; beat < MAP_BEATS; beat++)
    $fwrite(file, "%032h\n", u_mem.peek(base + 40'(16 * beat)));
  $fclose(file);
endtask

// Slot idle without error, and its LAST and FLOOR words agree with its record
task automatic check_slot_after(input integer slot);
  logic [31:0] status;
  u_axil.read(16'h0804 + 16'(64 * slot), status);
  if (status[2:0] != 0 || status[7:4] != 0 || status[9:8] != 0)
    fail($sformatf("slot %0d STATUS %08h after its search", slot, status));
  u_axil.read_check((slot != 0) ? REG_LAST1 : REG_LAST0,
                    32'h8000_0000 | {16'd0, result_words[0][15:0]}, 32'h800F_FFFF);
  u_axil.read_check((slot != 0) ? REG_FLOOR1 : REG_FLOOR0, result_words[3]);
endtask

// ---------------------------------------------------------------------
// Handover long after its search
// ---------------------------------------------------------------------
// Search on slot 0, then +gap_ms with no channel running while the band
// drivers send random samples, then a HANDOVER of peak 0 to channel 0 (L1
// build) or 24 (L1/L5 build, L5 search), tracked in PULL_IN for 8 ms. A gap
// of 4 s or more must also fire the handover_after_4s cover point.
task automatic test_handover_late;
  string         search_case;
  integer        channel;
  integer        scale;
  integer        gap_ms;
  integer        file;
  longint        gap_first;
  longint        gap_last;
  longint        next_mark;
  longint        first_count;
  longint        end_count;
  longint        last_count;
  longint        deadline;
  longint        span;
  logic   [15:0] base;
  logic   [15:0] block_reg;
  logic   [31:0] block_before;
  logic   [31:0] block_after;
  logic   [31:0] status;
  logic   [31:0] result;
  logic   [31:0] accepted;
  logic   [31:0] armed;

  search_case = L5_EN ? "l5" : "l1";
  channel = L5_EN ? L5_HANDOVER_CHANNEL : HANDOVER_CHANNEL;
  scale = L5_EN ? 1 : 2;
  block_reg = L5_EN ? REG_BLOCK_L5 : REG_BLOCK_L1;
  if (!$value$plusargs("gap_ms=%d", gap_ms)) gap_ms = 100;
  run_model($sformatf(
            "search --case %s --build %s --out . --handover --gap-ms %0d",
            search_case,
            L5_EN ? "l1l5" : "l1",
            gap_ms
            ));
  file = $fopen("gap.txt", "r");
  if (file == 0 || $fscanf(file, "%d %d", gap_first, gap_last) != 2) fail("no gap in gap.txt");
  if (file != 0) $fclose(file);
  u_l1.gap_first = gap_first;
  u_l1.gap_last  = gap_last;
  u_l5.gap_first = gap_first;
  u_l5.gap_last  = gap_last;
  u_l1.open_file("band_l1.hex");
  if (L5_EN) u_l5.open_file("band_l5.hex");
  if (total_errors() != 0) finish();

  // search
  power_on();
  run_script("setup.txt");
  wait_core(16);
  u_axil.read(REG_EPOCH_NUMBER, first_epoch);
  open_result_rings(1'b0);
  check_search_block(block_reg);
  run_script("search.txt");
  mark_rate("search");
  wait_results(1);
  mark_rate("record");
  read_result(0);
  write_result("record.hex");
  check_slot_after(0);
  run_model("search-check --dir . --record record.hex --number 0");

  // gap, with no bus traffic and a rate mark every 0.5 s
  next_mark = gap_first + 20460000;
  while (u_l1.count < gap_last + 4096) begin
    wait_fe(4096);
    if (u_l1.count >= next_mark) begin
      mark_rate($sformatf("gap at count %0d", next_mark));
      next_mark += 20460000;
    end
  end
  mark_rate("gap");
  open_measurement_ring();
  first_count = u_l1.count + 40920;
  wait_fe(2 * 40920);

  // handover
  base = 16'h4000 + 16'(128 * channel);
  u_axil.read(REG_CHAN_ACCEPTED, accepted);
  u_axil.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  u_axil.read(block_reg, block_before);
  u_axil.write(base + 16'h68, 32'h0000_0000);
  u_axil.write(base + 16'h00, 32'h3);
  mark_rate("handover");
  u_axil.read(base + 16'h60, result);
  u_axil.read(base + 16'h0C, status);
  if (!((result == 32'hF && status[2:0] == 1) || (result == 32'h7 && status[2:0] == 2)))
    fail($sformatf("RESULT %02h STATUS %08h right after HANDOVER", result, status));
  deadline = core_cycles + 4000000;
  while (status[2:0] == 1 && core_cycles < deadline) begin
    wait_core(64);
    u_axil.read(base + 16'h0C, status);
  end
  u_axil.read(block_reg, block_after);
  mark_rate("armed");

  u_axil.read_check(base + 16'h60, 32'h7, 32'hFF);
  if (status[2:0] != 2 || status[6:4] != 1 || status[15:8] != 1 || status[23:16] != 1 || !status[24])
    fail($sformatf(
         "STATUS %08h after the handover, expected PULL_IN by command, run 1, sequence 1, enabled",
         status
         ));
  u_axil.read(base + 16'h64, armed);
  if (armed < block_before + 2 || armed > block_after + 2)
    fail($sformatf(
         "armed at block %0d, the band's block was %0d before the command and %0d after the answer",
         armed,
         block_before,
         block_after
         ));
  u_axil.read_check(REG_CHAN_ACCEPTED, accepted + 1);
  u_axil.read_check(REG_IRQ_STATUS, 32'h1 << `CPG_IRQ_CHAN_STATE,
                    (32'h1 << `CPG_IRQ_CHAN_STATE) | (32'h1 << `CPG_IRQ_CHAN_CMD));
  span = longint'(armed) - longint'(result_words[1]);
  $display("%t handover armed at block %0d, %0d blocks after the search's start block %0d",
           $realtime, armed, span, result_words[1]);
  if (gap_ms >= 4000 && span < FOUR_SECONDS_BLOCKS)
    fail($sformatf("handover %0d blocks after the search, 4 s is %0d", span, FOUR_SECONDS_BLOCKS));

  // pull-in
  end_count = scale * 1024 * longint'(armed) + 40920 * 8;
  while (u_l1.count < end_count) begin
    wait_core(4000);
    collect_records();
  end
  mark_rate("end");
  last_count = u_l1.count - 3 * 2048;
  wait_core(20000);
  collect_records();
  $fclose(records_file);
  u_axil.read(base + 16'h0C, status);
  if (status[2:0] != 2 || status[25] != 1'b1)
    fail($sformatf("STATUS %08h after pull-in, expected PULL_IN and running", status));
  $display("%t %0d records collected up to count %0d", $realtime, records_seen, u_l1.count);
  run_model($sformatf(
            {
              "handover-check --dir . --record record.hex --peak 0 --block %0d --records records.hex",
              " --last-count %0d --first-epoch %0d --first-count %0d"
            },
            armed,
            last_count,
            first_epoch,
            first_count
            ));
  if (gap_ms >= 4000) begin
    $display("%t cover handover_after_4s fired %0d times", $realtime, cover_handover_4s);
    if (cover_handover_4s == 0) fail("cover point handover_after_4s never fired");
  end
  finish();
endtask

// ---------------------------------------------------------------------
// Two searches at once
// ---------------------------------------------------------------------
// L5 on slot 0 and L1 on slot 1 of the L1/L5 build, overlapping in 7 of
// their 8 ms, each writing its map. The model numbers the records in the
// order the searches end.
task automatic test_search_pair;
  integer slot;
  bit     seen [2];

  if (!L5_EN) begin
    fail("the search pair needs the L1/L5 build");
    finish();
  end
  run_model("search-pair --out .");
  u_l1.open_file("band_l1.hex");
  u_l5.open_file("band_l5.hex");
  if (total_errors() != 0) finish();

  power_on();
  run_script("setup.txt");
  wait_core(16);
  open_result_rings(1'b1);
  check_search_block(REG_BLOCK_L5);
  check_search_block(REG_BLOCK_L1);
  run_script("search.txt");
  mark_rate("search");
  wait_results(2);
  mark_rate("record");

  // records, by the slot in their header
  seen = '{1'b0, 1'b0};
  for (integer entry = 0; entry < 2; entry++) begin
    read_result(entry);
    slot = integer'(result_words[0][20]);
    if (seen[slot]) fail($sformatf("two records of slot %0d", slot));
    seen[slot] = 1'b1;
    write_result($sformatf("record_slot%0d.hex", slot));
    check_slot_after(slot);
  end
  for (slot = 0; slot < 2; slot++) save_map(slot, $sformatf("map_slot%0d.hex", slot));
  u_axil.read_check(REG_RESULT_NEXT, 32'h2, 32'hFFFF);
  u_axil.read_check(REG_IRQ_STATUS, 32'h1 << `CPG_IRQ_SEARCH_DONE,
                    (32'h1 << `CPG_IRQ_SEARCH_DONE) | (32'h1 << `CPG_IRQ_SEARCH_ERROR));
  for (slot = 0; slot < 2; slot++)
    run_model($sformatf(
              "search-check --dir . --record record_slot%0d.hex --slot %0d --map map_slot%0d.hex",
              slot,
              slot,
              slot
              ));
  finish();
endtask

// ---------------------------------------------------------------------
// Searches ended by an fe reset
// ---------------------------------------------------------------------
// Each round starts the build's searches at block 40 (an L5 search on slot 0
// and an L1 search on slot 1 in the L1/L5 build, an L1 search on slot 0 in
// the L1 build), holds fe_rst_n low for the round's width while every slot
// samples, and expects each search to end with TIME_BREAK. The band files
// restart with the count, so the next round starts the same searches on the
// same samples. Each reset comes 0.8 ms after a millisecond boundary of every
// search, where the model knows which partial sums were taken.
localparam integer BREAK_ROUNDS = 3;
localparam integer BREAK_WIDTHS[BREAK_ROUNDS] = '{1, 23, 60};
localparam integer BREAK_RING_SIZE = 16;
localparam [31:0] TIME_BREAK_STATUS = 32'd5;
localparam longint BREAK_OFFSET = 32736;

task automatic test_search_fe_reset;
  integer      slots;
  integer      ring;
  integer      slot;
  integer      records;
  integer      file;
  longint      gap_first;
  longint      gap_last;
  longint      reset_count;
  longint      break_count;
  logic [31:0] status;
  logic [31:0] last;
  logic [31:0] sat_mf;
  logic [31:0] sat_cell;
  bit          seen  [2];

  slots = L5_EN ? 2 : 1;
  run_model_in("topbreak", $sformatf("write --build %s --out .", L5_EN ? "l1l5" : "l1"));
  file = $fopen("gap.txt", "r");
  if (file == 0 || $fscanf(file, "%d %d", gap_first, gap_last) != 2) fail("no band file length in gap.txt");
  if (file != 0) $fclose(file);
  u_l1.gap_first = gap_first;
  u_l1.gap_last  = gap_last;
  u_l1.open_file("band_l1.hex");
  if (L5_EN) begin
    u_l5.gap_first = gap_first;
    u_l5.gap_last  = gap_last;
    u_l5.open_file("band_l5.hex");
  end
  if (total_errors() != 0) finish();

  power_on();
  run_script("setup.txt");
  ring = integer'(`CPG_RING_ACQ_RESULT);
  u_axil.write(ring_reg(ring, 0), RESULT_RING_BASE[31:0]);
  u_axil.write(ring_reg(ring, 1), 32'(RESULT_RING_BASE[39:32]));
  u_axil.write(ring_reg(ring, RING_SIZE), BREAK_RING_SIZE);
  u_axil.write(ring_reg(ring, RING_CTRL), 32'h1);
  records = 0;

  for (integer round = 0; round < BREAK_ROUNDS; round++) begin
    u_axil.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    check_search_block(REG_BLOCK_L1);
    if (L5_EN) check_search_block(REG_BLOCK_L5);
    run_script("search.txt");

    // every slot samples when the reset comes
    reset_count = 2 * 1024 * longint'(SEARCH_BLOCK) + 40920 * longint'(round) + BREAK_OFFSET;
    while (u_l1.count < reset_count) wait_fe(256);
    for (slot = 0; slot < slots; slot++) begin
      u_axil.read(16'h0804 + 16'(64 * slot), status);
      if (status[2:0] != 3)
        fail($sformatf("round %0d: slot %0d STATUS %08h before the fe reset, expected sampling (3)",
                       round, slot, status));
    end
    break_count = u_l1.count;
    $display("%t round %0d: fe_rst_n low for %0d cycles at count %0d", $realtime, round,
             BREAK_WIDTHS[round], break_count);
    fe_reset(BREAK_WIDTHS[round]);
    mark_rate($sformatf("reset %0d", round));
    wait_results(records + slots);

    // one record of each slot, numbered in the order they were written
    seen = '{1'b0, 1'b0};
    for (integer entry = records; entry < records + slots; entry++) begin
      read_result(entry);
      slot = integer'(result_words[0][20]);
      if (slot >= slots || seen[slot]) begin
        fail($sformatf("round %0d: record %0d of slot %0d", round, entry, slot));
        continue;
      end
      seen[slot] = 1'b1;
      write_result($sformatf("record_%0d.hex", entry));
      u_axil.read(16'h0804 + 16'(64 * slot), status);
      if (status[2:0] != 0 || 32'(status[7:4]) != TIME_BREAK_STATUS)
        fail($sformatf("round %0d: slot %0d STATUS %08h after the fe reset, expected idle with status %0d",
                       round, slot, status, TIME_BREAK_STATUS));
      u_axil.read((slot != 0) ? REG_LAST1 : REG_LAST0, last);
      if ((last & 32'h800F_FFFF) != (32'h8000_0000 | (TIME_BREAK_STATUS << 16) | 32'(entry)))
        fail($sformatf("round %0d: LAST%0d %08h, expected record %0d with status %0d",
                       round, slot, last, entry, TIME_BREAK_STATUS));
      u_axil.read_check((slot != 0) ? REG_FLOOR1 : REG_FLOOR0, 32'h0);
      u_axil.read(16'h0838 + 16'(64 * slot), sat_mf);
      u_axil.read(16'h083C + 16'(64 * slot), sat_cell);
      run_model_in("topbreak", $sformatf({"check --dir . --record record_%0d.hex --slot %0d --number %0d",
                                          " --count %0d --sat-mf %0d --sat-cell %0d"},
                                         entry, slot, entry, break_count, sat_mf, sat_cell));
    end
    records += slots;
    u_axil.read_check(REG_RESULT_NEXT, 32'(records), 32'hFFFF);
    u_axil.read_check(REG_IRQ_STATUS, (32'h1 << `CPG_IRQ_SEARCH_ERROR) | (32'h1 << `CPG_IRQ_TIME_BREAK),
                      (32'h1 << `CPG_IRQ_SEARCH_ERROR) | (32'h1 << `CPG_IRQ_TIME_BREAK));
  end
  finish();
endtask
