// Vector-tracking aiding tests of tb_top, included inside the module

  localparam DREC_ENTRY_BYTES = 16 * `CPG_DREC_BEATS;
  localparam [15:0] REG_RECORDS_WRITTEN = 16'h0444;

  // The model's START script sets up ring 132, and the testbench reads its
  // base and size back
  logic [39:0] drec_base = 0;
  logic [31:0] drec_size = 0;
  integer drec_file = 0;
  integer drec_head = 0;
  integer drec_seen = 0;
  bit     drec_hold = 1'b0;
  integer aiding_regs_file = 0;

  task automatic find_drec_ring;
    integer      ring;
    logic [31:0] value;
    ring = integer'(`CPG_RING_DISC);
    u_axil.read(ring_reg(ring, 0), value);
    drec_base[31:0] = value;
    u_axil.read(ring_reg(ring, 1), value);
    drec_base[39:32] = value[7:0];
    u_axil.read(ring_reg(ring, RING_SIZE), drec_size);
    u_axil.read(ring_reg(ring, RING_HEAD), value);
    drec_head = integer'(value);
    drec_seen = 0;
    if (drec_size < 2) fail($sformatf("ring %0d has %0d entries", ring, drec_size));
    if (drec_file == 0) drec_file = $fopen("disc.hex", "w");
    if (drec_file == 0) fail("cannot write disc.hex");
  endtask

  // Ring 132 for a test without the model's START script
  task automatic open_handover_drec_ring;
    integer ring;
    ring = integer'(`CPG_RING_DISC);
    u_axil.write(ring_reg(ring, 0), 32'h6000_0000);
    u_axil.write(ring_reg(ring, 1), 32'h01);
    u_axil.write(ring_reg(ring, RING_SIZE), 32'd64);
    u_axil.write(ring_reg(ring, RING_CTRL), 32'h1);
    find_drec_ring();
  endtask

  // Copy every discriminator record the ring holds to disc.hex and hand the
  // entries back
  task automatic collect_drec_records;
    logic [31:0] tail;
    logic [39:0] entry;
    integer      ring;
    if (drec_hold || drec_size < 2) return;
    ring = integer'(`CPG_RING_DISC);
    u_axil.read(ring_reg(ring, RING_TAIL), tail);
    if (tail >= drec_size) begin
      fail($sformatf("ring %0d TAIL %0d outside a ring of %0d entries", ring, tail, drec_size));
      return;
    end
    if (tail == drec_head) return;
    while (drec_head != tail) begin
      entry = drec_base + 40'(drec_head) * 40'(DREC_ENTRY_BYTES);
      for (integer beat = 0; beat < `CPG_DREC_BEATS; beat++)
        $fwrite(drec_file, "%032h%s", u_mem.peek(entry + 40'(16 * beat)),
                beat == `CPG_DREC_BEATS - 1 ? "\n" : " ");
      drec_head = (drec_head + 1) % integer'(drec_size);
      drec_seen++;
    end
    $fflush(drec_file);
    u_axil.write(ring_reg(ring, RING_HEAD), drec_head);
  endtask

  task automatic drec_error(input bit arm);
    logic [31:0] tail;
    logic [39:0] entry;
    integer      ring;
    ring = integer'(`CPG_RING_DISC);
    if (arm) begin
      drec_hold = 1'b0;
      collect_drec_records();
      u_axil.read(ring_reg(ring, RING_TAIL), tail);
      entry = drec_base + 40'(tail) * 40'(DREC_ENTRY_BYTES);
      u_mem.add_error(entry, entry + 40'(DREC_ENTRY_BYTES - 1), SLVERR);
    end else begin
      u_axil.read_check(ring_reg(ring, RING_CTRL), 32'h0);
      u_mem.clear_errors();
      u_axil.write(ring_reg(ring, RING_CTRL), 32'h1);
    end
  endtask

  task automatic collect_rings;
    collect_records();
    collect_drec_records();
  endtask

  // Wait for an L1 block while both rings are emptied. Coming to the block
  // late would move the step next to a dump, where the model cannot say
  // which of the two the design takes first.
  task automatic wait_l1_block(input longint block);
    logic [31:0] value;
    bit          first;
    first = 1'b1;
    forever begin
      u_axil.read(REG_BLOCK_L1, value);
      if (longint'(value) >= block) begin
        if (longint'(value) > block && first)
          fail($sformatf("step for L1 block %0d reached only in block %0d", block, value));
        return;
      end
      first = 1'b0;
      if (core_cycles > max_cycles - 20000) begin
        fail($sformatf("L1 block %0d not reached, BLOCK_L1 %0d", block, value));
        return;
      end
      collect_rings();
      wait_core(500);
    end
  endtask

  task automatic wait_emptying(input integer cycles);
    longint deadline;
    deadline = core_cycles + longint'(cycles);
    while (core_cycles < deadline) begin
      wait_core(2000);
      collect_rings();
    end
  endtask

  // The timed steps the model wrote: the run_script lines, and
  //   B block           wait for the L1 block
  //   P cycles          wait, with both rings emptied
  //   H 1, H 0          empty ring 132 and then leave it alone, or go on emptying it
  //   E 1               empty ring 132 and answer its next entry with SLVERR
  //   E 0               clear the error and enable ring 132 again
  //   S addr data       a write that must answer SLVERR
  //   L addr tag        read a register and log it for the model
  task automatic run_aiding_steps(input string path);
    integer      file;
    integer      got;
    string       line;
    string       tag;
    logic [15:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic [39:0] memory_addr;
    logic [127:0] beat;
    longint      block;
    integer      cycles;
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(line, file) > 0) begin
      if (line.len() < 2) continue;
      got = 0;
      case (line.getc(0))
        "B": begin
          got = $sscanf(line, "B %d", block) + 1;
          if (got == 2) wait_l1_block(block);
        end
        "P": begin
          got = $sscanf(line, "P %d", cycles) + 1;
          if (got == 2) wait_emptying(cycles);
        end
        "H": begin
          got = $sscanf(line, "H %d", cycles) + 1;
          if (got == 2) begin
            drec_hold = 1'b0;
            collect_drec_records();
            drec_hold = cycles != 0;
          end
        end
        "W": begin
          got = $sscanf(line, "W %h %h", addr, data);
          if (got == 2) u_axil.write(addr, data);
        end
        "S": begin
          got = $sscanf(line, "S %h %h", addr, data);
          if (got == 2) u_axil.write(addr, data, SLVERR);
        end
        "R": begin
          got = $sscanf(line, "R %h %h %h", addr, data, mask) - 1;
          if (got == 2) u_axil.read_check(addr, data, mask);
        end
        "L": begin
          got = $sscanf(line, "L %h %s", addr, tag);
          if (got == 2) begin
            u_axil.read(addr, data);
            $fdisplay(aiding_regs_file, "%s %08h", tag, data);
          end
        end
        "M": begin
          got = $sscanf(line, "M %h %h", memory_addr, beat);
          if (got == 2) u_mem.poke(memory_addr, beat);
        end
        "E": begin
          got = $sscanf(line, "E %d", cycles) + 1;
          if (got == 2) drec_error(cycles != 0);
        end
        "#": got = 2;
        default: got = 0;
      endcase
      if (got != 2) fail($sformatf("%s: cannot read '%s'", path, line));
    end
    $fclose(file);
  endtask

  // Channels started from the truth with their staged aiding words, then the
  // model's timed AIDING, START, STOP and register steps. Ring 132 and the
  // measurement ring are emptied throughout, and the model compares both and
  // the registers read on the way. +aiding_case=<name> runs scenario
  // aiding_<name> in place of the one the test names, and +start_block=<b>
  // starts the channels in L1 block b instead of four blocks after the setup.
  task automatic test_aiding(input string name);
    logic   [31:0] block;
    logic   [31:0] written;
    longint        start_block;
    longint        wanted_block;
    string         scenario;
    string         aiding_case;

    scenario = name;
    if ($value$plusargs("aiding_case=%s", aiding_case)) scenario = {"aiding_", aiding_case};
    run_model($sformatf("scenario --name %s --build %s --out .", scenario, L5_EN ? "l1l5" : "l1"));
    u_l1.open_file("band_l1.hex");
    if (L5_EN) u_l5.open_file("band_l5.hex");
    aiding_regs_file = $fopen("regs.log", "w");
    if (aiding_regs_file == 0) fail("cannot write regs.log");
    if (total_errors() != 0) finish();

    power_on();
    run_script("setup.txt");
    wait_core(16);
    u_axil.read(REG_EPOCH_NUMBER, first_epoch);
    open_measurement_ring();
    u_axil.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    u_axil.read(REG_BLOCK_L1, block);
    start_block = longint'(block) + 4;
    if ($value$plusargs("start_block=%d", wanted_block)) begin
      if (wanted_block < start_block)
        fail($sformatf("setup ended in L1 block %0d, too late for a START in block %0d", block, wanted_block));
      start_block = wanted_block;
    end
    run_model($sformatf("aiding-start --dir . --block %0d", start_block));
    if (total_errors() != 0) finish();
    run_script("start.txt");
    find_drec_ring();

    mark_rate("run");
    run_aiding_steps("run.txt");
    mark_rate("end");
    collect_rings();
    u_axil.read(REG_RECORDS_WRITTEN, written);
    if (written != drec_seen)
      fail($sformatf("RECORDS %0d, %0d records found in ring %0d", written, drec_seen, `CPG_RING_DISC));
    $fclose(records_file);
    $fclose(drec_file);
    $fclose(aiding_regs_file);
    $display("%t %0d discriminator and %0d measurement records collected up to count %0d", $realtime, drec_seen,
             records_seen, u_l1.count);
    run_model($sformatf({"aiding-check --dir . --block %0d --disc disc.hex --meas records.hex --regs regs.log",
                         " --first-epoch %0d"}, start_block, first_epoch));
    finish();
  endtask
