// Channel command tests of tb_top, included inside the module

// ---------------------------------------------------------------------
// A START after 255 others on one channel
// ---------------------------------------------------------------------
// Channel 0 of track_one takes 255 STARTs for a block 1,000 ahead, written
// back to back, and then a START for a block 3 ahead. Its run must start at
// that block and match the model. With SEQ moving on by one per entry alone,
// the last entry would carry SEQ 0, which the lane took as its last one at
// reset, and the lane would never act on it. The model's scripts hold the run
// and sequence numbers that chan and correlator STATUS must show. +starts
// sets the number of STARTs before the last one.
localparam longint WRAP_AHEAD = 1000;
localparam longint WRAP_LAST_AHEAD = 3;
localparam longint WRAP_SCENARIO_MS = 8;

task automatic test_mbox_seq_wrap;
  longint      start_block;
  longint      end_count;
  longint      last_count;
  logic [31:0] block;
  logic [31:0] accepted;
  integer      starts;

  if (!$value$plusargs("starts=%d", starts)) starts = 255;
  run_model($sformatf("scenario --name track_one --build %s --out . --ms %0d", L5_EN ? "l1l5" : "l1",
                      WRAP_SCENARIO_MS));
  u_l1.open_file("band_l1.hex");
  if (L5_EN) u_l5.open_file("band_l5.hex");
  if (total_errors() != 0) finish();

  power_on();
  run_script("setup.txt");
  wait_core(16);
  u_axil.read(REG_EPOCH_NUMBER, first_epoch);
  open_measurement_ring();

  // time, loop and staging words, then the STARTs from block start_block - 3
  u_axil.read(REG_BLOCK_L1, block);
  start_block = longint'(block) + 8;
  if (!$value$plusargs("end_count=%d", end_count)) end_count = 2 * 1024 * start_block + 40920 * 4;
  if (end_count + 3 * 2048 > 40920 * WRAP_SCENARIO_MS)
    fail($sformatf("run to count %0d, the scenario ends at %0d", end_count, 40920 * WRAP_SCENARIO_MS));
  run_model_in("topseq", $sformatf("write --dir . --block %0d --starts %0d --ahead %0d", start_block, starts,
                                   WRAP_AHEAD));
  if (total_errors() != 0) finish();
  run_script("prime.txt");
  u_axil.read(REG_CHAN_ACCEPTED, accepted);
  u_axil.read(REG_BLOCK_L1, block);
  if (longint'(block) > start_block - WRAP_LAST_AHEAD) begin
    fail($sformatf("BLOCK_L1 %0d after the channel's settings, the STARTs begin at %0d", block,
                   start_block - WRAP_LAST_AHEAD));
    finish();
  end
  while (longint'(block) < start_block - WRAP_LAST_AHEAD) u_axil.read(REG_BLOCK_L1, block);
  mark_rate("starts");
  run_script("wrap.txt");
  u_axil.read(REG_BLOCK_L1, block);
  $display("%t %0d STARTs written, BLOCK_L1 at %0d", $realtime, starts + 1, block);
  u_axil.read_check(REG_CHAN_ACCEPTED, accepted + starts + 1);

  // records from the start block on
  while (u_l1.count < end_count) begin
    wait_core(4000);
    collect_records();
  end
  mark_rate("end");
  last_count = u_l1.count - 3 * 2048;
  wait_core(20000);
  collect_records();
  $fclose(records_file);
  $display("%t %0d records collected up to count %0d", $realtime, records_seen, u_l1.count);
  run_model($sformatf("check --dir . --block %0d --records records.hex --last-count %0d --first-epoch %0d",
                      start_block, last_count, first_epoch));
  finish();
endtask
