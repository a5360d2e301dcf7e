// Assisted tracking tests of tb_top, included inside the module

  localparam [15:0] REG_LOOP_UNDERRUNS = 16'h0438;
  localparam [15:0] REG_LOOP_MISMATCHES = 16'h043C;
  localparam [15:0] REG_LOOP_FETCH_ERRORS = 16'h0440;
  localparam [31:0] IRQ_WIPE_BIT = 32'h1 << `CPG_IRQ_WIPE_MISMATCH;

  // Band count at the first rise of irq while only WIPE_MISMATCH is enabled
  bit     wipe_irq_watch = 1'b0;
  longint wipe_irq_count = -1;

  always @(posedge clk) begin
    if (wipe_irq_watch && irq === 1'b1 && wipe_irq_count < 0) wipe_irq_count <= u_l1.count;
  end

  // Loop registers after the run, for the model to compare
  task automatic write_loop_log(input string path);
    integer        file;
    logic   [31:0] value;
    file = $fopen(path, "w");
    if (file == 0) begin
      fail($sformatf("cannot write %s", path));
      return;
    end
    for (integer channel = 0; channel < NUM_CH; channel++) begin
      u_axil.read(16'h6034 + 16'(64 * channel), value);
      $fdisplay(file, "status %0d %08h", channel, value);
    end
    u_axil.read(REG_LOOP_MISMATCHES, value);
    $fdisplay(file, "counter MISMATCHES %08h", value);
    u_axil.read(REG_LOOP_UNDERRUNS, value);
    $fdisplay(file, "counter UNDERRUNS %08h", value);
    u_axil.read(REG_LOOP_FETCH_ERRORS, value);
    $fdisplay(file, "counter FETCH_ERRORS %08h", value);
    u_axil.read(REG_IRQ_STATUS, value);
    $fdisplay(file, "irq_status %08h", value);
    $fdisplay(file, "irq_rise %0d", wipe_irq_count);
    $fclose(file);
  endtask

  // Channels with their data bits supplied through the assistance rings and
  // 20-ms integrations. The model compares the records, the loop registers
  // and the count at which WIPE_MISMATCH reached the pin.
  task automatic test_assist(input string scenario);
    longint start_block;
    longint end_count;
    longint last_count;

    run_model($sformatf("scenario --name %s --build %s --out .", scenario, L5_EN ? "l1l5" : "l1"));
    u_l1.open_file("band_l1.hex");
    if (L5_EN) u_l5.open_file("band_l5.hex");
    if (!$value$plusargs("end_count=%d", end_count)) end_count = 40920 * 60;
    if (total_errors() != 0) finish();

    power_on();
    run_script("setup.txt");
    wait_core(16);
    u_axil.read(REG_EPOCH_NUMBER, first_epoch);
    open_measurement_ring();
    u_axil.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    u_axil.write(REG_IRQ_ENABLE, IRQ_WIPE_BIT);
    wipe_irq_watch = 1'b1;
    start_channels(start_block);

    mark_rate("run");
    while (u_l1.count < end_count) begin
      wait_core(4000);
      collect_records();
    end
    mark_rate("end");
    last_count = u_l1.count - 3 * 2048;
    wait_core(20000);
    collect_records();
    $fclose(records_file);
    write_loop_log("loop.log");
    $display("%t %0d records collected up to count %0d, WIPE_MISMATCH on the pin at count %0d",
             $realtime, records_seen, u_l1.count, wipe_irq_count);
    run_model($sformatf({"check --dir . --block %0d --records records.hex --last-count %0d",
                         " --first-epoch %0d --loop-log loop.log"}, start_block, last_count, first_epoch));
    finish();
  endtask
