// Testbench for cpg_meas
`timescale 1ns / 1ps
`include "cpg_defs.vh"

// compare any two integral values as 64 bits
`define MEAS_CHECK_EQ(what, got, want) compare(what, 64'(got), 64'(want))

module tb_meas #(
    parameter L5_EN = 0
);

  localparam NUM_CH = L5_EN ? 36 : 24;
  localparam NUM_LANES = L5_EN ? 4 : 2;
  localparam NL = `CPG_MAX_LANES;
  localparam BEATS = 2 + 2 * NUM_CH;

  // registers
  localparam [15:0] CTRL = 16'h0500;
  localparam [15:0] STATUS = 16'h0504;
  localparam [15:0] RECORDS = 16'h0508;
  localparam [15:0] DROPPED = 16'h050c;
  localparam [15:0] DISCARDED = 16'h0510;
  localparam [15:0] LAST_EPOCH = 16'h0514;
  localparam [15:0] RECORD_BEATS = 16'h0518;

  string test_name;
  integer max_cycles;
  integer cycles;
  integer errors;
  integer checks;
  reg clk;
  reg rst_n;

  // DUT ports
  reg reg_req_valid;
  reg reg_req_write;
  reg [`CPG_REG_ADDR_W-1:0] reg_req_addr;
  reg [`CPG_REG_DATA_W-1:0] reg_req_wdata;
  wire reg_rsp_valid;
  wire [`CPG_REG_DATA_W-1:0] reg_rsp_rdata;
  wire reg_rsp_error;
  wire [`CPG_IRQ_W-1:0] irq_event;
  reg time_break;
  reg epoch_valid;
  reg [`CPG_EPOCH_W-1:0] epoch_data;
  reg l1_mit_valid;
  reg [`CPG_EPOCH_NUM_W-1:0] l1_mit_number;
  reg [3:0] l1_mit_flags;
  reg l5_mit_valid;
  reg [`CPG_EPOCH_NUM_W-1:0] l5_mit_number;
  reg [3:0] l5_mit_flags;
  reg [NL-1:0] snap_valid;
  wire [NL-1:0] snap_ready;
  reg [NL*`CPG_SNAP_W-1:0] snap_data;
  reg [NL-1:0] lane_done_valid;
  reg [NL*`CPG_BLOCK_W-1:0] lane_done_block;
  reg lstat_valid;
  reg [`CPG_CH_W-1:0] lstat_channel;
  reg [`CPG_LSTAT_W-1:0] lstat_data;
  wire wr_req_valid;
  reg wr_req_ready;
  reg wr_req_accept;
  wire [`CPG_RING_W-1:0] wr_req_ring;
  wire [`CPG_WR_BEATS_W-1:0] wr_req_beats;
  wire wr_data_valid;
  reg wr_data_ready;
  wire [`CPG_AXI_DATA_W-1:0] wr_data;
  reg wr_done_valid;
  reg wr_done_error;

  cpg_meas #(
      .L5_EN(L5_EN)
  ) dut (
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
      .time_break     (time_break),
      .epoch_valid    (epoch_valid),
      .epoch_data     (epoch_data),
      .l1_mit_valid   (l1_mit_valid),
      .l1_mit_number  (l1_mit_number),
      .l1_mit_flags   (l1_mit_flags),
      .l5_mit_valid   (l5_mit_valid),
      .l5_mit_number  (l5_mit_number),
      .l5_mit_flags   (l5_mit_flags),
      .snap_valid     (snap_valid),
      .snap_ready     (snap_ready),
      .snap_data      (snap_data),
      .lane_done_valid(lane_done_valid),
      .lane_done_block(lane_done_block),
      .chan_running   ({`CPG_MAX_CH{1'b1}}),
      .lstat_valid    (lstat_valid),
      .lstat_channel  (lstat_channel),
      .lstat_data     (lstat_data),
      .wr_req_valid   (wr_req_valid),
      .wr_req_ready   (wr_req_ready),
      .wr_req_accept  (wr_req_accept),
      .wr_req_ring    (wr_req_ring),
      .wr_req_beats   (wr_req_beats),
      .wr_data_valid  (wr_data_valid),
      .wr_data_ready  (wr_data_ready),
      .wr_data        (wr_data),
      .wr_done_valid  (wr_done_valid),
      .wr_done_error  (wr_done_error)
  );

  // ---------------------------------------------------------------------
  // Clock, watchdog, interrupts
  // ---------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1.389 clk = ~clk;
  end

  integer record_irqs;
  integer drop_irqs;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > max_cycles) begin
      $display("RESULT: FAIL");
      $fatal(1, "watchdog after %0d cycles", cycles);
    end
    if (rst_n) begin
      if (irq_event[`CPG_IRQ_MEAS_RECORD]) record_irqs = record_irqs + 1;
      if (irq_event[`CPG_IRQ_MEAS_DROP]) drop_irqs = drop_irqs + 1;
    end
  end

  // ---------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------
  `include "reg_tasks.svh"

  task automatic expect_error(input bit write, input [15:0] addr);
    logic [31:0] data;
    bit error;
    reg_access(write, addr, 32'h1, data, error);
    checks = checks + 1;
    if (!error) fail($sformatf("%s 0x%04h should answer SLVERR", write ? "write" : "read", addr));
  endtask

  // ---------------------------------------------------------------------
  // Record reference, from the documented layout
  // ---------------------------------------------------------------------
  typedef struct {
    logic [31:0] number;
    logic [63:0] count;
    logic [31:0] sec;
    logic [57:0] sub;
    logic [5:0]  flags;
    logic [7:0]  mit;
  } epoch_t;

  logic [255:0] want_entry[NUM_CH];
  bit has_entry[NUM_CH];
  logic [31:0] latest_status[NUM_CH];
  logic [127:0] want_beats[$];
  integer want_records;

  function automatic [`CPG_EPOCH_W-1:0] pack_epoch(input epoch_t epoch);
    logic [`CPG_EPOCH_W-1:0] data;
    data = '0;
    data[`CPG_EPOCH_NUMBER] = epoch.number;
    data[`CPG_EPOCH_COUNT] = epoch.count;
    data[`CPG_EPOCH_SEC] = epoch.sec;
    data[`CPG_EPOCH_SUB] = epoch.sub;
    data[`CPG_EPOCH_FLAGS] = epoch.flags;
    return data;
  endfunction

  function automatic epoch_t make_epoch(input [31:0] number, input [63:0] count);
    epoch_t epoch;
    epoch.number = number;
    epoch.count  = count;
    epoch.sec    = $urandom;
    epoch.sub    = {26'($urandom), 32'($urandom)};
    epoch.flags  = 6'($urandom);
    epoch.mit    = L5_EN ? 8'($urandom) : {4'd0, 4'($urandom)};
    return epoch;
  endfunction

  function automatic [31:0] l1_block_of(input epoch_t epoch);
    l1_block_of = epoch.count[42:11];
  endfunction

  function automatic [31:0] l5_block_of(input epoch_t epoch);
    l5_block_of = epoch.count[41:10];
  endfunction

  // A random snapshot and the entry it must produce
  function automatic [`CPG_SNAP_W-1:0] make_snapshot(input integer ch, input [31:0] epoch,
                                                     input bit valid);
    logic [`CPG_SNAP_W-1:0] snap;
    snap = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    snap[`CPG_SNAP_CHANNEL] = 6'(ch);
    snap[`CPG_SNAP_EPOCH] = epoch;
    snap[6+`CPG_SFLAG_VALID] = valid;
    return snap;
  endfunction

  function automatic [255:0] entry_of(input [`CPG_SNAP_W-1:0] snap);
    logic [255:0] entry;
    logic [9:0] flags;
    integer ch;
    ch = int'(snap[`CPG_SNAP_CHANNEL]);
    flags = snap[`CPG_SNAP_FLAGS];
    entry = '0;
    entry[31:0] = snap[`CPG_SNAP_PERIOD];
    entry[47:32] = snap[`CPG_SNAP_CHIP];
    entry[51:48] = flags[3:0];
    entry[95:64] = snap[`CPG_SNAP_CODE_FRAC];
    entry[127:96] = snap[`CPG_SNAP_CYCLES];
    entry[159:128] = snap[`CPG_SNAP_CARRIER_FRAC];
    entry[191:160] = snap[`CPG_SNAP_FREQ];
    entry[223:192] = snap[`CPG_SNAP_CODE_RATE];
    entry[239:224] = latest_status[ch][15:0];
    entry[247:240] = 8'(ch);
    entry[255:248] = latest_status[ch][23:16];
    return entry;
  endfunction

  task automatic clear_entries();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      has_entry[ch] = 1'b0;
      want_entry[ch] = '0;
      want_entry[ch][247:240] = 8'(ch);
    end
  endtask

  // Queue the record that must be written for an epoch with the entries so far
  task automatic expect_record(input epoch_t epoch, input [31:0] dropped);
    want_beats.push_back({epoch.count, 8'd0, 8'(NUM_CH), 2'd0, epoch.mit, epoch.flags, epoch.number
                         });
    want_beats.push_back({dropped, 6'd0, epoch.sub, epoch.sec});
    for (int ch = 0; ch < NUM_CH; ch++) begin
      want_beats.push_back(want_entry[ch][127:0]);
      want_beats.push_back(want_entry[ch][255:128]);
    end
    want_records = want_records + 1;
    clear_entries();
  endtask

  // ---------------------------------------------------------------------
  // Stub DMA write server
  // ---------------------------------------------------------------------
  integer req_ready_pct;
  integer data_ready_pct;
  integer refuse_next;
  integer error_next;
  bit server_hold;
  logic [127:0] got_beats[$];
  integer got_records;
  integer got_refused;
  integer got_errors;
  bit server_busy;

  task automatic serve_one();
    integer beats;
    bit accept;
    bit error;
    @(negedge clk);
    wr_req_ready  = !server_hold && ($urandom_range(1, 100) <= req_ready_pct);
    accept        = (refuse_next == 0);
    wr_req_accept = accept;
    @(posedge clk);
    if (!(wr_req_valid && wr_req_ready)) return;
    server_busy = 1'b1;
    @(negedge clk);
    wr_req_ready  = 1'b0;
    wr_req_accept = 1'b0;
    if (!accept) begin
      refuse_next = refuse_next - 1;
      got_refused = got_refused + 1;
      server_busy = 1'b0;
      return;
    end
    beats = 0;
    while (beats < BEATS) begin
      wr_data_ready = ($urandom_range(1, 100) <= data_ready_pct);
      @(posedge clk);
      if (wr_data_valid && wr_data_ready) begin
        got_beats.push_back(wr_data);
        beats = beats + 1;
      end
      @(negedge clk);
    end
    wr_data_ready = 1'b0;
    repeat ($urandom_range(0, 20)) @(negedge clk);
    error = (error_next != 0);
    if (error) begin
      error_next = error_next - 1;
      got_errors = got_errors + 1;
      repeat (BEATS) void'(got_beats.pop_back());
    end else begin
      got_records = got_records + 1;
    end
    wr_done_valid = 1'b1;
    wr_done_error = error;
    @(negedge clk);
    wr_done_valid = 1'b0;
    wr_done_error = 1'b0;
    server_busy   = 1'b0;
  endtask

  initial begin
    wait (rst_n === 1'b1);
    forever serve_one();
  end

  // ---------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------
  typedef struct {
    bit done;
    logic [31:0] block;
    logic [`CPG_SNAP_W-1:0] snap;
  } lane_item_t;

  lane_item_t lane_queue[NL][$];
  bit lane_busy[NL];
  integer lane_gap_max;
  integer snaps_sent;

  task automatic lane_step(input integer lane);
    lane_item_t item;
    item = lane_queue[lane].pop_front();
    repeat ($urandom_range(0, lane_gap_max)) @(negedge clk);
    if (item.done) begin
      lane_done_valid[lane] = 1'b1;
      lane_done_block[lane*`CPG_BLOCK_W+:`CPG_BLOCK_W] = item.block;
      @(negedge clk);
      lane_done_valid[lane] = 1'b0;
    end else begin
      snap_valid[lane] = 1'b1;
      snap_data[lane*`CPG_SNAP_W+:`CPG_SNAP_W] = item.snap;
      do @(posedge clk); while (!snap_ready[lane]);
      snaps_sent = snaps_sent + 1;
      @(negedge clk);
      snap_valid[lane] = 1'b0;
    end
  endtask

  task automatic lane_run(input integer lane);
    forever begin
      @(negedge clk);
      while (lane_queue[lane].size() != 0) begin
        lane_busy[lane] = 1'b1;
        lane_step(lane);
      end
      lane_busy[lane] = 1'b0;
    end
  endtask

  function automatic integer lane_of(input integer ch);
    if (ch < 12) lane_of = 0;
    else if (ch < 24) lane_of = 1;
    else if (ch < 30) lane_of = 2;
    else lane_of = 3;
  endfunction

  function automatic bit lanes_idle();
    lanes_idle = 1'b1;
    for (int lane = 0; lane < NL; lane++) begin
      if (lane_queue[lane].size() != 0 || lane_busy[lane]) lanes_idle = 1'b0;
    end
  endfunction

  task automatic queue_snapshot(input integer ch, input [31:0] epoch, input bit valid);
    lane_item_t item;
    item.done  = 1'b0;
    item.block = '0;
    item.snap  = make_snapshot(ch, epoch, valid);
    lane_queue[lane_of(ch)].push_back(item);
    if (ch < NUM_CH) begin
      has_entry[ch]  = 1'b1;
      want_entry[ch] = entry_of(item.snap);
    end
  endtask

  task automatic queue_done(input integer lane, input [31:0] block);
    lane_item_t item;
    item.done  = 1'b1;
    item.block = block;
    item.snap  = '0;
    lane_queue[lane].push_back(item);
  endtask

  // Snapshots of a random subset of channels, then every lane passes the block
  task automatic queue_epoch_work(input epoch_t epoch, input integer percent, input bit pass);
    integer order[$];
    for (int ch = 0; ch < NUM_CH; ch++) order.push_back(ch);
    order.shuffle();
    for (int i = 0; i < NUM_CH; i++) begin
      if ($urandom_range(1, 100) <= percent) begin
        queue_snapshot(order[i], epoch.number, $urandom_range(0, 9) != 0);
      end
    end
    if (pass) queue_lane_dones(epoch, 0);
  endtask

  task automatic queue_lane_dones(input epoch_t epoch, input integer extra);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      queue_done(lane, (lane < 2 ? l1_block_of(epoch) : l5_block_of(epoch)) + 32'(extra));
    end
  endtask

  // The time base sends the mitigation flags of each band after the epoch,
  // unless a test sends them itself
  bit mit_by_test;

  task automatic send_mit(input bit l1, input bit l5, input [31:0] number, input [7:0] mit);
    @(negedge clk);
    l1_mit_valid  = l1;
    l1_mit_number = number;
    l1_mit_flags  = mit[3:0];
    l5_mit_valid  = l5;
    l5_mit_number = number;
    l5_mit_flags  = mit[7:4];
    @(negedge clk);
    l1_mit_valid = 1'b0;
    l5_mit_valid = 1'b0;
  endtask

  task automatic send_epoch(input epoch_t epoch);
    @(negedge clk);
    epoch_valid = 1'b1;
    epoch_data  = pack_epoch(epoch);
    @(negedge clk);
    epoch_valid = 1'b0;
    if (!mit_by_test) begin
      l1_mit_valid  = 1'b1;
      l1_mit_number = epoch.number;
      l1_mit_flags  = epoch.mit[3:0];
      l5_mit_valid  = (L5_EN != 0);
      l5_mit_number = epoch.number;
      l5_mit_flags  = epoch.mit[7:4];
      @(negedge clk);
      l1_mit_valid = 1'b0;
      l5_mit_valid = 1'b0;
    end
  endtask

  task automatic send_lstat(input integer ch, input [31:0] data);
    @(negedge clk);
    lstat_valid   = 1'b1;
    lstat_channel = 6'(ch);
    lstat_data    = data;
    if (ch < NUM_CH) latest_status[ch] = data;
    @(negedge clk);
    lstat_valid = 1'b0;
  endtask

  task automatic pulse_break();
    @(negedge clk);
    time_break = 1'b1;
    @(negedge clk);
    time_break = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) latest_status[ch] = 32'd0;
  endtask

  task automatic wait_quiet();
    integer quiet;
    quiet = 0;
    while (quiet < 200) begin
      @(posedge clk);
      if (lanes_idle() && !server_busy && !wr_req_valid) quiet = quiet + 1;
      else quiet = 0;
    end
  endtask

  task automatic check_records();
    wait_quiet();
    `MEAS_CHECK_EQ("records written", got_records, want_records);
    `MEAS_CHECK_EQ("beats written", got_beats.size(), want_beats.size());
    for (int beat = 0; got_beats.size() != 0 && want_beats.size() != 0; beat++) begin
      logic [127:0] got;
      logic [127:0] want;
      got = got_beats.pop_front();
      want = want_beats.pop_front();
      checks = checks + 1;
      if (got !== want) begin
        fail($sformatf(
             "record beat %0d (%0d in its record): got %032h, want %032h",
             beat,
             beat % BEATS,
             got,
             want
             ));
      end
    end
    got_beats.delete();
    want_beats.delete();
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------
  epoch_t epochs[$];

  // Epochs every few blocks, lanes in any order, some records overlapping
  task automatic test_records();
    epoch_t epoch;
    logic [63:0] count;
    expect_reg(CTRL, 32'd0);
    write_reg(CTRL, 32'd1);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if ($urandom_range(0, 3) != 0) send_lstat(ch, $urandom & 32'h00ff_ffff);
    end
    count = 64'h0000_0123_4560_0000;
    for (int e = 0; e < 12; e++) begin
      count = count + 64'($urandom_range(20, 60)) * 2048 + 64'($urandom_range(0, 1023)) * 2;
      epoch = make_epoch(32'd1000 + 32'(e), count);
      send_epoch(epoch);
      queue_epoch_work(epoch, e == 3 ? 0 : (e == 4 ? 100 : 60), 1'b1);
      expect_record(epoch, 32'd0);

      // at most two records in flight: every third epoch overlaps the next
      if (e % 3 != 1) begin
        while (!lanes_idle()) @(negedge clk);
        wait_quiet();
      end
      repeat ($urandom_range(0, 400)) @(negedge clk);
    end
    check_records();
    expect_reg(RECORDS, 32'd12);
    expect_reg(DROPPED, 32'd0);
    expect_reg(DISCARDED, 32'd0);
    expect_reg(LAST_EPOCH, 32'd1011);
    `MEAS_CHECK_EQ("record interrupts", record_irqs, 12);
    `MEAS_CHECK_EQ("drop interrupts", drop_irqs, 0);
    expect_reg(STATUS, 32'd0);
  endtask

  // Every lane offers a snapshot in every cycle, the port takes every beat
  task automatic test_burst();
    epoch_t epoch;
    write_reg(CTRL, 32'd1);
    lane_gap_max   = 0;
    req_ready_pct  = 100;
    data_ready_pct = 100;
    for (int e = 0; e < 4; e++) begin
      epoch = make_epoch(32'd20 + 32'(e), 64'd2_000_000 + 64'(e) * 64'd40_920);
      send_epoch(epoch);
      queue_epoch_work(epoch, 100, 1'b1);
      expect_record(epoch, 32'd0);
      while (!lanes_idle()) @(negedge clk);
      wait_quiet();
    end
    check_records();
    expect_reg(RECORDS, 32'd4);
    expect_reg(DISCARDED, 32'd0);
  endtask

  // Two complete records held by a stalled write port, a third epoch dropped
  task automatic test_full();
    epoch_t first;
    epoch_t second;
    epoch_t third;
    epoch_t fourth;
    write_reg(CTRL, 32'd1);
    server_hold = 1'b1;
    first = make_epoch(32'd7, 64'd40_000_000);
    second = make_epoch(32'd8, 64'd40_081_840);
    third = make_epoch(32'd9, 64'd40_163_680);
    fourth = make_epoch(32'd10, 64'd40_245_520);

    send_epoch(first);
    queue_epoch_work(first, 50, 1'b1);
    expect_record(first, 32'd1);
    while (!lanes_idle()) @(negedge clk);
    send_epoch(second);
    queue_epoch_work(second, 50, 1'b1);
    expect_record(second, 32'd1);
    while (!lanes_idle()) @(negedge clk);
    repeat (20) @(negedge clk);
    expect_reg(STATUS, {27'd0, 1'b1, 2'd2, 2'd3});

    // both buffers in use: the third epoch is dropped, its snapshots discarded
    send_epoch(third);
    queue_epoch_work(third, 30, 1'b1);
    clear_entries();
    while (!lanes_idle()) @(negedge clk);
    repeat (10) @(negedge clk);
    expect_reg(DROPPED, 32'd1);
    `MEAS_CHECK_EQ("drop interrupts", drop_irqs, 1);

    // the first buffer comes free while the second record is written
    server_hold = 1'b0;
    while (got_records == 0) @(negedge clk);
    repeat (3) @(negedge clk);
    send_epoch(fourth);
    queue_epoch_work(fourth, 100, 1'b1);
    expect_record(fourth, 32'd1);
    check_records();
    expect_reg(RECORDS, 32'd3);
    expect_reg(LAST_EPOCH, 32'd10);
    `MEAS_CHECK_EQ("record interrupts", record_irqs, 3);
  endtask

  // Refused request and error response drop records and count them
  task automatic test_refused();
    epoch_t epoch;
    write_reg(CTRL, 32'd1);
    for (int e = 0; e < 6; e++) begin
      epoch = make_epoch(32'd50 + 32'(e), 64'd100_000 + 64'(e) * 64'd81_840);
      if (e == 1) refuse_next = 1;
      if (e == 3) error_next = 1;
      send_epoch(epoch);
      queue_epoch_work(epoch, 40, 1'b1);
      if (e == 1 || e == 3) clear_entries();
      else expect_record(epoch, e < 2 ? 32'd0 : (e < 4 ? 32'd1 : 32'd2));
      while (!lanes_idle()) @(negedge clk);
      wait_quiet();
    end
    check_records();
    `MEAS_CHECK_EQ("refusals", got_refused, 1);
    `MEAS_CHECK_EQ("error responses", got_errors, 1);
    expect_reg(RECORDS, 32'd4);
    expect_reg(DROPPED, 32'd2);
    expect_reg(LAST_EPOCH, 32'd55);
    `MEAS_CHECK_EQ("drop interrupts", drop_irqs, 2);
    `MEAS_CHECK_EQ("record interrupts", record_irqs, 4);
  endtask

  // Time break drops the open record and forgets the lanes' blocks
  task automatic test_break();
    epoch_t epoch;
    epoch_t after;
    write_reg(CTRL, 32'd1);
    for (int ch = 0; ch < NUM_CH; ch++) send_lstat(ch, $urandom & 32'h00ff_ffff);
    epoch = make_epoch(32'd300, 64'd900_000_000);
    send_epoch(epoch);
    queue_epoch_work(epoch, 50, 1'b0);
    queue_lane_dones(epoch, -1);
    while (!lanes_idle()) @(negedge clk);
    repeat (5) @(negedge clk);
    expect_reg(STATUS, 32'd1);
    pulse_break();
    clear_entries();
    repeat (5) @(negedge clk);
    expect_reg(DROPPED, 32'd1);
    expect_reg(STATUS, 32'd0);

    // a lane that passed a high block before the break must not complete this
    after = make_epoch(32'd0, 64'd40_920);
    send_epoch(after);
    queue_epoch_work(after, 50, 1'b0);
    while (!lanes_idle()) @(negedge clk);
    repeat (20) @(negedge clk);
    expect_reg(STATUS, 32'd1);
    queue_lane_dones(after, 1);
    expect_record(after, 32'd1);
    check_records();
    expect_reg(RECORDS, 32'd1);
    `MEAS_CHECK_EQ("drop interrupts", drop_irqs, 1);
  endtask

  // Snapshots with no record to join, disabled unit, register map
  task automatic test_discard();
    epoch_t epoch;
    expect_reg(RECORD_BEATS, BEATS);
    expect_reg(STATUS, 32'd0);
    expect_reg(LAST_EPOCH, 32'd0);
    expect_error(1'b1, STATUS);
    expect_error(1'b1, RECORDS);
    expect_error(1'b1, RECORD_BEATS);
    expect_error(1'b0, 16'h051c);
    expect_error(1'b0, 16'h05fc);
    expect_error(1'b1, 16'h0520);

    // disabled: epochs ignored, snapshots discarded
    epoch = make_epoch(32'd1, 64'd81_840);
    send_epoch(epoch);
    queue_snapshot(0, 32'd1, 1'b1);
    queue_snapshot(NUM_CH - 1, 32'd1, 1'b1);
    queue_lane_dones(epoch, 0);
    clear_entries();
    wait_quiet();
    expect_reg(DISCARDED, 32'd2);
    expect_reg(DROPPED, 32'd0);
    expect_reg(RECORDS, 32'd0);

    // enabled: a wrong epoch number and a channel outside the build
    write_reg(CTRL, 32'hffff_ffff);
    expect_reg(CTRL, 32'd1);
    epoch = make_epoch(32'd2, 64'd163_680);
    send_epoch(epoch);
    queue_snapshot(1, 32'd3, 1'b1);
    queue_snapshot(NUM_CH, 32'd2, 1'b1);
    queue_snapshot(5, 32'd2, 1'b1);
    queue_snapshot(5, 32'd2, 1'b0);
    queue_lane_dones(epoch, 0);
    has_entry[1] = 1'b0;
    want_entry[1] = '0;
    want_entry[1][247:240] = 8'd1;
    expect_record(epoch, 32'd0);
    check_records();
    expect_reg(DISCARDED, 32'd4);
    expect_reg(RECORDS, 32'd1);

    // disabling leaves an open record to finish
    epoch = make_epoch(32'd3, 64'd245_520);
    send_epoch(epoch);
    write_reg(CTRL, 32'd0);
    queue_epoch_work(epoch, 100, 1'b1);
    expect_record(epoch, 32'd0);
    check_records();
    expect_reg(RECORDS, 32'd2);
  endtask

  // Reset in the middle of a record, then an access in the first cycle
  task automatic test_reset();
    epoch_t epoch;
    write_reg(CTRL, 32'd1);
    data_ready_pct = 20;
    epoch = make_epoch(32'd77, 64'd5_000_000);
    send_epoch(epoch);
    queue_epoch_work(epoch, 100, 1'b1);
    while (!wr_data_valid) @(negedge clk);
    repeat (10) @(negedge clk);
    rst_n = 1'b0;
    for (int lane = 0; lane < NL; lane++) lane_queue[lane].delete();
    snap_valid = '0;
    lane_done_valid = '0;
    repeat (4) @(negedge clk);
    fork
      begin
        @(negedge clk);
        rst_n = 1'b1;
      end
      expect_reg(CTRL, 32'd0);
    join
    expect_reg(RECORDS, 32'd0);
    expect_reg(STATUS, 32'd0);
    expect_reg(DROPPED, 32'd0);
  endtask

  // Mitigation flags that arrive late, out of band order, for no open
  // record, twice, or for two open records of one epoch number
  task automatic test_mitigation();
    epoch_t first;
    epoch_t second;
    epoch_t third;
    epoch_t older;
    epoch_t newer;
    write_reg(CTRL, 32'd1);
    mit_by_test = 1'b1;

    // every lane passes the block long before the flags, L5 ahead of L1
    first = make_epoch(32'd40, 64'd3_000_000);
    send_epoch(first);
    queue_epoch_work(first, 60, 1'b1);
    while (!lanes_idle()) @(negedge clk);
    repeat (50) @(negedge clk);
    expect_reg(STATUS, 32'd1);
    `MEAS_CHECK_EQ("records before the flags", got_records, 0);
    send_mit(1'b0, 1'b1, 32'd40, first.mit);
    repeat (50) @(negedge clk);
    expect_reg(STATUS, 32'd1);
    send_mit(1'b0, 1'b0, 32'd99, 8'hff);
    send_mit(1'b1, 1'b0, 32'd41, 8'hff);
    repeat (20) @(negedge clk);
    expect_reg(STATUS, 32'd1);
    send_mit(1'b1, 1'b0, 32'd40, first.mit);
    expect_record(first, 32'd0);
    check_records();

    // both bands in the cycle after the epoch, and a second report of a band
    // that already has its flags is ignored
    second = make_epoch(32'd41, 64'd3_040_920);
    send_epoch(second);
    send_mit(1'b1, L5_EN != 0, 32'd41, second.mit);
    send_mit(1'b1, L5_EN != 0, 32'd41, ~second.mit);
    queue_epoch_work(second, 60, 1'b1);
    expect_record(second, 32'd0);
    check_records();

    // an open record dropped by a time break before its flags
    third = make_epoch(32'd42, 64'd3_081_840);
    send_epoch(third);
    queue_epoch_work(third, 30, 1'b1);
    while (!lanes_idle()) @(negedge clk);
    pulse_break();
    clear_entries();
    send_mit(1'b1, L5_EN != 0, 32'd42, third.mit);
    repeat (20) @(negedge clk);
    expect_reg(STATUS, 32'd0);
    expect_reg(DROPPED, 32'd1);

    // two open records of epoch 0: the newer one's flags come first
    older = make_epoch(32'd0, 64'd200_000);
    newer = make_epoch(32'd0, 64'd200_096);
    send_epoch(older);
    send_epoch(newer);
    queue_lane_dones(newer, 0);
    while (!lanes_idle()) @(negedge clk);
    send_mit(1'b1, L5_EN != 0, 32'd0, newer.mit);
    repeat (20) @(negedge clk);
    expect_reg(STATUS, 32'd9);
    send_mit(1'b1, L5_EN != 0, 32'd0, older.mit);
    expect_record(older, 32'd1);
    expect_record(newer, 32'd1);
    check_records();
    expect_reg(RECORDS, 32'd4);
    expect_reg(DROPPED, 32'd1);
  endtask

  // ---------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "records";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    cycles          = 0;
    errors          = 0;
    checks          = 0;
    record_irqs     = 0;
    drop_irqs       = 0;
    want_records    = 0;
    got_records     = 0;
    got_refused     = 0;
    got_errors      = 0;
    snaps_sent      = 0;
    req_ready_pct   = 50;
    data_ready_pct  = 70;
    refuse_next     = 0;
    error_next      = 0;
    server_hold     = 1'b0;
    server_busy     = 1'b0;
    lane_gap_max    = 30;
    rst_n           = 1'b0;
    reg_req_valid   = 1'b0;
    reg_req_write   = 1'b0;
    reg_req_addr    = '0;
    reg_req_wdata   = '0;
    time_break      = 1'b0;
    epoch_valid     = 1'b0;
    epoch_data      = '0;
    l1_mit_valid    = 1'b0;
    l1_mit_number   = '0;
    l1_mit_flags    = '0;
    l5_mit_valid    = 1'b0;
    l5_mit_number   = '0;
    l5_mit_flags    = '0;
    mit_by_test     = 1'b0;
    snap_valid      = '0;
    snap_data       = '0;
    lane_done_valid = '0;
    lane_done_block = '0;
    lstat_valid     = 1'b0;
    lstat_channel   = '0;
    lstat_data      = '0;
    wr_req_ready    = 1'b0;
    wr_req_accept   = 1'b0;
    wr_data_ready   = 1'b0;
    wr_done_valid   = 1'b0;
    wr_done_error   = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) latest_status[ch] = 32'd0;
    for (int lane = 0; lane < NL; lane++) lane_busy[lane] = 1'b0;
    clear_entries();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    fork
      lane_run(0);
      lane_run(1);
      lane_run(2);
      lane_run(3);
    join_none

    case (test_name)
      "records": test_records();
      "burst": test_burst();
      "full": test_full();
      "refused": test_refused();
      "time_break": test_break();
      "discard": test_discard();
      "reset": test_reset();
      "mitigation": test_mitigation();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("test %s: %0d checks, %0d snapshots, %0d records, %0d errors", test_name, checks,
             snaps_sent, got_records, errors);
    if (errors == 0 && checks > 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL");
    end
    $finish;
  end

endmodule

// L1/L5 build of the same testbench
module tb_meas_l1l5;
  tb_meas #(.L5_EN(1)) u_tb ();
endmodule
