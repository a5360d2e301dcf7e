// Unit testbench for cpg_loop
`timescale 1ns / 1ps
`include "cpg_defs.vh"

`include "loop_model.svh"
`include "loop_corr_model.svh"

module tb_loop #(
    parameter L5_EN = 0
);

  localparam int NUM_CH = L5_EN ? 36 : 24;
  localparam int NL = 4;
  localparam int DUMP_W = 752;
  localparam int CORR_W = 192;
  localparam logic [15:0] GLOBAL = 16'h0400;
  localparam logic [15:0] CHANNEL = 16'h6000;

  // Settings
  string test_name;
  longint max_cycles;
  int seed;
  real seconds;
  real cn0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.389 clk = ~clk;

  // DUT ports
  logic reg_req_valid = 1'b0;
  logic reg_req_write = 1'b0;
  logic [15:0] reg_req_addr = '0;
  logic [31:0] reg_req_wdata = '0;
  wire reg_rsp_valid;
  wire [31:0] reg_rsp_rdata;
  wire reg_rsp_error;
  wire [`CPG_IRQ_W-1:0] irq_event;
  logic time_break = 1'b0;
  wire [NL-1:0] dump_valid;
  wire [NL-1:0] dump_ready;
  wire [NL*DUMP_W-1:0] dump_data;
  wire [NL-1:0] ctab_req_valid;
  wire [NL-1:0] ctab_req_ready;
  wire [NL*6-1:0] ctab_req_channel;
  wire [NL-1:0] ctab_req_parity;

  // Each lane's driver owns its own variables, so concurrent drivers never share one
  logic lane_dump_valid[NL];
  logic [DUMP_W-1:0] lane_dump_data[NL];
  logic lane_ctab_valid[NL];
  logic [5:0] lane_ctab_channel[NL];
  logic lane_ctab_parity[NL];

  genvar gl;
  generate
    for (gl = 0; gl < NL; gl++) begin : g_lane
      assign dump_valid[gl] = lane_dump_valid[gl];
      assign dump_data[gl*DUMP_W+:DUMP_W] = lane_dump_data[gl];
      assign ctab_req_valid[gl] = lane_ctab_valid[gl];
      assign ctab_req_channel[gl*6+:6] = lane_ctab_channel[gl];
      assign ctab_req_parity[gl] = lane_ctab_parity[gl];
    end
  endgenerate
  wire [NL-1:0] ctab_rsp_valid;
  wire [NL*CORR_W-1:0] ctab_rsp_data;
  logic loop_cmd_valid = 1'b0;
  logic [5:0] loop_cmd_channel = '0;
  logic [7:0] loop_cmd_run = '0;
  logic [1:0] loop_cmd_kind = '0;
  logic [1:0] loop_cmd_mode = '0;
  logic [3:0] loop_cmd_aiding = '0;
  logic loop_aid_valid = 1'b0;
  logic [5:0] loop_aid_channel = '0;
  logic [3:0] loop_aid_word = '0;
  logic [31:0] loop_aid_block = '0;
  wire wr_req_valid;
  logic wr_req_ready = 1'b0;
  logic wr_req_accept = 1'b0;
  wire [7:0] wr_req_ring;
  wire [13:0] wr_req_beats;
  wire wr_data_valid;
  logic wr_data_ready = 1'b0;
  wire [127:0] wr_data;
  logic wr_done_valid = 1'b0;
  logic wr_done_error = 1'b0;
  wire lstat_valid;
  wire [5:0] lstat_channel;
  wire [31:0] lstat_data;
  wire rd_req_valid;
  logic rd_req_ready = 1'b0;
  wire [7:0] rd_req_ring;
  wire [4:0] rd_req_count;
  logic rd_data_valid = 1'b0;
  logic [127:0] rd_data = '0;
  logic rd_data_last = 1'b0;
  logic rd_done_valid = 1'b0;
  logic [4:0] rd_done_count = '0;
  logic rd_done_error = 1'b0;

  cpg_loop #(
      .L5_EN(L5_EN)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_req_valid   (reg_req_valid),
      .reg_req_write   (reg_req_write),
      .reg_req_addr    (reg_req_addr),
      .reg_req_wdata   (reg_req_wdata),
      .reg_rsp_valid   (reg_rsp_valid),
      .reg_rsp_rdata   (reg_rsp_rdata),
      .reg_rsp_error   (reg_rsp_error),
      .irq_event       (irq_event),
      .time_break      (time_break),
      .dump_valid      (dump_valid),
      .dump_ready      (dump_ready),
      .dump_data       (dump_data),
      .ctab_req_valid  (ctab_req_valid),
      .ctab_req_ready  (ctab_req_ready),
      .ctab_req_channel(ctab_req_channel),
      .ctab_req_parity (ctab_req_parity),
      .ctab_rsp_valid  (ctab_rsp_valid),
      .ctab_rsp_data   (ctab_rsp_data),
      .loop_cmd_valid  (loop_cmd_valid),
      .loop_cmd_channel(loop_cmd_channel),
      .loop_cmd_run    (loop_cmd_run),
      .loop_cmd_kind   (loop_cmd_kind),
      .loop_cmd_mode   (loop_cmd_mode),
      .loop_cmd_aiding (loop_cmd_aiding),
      .loop_aid_valid  (loop_aid_valid),
      .loop_aid_channel(loop_aid_channel),
      .loop_aid_word   (loop_aid_word),
      .loop_aid_block  (loop_aid_block),
      .lstat_valid     (lstat_valid),
      .lstat_channel   (lstat_channel),
      .lstat_data      (lstat_data),
      .rd_req_valid    (rd_req_valid),
      .rd_req_ready    (rd_req_ready),
      .rd_req_ring     (rd_req_ring),
      .rd_req_count    (rd_req_count),
      .rd_data_valid   (rd_data_valid),
      .rd_data         (rd_data),
      .rd_data_last    (rd_data_last),
      .rd_done_valid   (rd_done_valid),
      .rd_done_count   (rd_done_count),
      .rd_done_error   (rd_done_error),
      .wr_req_valid    (wr_req_valid),
      .wr_req_ready    (wr_req_ready),
      .wr_req_accept   (wr_req_accept),
      .wr_req_ring     (wr_req_ring),
      .wr_req_beats    (wr_req_beats),
      .wr_data_valid   (wr_data_valid),
      .wr_data_ready   (wr_data_ready),
      .wr_data         (wr_data),
      .wr_done_valid   (wr_done_valid),
      .wr_done_error   (wr_done_error)
  );

  // Scoreboard
  loop_model model;
  int errors = 0;
  longint cycles = 0;
  int lstat_seen = 0;
  int corr_checked = 0;
  int irq_underrun_seen = 0;
  int irq_mismatch_seen = 0;
  int irq_record_seen = 0;
  bit [3:0] closed_loop_word = 4'd0;
  int closed_loop_aid_at = -1;
  bit [3:0] closed_loop_aid_word = 4'd0;
  bit [191:0] expected_corr_queue[$];
  int check_lane = 0;

  // Per-channel results for the closed-loop threads
  bit [191:0] entry_of[64][$];
  bit [31:0] lstat_of[64][$];

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > max_cycles) begin
      $display("RESULT: FAIL");
      $fatal(1, "watchdog: %0d cycles, %0d status words", cycles, lstat_seen);
    end
  end

  // Accepted dumps go to the model in the order the loop took them
  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < NL; l++) begin
        if (dump_valid[l] && dump_ready[l]) begin
          void'(model.dump(dump_data[l*DUMP_W+:DUMP_W]));
          while (expected_corr_queue.size() < model.lstat_queue.size()) begin
            expected_corr_queue.push_back(
                model.corr[model.lstat_channel_queue[expected_corr_queue.size()]]);
          end
        end
      end
    end
  end

  // Status words against the model, then the correction read through a lookup port
  int pending_checks[$];
  bit [191:0] pending_expect[$];

  always @(posedge clk) begin
    if (rst_n && lstat_valid) begin
      lstat_seen++;
      if (model.lstat_queue.size() == 0) begin
        fail($sformatf("unexpected status word, channel %0d data %h", lstat_channel, lstat_data));
      end else begin
        int c;
        bit [31:0] expect_word;
        c = model.lstat_channel_queue.pop_front();
        expect_word = model.lstat_queue.pop_front();
        if (c != int'(lstat_channel) || expect_word != lstat_data) begin
          fail($sformatf(
               "status word: channel %0d data %h, model channel %0d data %h",
               lstat_channel,
               lstat_data,
               c,
               expect_word
               ));
        end
        lstat_of[c].push_back(lstat_data);
        pending_checks.push_back(c);
        pending_expect.push_back(expected_corr_queue.pop_front());
      end
    end
  end

  // One lookup per status word, on the lanes in turn. A reset in between makes the
  // check void, since the table was cleared.
  int epoch = 0;

  initial begin
    forever begin
      int c;
      int started;
      bit [191:0] expect_entry;
      bit [191:0] got;
      while (pending_checks.size() == 0) @(negedge clk);
      started = epoch;
      c = pending_checks.pop_front();
      expect_entry = pending_expect.pop_front();
      ctab_lookup(check_lane, c, got, expect_entry[`CPG_CORR_BLOCK_LSB]);
      check_lane = (check_lane + 1) % NL;
      if (epoch == started) begin
        corr_checked++;
        if (got !== expect_entry) begin
          fail($sformatf("correction of channel %0d: %h, model %h", c, got, expect_entry));
        end
        entry_of[c].push_back(got);
      end
    end
  end

  // Interrupt events
  always @(posedge clk) begin
    if (rst_n) begin
      if (irq_event[5]) irq_underrun_seen++;
      if (irq_event[6]) irq_mismatch_seen++;
      if (irq_event[19]) irq_record_seen++;
      if ((irq_event & ~`CPG_IRQ_W'(20'h80060)) != 0) fail($sformatf("interrupt bits %h", irq_event));
    end
  end

  // Register access
  task automatic reg_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    int wait_cycles;
    @(negedge clk);
    reg_req_valid = 1'b1;
    reg_req_write = write;
    reg_req_addr  = addr;
    reg_req_wdata = wdata;
    @(negedge clk);
    reg_req_valid = 1'b0;
    wait_cycles   = 1;
    while (!reg_rsp_valid) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 64) begin
        fail($sformatf("no register response for %h", addr));
        break;
      end
    end
    rdata = reg_rsp_rdata;
    error = reg_rsp_error;
  endtask

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    bit error;
    reg_access(1'b1, addr, wdata, rdata, error);
    if (error) fail($sformatf("write to %h answered SLVERR", addr));
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] rdata);
    bit error;
    reg_access(1'b0, addr, 32'd0, rdata, error);
    if (error) fail($sformatf("read of %h answered SLVERR", addr));
  endtask

  task automatic reg_expect(input logic [15:0] addr, input logic [31:0] value,
                            input logic [31:0] mask = 32'hffffffff);
    logic [31:0] rdata;
    reg_read(addr, rdata);
    if ((rdata & mask) !== (value & mask)) begin
      fail($sformatf("register %h reads %h, expected %h", addr, rdata, value));
    end
  endtask

  task automatic reg_expect_error(input bit write, input logic [15:0] addr);
    logic [31:0] rdata;
    bit error;
    reg_access(write, addr, 32'h12345678, rdata, error);
    if (!error) fail($sformatf("%s of %h was not refused", write ? "write" : "read", addr));
  endtask

  // Commands, applied to the model in the same cycle
  task automatic command(input int c, input bit [7:0] rn, input int kind, input int mode,
                         input bit [3:0] aiding = 4'd0);
    @(negedge clk);
    loop_cmd_valid   = 1'b1;
    loop_cmd_channel = c[5:0];
    loop_cmd_run     = rn;
    loop_cmd_kind    = kind[1:0];
    loop_cmd_mode    = mode[1:0];
    loop_cmd_aiding  = aiding;
    @(posedge clk);
    model.command(c, rn, kind, mode, aiding);
    @(negedge clk);
    loop_cmd_valid  = 1'b0;
    loop_cmd_aiding = 4'd0;
  endtask

  // An accepted AIDING command from channel control
  task automatic aid_command(input int c, input bit [3:0] word, input bit [31:0] block);
    @(negedge clk);
    loop_aid_valid   = 1'b1;
    loop_aid_channel = c[5:0];
    loop_aid_word    = word;
    loop_aid_block   = block;
    @(posedge clk);
    model.aid(c, word, block);
    @(negedge clk);
    loop_aid_valid = 1'b0;
  endtask

  // Handshakes seen at the clock edge. Drivers poll these counts on the falling edge
  // rather than sample the ports after a rising edge, which simulators order
  // differently against the design's own updates.
  int dump_taken[NL];
  int ctab_taken[NL];
  int ctab_answered[NL];
  bit [191:0] ctab_answer[NL];

  always @(posedge clk) begin
    for (int l = 0; l < NL; l++) begin
      if (dump_valid[l] && dump_ready[l]) dump_taken[l] <= dump_taken[l] + 1;
      if (ctab_req_valid[l] && ctab_req_ready[l]) ctab_taken[l] <= ctab_taken[l] + 1;
      if (ctab_rsp_valid[l]) begin
        ctab_answered[l] <= ctab_answered[l] + 1;
        ctab_answer[l]   <= ctab_rsp_data[l*CORR_W+:CORR_W];
      end
    end
  end

  // Correction lookups, one outstanding per lane
  bit lane_busy[NL];

  task automatic ctab_lookup(input int lane, input int c, output bit [191:0] entry,
                             input bit parity = 1'b0);
    int wait_cycles;
    int taken;
    int answered;
    int started;
    while (lane_busy[lane]) @(negedge clk);
    lane_busy[lane] = 1;
    @(negedge clk);
    started = epoch;
    taken = ctab_taken[lane];
    answered = ctab_answered[lane];
    lane_ctab_valid[lane] = 1'b1;
    lane_ctab_channel[lane] = c[5:0];
    lane_ctab_parity[lane] = parity;
    while (ctab_taken[lane] == taken && epoch == started) @(negedge clk);
    if (epoch != started) begin
      entry = '0;
      return;
    end
    @(negedge clk);
    lane_ctab_valid[lane] = 1'b0;
    wait_cycles = 0;
    while (ctab_answered[lane] == answered) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 16) begin
        fail($sformatf("no lookup response on lane %0d", lane));
        break;
      end
    end
    entry = ctab_answer[lane];
    lane_busy[lane] = 0;
  endtask

  // Dumps, one driver per lane
  bit dump_busy[NL];

  task automatic send_dump(input int lane, input bit [751:0] d);
    int taken;
    while (dump_busy[lane]) @(negedge clk);
    dump_busy[lane] = 1;
    @(negedge clk);
    taken = dump_taken[lane];
    lane_dump_valid[lane] = 1'b1;
    lane_dump_data[lane] = d;
    while (dump_taken[lane] == taken) @(negedge clk);
    @(negedge clk);
    lane_dump_valid[lane] = 1'b0;
    dump_busy[lane] = 0;
  endtask

  function automatic int lane_of(int c);
    if (c < 12) return 0;
    if (c < 24) return 1;
    if (c < 30) return 2;
    return 3;
  endfunction

  // Assistance rings
  bit [127:0] ring_word[64][$];
  int ring_head[64];
  int ring_limit[64];
  bit ring_error[64];
  int fetch_done[64];
  int fetch_errors_seen = 0;

  initial begin
    forever begin
      int c;
      int want;
      int give;
      @(posedge clk);
      if (rst_n && rd_req_valid && !rd_req_ready && ($urandom % 3 == 0)) begin
        @(negedge clk);
        rd_req_ready = 1'b1;
        @(posedge clk);
        c = int'(rd_req_ring) - 64;
        want = int'(rd_req_count);
        if (want < 1 || want > 2) fail($sformatf("assistance request of %0d entries", want));
        @(negedge clk);
        rd_req_ready = 1'b0;
        repeat ($urandom % 20) @(negedge clk);
        give = ring_limit[c] - ring_head[c];
        if (give > ring_word[c].size() - ring_head[c]) give = ring_word[c].size() - ring_head[c];
        if (give > want) give = want;
        if (give < 0) give = 0;
        for (int b = 0; b < give; b++) begin
          rd_data_valid = 1'b1;
          rd_data = ring_word[c][ring_head[c]+b];
          rd_data_last = (b == give - 1);
          @(negedge clk);
          rd_data_valid = 1'b0;
          rd_data_last  = 1'b0;
          repeat ($urandom % 3) @(negedge clk);
        end
        rd_done_valid = 1'b1;
        rd_done_error = ring_error[c];
        rd_done_count = ring_error[c] ? 5'd0 : give[4:0];
        if (!ring_error[c]) ring_head[c] += give;
        else fetch_errors_seen++;
        if (give > 0 && !ring_error[c]) fetch_done[c]++;
        @(negedge clk);
        rd_done_valid = 1'b0;
        rd_done_error = 1'b0;
      end
    end
  end

  // Channel set-up, applied to the loop and to the model
  task automatic set_coefficients(input int c, input longint k[7], input int s[7],
                                  input int offset);
    logic [15:0] base;
    base = CHANNEL + 16'(64 * c);
    reg_write(base + 16'h08, 32'(offset));
    for (int i = 0; i < 7; i++) reg_write(base + 16'(16 + 4 * i), k[i][31:0]);
    reg_write(base + 16'h2c, {10'd0, 6'(s[2]), 2'd0, 6'(s[1]), 2'd0, 6'(s[0])});
    reg_write(base + 16'h30, {2'd0, 6'(s[6]), 2'd0, 6'(s[5]), 2'd0, 6'(s[4]), 2'd0, 6'(s[3])});
    for (int i = 0; i < 7; i++) begin
      model.coef[c][i]  = longint'($signed(k[i][31:0]));
      model.shift[c][i] = s[i];
    end
    model.cn0_offset[c] = offset;
  endtask

  task automatic set_control(input int c, input int m, input int ps, input bit assist,
                             input bit [31:0] start_period);
    logic [15:0] base;
    bit was;
    base = CHANNEL + 16'(64 * c);
    was  = model.assist_en[c];
    reg_write(base + 16'h04, start_period);
    model.assist_start[c] = start_period;
    reg_write(base + 16'h00, {15'd0, assist, 3'd0, 5'(ps), 3'd0, 5'(m)});
    model.int_len[c]   = m;
    model.sym_len[c]   = ps;
    model.assist_en[c] = assist;
    if (assist && !was) model.assist_restart(c);
  endtask

  // The example 3 Hz PLL at 20 ms with a 1 Hz FLL and a 0.1 Hz DLL
  task automatic example_coefficients(output longint k[7], output int s[7]);
    k = '{
        64'd1802689006,
        64'd1804420078,
        64'd1147505205,
        64'd1174512601,
        64'd1285128835,
        64'd1408750617,
        64'd0
    };
    s = '{12, 17, 31, 13, 29, 33, 0};
  endtask

  // The stream of channel c from its truth bits, shifted by a number of symbols
  task automatic load_ring(input int c, input bit [127:0] truth[int], input int words,
                           input int shift);
    ring_word[c].delete();
    for (int w = 0; w < words; w++) begin
      bit [127:0] word;
      for (int i = 0; i < 128; i++) begin
        int q;
        q = 128 * w + i + shift;
        word[i] = truth.exists(q >> 7) ? truth[q>>7][q%128] : 1'b0;
      end
      ring_word[c].push_back(word);
      model.words[c][w] = word;
    end
    ring_head[c]  = 0;
    ring_limit[c] = words;
  endtask

  // Random dump with signal-like structure
  function automatic bit [751:0] random_dump(int c, bit [7:0] rn, int p, int k, bit [17:0] flags);
    bit [751:0] d;
    longint amp;
    longint v;
    int scale_bits;
    bit [31:0] noise;
    real phase;
    scale_bits = 18 + $urandom % 14;
    amp = longint'(1) << scale_bits;
    phase = real'($urandom % 1000) / 1000.0 * 6.283185307;
    d = '0;
    for (int t = 0; t < 6; t++) begin
      real gain;
      gain = (t == 2) ? 1.0 : (t == 5) ? 0.0 : 0.3 + real'($urandom % 100) / 200.0;
      noise = $urandom % 65536;
      v = longint'(gain * real'(amp) * $cos(phase)) + longint'(noise) - 32768;
      d[72*t+:36] = v[35:0];
      noise = $urandom % 65536;
      v = longint'(gain * real'(amp) * $sin(phase)) + longint'(noise) - 32768;
      d[72*t+36+:36] = v[35:0];
    end
    if ($urandom % 16 == 0) d[431:0] = '0;
    if ($urandom % 32 == 0) begin
      d[144+:36] = 36'h800000000;
      d[180+:36] = 36'h800000000;
    end
    d[437:432] = c[5:0];
    d[445:438] = rn;
    d[477:446] = 32'(p);
    d[541:478] = 64'(p) * 64'd20460;
    d[573:542] = 32'(k);
    d[591:574] = flags;
    d[580] = 1'($urandom % 2);
    d[751:592] = {$urandom, $urandom, $urandom, $urandom, $urandom};
    return d;
  endfunction

  // Waits until the loop has finished with channel c
  task automatic wait_idle(input int c);
    repeat (80) @(posedge clk);
  endtask

  // Compares the counters and sticky bits with the model
  task automatic check_counters();
    logic [31:0] value;
    logic [ 7:0] offsets[9] = '{8'h20, 8'h24, 8'h28, 8'h2c, 8'h30, 8'h34, 8'h38, 8'h3c, 8'h40};
    repeat (200) @(posedge clk);
    for (int i = 0; i < 8; i++) begin
      reg_read(GLOBAL + 16'(offsets[i]), value);
      if (value != 32'(model.counters[i])) begin
        fail($sformatf("counter at %h reads %0d, model %0d", offsets[i], value, model.counters[i]));
      end
    end
    reg_read(GLOBAL + 16'h40, value);
    if (value != 32'(fetch_errors_seen)) begin
      fail($sformatf("FETCH_ERRORS %0d, bus model %0d", value, fetch_errors_seen));
    end
    if (irq_underrun_seen != model.irq_underrun) begin
      fail($sformatf("%0d underrun interrupts, model %0d", irq_underrun_seen, model.irq_underrun));
    end
    if (irq_mismatch_seen != model.irq_mismatch) begin
      fail($sformatf("%0d mismatch interrupts, model %0d", irq_mismatch_seen, model.irq_mismatch));
    end
    check_records();
    for (int c = 0; c < NUM_CH; c++) begin
      reg_read(CHANNEL + 16'(64 * c) + 16'h34, value);
      if (value[0] != model.active[c] || value[15:8] != model.run[c] ||
          value[16] != model.bit_sync[c] || value[21:17] != 5'(model.bit_edge[c]) ||
          value[24] != model.underrun_sticky[c] || value[25] != model.mismatch_sticky[c]) begin
        fail($sformatf("STATUS of channel %0d reads %h", c, value));
      end
      reg_read(CHANNEL + 16'(64 * c) + 16'h3c, value);
      if (value != {23'd0, model.aiding_status(c)}) begin
        fail($sformatf("AIDING of channel %0d reads %h, model %h", c, value, model.aiding_status(c)
             ));
      end
      reg_read(CHANNEL + 16'(64 * c) + 16'h38, value);
      if (value != (model.lstat_seen[c] ? model.last_lstat[c] : 32'd0)) begin
        fail($sformatf("LSTAT of channel %0d reads %h, model %h", c, value, model.last_lstat[c]));
      end
    end
  endtask

  // Discriminator records. Each record the integration stage forms is checked
  // against the model as it leaves the stage. A mirror of the record FIFO's
  // level and of the loss counts then gives the record, LOST included, that
  // must reach the bus.
  int wr_stall = 0;
  int wr_refuse_percent = 0;
  int wr_error_percent = 0;
  int rec_level = 0;
  int rec_loss[64];
  int records_seen = 0;
  int records_dropped = 0;
  int records_refused = 0;
  int records_failed = 0;
  int records_written = 0;
  int records_lost_expect = 0;
  bit [1023:0] rec_fifo_expect[$];
  bit [1023:0] rec_inflight;
  bit [1023:0] rec_written[64][$];
  int wr_beats_seen = 0;
  bit [1023:0] wr_image;

  function automatic int saturate(int v);
    return v > 65535 ? 65535 : v;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      int level_before;
      level_before = rec_level;
      if (u_dut.rec_valid) begin
        bit [1023:0] r;
        int c;
        records_seen++;
        if (model.rec_queue.size() == 0) begin
          fail($sformatf("unexpected record %h", u_dut.rec_data[831:0]));
        end else begin
          r = model.rec_queue.pop_front();
          if (r !== u_dut.rec_data) begin
            for (int w = 0; w < 32; w++) begin
              if (r[32*w+:32] !== u_dut.rec_data[32*w+:32]) begin
                fail($sformatf(
                     "record of channel %0d word %0d: %h, model %h",
                     r[5:0],
                     w,
                     u_dut.rec_data[32*w+:32],
                     r[32*w+:32]
                     ));
              end
            end
          end
          c = int'(r[5:0]);
          if (level_before != 8) begin
            r[63:48] = 16'(rec_loss[c]);
            rec_loss[c] = 0;
            rec_fifo_expect.push_back(r);
            rec_level++;
          end else begin
            rec_loss[c] = saturate(rec_loss[c] + 1);
            records_dropped++;
            records_lost_expect++;
          end
        end
      end
      if (wr_req_valid && wr_req_ready) begin
        bit [1023:0] head;
        if (rec_fifo_expect.size() == 0) begin
          fail("record request with no record in the FIFO");
        end else begin
          head = rec_fifo_expect.pop_front();
          if (wr_req_accept) begin
            rec_inflight  = head;
            wr_beats_seen = 0;
          end else begin
            rec_loss[head[5:0]] = saturate(rec_loss[head[5:0]] + 1 + int'(head[63:48]));
            records_refused++;
            records_lost_expect++;
            rec_level--;
          end
        end
        if (wr_req_ring != 8'd132 || wr_req_beats != 14'd8) begin
          fail($sformatf("record request for ring %0d, %0d beats", wr_req_ring, wr_req_beats));
        end
      end
      if (wr_data_valid && wr_data_ready) begin
        wr_image[128*wr_beats_seen+:128] = wr_data;
        wr_beats_seen++;
        if (wr_beats_seen == 8 && wr_image !== rec_inflight) begin
          fail($sformatf("record on the bus: %h, expected %h", wr_image[831:0], rec_inflight[831:0]
               ));
        end
        if (wr_beats_seen > 8) fail("more than eight beats in a record");
      end
      if (wr_done_valid) begin
        rec_level--;
        if (wr_done_error) begin
          rec_loss[rec_inflight[5:0]] =
              saturate(rec_loss[rec_inflight[5:0]] + 1 + int'(rec_inflight[63:48]));
          records_failed++;
          records_lost_expect++;
        end else begin
          records_written++;
          rec_written[rec_inflight[5:0]].push_back(rec_inflight);
        end
      end
    end
  end

  // Bus side of the record writes
  initial begin
    forever begin
      bit accept;
      int started;
      @(posedge clk);
      if (rst_n && wr_req_valid && !wr_req_ready && wr_stall == 0 && ($urandom % 3 == 0)) begin
        accept = ($urandom % 100) >= wr_refuse_percent;
        @(negedge clk);
        wr_req_ready  = 1'b1;
        wr_req_accept = accept;
        @(negedge clk);
        wr_req_ready = 1'b0;
        wr_req_accept = 1'b0;
        started = epoch;
        if (accept) begin
          while (wr_beats_seen < 8 && epoch == started) begin
            wr_data_ready = ($urandom % 4 != 0);
            @(negedge clk);
          end
          wr_data_ready = 1'b0;
          if (epoch != started) continue;
          repeat ($urandom % 30) @(negedge clk);
          wr_done_valid = 1'b1;
          wr_done_error = ($urandom % 100) < wr_error_percent;
          @(negedge clk);
          wr_done_valid = 1'b0;
          wr_done_error = 1'b0;
        end
      end
    end
  end

  // Every record formed has left, and the counters agree
  task automatic check_records();
    logic [31:0] value;
    int waited;
    waited = 0;
    while ((rec_level != 0 || model.rec_queue.size() != 0) && waited < 200000) begin
      @(negedge clk);
      waited++;
    end
    if (rec_level != 0) fail($sformatf("%0d records never left the FIFO", rec_level));
    if (model.rec_queue.size() != 0) begin
      fail($sformatf("%0d records never formed", model.rec_queue.size()));
    end
    reg_read(GLOBAL + 16'h44, value);
    if (value != 32'(records_written)) begin
      fail($sformatf("RECORDS reads %0d, %0d written", value, records_written));
    end
    reg_read(GLOBAL + 16'h48, value);
    if (value != 32'(records_lost_expect)) begin
      fail($sformatf("RECORDS_LOST reads %0d, expected %0d", value, records_lost_expect));
    end
    if (irq_record_seen != records_written) begin
      fail($sformatf("%0d record interrupts, %0d records written", irq_record_seen, records_written
           ));
    end
  endtask

  `include "tb_loop_tests.svh"

  // Main
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3_000_000;
    if (!$value$plusargs("seconds=%f", seconds)) seconds = 4.0;
    if (!$value$plusargs("cn0=%f", cn0)) cn0 = 18.0;
    model = new(NUM_CH);
    for (int l = 0; l < NL; l++) begin
      dump_taken[l] = 0;
      ctab_taken[l] = 0;
      ctab_answered[l] = 0;
      lane_dump_valid[l] = 1'b0;
      lane_dump_data[l] = '0;
      lane_ctab_valid[l] = 1'b0;
      lane_ctab_channel[l] = '0;
      lane_ctab_parity[l] = 1'b0;
    end
    for (int c = 0; c < 64; c++) begin
      ring_head[c]  = 0;
      ring_limit[c] = 0;
      ring_error[c] = 0;
      fetch_done[c] = 0;
      rec_loss[c]   = 0;
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    case (test_name)
      "regs": test_regs();
      "random": test_random();
      "stale": test_stale();
      "bitsync": test_bitsync();
      "underrun": test_underrun();
      "jitter": test_jitter();
      "switch": test_switch();
      "mismatch": test_mismatch();
      "reset": test_reset();
      "gating": test_gating();
      "aiding_block": test_aiding_block();
      "aiding_pending": test_aiding_pending();
      "aided_mismatch": test_aided_mismatch();
      "aided_lost": test_aided_lost();
      "records": test_records();
      "ctab_start": test_ctab_start();
      "ctab_late": test_ctab_late();
      "record_loss": test_record_loss();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (100) @(posedge clk);
    if (model.lstat_queue.size() != 0) begin
      fail($sformatf("%0d status words never came", model.lstat_queue.size()));
    end
    $display("%0d status words and %0d corrections checked, %0d cycles", lstat_seen, corr_checked,
             cycles);
    $display("%0d records checked as formed, %0d written, %0d lost", records_seen, records_written,
             records_lost_expect);
    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule

// The L1/L5 build of the same testbench
module tb_loop_l1l5;
  tb_loop #(.L5_EN(1)) u_tb ();
endmodule
