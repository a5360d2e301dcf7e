// Mitigation chain tests of tb_top, included inside the module

  localparam [15:0] REG_MIT_L1 = 16'h8000;
  localparam [15:0] REG_MIT_L5 = 16'h8100;
  localparam [7:0] MIT_APPLY = 8'h38;
  localparam [7:0] MIT_APPLY_STATUS = 8'h3C;
  localparam [7:0] MIT_FORCE = 8'h40;
  localparam [7:0] MIT_FORCE_BLOCK = 8'h78;
  localparam [7:0] MIT_GAIN = 8'hB0;

  localparam [31:0] MIT_PENDING = 32'h1;
  localparam [31:0] MIT_REFUSED = 32'h2;
  localparam [31:0] MIT_CANCELLED = 32'h4;
  localparam [31:0] MIT_FORCED = 32'h8;

  localparam integer MIT_STAGED_WORDS = 11;
  localparam [7:0] MIT_STAGED[MIT_STAGED_WORDS] = '{
      8'h00, 8'h04, 8'h08, 8'h10, 8'h14, 8'h18, 8'h20, 8'h24, 8'h28, 8'h30, 8'h34
  };
  localparam [31:0] MIT_RESET[MIT_STAGED_WORDS] = '{
      32'h0000_0000,
      32'd200,
      32'h0100_1000,
      32'h0000_1660,
      32'h0000_0000,
      32'h4000_8000,
      32'h0000_1660,
      32'h0000_0000,
      32'h4000_8000,
      32'h0000_1000,
      32'h0200_0040
  };

  // words read back at the end of a run, for the model
  localparam integer MIT_LOGGED_WORDS = 23;
  localparam [7:0] MIT_LOGGED[MIT_LOGGED_WORDS] = '{
      8'h38, 8'h3C, 8'h40, 8'h44, 8'h48, 8'h50, 8'h54, 8'h58, 8'h60, 8'h64, 8'h68, 8'h70,
      8'h74, 8'h78, 8'h80, 8'h84, 8'h88, 8'h8C, 8'h90, 8'h94, 8'hA0, 8'hA4, 8'hB0
  };

  // offsets outside the map, read-only words, and a sample of the L5 block
  localparam integer MIT_HOLE_WORDS = 7;
  localparam [7:0] MIT_HOLES[MIT_HOLE_WORDS] = '{8'h0C, 8'h1C, 8'h2C, 8'h7C, 8'hB8, 8'hC0, 8'hFC};
  localparam integer MIT_READ_ONLY_WORDS = 9;
  localparam [7:0] MIT_READ_ONLY[MIT_READ_ONLY_WORDS] = '{
      8'h3C, 8'h40, 8'h74, 8'h78, 8'h80, 8'h8C, 8'h90, 8'hB0, 8'hB4
  };
  localparam integer MIT_SAMPLE_WORDS = 9;
  localparam [7:0] MIT_SAMPLE[MIT_SAMPLE_WORDS] = '{
      8'h00, 8'h04, 8'h38, 8'h3C, 8'h40, 8'h78, 8'h80, 8'hB0, 8'hFC
  };

  localparam integer MIT_STATUS_WORDS = 9;
  localparam [7:0] MIT_STATUS_LOGGED[MIT_STATUS_WORDS] = '{
      8'h80, 8'h84, 8'h88, 8'h8C, 8'h90, 8'h94, 8'hA0, 8'hA4, 8'hB0
  };

  function automatic [15:0] mit_reg(input integer band, input logic [7:0] offset);
    return (band != 0 ? REG_MIT_L5 : REG_MIT_L1) | 16'(offset);
  endfunction

  task automatic run_mit_model(input string arguments);
    string  command;
    integer status;
    command = {"PYTHONPATH=", root, "/dv/model python3 -m cpg_model.topmit ", arguments};
    $display("%t model: topmit %s", $realtime, arguments);
    status = $system(command);
    if (status != 0) fail($sformatf("model command failed (%0d): topmit %s", status, arguments));
  endtask

  // Staged words and APPLY of every band two blocks after BLOCK, from the
  // script the model writes for these blocks
  task automatic mit_apply(input bit after_reset);
    longint      count;
    logic [31:0] block_l1;
    logic [31:0] block_l5;
    string       bands;
    read_fe_count(count);
    u_axil.read(REG_BLOCK_L1, block_l1);
    bands = $sformatf("--l1 %0d %0d", count, block_l1 + 2);
    if (L5_EN) begin
      u_axil.read(REG_BLOCK_L5, block_l5);
      bands = {bands, $sformatf(" --l5 %0d %0d", count, block_l5 + 2)};
    end
    run_mit_model($sformatf("apply --dir . %s%s", bands, after_reset ? " --after-reset" : ""));
    run_script(after_reset ? "mit_after.txt" : "mit.txt");
  endtask

  // Register words for the model, each with the FE count read before it and
  // the band port's count after it, which no count in the chain can have
  // passed
  integer mit_log = 0;

  task automatic log_mit_word(input integer band, input logic [7:0] offset);
    longint      count_before;
    logic [31:0] value;
    read_fe_count(count_before);
    u_axil.read(mit_reg(band, offset), value);
    $fdisplay(mit_log, "reg %s %02h %08h %0d %0d", band != 0 ? "L5" : "L1", offset, value, count_before,
              u_l1.count);
  endtask

  task automatic log_mit_registers;
    longint      count_before;
    logic [31:0] value;
    for (integer band = 0; band <= L5_EN; band++)
      for (integer word = 0; word < MIT_LOGGED_WORDS; word++) log_mit_word(band, MIT_LOGGED[word]);
    read_fe_count(count_before);
    u_axil.read(REG_IRQ_STATUS, value);
    $fdisplay(mit_log, "irq %08h %0d %0d", value, count_before, u_l1.count);
    $fclose(mit_log);
  endtask

  // The counters read back to back while the band port runs from first to
  // last, so the model sees when each blanked sample is counted
  task automatic watch_mit_counters(input longint first, input longint last);
    while (u_l1.count < first) begin
      wait_core(1000);
      collect_records();
    end
    while (u_l1.count < last)
      for (integer band = 0; band <= L5_EN; band++)
        for (integer offset = 'h80; offset <= 'h88; offset += 4) log_mit_word(band, 8'(offset));
  endtask

  // The status words every 20,000 core cycles on the way
  task automatic run_to_count(input longint count);
    integer turn;
    turn = 0;
    while (u_l1.count < count) begin
      wait_core(4000);
      collect_records();
      turn++;
      if (turn % 5 == 0)
        for (integer band = 0; band <= L5_EN; band++)
          for (integer word = 0; word < MIT_STATUS_WORDS; word++) log_mit_word(band, MIT_STATUS_LOGGED[word]);
    end
  endtask

  task automatic open_mit_case(input string name);
    run_mit_model($sformatf("case --name %s --build %s --out .", name, L5_EN ? "l1l5" : "l1"));
    u_l1.open_file("band_l1.hex");
    if (L5_EN) u_l5.open_file("band_l5.hex");
    if (total_errors() != 0) finish();
  endtask

  // Setup, the chain's configuration put in force, then the channels from
  // the truth with the measurement ring open
  task automatic start_mit_run(output longint start_block);
    power_on();
    run_script("setup.txt");
    wait_core(16);
    u_axil.read(REG_EPOCH_NUMBER, first_epoch);
    mit_apply(1'b0);
    u_axil.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    mit_log = $fopen("mitregs.log", "w");
    if (mit_log == 0) fail("cannot write mitregs.log");
    open_measurement_ring();
    start_channels(start_block);
  endtask

  // ---------------------------------------------------------------------
  // Channels tracking through a tone's onset or through pulses
  // ---------------------------------------------------------------------
  task automatic test_mit_track(input string name);
    longint start_block;
    longint end_count;
    longint last_count;
    longint watch_count;

    open_mit_case(name);
    if (!$value$plusargs("end_count=%d", end_count)) end_count = 40920 * 5 - 6000;
    start_mit_run(start_block);

    mark_rate("run");
    if ($value$plusargs("watch_count=%d", watch_count)) watch_mit_counters(watch_count, watch_count + 400);
    run_to_count(end_count);
    mark_rate("end");
    last_count = u_l1.count - 3 * 2048;
    wait_core(20000);
    collect_records();
    $fclose(records_file);
    log_mit_registers();
    $display("%t %0d records collected up to count %0d", $realtime, records_seen, u_l1.count);
    run_mit_model($sformatf("check --dir . --block %0d --records records.hex --last-count %0d --first-epoch %0d %s",
                            start_block, last_count, first_epoch, "--registers mitregs.log"));
    finish();
  endtask

  // ---------------------------------------------------------------------
  // An fe reset alone while the chain holds samples in its delay line
  // ---------------------------------------------------------------------
  // The chain runs with the blanker and a notch in force and a far APPLY
  // pending. After the reset the channels start again on the new count and
  // a new APPLY names a block of it, which a stale block of the old count in
  // the APPLY check would refuse.
  task automatic test_mit_fe_reset;
    longint      start_block;
    longint      reset_count;
    longint      end_count;
    longint      last_count;
    longint      count;
    longint      reset_at;
    logic [31:0] gap_before;
    logic [31:0] dropped;

    open_mit_case("fe_reset");
    if (!$value$plusargs("reset_count=%d", reset_count)) reset_count = 196000;
    if (!$value$plusargs("end_count=%d", end_count)) end_count = 40920 * 5 - 6000;
    records_file = $fopen("records_before.hex", "w");
    start_mit_run(start_block);
    $fclose(mit_log);
    mit_log = $fopen("mitregs_before.log", "w");
    for (integer band = 0; band <= L5_EN; band++)
      poll(mit_reg(band, MIT_APPLY_STATUS), MIT_FORCED, MIT_FORCED | MIT_PENDING, 4 * 18000);
    run_script("mit_far.txt");

    mark_rate("run");
    run_to_count(reset_count);
    last_count = u_l1.count - 3 * 2048;
    wait_core(20000);
    collect_records();
    $fclose(records_file);
    $fclose(mit_log);
    $display("%t %0d records collected before the fe reset at count %0d", $realtime, records_seen, u_l1.count);
    run_mit_model($sformatf({"check --dir . --block %0d --records records_before.hex --last-count %0d",
                             " --first-epoch %0d --registers mitregs_before.log"}, start_block, last_count,
                            first_epoch));

    // the reset, the time break and the pending APPLY cancelled
    records_file = $fopen("records.hex", "w");
    mit_log = $fopen("mitregs.log", "w");
    u_axil.read(REG_FE_GAP, gap_before);
    reset_at = u_l1.count;
    fe_reset(4);
    wait_fe(300);
    u_axil.read_check(REG_IRQ_STATUS, 32'h1 << `CPG_IRQ_TIME_BREAK, 32'h1 << `CPG_IRQ_TIME_BREAK);
    read_fe_count(count);
    if (count > u_l1.count || count < u_l1.count - 64)
      fail($sformatf("count %0d after the fe reset, band port at %0d", count, u_l1.count));

    // The new counts written while the crossing was held are dropped, so the
    // restart entry carries count FE_DROPPED. A gap filled since then would
    // mean a later drop, which the model does not follow.
    u_axil.read(REG_FE_DROPPED, dropped);
    u_axil.read_check(REG_FE_GAP, gap_before);
    if (dropped > 64) fail($sformatf("FE_DROPPED %0d after the fe reset", dropped));
    $display("%t fe reset at count %0d, restart at new count %0d", $realtime, reset_at, dropped);
    for (integer band = 0; band <= L5_EN; band++)
      u_axil.read_check(mit_reg(band, MIT_APPLY_STATUS), MIT_CANCELLED | MIT_FORCED);
    u_axil.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);

    // the new count: APPLY, time and channels again
    mit_apply(1'b1);
    start_channels(start_block);
    run_to_count(end_count);
    mark_rate("end");
    last_count = u_l1.count - 3 * 2048;
    wait_core(20000);
    collect_records();
    $fclose(records_file);
    log_mit_registers();
    $display("%t %0d records collected in all up to count %0d", $realtime, records_seen, u_l1.count);
    run_mit_model($sformatf({"check --dir . --block %0d --records records.hex --last-count %0d --first-epoch 0",
                             " --registers mitregs.log --reset-count %0d --restart-count %0d"}, start_block,
                            last_count, reset_at, dropped));
    finish();
  endtask

  // ---------------------------------------------------------------------
  // An L1 search under a tone with the notch applied
  // ---------------------------------------------------------------------
  task automatic test_mit_search;
    run_mit_model($sformatf("search --build %s --out .", L5_EN ? "l1l5" : "l1"));
    u_l1.open_file("band_l1.hex");
    if (L5_EN) u_l5.open_file("band_l5.hex");
    if (total_errors() != 0) finish();

    power_on();
    run_script("setup.txt");
    mit_apply(1'b0);
    open_result_rings(1'b0);
    check_search_block(REG_BLOCK_L1);
    run_script("search.txt");
    mark_rate("search");
    wait_results(1);
    mark_rate("record");
    read_result(0);
    write_result("record.hex");
    check_slot_after(0);
    u_axil.read_check(REG_RESULT_NEXT, 32'h1, 32'hFFFF);
    u_axil.read_check(REG_IRQ_STATUS, 32'h1 << `CPG_IRQ_SEARCH_DONE,
                      (32'h1 << `CPG_IRQ_SEARCH_DONE) | (32'h1 << `CPG_IRQ_SEARCH_ERROR));
    u_axil.read_check(mit_reg(0, MIT_APPLY_STATUS), MIT_FORCED);
    run_mit_model("search-check --dir . --record record.hex");
    finish();
  endtask

  // ---------------------------------------------------------------------
  // Mitigation registers
  // ---------------------------------------------------------------------
  task automatic wait_band_block(input integer band, input longint block);
    logic [31:0] value;
    longint      deadline;
    deadline = core_cycles + 40 * 18000;
    forever begin
      u_axil.read(band != 0 ? REG_BLOCK_L5 : REG_BLOCK_L1, value);
      if (longint'(value) >= block) return;
      if (core_cycles > deadline) begin
        fail($sformatf("band %0d stayed in block %0d, waited for %0d", band, value, block));
        return;
      end
      wait_core(500);
    end
  endtask

  task automatic check_in_force(input integer band, input logic [31:0] words[MIT_STAGED_WORDS]);
    for (integer word = 0; word < MIT_STAGED_WORDS; word++)
      u_axil.read_check(mit_reg(band, MIT_STAGED[word] + MIT_FORCE), words[word]);
  endtask

  task automatic check_staged(input integer band, input logic [31:0] words[MIT_STAGED_WORDS]);
    for (integer word = 0; word < MIT_STAGED_WORDS; word++)
      u_axil.read_check(mit_reg(band, MIT_STAGED[word]), words[word]);
  endtask

  // A write that breaks a field's range or rule answers SLVERR and changes nothing
  task automatic refused_write(input integer band, input logic [7:0] offset, input logic [31:0] value);
    logic [31:0] previous;
    u_axil.read(mit_reg(band, offset), previous);
    u_axil.write(mit_reg(band, offset), value, SLVERR);
    u_axil.read_check(mit_reg(band, offset), previous);
  endtask

  task automatic accepted_write(input integer band, input logic [7:0] offset, input logic [31:0] value);
    u_axil.write(mit_reg(band, offset), value);
    u_axil.read_check(mit_reg(band, offset), value);
  endtask

  // A legal configuration with random fields
  function automatic void random_config(output logic [31:0] words[MIT_STAGED_WORDS]);
    logic [15:0] re;
    logic [15:0] im;
    logic [15:0] detect_on;
    words[0] = 32'(1) | (32'($urandom_range(0, 15)) << 8) | (32'($urandom_range(0, 1023)) << 16);
    words[1] = 32'($urandom_range(2, 450));
    words[2] = 32'($urandom_range(0, 65535)) | (32'($urandom_range(0, 65535)) << 16);
    for (integer stage = 0; stage < 2; stage++) begin
      words[3+3*stage] = 32'($urandom_range(0, 2)) | (32'($urandom_range(2, 8)) << 4) |
          (32'($urandom_range(6, 40)) << 8);
      re = 16'($signed($urandom_range(0, 22000)) - 11000);
      im = 16'($signed($urandom_range(0, 22000)) - 11000);
      words[4+3*stage] = {im, re};
      detect_on = 16'($urandom_range(1, 65535));
      words[5+3*stage] = 32'(detect_on) | (32'($urandom_range(0, detect_on - 1)) << 16);
    end
    words[9] = 32'($urandom_range(0, 1)) | (32'($urandom_range(1, 4095)) << 4);
    words[10] = 32'($urandom_range(0, 255)) | (32'($urandom_range(0, 2048)) << 16);
  endfunction

  task automatic write_config(input integer band, input logic [31:0] words[MIT_STAGED_WORDS]);
    for (integer word = 0; word < MIT_STAGED_WORDS; word++)
      u_axil.write(mit_reg(band, MIT_STAGED[word]), words[word]);
  endtask

  task automatic read_band_block(input integer band, output logic [31:0] block);
    u_axil.read(band != 0 ? REG_BLOCK_L5 : REG_BLOCK_L1, block);
  endtask

  task automatic mit_band_registers(input integer band);
    logic [31:0] first[MIT_STAGED_WORDS];
    logic [31:0] second[MIT_STAGED_WORDS];
    logic [31:0] block;
    logic [31:0] accepted;
    logic [31:0] data;

    // reset values
    check_staged(band, MIT_RESET);
    check_in_force(band, MIT_RESET);
    u_axil.read_check(mit_reg(band, MIT_APPLY), 32'h0);
    u_axil.read_check(mit_reg(band, MIT_APPLY_STATUS), 32'h0);
    u_axil.read_check(mit_reg(band, MIT_FORCE_BLOCK), 32'h0);
    for (integer offset = 'h80; offset <= 'hB4; offset += 4)
      u_axil.read_check(mit_reg(band, 8'(offset)), offset == integer'(MIT_GAIN) ? 32'd256 : 32'h0);

    // offsets outside the map and read-only words
    for (integer word = 0; word < MIT_HOLE_WORDS; word++) begin
      u_axil.read(mit_reg(band, MIT_HOLES[word]), data, SLVERR);
      u_axil.write(mit_reg(band, MIT_HOLES[word]), 32'h1, SLVERR);
    end
    for (integer word = 0; word < MIT_READ_ONLY_WORDS; word++)
      u_axil.write(mit_reg(band, MIT_READ_ONLY[word]), 32'h0, SLVERR);

    // range and rule of every field, at and past its limits
    refused_write(band, 8'h04, 32'd1);
    refused_write(band, 8'h04, 32'd451);
    accepted_write(band, 8'h04, 32'd2);
    accepted_write(band, 8'h04, 32'd450);
    accepted_write(band, 8'h00, 32'h03FF_0F01);
    accepted_write(band, 8'h08, 32'hFFFF_FFFF);
    for (integer stage = 0; stage < 2; stage++) begin
      refused_write(band, 8'h10 + 8'(16 * stage), 32'h0000_1263);
      refused_write(band, 8'h10 + 8'(16 * stage), 32'h0000_1211);
      refused_write(band, 8'h10 + 8'(16 * stage), 32'h0000_1291);
      refused_write(band, 8'h10 + 8'(16 * stage), 32'h0000_0561);
      refused_write(band, 8'h10 + 8'(16 * stage), 32'h0000_2961);
      accepted_write(band, 8'h10 + 8'(16 * stage), 32'h0000_0622);
      accepted_write(band, 8'h10 + 8'(16 * stage), 32'h0000_2881);
      refused_write(band, 8'h14 + 8'(16 * stage), 32'h0001_4000);
      refused_write(band, 8'h14 + 8'(16 * stage), 32'h2D42_2D42);
      accepted_write(band, 8'h14 + 8'(16 * stage), 32'h0000_4000);
      accepted_write(band, 8'h14 + 8'(16 * stage), 32'hC000_0000);
      accepted_write(band, 8'h14 + 8'(16 * stage), 32'h2D41_D2BF);
      refused_write(band, 8'h18 + 8'(16 * stage), 32'h8000_8000);
      refused_write(band, 8'h18 + 8'(16 * stage), 32'hFFFF_0000);
      accepted_write(band, 8'h18 + 8'(16 * stage), 32'h7FFF_8000);
      accepted_write(band, 8'h18 + 8'(16 * stage), 32'h0000_0001);
    end
    refused_write(band, 8'h30, 32'h0000_0001);
    accepted_write(band, 8'h30, 32'h0000_FFF1);
    accepted_write(band, 8'h30, 32'h0000_0010);
    refused_write(band, 8'h34, 32'h0801_00FF);
    accepted_write(band, 8'h34, 32'h0800_00FF);

    // bits outside the fields read 0
    u_axil.write(mit_reg(band, 8'h00), 32'hFFFF_FFFF);
    u_axil.read_check(mit_reg(band, 8'h00), 32'h03FF_0F01);
    u_axil.write(mit_reg(band, 8'h04), 32'hFFFF_FE02);
    u_axil.read_check(mit_reg(band, 8'h04), 32'd2);
    u_axil.write(mit_reg(band, 8'h10), 32'hFFFF_D261);
    u_axil.read_check(mit_reg(band, 8'h10), 32'h0000_1261);
    u_axil.write(mit_reg(band, 8'h30), 32'hFFFF_1001);
    u_axil.read_check(mit_reg(band, 8'h30), 32'h0000_1001);
    u_axil.write(mit_reg(band, 8'h34), 32'hF0FF_FF40);
    u_axil.read_check(mit_reg(band, 8'h34), 32'h00FF_0040);
    check_in_force(band, MIT_RESET);

    // APPLY two blocks ahead puts the staged words in force at that block
    random_config(first);
    write_config(band, first);
    check_staged(band, first);
    read_band_block(band, block);
    u_axil.write(mit_reg(band, MIT_APPLY), block + 2);
    u_axil.read_check(mit_reg(band, MIT_APPLY_STATUS), MIT_PENDING);
    u_axil.read_check(mit_reg(band, MIT_APPLY), block + 2);
    check_in_force(band, MIT_RESET);
    wait_band_block(band, longint'(block) + 3);
    u_axil.read_check(mit_reg(band, MIT_APPLY_STATUS), MIT_FORCED);
    u_axil.read_check(mit_reg(band, MIT_FORCE_BLOCK), block + 2);
    check_in_force(band, first);
    accepted = block + 2;

    // an APPLY for a block already begun, and one 2^31 blocks back, refused
    random_config(second);
    write_config(band, second);
    read_band_block(band, block);
    u_axil.write(mit_reg(band, MIT_APPLY), block);
    u_axil.read_check(mit_reg(band, MIT_APPLY_STATUS), MIT_REFUSED | MIT_FORCED);
    u_axil.read_check(mit_reg(band, MIT_APPLY), accepted);
    u_axil.write(mit_reg(band, MIT_APPLY), block - 1);
    u_axil.write(mit_reg(band, MIT_APPLY), block + 32'h8000_0002);
    u_axil.read_check(mit_reg(band, MIT_APPLY_STATUS), MIT_REFUSED | MIT_FORCED);
    u_axil.read_check(mit_reg(band, MIT_APPLY), accepted);
    wait_band_block(band, longint'(block) + 2);
    check_in_force(band, first);

    // a pending APPLY replaced by a nearer one; a refused write keeps it
    read_band_block(band, block);
    u_axil.write(mit_reg(band, MIT_APPLY), block + 32'h7FFF_FFFF);
    u_axil.read_check(mit_reg(band, MIT_APPLY_STATUS), MIT_PENDING | MIT_FORCED);
    u_axil.write(mit_reg(band, MIT_APPLY), block + 6);
    u_axil.write(mit_reg(band, MIT_APPLY), block + 3);
    u_axil.read_check(mit_reg(band, MIT_APPLY), block + 3);
    u_axil.write(mit_reg(band, MIT_APPLY), block);
    u_axil.read_check(mit_reg(band, MIT_APPLY_STATUS), MIT_PENDING | MIT_REFUSED | MIT_FORCED);
    u_axil.read_check(mit_reg(band, MIT_APPLY), block + 3);

    // a word staged while the APPLY is pending goes into force with it
    second[1] = 32'd333;
    u_axil.write(mit_reg(band, 8'h04), second[1]);
    wait_band_block(band, longint'(block) + 8);
    u_axil.read_check(mit_reg(band, MIT_APPLY_STATUS), MIT_REFUSED | MIT_FORCED);
    u_axil.read_check(mit_reg(band, MIT_FORCE_BLOCK), block + 3);
    check_in_force(band, second);
  endtask

  task automatic test_mit_regs;
    logic [31:0] data;
    power_on();
    u_axil.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    for (integer band = 0; band <= L5_EN; band++) mit_band_registers(band);
    if (!L5_EN) begin
      for (integer word = 0; word < MIT_SAMPLE_WORDS; word++) begin
        u_axil.read(mit_reg(1, MIT_SAMPLE[word]), data, SLVERR);
        u_axil.write(mit_reg(1, MIT_SAMPLE[word]), 32'h0, SLVERR);
      end
    end
    finish();
  endtask
