// Tests of tb_bus, included in its module

// ---------------------------------------------------------------------------
// Register slave
// ---------------------------------------------------------------------------
task automatic pulse_event(int bit_index);
  irq_events <= `CPG_IRQ_REG_W'(1) << bit_index;
  @(posedge clk);
  irq_events <= '0;
endtask

task automatic check_irq(logic expected, string where);
  @(posedge clk);
  if (irq !== expected) fail($sformatf("irq %0d, expected %0d (%s)", irq, expected, where));
endtask

// A clearing write of IRQ_STATUS with an event pulse sampled `shift` edges
// after the write's effect edge, which is the edge at which BVALID rises.
task automatic clear_against_event(int bit_index, int shift, logic expected);
  logic [1:0] resp;
  int aw_cycle;
  pulse_event(bit_index);
  axil_lock();
  fork
    axil_write_raw(GLB_IRQ_STATUS, 32'd1 << bit_index, 4'hf, resp);
    begin
      // the write takes effect two edges after AWREADY rises
      @(posedge s_awready);
      repeat (shift + 1) @(posedge clk);
      irq_events <= `CPG_IRQ_REG_W'(1) << bit_index;
      @(posedge clk);
      irq_events <= '0;
    end
  join
  axil_unlock();
  repeat (3) @(posedge clk);
  expect_read(GLB_IRQ_STATUS, expected ? (32'd1 << bit_index) : 32'd0, OKAY);
  expect_write(GLB_IRQ_STATUS, 32'hffff_ffff, OKAY);
endtask

task automatic test_interrupts();
  int bits[4] = '{0, 5, 13, 19};
  expect_write(GLB_IRQ_ENABLE, 32'hffff_ffff, OKAY);
  expect_read(GLB_IRQ_ENABLE, (32'd1 << `CPG_IRQ_REG_W) - 32'd1, OKAY);
  expect_write(GLB_IRQ_ENABLE, 0, OKAY);
  foreach (bits[i]) begin
    int b = bits[i];
    pulse_event(b);
    expect_read(GLB_IRQ_STATUS, 32'd1 << b, OKAY);
    expect_read(GLB_IRQ_PENDING, 0, OKAY);
    check_irq(0, "masked");
    expect_write(GLB_IRQ_ENABLE, 32'd1 << b, OKAY);
    check_irq(1, "enabled");
    expect_read(GLB_IRQ_PENDING, 32'd1 << b, OKAY);
    expect_write(GLB_IRQ_STATUS, 0, OKAY);
    expect_read(GLB_IRQ_STATUS, 32'd1 << b, OKAY);
    expect_write(GLB_IRQ_STATUS, ~(32'd1 << b), OKAY);
    expect_read(GLB_IRQ_STATUS, 32'd1 << b, OKAY);
    expect_write(GLB_IRQ_STATUS, 32'd1 << b, OKAY);
    expect_read(GLB_IRQ_STATUS, 0, OKAY);
    check_irq(0, "cleared");
    pulse_event(b);
    check_irq(1, "pulse while enabled");
    expect_write(GLB_IRQ_ENABLE, 0, OKAY);
    check_irq(0, "masked again");
    expect_write(GLB_IRQ_STATUS, 32'd1 << b, OKAY);
  end

  // event and clearing write on the same edge: the event wins
  clear_against_event(9, -1, 0);
  clear_against_event(9, 0, 1);
  clear_against_event(9, 1, 1);
  expect_read(GLB_IRQ_STATUS, 0, OKAY);
endtask

task automatic test_global();
  logic [31:0] config_value;
  logic [ 1:0] resp;
  logic [15:0] read_only[8];
  logic [15:0] unmapped[4];
  config_value = {7'd0, 1'(L5_EN), 4'd2, 4'(L5_EN ? 4 : 2), 8'(NT), 8'(NUM_CH)};
  expect_read(GLB_ID, 32'h4350_4701, OKAY);
  expect_read(GLB_VERSION, 32'h0001_0001, OKAY);
  expect_read(GLB_CONFIG, config_value, OKAY);
  expect_read(16'h0003, 32'h4350_4701, OKAY);
  expect_read(GLB_SCRATCH, 0, OKAY);
  expect_write(GLB_SCRATCH, 32'hdead_beef, OKAY);
  expect_read(GLB_SCRATCH, 32'hdead_beef, OKAY);
  expect_write(16'h000e, 32'h0bad_cafe, OKAY);
  expect_read(GLB_SCRATCH, 32'h0bad_cafe, OKAY);

  read_only = '{GLB_ID, GLB_VERSION, GLB_CONFIG, GLB_IRQ_PENDING, 16'h020, 16'h024, 16'h028,
                16'h030};
  foreach (read_only[i]) expect_write(read_only[i], 32'h1234_5678, SLVERR);
  expect_read(GLB_ID, 32'h4350_4701, OKAY);
  expect_read(GLB_CONFIG, config_value, OKAY);
  for (int k = 0; k < 5; k++) expect_read(GLB_RING_ERROR0 + 16'(4 * k), 0, OKAY);

  unmapped = '{16'h01c, 16'h034, 16'h080, 16'h0fc};
  foreach (unmapped[i]) begin
    expect_read(unmapped[i], 0, SLVERR);
    expect_write(unmapped[i], 32'h1, SLVERR);
  end

  // partial strobes do nothing
  axil_write(GLB_SCRATCH, 32'h1234_5678, 4'h3, resp);
  if (resp !== SLVERR) fail("partial strobe on SCRATCH not refused");
  axil_write(GLB_SCRATCH, 32'h1234_5678, 4'h0, resp);
  if (resp !== SLVERR) fail("empty strobe on SCRATCH not refused");
  expect_read(GLB_SCRATCH, 32'h0bad_cafe, OKAY);
endtask

task automatic test_ring_registers();
  int ids[9];
  int bad_ids[7];
  logic [1:0] resp;
  ids = '{0, NT - 1, 64, 64 + NT - 1, 128, 129, 130, 131, 132};
  foreach (ids[i]) begin
    for (int offset = 0; offset < 28; offset += 4) expect_read(ring_reg(ids[i], offset), 0, OKAY);
  end

  // input ring: software owns TAIL
  expect_write(ring_reg(3, R_BASE_LO), 32'h1234_567f, OKAY);
  expect_read(ring_reg(3, R_BASE_LO), 32'h1234_5670, OKAY);
  expect_write(ring_reg(3, R_BASE_HI), 32'hffff_ffab, OKAY);
  expect_read(ring_reg(3, R_BASE_HI), 32'h0000_00ab, OKAY);
  expect_write(ring_reg(3, R_SIZE), 1, SLVERR);
  expect_write(ring_reg(3, R_SIZE), 0, SLVERR);
  expect_write(ring_reg(3, R_SIZE), 32'h1_0000, SLVERR);
  expect_write(ring_reg(3, R_CTRL), 1, SLVERR);
  expect_write(ring_reg(3, R_SIZE), 5, OKAY);
  expect_read(ring_reg(3, R_SIZE), 5, OKAY);
  expect_write(ring_reg(3, R_TAIL), 4, OKAY);
  expect_write(ring_reg(3, R_TAIL), 5, SLVERR);
  expect_read(ring_reg(3, R_TAIL), 4, OKAY);
  expect_write(ring_reg(3, R_HEAD), 3, OKAY);
  expect_write(ring_reg(3, R_HEAD), 7, SLVERR);
  expect_read(ring_reg(3, R_HEAD), 3, OKAY);
  expect_write(ring_reg(3, R_CTRL), 1, OKAY);
  expect_read(ring_reg(3, R_CTRL), 1, OKAY);
  expect_write(ring_reg(3, R_HEAD), 2, SLVERR);
  expect_write(ring_reg(3, R_BASE_LO), 0, SLVERR);
  expect_write(ring_reg(3, R_BASE_HI), 0, SLVERR);
  expect_write(ring_reg(3, R_SIZE), 6, SLVERR);
  expect_write(ring_reg(3, R_TAIL), 1, OKAY);
  expect_read(ring_reg(3, R_TAIL), 1, OKAY);
  expect_read(ring_reg(3, R_HEAD), 3, OKAY);
  expect_read(ring_reg(3, R_BASE_LO), 32'h1234_5670, OKAY);
  expect_write(ring_reg(3, R_STATUS), 0, SLVERR);
  expect_read(ring_reg(3, R_STATUS), 0, OKAY);
  expect_read(ring_reg(3, 'h1c), 0, SLVERR);
  expect_write(ring_reg(3, 'h1c), 0, SLVERR);
  expect_write(ring_reg(3, R_CTRL), 32'hffff_fffe, OKAY);
  expect_read(ring_reg(3, R_CTRL), 0, OKAY);
  expect_write(ring_reg(3, R_SIZE), 4, OKAY);
  expect_read(ring_reg(3, R_HEAD), 0, OKAY);
  expect_read(ring_reg(3, R_TAIL), 0, OKAY);
  axil_write(ring_reg(3, R_SIZE), 7, 4'h7, resp);
  if (resp !== SLVERR) fail("partial strobe on SIZE not refused");
  expect_read(ring_reg(3, R_SIZE), 4, OKAY);

  // output ring: software owns HEAD
  expect_write(ring_reg(129, R_SIZE), 4, OKAY);
  expect_write(ring_reg(129, R_CTRL), 1, OKAY);
  expect_write(ring_reg(129, R_HEAD), 3, OKAY);
  expect_write(ring_reg(129, R_TAIL), 1, SLVERR);
  expect_write(ring_reg(129, R_CTRL), 0, OKAY);
  expect_write(ring_reg(129, R_TAIL), 2, OKAY);
  expect_read(ring_reg(129, R_TAIL), 2, OKAY);
  expect_read(ring_reg(129, R_HEAD), 3, OKAY);
  expect_write(ring_reg(129, R_SIZE), 4, OKAY);

  // ids the build does not have
  bad_ids = '{NT, 63, 64 + NT, 127, 133, 200, 255};
  foreach (bad_ids[i]) begin
    expect_read(ring_reg(bad_ids[i], R_SIZE), 0, SLVERR);
    expect_write(ring_reg(bad_ids[i], R_SIZE), 4, SLVERR);
    expect_write(ring_reg(bad_ids[i], R_BASE_LO), 4, SLVERR);
  end
endtask

task automatic test_forwarding();
  logic [15:0] addrs[24];
  int clients[24];
  int unsigned earlier[NRC];
  logic [31:0] data;
  logic [ 1:0] resp;
  int start;
  addrs = '{16'h0100, 16'h01f0, 16'h0200, 16'h0300, 16'h0400, 16'h0500, 16'h0600, 16'h0700,
            16'h0800, 16'h0900, 16'h0c00, 16'h0ff0, 16'h3000, 16'h3fc0, 16'h4000, 16'h5f80,
            16'h6000, 16'h6fc0, 16'h7000, 16'h7fe0, 16'h0a00, 16'h0bf0, 16'h8000, 16'h81f0};
  clients = '{`CPG_RC_TIME, `CPG_RC_TIME, `CPG_RC_FE, `CPG_RC_CORR, `CPG_RC_LOOP, `CPG_RC_MEAS,
              `CPG_RC_PRED, `CPG_RC_GEN, `CPG_RC_ACQMF, `CPG_RC_ACQPOST, `CPG_RC_CHAN,
              `CPG_RC_CHAN, `CPG_RC_GEN, `CPG_RC_GEN, `CPG_RC_CHAN, `CPG_RC_CHAN, `CPG_RC_LOOP,
              `CPG_RC_LOOP, `CPG_RC_CORR, `CPG_RC_CORR, `CPG_RC_FE, `CPG_RC_FE, `CPG_RC_FE,
              `CPG_RC_FE};
  foreach (addrs[i]) begin
    int k = clients[i];
    stub_latency[k] = (i % 3 == 0) ? 8'd63 : 8'd8;
    data = $urandom;
    earlier = stub_requests;
    expect_write(addrs[i], data, OKAY);
    for (int j = 0; j < NRC; j++) begin
      if (stub_requests[j] != earlier[j] + ((j == k) ? 1 : 0))
        fail($sformatf("write %h: unit %0d saw %0d requests", addrs[i], j,
                       stub_requests[j] - earlier[j]));
    end
    if (stub_last_addr[k] !== addrs[i] || stub_last_write[k] !== 1'b1 ||
        stub_last_wdata[k] !== data)
      fail($sformatf("write %h: unit %0d saw %h %0d %h", addrs[i], k, stub_last_addr[k],
                     stub_last_write[k], stub_last_wdata[k]));
    expect_read(addrs[i] | 16'h2, data, OKAY);
    if (stub_last_addr[k] !== addrs[i] || stub_last_write[k] !== 1'b0)
      fail($sformatf("read %h: unit %0d saw %h", addrs[i], k, stub_last_addr[k]));
    expect_read(addrs[i] + 4, {8'(k), 8'h5a, addrs[i] + 16'd4}, OKAY);
    stub_latency[k] = 8'd20;
  end

  // errors from the units
  expect_read(16'h027c, 0, SLVERR);
  expect_write(16'h027c, 1, SLVERR);
  expect_write(16'h4078, 1, SLVERR);
  expect_read(16'h4078, {8'(`CPG_RC_CHAN), 8'h5a, 16'h4078}, OKAY);

  // a unit that never answers
  stub_mute[`CPG_RC_LOOP] = 1'b1;
  axil_read(16'h0404, data, resp);
  if (resp !== SLVERR || data !== 0) fail("silent unit: read not answered SLVERR");
  if (last_r_cycle - last_ar_cycle < 258 || last_r_cycle - last_ar_cycle > 300)
    fail($sformatf("silent unit: answered after %0d cycles", last_r_cycle - last_ar_cycle));
  start = cycles;
  expect_write(16'h6040, 32'h55, SLVERR);
  if (cycles - start < 258) fail("silent unit: write answered before the time-out");
  stub_mute[`CPG_RC_LOOP] = 1'b0;
  expect_write(16'h0404, 32'h77, OKAY);
  expect_read(16'h0404, 32'h77, OKAY);

  // unmapped regions and partial strobes never reach a unit
  earlier = stub_requests;
  expect_read(16'h8a00, 0, SLVERR);
  expect_write(16'h8a00, 1, SLVERR);
  expect_read(16'h8bfc, 0, SLVERR);
  expect_read(16'h8200, 0, SLVERR);
  expect_write(16'h8200, 1, SLVERR);
  expect_write(16'hc000, 1, SLVERR);
  expect_read(16'hfffc, 0, SLVERR);
  axil_write(16'h0500, 32'h1, 4'he, resp);
  if (resp !== SLVERR) fail("partial strobe to a unit not refused");
  axil_write(16'h3000, 32'h1, 4'h1, resp);
  if (resp !== SLVERR) fail("partial strobe to a unit not refused");
  for (int j = 0; j < NRC; j++) begin
    if (stub_requests[j] != earlier[j]) fail($sformatf("unit %0d saw an unmapped access", j));
  end
endtask

// A read and a write offered in one cycle
task automatic test_read_meets_write();
  logic [31:0] data;
  logic [ 1:0] resp;
  logic [ 1:0] rresp;
  axil_lock();
  s_awaddr  <= GLB_SCRATCH;
  s_wdata   <= 32'h600d_f00d;
  s_wstrb   <= 4'hf;
  s_awvalid <= 1'b1;
  s_wvalid  <= 1'b1;
  s_araddr  <= GLB_SCRATCH;
  s_arvalid <= 1'b1;
  fork
    begin
      forever begin
        @(posedge clk);
        if (s_awready) break;
      end
      last_aw_cycle = cycles;
      s_awvalid <= 1'b0;
      s_wvalid  <= 1'b0;
      wait_b(resp);
    end
    begin
      forever begin
        @(posedge clk);
        if (s_arready) break;
      end
      last_ar_cycle = cycles;
      s_arvalid <= 1'b0;
      wait_r(data, rresp);
    end
  join
  axil_unlock();
  if (resp !== OKAY || rresp !== OKAY || data !== 32'h600d_f00d)
    fail($sformatf("read meeting a write: %h %0d %0d", data, resp, rresp));
  if (!(last_aw_cycle < last_ar_cycle && last_b_cycle < last_ar_cycle))
    fail($sformatf("read meeting a write: AW %0d B %0d AR %0d", last_aw_cycle, last_b_cycle,
                   last_ar_cycle));

  // address without data: the read goes first
  axil_lock();
  s_awaddr  <= GLB_SCRATCH;
  s_awvalid <= 1'b1;
  s_araddr  <= GLB_SCRATCH;
  s_arvalid <= 1'b1;
  fork
    begin
      repeat (6) @(posedge clk);
      s_wdata  <= 32'h1357_9bdf;
      s_wstrb  <= 4'hf;
      s_wvalid <= 1'b1;
      forever begin
        @(posedge clk);
        if (s_awready) break;
      end
      last_aw_cycle = cycles;
      s_awvalid <= 1'b0;
      s_wvalid  <= 1'b0;
      wait_b(resp);
    end
    begin
      forever begin
        @(posedge clk);
        if (s_arready) break;
      end
      last_ar_cycle = cycles;
      s_arvalid <= 1'b0;
      wait_r(data, rresp);
    end
  join
  axil_unlock();
  if (data !== 32'h600d_f00d || last_ar_cycle > last_aw_cycle)
    fail($sformatf("read with a waiting write address: %h, AR %0d AW %0d", data, last_ar_cycle,
                   last_aw_cycle));
  expect_read(GLB_SCRATCH, 32'h1357_9bdf, OKAY);
endtask

// Random accesses against a small model of the register map
task automatic random_register_traffic(int count);
  logic [31:0] model[logic [15:0]];
  logic [15:0] addr;
  logic [31:0] data;
  logic [31:0] expected;
  logic [ 1:0] resp;
  int k;
  for (int i = 0; i < count; i++) begin
    case ($urandom_range(3))
      0: addr = GLB_SCRATCH;
      1: addr = ring_reg(2, R_BASE_LO);
      2: addr = 16'h4000 + 16'($urandom_range(29) * 4);
      default: addr = 16'h0900 + 16'($urandom_range(15) * 4);
    endcase
    if ($urandom_range(1) != 0) begin
      data = $urandom;
      if (addr == ring_reg(2, R_BASE_LO)) data[3:0] = 4'd0;
      expect_write(addr, data, OKAY);
      model[addr] = data;
    end else if (model.exists(addr)) begin
      expect_read(addr, model[addr], OKAY);
    end else begin
      axil_read(addr, data, resp);
      if (resp !== OKAY) fail($sformatf("read %h refused", addr));
    end
  end
endtask

task automatic test_axil();
  test_global();
  test_interrupts();
  test_ring_registers();
  test_forwarding();
  test_read_meets_write();
  random_register_traffic(300);
endtask

// ---------------------------------------------------------------------------
// DMA reader
// ---------------------------------------------------------------------------
task automatic directed_reads();
  logic [31:0] data;
  int first;

  expect_refused_read(0, 200, 4, 1);
  expect_refused_read(1, 128, 4, 1);
  expect_refused_read(2, NT, 4, 1);
  expect_refused_read(3, 64 + NT, 4, 1);

  setup_ring(1, 64'h00_1000_0000, 8);
  expect_refused_read(0, 1, 4, 0);
  produce(1, 5);
  expect_refused_read(0, 1, 0, 0);
  expect_write(ring_reg(1, R_CTRL), 0, OKAY);
  expect_refused_read(1, 1, 4, 0);
  expect_write(ring_reg(1, R_CTRL), 1, OKAY);
  rd_request(2, 1, 4);
  check_read_result(2, 1, 4, 4, 4);
  rd_request(2, 1, 4);
  check_read_result(2, 1, 4, 1, 1);
  expect_refused_read(3, 1, 4, 0);
  expect_read(ring_reg(1, R_HEAD), 5, OKAY);

  // three segments from the last entry, split at the ring's end and at 4 KB
  setup_ring(5, 64'h80_0000_0fe0, 8);
  expect_write(ring_reg(5, R_CTRL), 0, OKAY);
  expect_write(ring_reg(5, R_HEAD), 7, OKAY);
  expect_write(ring_reg(5, R_TAIL), 7, OKAY);
  expect_write(ring_reg(5, R_CTRL), 1, OKAY);
  ring_head[5] = 7;
  ring_tail[5] = 7;
  ring_tail_hi[5] = 7;
  produce(5, 3);
  u_mem.ar_log.delete();
  rd_request(0, 5, 3);
  check_read_result(0, 5, 3, 3, 3);
  if (u_mem.ar_log.size() != 3 || u_mem.ar_log[0].addr != 64'h80_0000_10c0 ||
      u_mem.ar_log[1].addr != 64'h80_0000_0fe0 || u_mem.ar_log[2].addr != 64'h80_0000_1000 ||
      u_mem.ar_log[0].beats != 2 || u_mem.ar_log[1].beats != 2 || u_mem.ar_log[2].beats != 2)
    fail($sformatf("ring end and 4 KB split: %0d bursts", u_mem.ar_log.size()));
  expect_read(ring_reg(5, R_HEAD), 2, OKAY);

  // counts above 16, and more asked than held
  setup_ring(64, 64'h00_2000_0f80, 40);
  produce(64, 30);
  rd_request(1, 64, 20);
  check_read_result(1, 64, 20, 16, 16);
  rd_request(1, 64, 16);
  check_read_result(1, 64, 16, 14, 14);
  produce(64, 25);
  rd_request(3, 64, 31);
  check_read_result(3, 64, 31, 16, 16);

  // two clients on one ring: the second waits for the first
  setup_ring(6, 64'h00_3000_0000, 24);
  produce(6, 20);
  fork
    rd_request(0, 6, 8);
    rd_request(1, 6, 8);
  join
  first = (rd_beats[0][0] === u_mem.peek(entry_addr(6, 0))) ? 0 : 1;
  check_read_result(first, 6, 8, 8, 8);
  check_read_result(1 - first, 6, 8, 8, 8);

  // an error response stops the ring until it is enabled again
  expect_write(GLB_IRQ_ENABLE, 32'd1 << `CPG_IRQ_RING_ERROR, OKAY);
  setup_ring(7, 64'h00_4000_0000, 16);
  produce(7, 10);
  u_mem.add_read_error(entry_addr(7, 3) + 16, entry_addr(7, 3) + 32, SLVERR, 7);
  rd_request(2, 7, 6);
  check_read_result(2, 7, 6, 6, 6);
  check_stopped(7, SLVERR);
  check_irq(1, "ring error");
  expect_read(ring_reg(7, R_HEAD), 0, OKAY);
  expect_refused_read(2, 7, 6, 1);
  u_mem.clear_owner(7);
  restart_ring(7);
  rd_request(2, 7, 6);
  check_read_result(2, 7, 6, 6, 6);
  expect_write(GLB_IRQ_STATUS, 32'd1 << `CPG_IRQ_RING_ERROR, OKAY);
  check_irq(0, "ring error cleared");

  // a decode error across the ring's end
  setup_ring(65, 64'h00_5000_0000, 6);
  expect_write(ring_reg(65, R_CTRL), 0, OKAY);
  expect_write(ring_reg(65, R_HEAD), 4, OKAY);
  expect_write(ring_reg(65, R_TAIL), 4, OKAY);
  expect_write(ring_reg(65, R_CTRL), 1, OKAY);
  ring_head[65] = 4;
  ring_tail[65] = 4;
  ring_tail_hi[65] = 4;
  produce(65, 5);
  u_mem.add_read_error(entry_addr(65, 1), entry_addr(65, 1) + 16, DECERR, 65);
  u_mem.add_read_error(entry_addr(65, 2), entry_addr(65, 2) + 16, SLVERR, 65);
  rd_request(0, 65, 5);
  check_read_result(0, 65, 5, 5, 5);
  check_stopped(65, DECERR);
  u_mem.clear_owner(65);
  restart_ring(65);
  rd_request(0, 65, 5);
  check_read_result(0, 65, 5, 5, 5);
  expect_write(GLB_IRQ_STATUS, 32'hffff_ffff, OKAY);
endtask

// Each client owns its rings, produces entries for them and reads them back
task automatic read_traffic(int c, int iterations);
  int rings[$];
  for (int r = 8 + c; r < NT; r += 4) rings.push_back(r);
  for (int r = 64 + 8 + c; r < 64 + NT; r += 4) rings.push_back(r);
  foreach (rings[i]) begin
    longint unsigned base;
    base = 64'({4'h0, 4'(c + 1), 8'(i), 8'($urandom_range(255)), 4'h0,
                12'(4096 - 16 * $urandom_range(40))});
    setup_ring(rings[i], base, $urandom_range(40, 2));
  end
  for (int it = 0; it < iterations; it++) begin
    int r;
    int count;
    int asked;
    int held;
    int lower;
    int upper;
    int extra;
    bit inject;
    r = rings[$urandom_range(rings.size() - 1)];
    held = ring_count(r, ring_tail[r], ring_head[r]);
    extra = $urandom_range(ring_size[r] - 1 - held);
    if (extra > 0 && $urandom_range(3) != 0) begin
      produce(r, extra);
      extra = 0;
    end
    held = ring_count(r, ring_tail[r], ring_head[r]);
    count = ($urandom_range(9) == 0) ? $urandom_range(31, 17) : $urandom_range(16, 1);
    asked = (count > 16) ? 16 : count;
    lower = (asked < held) ? asked : held;
    inject = (lower > 0 && $urandom_range(9) == 0);
    if (inject) begin
      int e = $urandom_range(lower - 1);
      int b = $urandom_range(entry_beats(r) - 1);
      longint unsigned addr;
      addr = entry_addr(r, (ring_head[r] + e) % ring_size[r]) + b * 16;
      u_mem.add_read_error(addr, addr + 16, ($urandom_range(1) != 0) ? SLVERR : DECERR, r);
    end
    if (extra > 0) begin
      fork
        rd_request(c, r, count);
        produce(r, extra);
      join
    end else begin
      rd_request(c, r, count);
    end
    held = ring_count(r, ring_tail[r], ring_head[r]);
    upper = (asked < held) ? asked : held;
    check_read_result(c, r, count, lower, upper);
    if (ring_stopped[r]) begin
      if (!inject) fail($sformatf("ring %0d stopped without an injected error", r));
      check_stopped(r, ring_resp[r]);
      expect_refused_read(c, r, count, 1);
      u_mem.clear_owner(r);
      restart_ring(r);
    end else if (inject) begin
      fail($sformatf("ring %0d: injected error not reported", r));
      u_mem.clear_owner(r);
    end
  end
  foreach (rings[i]) expect_read(ring_reg(rings[i], R_HEAD), ring_head[rings[i]], OKAY);
endtask

task automatic test_dma_read();
  directed_reads();
  traffic_done = 0;
  fork
    vary_backpressure();
    begin
      fork
        read_traffic(0, 150);
        read_traffic(1, 150);
        read_traffic(2, 150);
        read_traffic(3, 150);
      join
      traffic_done = 1;
    end
  join
endtask

// ---------------------------------------------------------------------------
// DMA writer
// ---------------------------------------------------------------------------
task automatic write_one(int c, int ring, int beats, bit may_refuse, bit must_refuse);
  logic [DW-1:0] data[$];
  make_record(data, beats);
  if (ring_size[ring] > 0 && beats < entry_beats(ring)) begin
    longint unsigned addr = entry_addr(ring, ring_tail[ring]) + beats * 16;
    u_mem.mem.delete(addr >> 4);
  end
  wr_record(c, ring, beats, data, $urandom_range(100, 30));
  check_write_result(c, ring, beats, data, may_refuse, must_refuse);
endtask

task automatic expect_refused_write(int c, int ring, int beats);
  logic [DW-1:0] data[$];
  make_record(data, beats);
  wr_record(c, ring, beats, data, 100);
  if (wr_accepted[c]) fail($sformatf("client %0d: record of %0d beats for ring %0d accepted", c,
                                     beats, ring));
endtask

task automatic directed_writes();
  logic [DW-1:0] first_data[$];
  logic [DW-1:0] second_data[$];
  int first_index;

  expect_refused_write(0, 200, 4);
  expect_refused_write(0, 3, 2);
  expect_refused_write(1, 129, 8);

  // a record across 4 KB
  setup_ring(129, 64'h00_4000_0fc0, 4);
  expect_refused_write(1, 129, 0);
  expect_refused_write(1, 129, 9);
  u_mem.aw_log.delete();
  write_one(1, 129, 8, 0, 0);
  if (u_mem.aw_log.size() != 2 || u_mem.aw_log[0].addr != 64'h00_4000_0fc0 ||
      u_mem.aw_log[0].beats != 4 || u_mem.aw_log[1].addr != 64'h00_4000_1000 ||
      u_mem.aw_log[1].beats != 4)
    fail($sformatf("record split at 4 KB: %0d bursts", u_mem.aw_log.size()));
  expect_read(ring_reg(129, R_TAIL), 1, OKAY);

  // a full ring refuses until software frees an entry
  write_one(1, 129, 8, 0, 0);
  write_one(0, 129, 3, 0, 0);
  write_one(1, 129, 8, 1, 1);
  if (wr_accepted[1]) fail("record accepted into a full ring");
  consume(129, 2);
  write_one(1, 129, 5, 0, 0);
  expect_read(ring_reg(129, R_TAIL), 0, OKAY);

  // measurement records above 4 GB
  setup_ring(128, 64'h02_0000_0f00, 3);
  write_one(0, 128, MEAS_BEATS, 0, 0);
  write_one(0, 128, MEAS_BEATS, 0, 0);
  write_one(0, 128, MEAS_BEATS, 1, 1);
  consume(128, 2);

  // maps, a whole one next to short measurement records
  setup_ring(130, 64'h01_0000_0000, 2);
  setup_ring(131, 64'h01_0004_0000, 2);
  write_one(1, 130, 300, 0, 0);
  fork
    write_one(1, 131, 8192, 0, 0);
    for (int i = 0; i < 6; i++) begin
      write_one(0, 128, MEAS_BEATS, 0, 0);
      consume(128, ring_tail[128]);
    end
  join

  // two clients on one ring take consecutive entries
  consume(129, ring_tail[129]);
  make_record(first_data, 8);
  make_record(second_data, 8);
  first_index = ring_tail[129];
  fork
    wr_record(0, 129, 8, first_data, 60);
    wr_record(1, 129, 8, second_data, 60);
  join
  if (!wr_accepted[0] || !wr_accepted[1] || wr_done_err[0] || wr_done_err[1])
    fail("two records into one ring not both taken");
  if (u_mem.peek(entry_addr(129, first_index)) === first_data[0]) begin
    check_write_result(0, 129, 8, first_data, 0, 0);
    check_write_result(1, 129, 8, second_data, 0, 0);
  end else begin
    check_write_result(1, 129, 8, second_data, 0, 0);
    check_write_result(0, 129, 8, first_data, 0, 0);
  end
  expect_read(ring_reg(129, R_TAIL), ring_tail[129], OKAY);

  // a write error stops the ring and keeps its tail
  expect_write(GLB_IRQ_ENABLE, 32'd1 << `CPG_IRQ_RING_ERROR, OKAY);
  consume(128, ring_tail[128]);
  u_mem.add_write_error(entry_addr(128, ring_tail[128]) + 20 * 16,
                        entry_addr(128, ring_tail[128]) + 21 * 16, DECERR, 128);
  write_one(0, 128, MEAS_BEATS, 0, 0);
  check_stopped(128, DECERR);
  check_irq(1, "write error");
  expect_read(ring_reg(128, R_TAIL), ring_tail[128], OKAY);
  expect_refused_write(0, 128, MEAS_BEATS);
  u_mem.clear_owner(128);
  restart_ring(128);
  write_one(0, 128, MEAS_BEATS, 0, 0);
  expect_write(GLB_IRQ_STATUS, 32'hffff_ffff, OKAY);
endtask

// Random records while a consumer frees entries in the background
task automatic write_traffic(int c, int iterations);
  int rings[$];
  if (c == 0) begin
    rings.push_back(128);
  end else if (c == `CPG_WR_LOOP) begin
    rings.push_back(132);
  end else begin
    rings.push_back(129);
    rings.push_back(130);
  end
  foreach (rings[i]) begin
    longint unsigned base;
    base = 64'({8'h00, 4'(c + 8), 8'(i), 4'h0, 4'($urandom_range(15)),
                12'(4096 - 16 * $urandom_range(40))});
    setup_ring(rings[i], base, $urandom_range(6, 2));
  end
  for (int it = 0; it < iterations; it++) begin
    int r;
    int beats;
    bit full_ever;
    bit inject;
    r = rings[$urandom_range(rings.size() - 1)];
    beats = (r == 128) ? MEAS_BEATS : (r == 129 || r == 132) ? $urandom_range(8, 1) :
        $urandom_range(200, 1);
    full_ever = ((ring_tail[r] + 1) % ring_size[r] == ring_head[r]);
    inject = !full_ever && $urandom_range(9) == 0;
    if (inject) begin
      longint unsigned addr;
      addr = entry_addr(r, ring_tail[r]) + $urandom_range(beats - 1) * 16;
      u_mem.add_write_error(addr, addr + 16, ($urandom_range(1) != 0) ? SLVERR : DECERR, r);
    end
    // software may free entries meanwhile, so a ring full at the start may take the record
    write_one(c, r, beats, full_ever, 0);
    if (ring_stopped[r]) begin
      check_stopped(r, ring_resp[r]);
      expect_refused_write(c, r, beats);
      u_mem.clear_owner(r);
      restart_ring(r);
    end else if (inject && wr_accepted[c]) begin
      fail($sformatf("ring %0d: injected write error not reported", r));
      u_mem.clear_owner(r);
    end else if (inject) begin
      u_mem.clear_owner(r);
    end
  end
  foreach (rings[i]) expect_read(ring_reg(rings[i], R_TAIL), ring_tail[rings[i]], OKAY);
endtask

// Software side of the output rings: frees what has been written
task automatic write_consumer();
  int list[$];
  while (!traffic_done) begin
    repeat ($urandom_range(80, 5)) @(posedge clk);
    list = '{128, 129, 130};
    if (ring_size[132] > 0) list.push_back(132);
    consume_all(list[$urandom_range(list.size() - 1)]);
  end
endtask

task automatic test_dma_write();
  directed_writes();
  traffic_done = 0;
  fork
    vary_backpressure();
    write_consumer();
    begin
      fork
        write_traffic(0, 100);
        write_traffic(1, 150);
      join
      traffic_done = 1;
    end
  join
endtask

// ---------------------------------------------------------------------------
// Reads, writes and register traffic together
// ---------------------------------------------------------------------------
task automatic test_dma_mixed();
  traffic_done = 0;
  fork
    vary_backpressure();
    write_consumer();
    begin
      fork
        read_traffic(0, 80);
        read_traffic(1, 80);
        read_traffic(2, 80);
        read_traffic(3, 80);
        write_traffic(0, 60);
        write_traffic(1, 90);
        random_register_traffic(200);
        for (int i = 0; i < 100; i++) begin
          repeat ($urandom_range(200, 10)) @(posedge clk);
          pulse_event($urandom_range(`CPG_IRQ_REG_W - 1));
        end
      join
      traffic_done = 1;
    end
  join
  if (wr_errors_seen + rd_errors_seen > 0) begin
    logic [31:0] status;
    read_reg(GLB_IRQ_STATUS, status);
    if (!status[`CPG_IRQ_RING_ERROR]) fail("RING_ERROR not raised");
  end
endtask

// ---------------------------------------------------------------------------
// Core reset with bursts in flight
// ---------------------------------------------------------------------------
task automatic background_traffic();
  fork
    forever begin
      rd_request(0, 0, 16);
      if (rd_done_n[0] > 0) begin
        ring_head[0] = (ring_head[0] + rd_done_n[0]) % ring_size[0];
        produce(0, rd_done_n[0]);
      end
    end
    forever begin
      rd_request(1, 64, 12);
      if (rd_done_n[1] > 0) begin
        ring_head[64] = (ring_head[64] + rd_done_n[1]) % ring_size[64];
        produce(64, rd_done_n[1]);
      end
    end
    forever begin
      logic [DW-1:0] data[$];
      logic [31:0] tail;
      make_record(data, 40);
      wr_record(1, 130, 40, data, 80);
      read_reg(ring_reg(130, R_TAIL), tail);
      consume(130, tail);
    end
  join
endtask

// With early set, the first register read is offered together with the
// release of rst_n, otherwise in the cycle after edge 0.
task automatic reset_in_traffic(int hold, bit early);
  int edge0;
  logic [31:0] data;
  logic [1:0] resp;

  setup_ring(0, 64'h00_6000_0fe0, 20);
  setup_ring(64, 64'h00_6100_0ff0, 30);
  setup_ring(130, 64'h00_6200_0000, 4);
  produce(0, 19);
  produce(64, 29);
  u_mem.ar_ready_pct = 30;
  u_mem.r_valid_pct = 5;
  u_mem.aw_ready_pct = 30;
  u_mem.w_ready_pct = 20;
  u_mem.b_valid_pct = 5;

  fork
    background_traffic();
  join_none
  forever begin
    @(posedge clk);
    if (u_mem.ar_queue.size() > 0 && u_mem.aw_queue.size() + u_mem.b_queue.size() > 0) break;
  end
  repeat (hold) @(posedge clk);
  if (u_mem.ar_queue.size() == 0 || u_mem.aw_queue.size() + u_mem.b_queue.size() == 0)
    fail("no bursts in flight at the reset");

  // the core reset takes the memory side with it
  rst_n <= 1'b0;
  disable fork;
  reset_idle();
  for (int id = 0; id < 256; id++) begin
    ring_size[id] = 0;
    ring_head[id] = 0;
    ring_tail[id] = 0;
    ring_tail_hi[id] = 0;
    ring_head_hi[id] = 0;
    ring_enabled[id] = 0;
    ring_stopped[id] = 0;
  end
  u_mem.ar_ready_pct = 100;
  u_mem.r_valid_pct = 100;
  u_mem.aw_ready_pct = 100;
  u_mem.w_ready_pct = 100;
  u_mem.b_valid_pct = 100;
  repeat (3) @(posedge clk);
  rst_n <= 1'b1;
  if (early) begin
    s_araddr  <= GLB_ID;
    s_arvalid <= 1'b1;
  end
  @(posedge clk);
  edge0 = cycles;

  // an access and DMA requests in the first cycle after the release
  fork
    begin
      axil_lock();
      if (!early) begin
        s_araddr  <= GLB_ID;
        s_arvalid <= 1'b1;
      end
      forever begin
        @(posedge clk);
        if (s_arready) break;
      end
      last_ar_cycle = cycles;
      s_arvalid <= 1'b0;
      wait_r(data, resp);
      axil_unlock();
      if (last_ar_cycle != edge0 + 2) fail($sformatf("first read taken %0d edges after release",
                                                    last_ar_cycle - edge0));
      if (data !== 32'h4350_4701 || resp !== OKAY) fail("first read after reset");
    end
    expect_refused_read(2, 0, 4, 0);
    expect_refused_write(0, 129, 8);
  join

  expect_read(GLB_SCRATCH, 0, OKAY);
  expect_read(GLB_IRQ_ENABLE, 0, OKAY);
  expect_read(GLB_IRQ_STATUS, 0, OKAY);
  for (int offset = 0; offset < 28; offset += 4) begin
    expect_read(ring_reg(0, offset), 0, OKAY);
    expect_read(ring_reg(130, offset), 0, OKAY);
  end
endtask

task automatic test_reset();
  expect_write(GLB_SCRATCH, 32'h1111_2222, OKAY);
  expect_write(GLB_IRQ_ENABLE, 32'h3, OKAY);
  reset_in_traffic(0, 0);
  reset_in_traffic(7, 1);

  // a reset in the middle of a register access
  fork
    expect_write(16'h0300, 32'h42, OKAY);
  join_none
  repeat (4) @(posedge clk);
  rst_n <= 1'b0;
  disable fork;
  reset_idle();
  repeat (2) @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  expect_read(GLB_ID, 32'h4350_4701, OKAY);

  // everything works again afterwards
  traffic_done = 0;
  fork
    vary_backpressure();
    write_consumer();
    begin
      fork
        read_traffic(0, 15);
        read_traffic(3, 15);
        write_traffic(0, 8);
        write_traffic(1, 12);
      join
      traffic_done = 1;
    end
  join
endtask

// ---------------------------------------------------------------------------
// Discriminator records: ring 132, and records beside a map
// ---------------------------------------------------------------------------
// Records of client 2 while client 1 writes a whole map. For each record taken
// while the map is being written we find its first burst on AW and count the
// map bursts that went out between the record's acceptance and that burst.
task automatic records_beside_map(int records, output int worst_wait,
                                  output int worst_bursts, output int measured);
  bit map_busy;
  int accept_cycles[$];
  longint unsigned entry_addrs[$];
  longint unsigned map_lo;
  longint unsigned map_hi;

  setup_ring(130, 64'h01_0000_0000, 2);
  map_lo = ring_base[130];
  map_hi = map_lo + 2 * 8192 * 16;
  aw_seen_addr.delete();
  aw_seen_cycle.delete();
  map_busy = 1;
  fork
    begin
      write_one(1, 130, 8192, 0, 0);
      map_busy = 0;
    end
    begin
      repeat (300) @(posedge clk);
      for (int i = 0; i < records && map_busy; i++) begin
        longint unsigned addr = entry_addr(132, ring_tail[132]);
        write_one(2, 132, 8, 0, 0);
        if (wr_accepted[2] && map_busy) begin
          accept_cycles.push_back(wr_accept_cycle[2]);
          entry_addrs.push_back(addr);
        end
        consume_all(132);
        repeat ($urandom_range(120, 10)) @(posedge clk);
      end
    end
  join

  worst_wait = 0;
  worst_bursts = 0;
  measured = 0;
  foreach (accept_cycles[r]) begin
    int found = -1;
    int map_bursts = 0;
    foreach (aw_seen_addr[k]) begin
      if (aw_seen_cycle[k] < accept_cycles[r]) continue;
      if (aw_seen_addr[k] == entry_addrs[r]) begin
        found = k;
        break;
      end
      if (aw_seen_addr[k] >= map_lo && aw_seen_addr[k] < map_hi) map_bursts++;
    end
    if (found < 0) begin
      fail($sformatf("record at %h: no burst seen", entry_addrs[r]));
      continue;
    end
    measured++;
    if (aw_seen_cycle[found] - accept_cycles[r] > worst_wait)
      worst_wait = aw_seen_cycle[found] - accept_cycles[r];
    if (map_bursts > worst_bursts) worst_bursts = map_bursts;
  end
endtask

task automatic test_disc();
  int worst_wait;
  int worst_bursts;
  int measured;

  // ring 132 takes records of 1 to 8 beats
  expect_refused_write(2, 132, 8);
  setup_ring(132, 64'h00_7000_0fc0, 4);
  expect_refused_write(2, 132, 0);
  expect_refused_write(2, 132, 9);
  expect_refused_write(2, 131, 8);
  u_mem.aw_log.delete();
  write_one(2, 132, 8, 0, 0);
  if (u_mem.aw_log.size() != 2 || u_mem.aw_log[0].addr != 64'h00_7000_0fc0 ||
      u_mem.aw_log[0].beats != 4 || u_mem.aw_log[1].addr != 64'h00_7000_1000 ||
      u_mem.aw_log[1].beats != 4)
    fail($sformatf("record across 4 KB: %0d bursts", u_mem.aw_log.size()));
  expect_read(ring_reg(132, R_TAIL), 1, OKAY);
  write_one(2, 132, 3, 0, 0);
  write_one(2, 132, 8, 0, 0);
  write_one(2, 132, 8, 1, 1);
  consume(132, 2);
  write_one(2, 132, 1, 0, 0);
  expect_read(ring_reg(132, R_TAIL), 0, OKAY);

  // a write error stops ring 132 and shows in RING_ERROR4
  expect_write(GLB_IRQ_ENABLE, 32'd1 << `CPG_IRQ_RING_ERROR, OKAY);
  consume_all(132);
  u_mem.add_write_error(entry_addr(132, ring_tail[132]) + 5 * 16,
                        entry_addr(132, ring_tail[132]) + 6 * 16, SLVERR, 132);
  write_one(2, 132, 8, 0, 0);
  check_stopped(132, SLVERR);
  expect_read(GLB_RING_ERROR0 + 16'h10, 32'h10, OKAY);
  check_irq(1, "record ring error");
  expect_refused_write(2, 132, 8);
  u_mem.clear_owner(132);
  restart_ring(132);
  expect_read(GLB_RING_ERROR0 + 16'h10, 32'h0, OKAY);
  write_one(2, 132, 8, 0, 0);
  expect_write(GLB_IRQ_STATUS, 32'hffff_ffff, OKAY);

  // the RECORD interrupt bit
  expect_write(GLB_IRQ_ENABLE, 32'd1 << `CPG_IRQ_DISC_RECORD, OKAY);
  pulse_event(`CPG_IRQ_DISC_RECORD);
  expect_read(GLB_IRQ_STATUS, 32'd1 << `CPG_IRQ_DISC_RECORD, OKAY);
  check_irq(1, "RECORD");
  expect_write(GLB_IRQ_STATUS, 32'd1 << `CPG_IRQ_DISC_RECORD, OKAY);
  check_irq(0, "RECORD cleared");
  expect_write(GLB_IRQ_ENABLE, 0, OKAY);

  // records beside a whole map, memory at full speed and then with backpressure
  setup_ring(132, 64'h00_7100_0000, 16);
  records_beside_map(40, worst_wait, worst_bursts, measured);
  $display("records beside a map at full speed: %0d measured, worst wait of a first burst %0d cycles, %0d map bursts before it",
           measured, worst_wait, worst_bursts);
  if (measured < 10) fail($sformatf("only %0d records measured beside the map", measured));
  if (worst_bursts > NWR - 1)
    fail($sformatf("a record waited behind %0d map bursts", worst_bursts));
  traffic_done = 0;
  fork
    vary_backpressure();
    begin
      records_beside_map(40, worst_wait, worst_bursts, measured);
      traffic_done = 1;
    end
  join
  $display("records beside a map with backpressure: %0d measured, worst wait of a first burst %0d cycles, %0d map bursts before it",
           measured, worst_wait, worst_bursts);
  if (measured < 5) fail($sformatf("only %0d records measured beside the map", measured));
  if (worst_bursts > NWR - 1)
    fail($sformatf("a record waited behind %0d map bursts", worst_bursts));
endtask

// The three write clients at once
task automatic test_three_writers();
  setup_ring(132, 64'h00_7200_0000, 4);
  traffic_done = 0;
  fork
    vary_backpressure();
    write_consumer();
    begin
      fork
        write_traffic(0, 60);
        write_traffic(1, 80);
        write_traffic(`CPG_WR_LOOP, 200);
      join
      traffic_done = 1;
    end
  join
endtask

// ---------------------------------------------------------------------------
// Ring move
// ---------------------------------------------------------------------------
task automatic test_ring_move();
  logic [31:0] status;
  int bad_ids[8];

  // an idle ring, and an assistance ring
  setup_ring(3, 64'h00_1000_0000, 16);
  produce(3, 9);
  ring_move(3);
  expect_read(ring_reg(3, R_HEAD), 9, OKAY);
  expect_read(ring_reg(3, R_TAIL), 9, OKAY);
  ring_head[3] = 9;
  ring_head_hi[3] = 9;
  expect_refused_read(0, 3, 4, 0);
  produce(3, 2);
  rd_request(0, 3, 4);
  check_read_result(0, 3, 4, 2, 2);
  setup_ring(64 + 5, 64'h00_1100_0ff0, 8);
  produce(64 + 5, 6);
  ring_move(64 + 5);
  expect_read(ring_reg(64 + 5, R_HEAD), 6, OKAY);
  ring_head[64+5] = 6;

  // a disabled ring moves and stays disabled
  setup_ring(7, 64'h00_1200_0000, 8);
  produce(7, 5);
  expect_write(ring_reg(7, R_CTRL), 0, OKAY);
  ring_move(7);
  expect_read(ring_reg(7, R_HEAD), 5, OKAY);
  expect_read(ring_reg(7, R_CTRL), 0, OKAY);
  expect_write(ring_reg(7, R_CTRL), 1, OKAY);
  ring_head[7] = 5;

  // a stopped ring moves and stays stopped
  setup_ring(8, 64'h00_1300_0000, 8);
  produce(8, 6);
  u_mem.add_read_error(entry_addr(8, 1), entry_addr(8, 1) + 16, SLVERR, 8);
  rd_request(2, 8, 3);
  check_read_result(2, 8, 3, 3, 3);
  check_stopped(8, SLVERR);
  ring_move(8);
  expect_read(ring_reg(8, R_HEAD), 6, OKAY);
  check_stopped(8, SLVERR);
  u_mem.clear_owner(8);

  // ids that are not input rings of the build are answered and change nothing
  setup_ring(129, 64'h00_1400_0000, 4);
  write_one(1, 129, 8, 0, 0);
  bad_ids = '{NT, 63, 64 + NT, 127, 128, 129, 132, 255};
  foreach (bad_ids[i]) ring_move(bad_ids[i]);
  expect_read(ring_reg(129, R_HEAD), 0, OKAY);
  expect_read(ring_reg(129, R_TAIL), 1, OKAY);
  expect_read(ring_reg(3, R_HEAD), 11, OKAY);
  expect_read(ring_reg(3, R_TAIL), 11, OKAY);

  // a BUSY ring: the transfer delivers its entries and its end leaves HEAD
  // where the move put it
  setup_ring(10, 64'h00_1500_0fe0, 32);
  produce(10, 12);
  u_mem.r_latency_min = 200;
  u_mem.r_latency_max = 300;
  u_mem.ar_log.delete();
  fork
    rd_request(1, 10, 8);
    begin
      wait (u_mem.ar_log.size() > 0);
      read_reg(ring_reg(10, R_STATUS), status);
      if (status[3] !== 1'b1) fail("ring 10 not BUSY during its transfer");
      ring_move(10);
      expect_read(ring_reg(10, R_HEAD), 12, OKAY);
      produce(10, 5);
    end
  join
  check_read_result(1, 10, 8, 8, 8);
  ring_head[10] = 12;
  ring_head_hi[10] = 12;
  expect_read(ring_reg(10, R_HEAD), 12, OKAY);
  read_reg(ring_reg(10, R_STATUS), status);
  if (status !== 0) fail($sformatf("ring 10 STATUS %h after its transfer", status));
  rd_request(1, 10, 16);
  check_read_result(1, 10, 16, 5, 5);
  expect_read(ring_reg(10, R_HEAD), 17, OKAY);

  // a BUSY ring whose transfer fails: the ring stops, HEAD stays at the move
  setup_ring(11, 64'h00_1600_0000, 16);
  produce(11, 10);
  u_mem.add_read_error(entry_addr(11, 2), entry_addr(11, 2) + 16, DECERR, 11);
  u_mem.ar_log.delete();
  fork
    rd_request(2, 11, 6);
    begin
      wait (u_mem.ar_log.size() > 0);
      ring_move(11);
    end
  join
  check_read_result(2, 11, 6, 6, 6);
  check_stopped(11, DECERR);
  expect_read(ring_reg(11, R_HEAD), 10, OKAY);
  u_mem.clear_owner(11);

  // a move between two requests of one client in flight
  setup_ring(12, 64'h00_1700_0000, 32);
  setup_ring(13, 64'h00_1800_0000, 32);
  produce(12, 20);
  produce(13, 20);
  u_mem.ar_log.delete();
  fork
    depth_driver(0, '{12, 13, 12, 13}, '{4, 4, 4, 4}, 0);
    begin
      wait (u_mem.ar_log.size() > 0);
      ring_move(13);
    end
  join
  read_reg(ring_reg(12, R_HEAD), status);
  if (status != 8) fail($sformatf("ring 12 HEAD %0d after two reads of 4", status));
  read_reg(ring_reg(13, R_HEAD), status);
  if (status != 20) fail($sformatf("ring 13 HEAD %0d after a move to 20", status));
  u_mem.r_latency_min = 0;
  u_mem.r_latency_max = 0;
endtask

// ---------------------------------------------------------------------------
// TAIL wake
// ---------------------------------------------------------------------------
task automatic expect_wakes(int count, int target, string what);
  repeat (2) @(posedge clk);
  if (tail_wakes != count) fail($sformatf("%s: %0d wake pulses, expected %0d", what, tail_wakes,
                                         count));
  else if (count > 0 && tail_wake_last != target)
    fail($sformatf("%s: wake for target %0d, expected %0d", what, tail_wake_last, target));
endtask

task automatic test_tail_wake();
  int targets[3];
  int wakes;

  setup_ring(0, 64'h00_2000_0000, 8);
  setup_ring(NT - 1, 64'h00_2100_0000, 8);
  setup_ring(64, 64'h00_2200_0000, 8);
  setup_ring(129, 64'h00_2300_0000, 8);
  expect_wakes(0, 0, "ring set-up");

  // every applied TAIL write of a prediction ring, whatever the value
  targets = '{0, NT - 1, 0};
  wakes = 0;
  foreach (targets[i]) begin
    expect_write(ring_reg(targets[i], R_TAIL), 3, OKAY);
    wakes++;
    expect_wakes(wakes, targets[i], "TAIL write");
    if (tail_wake_cycle < last_aw_cycle || tail_wake_cycle > last_b_cycle)
      fail($sformatf("wake in cycle %0d, write taken %0d and answered %0d", tail_wake_cycle,
                     last_aw_cycle, last_b_cycle));
  end
  expect_write(ring_reg(NT - 1, R_CTRL), 0, OKAY);
  expect_write(ring_reg(NT - 1, R_TAIL), 5, OKAY);
  wakes++;
  expect_wakes(wakes, NT - 1, "TAIL write of a disabled ring");

  // refused writes
  expect_write(ring_reg(0, R_TAIL), 8, SLVERR);
  expect_write(ring_reg(NT, R_TAIL), 1, SLVERR);
  expect_write(ring_reg(3, R_TAIL), 0, SLVERR);
  axil_lock();
  begin
    logic [1:0] resp;
    axil_write_raw(ring_reg(0, R_TAIL), 2, 4'h3, resp);
    if (resp !== SLVERR) fail("partial TAIL write not refused");
  end
  axil_unlock();
  expect_wakes(wakes, NT - 1, "refused TAIL writes");

  // other rings and other registers
  expect_write(ring_reg(64, R_TAIL), 2, OKAY);
  expect_write(ring_reg(129, R_CTRL), 0, OKAY);
  expect_write(ring_reg(129, R_TAIL), 2, OKAY);
  expect_write(ring_reg(0, R_CTRL), 0, OKAY);
  expect_write(ring_reg(0, R_HEAD), 1, OKAY);
  expect_write(ring_reg(0, R_BASE_LO), 32'h100, OKAY);
  expect_write(ring_reg(0, R_SIZE), 8, OKAY);
  expect_read(ring_reg(0, R_TAIL), 0, OKAY);
  expect_wakes(wakes, NT - 1, "writes that are not a prediction TAIL");

  // a ring move is not a TAIL write
  ring_move(NT - 1);
  expect_wakes(wakes, NT - 1, "ring move");
endtask

// ---------------------------------------------------------------------------
// Four reads in flight from one client
// ---------------------------------------------------------------------------
// Issues requests of client c back to back, each as soon as the one before
// is taken, and checks beats and dones in request order against the ring
// contents at issue time. Only this driver moves the rings it reads.
int depth_most;

task automatic depth_driver(int c, int rings[$], int counts[$], bit check);
  logic [DW-1:0] expect_beats[$];
  int expect_n[$];
  bit expect_error[$];
  int model_head[int];
  int issued;
  int done;
  int outstanding;
  bit finished;

  foreach (rings[i]) model_head[rings[i]] = ring_head[rings[i]];
  issued = 0;
  done = 0;
  outstanding = 0;
  finished = 0;
  fork
    begin
      foreach (rings[i]) begin
        int r = rings[i];
        int held = ring_count(r, ring_tail[r], model_head[r]);
        int asked = (counts[i] > 16) ? 16 : counts[i];
        int n = !ring_enabled[r] ? 0 : (asked < held) ? asked : held;
        int index = model_head[r];
        for (int e = 0; e < n; e++) begin
          for (int b = 0; b < entry_beats(r); b++)
          expect_beats.push_back(u_mem.peek(entry_addr(r, index) + b * 16));
          index = (index + 1) % ring_size[r];
        end
        model_head[r] = index;
        expect_n.push_back(n);
        expect_error.push_back(ring_stopped[r] || !(r < NT || (r >= 64 && r < 64 + NT)));
        rd_ring_q[c]  <= RW'(r);
        rd_count_q[c] <= CW'(counts[i]);
        rd_valid_q[c] <= 1'b1;
        forever begin
          @(posedge clk);
          if (rd_req_ready[c]) break;
        end
        rd_valid_q[c] <= 1'b0;
        issued++;
        outstanding++;
        if (outstanding > depth_most) depth_most = outstanding;
        if (outstanding > `CPG_RD_DEPTH)
          fail($sformatf("client %0d: %0d requests in flight", c, outstanding));
      end
    end
    begin
      while (done < rings.size()) begin
        @(posedge clk);
        if (rd_data_valid[c]) begin
          if (expect_beats.size() == 0) begin
            if (check) fail($sformatf("client %0d: beat beyond its requests", c));
          end else begin
            logic [DW-1:0] beat = expect_beats.pop_front();
            if (check && rd_data[c*DW+:DW] !== beat)
              fail($sformatf("client %0d: beat %h, expected %h", c, rd_data[c*DW+:DW], beat));
          end
        end
        if (rd_done_valid[c]) begin
          int n = (expect_n.size() > 0) ? expect_n.pop_front() : -1;
          bit error = (expect_error.size() > 0) ? expect_error.pop_front() : 1'b0;
          if (check && (int'(rd_done_count[c*CW+:CW]) != n || rd_done_error[c] !== error))
            fail($sformatf("client %0d: done of %0d entries error %0d, expected %0d error %0d",
                           c, rd_done_count[c*CW+:CW], rd_done_error[c], n, error));
          done++;
          outstanding--;
        end
      end
    end
  join
  if (check && expect_beats.size() != 0)
    fail($sformatf("client %0d: %0d beats never came", c, expect_beats.size()));
  foreach (rings[i]) begin
    ring_head[rings[i]] = model_head[rings[i]];
    ring_head_hi[rings[i]] = model_head[rings[i]];
  end
  rd_requests += rings.size();
endtask

// A stopped input ring, left stopped
task automatic stop_ring(int c, int r);
  longint unsigned addr;
  produce(r, 4);
  addr = entry_addr(r, ring_head[r]);
  u_mem.add_read_error(addr, addr + 16, SLVERR, r);
  rd_request(c, r, 4);
  check_read_result(c, r, 4, 4, 4);
  check_stopped(r, SLVERR);
  u_mem.clear_owner(r);
endtask

task automatic depth_traffic(int c, int iterations);
  int rings[4];
  int empty_rings[4];
  rings = '{2, 4, 6, 64 + 2};
  foreach (rings[i]) setup_ring(rings[i], 64'({8'h00, 4'h9, 8'(i), 8'h0, 12'hf00}), 40);

  // empty, disabled, stopped and invalid rings read nothing
  empty_rings = '{8, 12, 16, NT};
  setup_ring(8, 64'h00_9400_0000, 8);
  setup_ring(12, 64'h00_9500_0000, 8);
  produce(12, 5);
  expect_write(ring_reg(12, R_CTRL), 0, OKAY);
  ring_enabled[12] = 0;
  setup_ring(16, 64'h00_9600_0000, 8);
  stop_ring(c, 16);
  for (int it = 0; it < iterations; it++) begin
    int pick[$];
    int counts[$];
    int length = $urandom_range(8, 4);
    foreach (rings[i]) begin
      int held = ring_count(rings[i], ring_tail[rings[i]], ring_head[rings[i]]);
      if (held < 20) produce(rings[i], 38 - held);
    end
    // up to eight requests, two per ring at most, so the ring holds them all
    for (int k = 0; k < length; k++) begin
      pick.push_back(rings[k%4]);
      counts.push_back(($urandom_range(5) == 0) ? 0 : $urandom_range(19, 1));
    end
    for (int k = $urandom_range(2); k > 0; k--) begin
      pick.push_back(empty_rings[$urandom_range(3)]);
      counts.push_back($urandom_range(19, 1));
    end
    pick.shuffle();
    depth_driver(c, pick, counts, 1);
  end
endtask

task automatic test_read_depth();
  depth_most = 0;
  u_mem.r_latency_min = 0;
  u_mem.r_latency_max = 400;
  traffic_done = 0;
  fork
    vary_backpressure();
    begin
      fork
        depth_traffic(0, 60);
        read_traffic(1, 40);
        read_traffic(3, 40);
      join
      traffic_done = 1;
    end
  join
  u_mem.r_latency_max = 0;
  $display("at most %0d requests of one client in flight", depth_most);
  if (depth_most != `CPG_RD_DEPTH)
    fail($sformatf("never more than %0d requests in flight", depth_most));
endtask

// ---------------------------------------------------------------------------
// Core reset with records, moves and deep reads in flight
// ---------------------------------------------------------------------------
task automatic test_reset_aiding();
  int edge0;
  int move_cycle;
  logic [31:0] data;

  setup_ring(0, 64'h00_6000_0fe0, 40);
  setup_ring(1, 64'h00_6080_0000, 40);
  setup_ring(2, 64'h00_6100_0000, 40);
  setup_ring(132, 64'h00_6300_0000, 4);
  produce(0, 39);
  u_mem.r_latency_min = 50;
  u_mem.r_latency_max = 200;
  u_mem.aw_ready_pct = 30;
  u_mem.b_valid_pct = 5;
  fork
    forever begin
      produce(1, 39 - ring_count(1, ring_tail[1], ring_head[1]));
      produce(2, 39 - ring_count(2, ring_tail[2], ring_head[2]));
      depth_driver(0, '{1, 2, 1, 2, 1, 2}, '{6, 6, 6, 6, 6, 6}, 0);
    end
    forever begin
      logic [DW-1:0] record[$];
      make_record(record, 8);
      wr_record(`CPG_WR_LOOP, 132, 8, record, 80);
      consume_all(132);
    end
    forever ring_move(0);
  join_none
  forever begin
    @(posedge clk);
    if (u_mem.ar_queue.size() >= 2 && u_mem.aw_queue.size() + u_mem.b_queue.size() > 0) break;
  end
  rst_n <= 1'b0;
  disable fork;
  reset_idle();
  for (int id = 0; id < 256; id++) begin
    ring_size[id] = 0;
    ring_head[id] = 0;
    ring_tail[id] = 0;
    ring_tail_hi[id] = 0;
    ring_head_hi[id] = 0;
    ring_enabled[id] = 0;
    ring_stopped[id] = 0;
  end
  u_mem.r_latency_min = 0;
  u_mem.r_latency_max = 0;
  u_mem.aw_ready_pct = 100;
  u_mem.b_valid_pct = 100;
  repeat (3) @(posedge clk);
  tail_wakes = 0;
  rst_n <= 1'b1;
  @(posedge clk);
  edge0 = cycles;

  // a move and a record offered in the first cycle after the release
  fork
    begin
      ring_move(0);
      move_cycle = cycles;
      if (u_dut.u_ring.sweep_reg) fail("ring move taken during the table sweep");
    end
    expect_refused_write(`CPG_WR_LOOP, 132, 8);
    expect_refused_read(0, 0, 4, 0);
  join
  $display("first ring move after the release taken after %0d cycles", move_cycle - edge0);
  for (int offset = 0; offset < 28; offset += 4) begin
    expect_read(ring_reg(0, offset), 0, OKAY);
    expect_read(ring_reg(132, offset), 0, OKAY);
  end
  read_reg(GLB_RING_ERROR0 + 16'h10, data);
  if (data !== 0) fail("RING_ERROR4 not clear after reset");
  expect_wakes(0, 0, "reset");

  // everything works again
  setup_ring(132, 64'h00_6400_0000, 8);
  write_one(`CPG_WR_LOOP, 132, 8, 0, 0);
  setup_ring(0, 64'h00_6500_0000, 40);
  setup_ring(1, 64'h00_6600_0000, 40);
  produce(0, 30);
  produce(1, 30);
  depth_driver(0, '{0, 1, 0, 1}, '{5, 5, 5, 5}, 1);
  expect_read(ring_reg(0, R_HEAD), 10, OKAY);
endtask

// ---------------------------------------------------------------------------
// Ring moves against deep reads of the prediction client
// ---------------------------------------------------------------------------
// Client 0 keeps up to four reads of prediction ring 2 in flight at a long
// memory latency while the ring is refilled and moved, and client 1 reads
// other rings. A read whose ready comes after a move's ready may hold only
// entries written after that move, and every move is taken within its bound.
task automatic test_move_order();
  int r;
  int seq_of[logic [DW-1:0]];
  int produced;
  int move_floor;
  int floors[$];
  int issued;
  int done;
  int moves;
  int after_move;
  int longest;
  bit finished;
  logic [DW-1:0] beats[$];

  r = 2;
  produced = 0;
  move_floor = 0;
  issued = 0;
  done = 0;
  moves = 0;
  after_move = 0;
  longest = 0;
  finished = 0;
  setup_ring(r, 64'h00_7000_0000, 64);
  u_mem.r_latency_min = 20;
  u_mem.r_latency_max = 300;
  fork
    // refills and moves, one at a time so a move sees a settled TAIL
    begin
      for (int it = 0; it < 150; it++) begin
        logic [31:0] head;
        int free;
        int count;
        read_reg(ring_reg(r, R_HEAD), head);
        free = ring_size[r] - 1 - ring_count(r, ring_tail[r], int'(head));
        count = $urandom_range(8, 1);
        if (count > free) count = free;
        if (count > 0) begin
          int index = ring_tail_hi[r];
          for (int e = 0; e < count; e++) begin
            logic [DW-1:0] first = random_beat();
            seq_of[first] = produced++;
            u_mem.poke(entry_addr(r, index), first);
            u_mem.poke(entry_addr(r, index) + 16, random_beat());
            index = (index + 1) % ring_size[r];
          end
          ring_tail_hi[r] = index;
          expect_write(ring_reg(r, R_TAIL), index, OKAY);
          ring_tail[r] = index;
        end
        repeat ($urandom_range(60)) @(posedge clk);
        if ($urandom_range(2) == 0) begin
          int start = cycles;
          ring_move(r);
          if (cycles - start > longest) longest = cycles - start;
          move_floor = produced;
          moves++;
        end
      end
      finished = 1;
    end
    // requests of client 0 for one to four entries
    begin
      while (!finished) begin
        rd_ring_q[0]  <= RW'(r);
        rd_count_q[0] <= CW'($urandom_range(4, 1));
        rd_valid_q[0] <= 1'b1;
        forever begin
          @(posedge clk);
          if (rd_req_ready[0]) break;
        end
        rd_valid_q[0] <= 1'b0;
        floors.push_back(move_floor);
        issued++;
      end
    end
    // beats and dones of client 0
    begin
      while (!finished || done < issued) begin
        @(posedge clk);
        if (rd_data_valid[0]) beats.push_back(rd_data[DW-1:0]);
        if (rd_done_valid[0]) begin
          int n = int'(rd_done_count[CW-1:0]);
          int floor = (floors.size() > 0) ? floors.pop_front() : -1;
          if (rd_done_error[0] !== 1'b0) fail("move order: read error");
          if (beats.size() != 2 * n)
            fail($sformatf("move order: %0d beats for %0d entries", beats.size(), n));
          if (floor > 0 && n > 0) after_move++;
          for (int e = 0; e < n && 2 * e < beats.size(); e++) begin
            if (!seq_of.exists(beats[2*e])) begin
              fail("move order: entry never written");
            end else if (seq_of[beats[2*e]] < floor) begin
              fail($sformatf("move order: entry %0d read after a move at entry %0d",
                             seq_of[beats[2*e]], floor));
            end
          end
          beats.delete();
          done++;
        end
      end
    end
    read_traffic(1, 40);
  join
  u_mem.r_latency_min = 0;
  u_mem.r_latency_max = 0;
  $display("move order: %0d moves (longest wait %0d cycles), %0d reads, %0d after a move",
           moves, longest, issued, after_move);
  if (moves < 30 || after_move < 30) fail("move order: too few moves or reads after a move");
endtask
