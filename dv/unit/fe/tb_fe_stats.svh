// Statistics model and tests of tb_fe

  localparam [15:0] STATS_BASE = 16'h0a00;
  localparam [7:0] R_STATS_CTRL = 8'h20;
  localparam [7:0] R_STATS_HELD = 8'h24;
  localparam [7:0] R_STATS_LOST_L1 = 8'h28;
  localparam [7:0] R_STATS_LOST_L5 = 8'h2c;
  localparam int STATS_IRQ_BIT = 18;
  localparam int NBANDS = (L5_EN != 0) ? 2 : 1;

  // The design checks the hold bit two edges after the edge that takes a
  // window's last count, and pulses the interrupt on the next one.
  localparam longint READY_EDGES = 2;
  localparam int COPY_LIMIT = 8;

  // accumulator fields, in bank order from STATS_PRESENT
  localparam int F_PRESENT = 0;
  localparam int F_MISSING = 1;
  localparam int F_SUM_I = 2;
  localparam int F_SUM_Q = 3;
  localparam int F_SUM_II = 4;
  localparam int F_SUM_QQ = 5;
  localparam int F_SUM_IQ = 6;
  localparam int NFIELDS = 7;

  // -------------------------------------------------------------------------
  // Entries that crossed, so that a count the core fills for a gap is missing
  // -------------------------------------------------------------------------
  bit crossed[longint];

  function automatic longint entry_key(input int epoch, input longint count_value);
    return (longint'(epoch) << 40) + count_value;
  endfunction

  always @(posedge fe_clk) begin
    if (fe_rst_n && u_dut.fifo_s_valid && u_dut.fifo_s_ready)
      crossed[entry_key(fe_epoch, u_dut.fifo_s_data[63:0])] = 1'b1;
  end

  // -------------------------------------------------------------------------
  // Model: a plain accumulation per count, with the banks, hold bits and lost
  // counters of the specification
  // -------------------------------------------------------------------------
  longint model_edge = 0;
  int core_epoch = 0;
  bit m_known = 1'b0;
  bit m_en = 1'b0;
  int m_k = 12;
  bit m_active = 1'b0;
  longint m_seq = 0;
  longint m_start = 0;
  longint m_acc[2][NFIELDS];
  longint m_hist[2][2][16];
  longint m_window_gaps = 0;

  bit p_valid = 1'b0;
  longint p_edge = 0;
  longint p_seq = 0;
  longint p_start = 0;
  longint p_acc[2][NFIELDS];
  longint p_hist[2][2][16];

  longint b_seq[2];
  longint b_start[2];
  longint b_acc[2][NFIELDS];
  longint b_hist[2][2][16];
  bit m_held[2];
  longint m_lost[2];

  // last count taken at or before the latest control write
  longint last_taken = -1;
  longint write_count = -1;

  // edges of a watched count and of the latest register request
  longint watch_count = -1;
  longint watch_edge = -1;
  longint request_edge = -1;

  int windows_completed = 0;
  int windows_with_gaps = 0;
  int copies = 0;
  int irq_pulses = 0;
  longint irq_due = -1;

  function automatic void model_reset_banks();
    for (int b = 0; b < 2; b++) begin
      b_seq[b] = 0;
      b_start[b] = 0;
      m_held[b] = 1'b0;
      m_lost[b] = 0;
      for (int f = 0; f < NFIELDS; f++) b_acc[b][f] = 0;
      for (int h = 0; h < 2; h++) for (int j = 0; j < 16; j++) b_hist[b][h][j] = 0;
    end
  endfunction

  function automatic void model_open(input longint c);
    m_active = 1'b1;
    m_start = c;
    m_window_gaps = 0;
    for (int b = 0; b < 2; b++) begin
      for (int f = 0; f < NFIELDS; f++) m_acc[b][f] = 0;
      for (int h = 0; h < 2; h++) for (int j = 0; j < 16; j++) m_hist[b][h][j] = 0;
    end
  endfunction

  function automatic void model_add(input int b, input bit present, input logic [3:0] code_i,
                                    input logic [3:0] code_q);
    longint li;
    longint lq;
    if (!present) begin
      m_acc[b][F_MISSING]++;
      return;
    end
    li = 2 * longint'($signed(code_i)) + 1;
    lq = 2 * longint'($signed(code_q)) + 1;
    m_acc[b][F_PRESENT]++;
    m_acc[b][F_SUM_I] += li;
    m_acc[b][F_SUM_Q] += lq;
    m_acc[b][F_SUM_II] += li * li;
    m_acc[b][F_SUM_QQ] += lq * lq;
    m_acc[b][F_SUM_IQ] += li * lq;
    m_hist[b][0][$signed(code_i)+8]++;
    m_hist[b][1][$signed(code_q)+8]++;
  endfunction

  function automatic void model_count(input longint c, input bit restart);
    longint edge_index;
    bit entry_crossed;
    sample_t s;
    longint size;
    size = longint'(1) << m_k;
    if (restart || !m_known) core_epoch = fe_epoch;
    m_known = 1'b1;
    if (!m_en) begin
      m_active = 1'b0;
      return;
    end
    if (!m_active || restart) begin
      m_active = 1'b0;
      if (c % size == 0) model_open(c);
    end
    if (!m_active) return;
    edge_index = epoch_edge0[core_epoch] + c;
    entry_crossed = crossed.exists(entry_key(core_epoch, c));
    if (entry_crossed) crossed.delete(entry_key(core_epoch, c));
    else m_window_gaps++;
    s = hist.exists(edge_index) ? hist[edge_index] : '0;
    model_add(0, entry_crossed && s.l1_valid, s.l1_i, s.l1_q);
    model_add(1, (L5_EN != 0) && entry_crossed && s.l5_valid, s.l5_i, s.l5_q);
    if (c % size == size - 1) begin
      if (p_valid) begin
        errors++;
        $error("two windows waiting for their banks");
      end
      p_valid = 1'b1;
      p_edge = model_edge + READY_EDGES;
      p_seq = m_seq;
      p_start = m_start;
      p_acc = m_acc;
      p_hist = m_hist;
      m_seq++;
      m_active = 1'b0;
      windows_completed++;
      if (m_window_gaps != 0) windows_with_gaps++;
    end
  endfunction

  always @(posedge clk) begin
    logic [1:0] release_bits;
    bit ctrl_write;
    bit any_copy;
    int new_k;
    model_edge++;

    // interrupt against the copies
    if (rst_n && irq_event[STATS_IRQ_BIT]) begin
      irq_pulses++;
      if (irq_due != model_edge) fail($sformatf("FE_STATS pulse at edge %0d, expected %0d", model_edge, irq_due));
    end else if (rst_n && irq_due == model_edge) begin
      fail("FE_STATS pulse missing after a copy");
    end

    if (!rst_n) begin
      m_known = 1'b0;
      m_en = 1'b0;
      m_k = 12;
      m_active = 1'b0;
      m_seq = 0;
      p_valid = 1'b0;
      irq_due = -1;
      model_reset_banks();
    end else begin
      release_bits = 2'b00;
      if (reg_req_valid && reg_req_write && reg_req_addr == BASE + {8'd0, R_STATS_HELD})
        release_bits = reg_req_wdata[1:0] & ((L5_EN != 0) ? 2'b11 : 2'b01);
      new_k = int'(reg_req_wdata[12:8]);
      ctrl_write = reg_req_valid && reg_req_write && reg_req_addr == BASE + {8'd0, R_STATS_CTRL} &&
          new_k >= 12 && new_k <= 24;

      // a window whose sums are ready meets the hold bits and this edge's release
      any_copy = 1'b0;
      if (p_valid && p_edge == model_edge) begin
        p_valid = 1'b0;
        for (int b = 0; b < NBANDS; b++) begin
          if (!m_held[b] || release_bits[b]) begin
            b_seq[b] = p_seq;
            b_start[b] = p_start;
            b_acc[b] = p_acc[b];
            b_hist[b] = p_hist[b];
            m_held[b] = 1'b1;
            release_bits[b] = 1'b0;
            any_copy = 1'b1;
          end else begin
            m_lost[b]++;
          end
        end
      end
      if (any_copy) begin
        copies++;
        irq_due = model_edge + 1;
      end
      for (int b = 0; b < 2; b++) if (release_bits[b]) m_held[b] = 1'b0;

      if (ctrl_write) write_count = count_valid ? longint'(count) : last_taken;
      if (count_valid) last_taken = count;
      if (count_valid && longint'(count) == watch_count) watch_edge = model_edge;
      if (reg_req_valid) request_edge = model_edge;

      // the count of this edge, which a control write drops
      if (count_valid) begin
        if (ctrl_write) begin
          if (fe_restart || !m_known) core_epoch = fe_epoch;
          m_known = 1'b1;
        end else begin
          model_count(count, fe_restart);
        end
      end
      if (ctrl_write) begin
        m_en = reg_req_wdata[0];
        m_k = new_k;
        m_active = 1'b0;
        m_seq = 0;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Register helpers
  // -------------------------------------------------------------------------
  task automatic stats_ctrl(input bit enable, input int k, input bit refused = 1'b0);
    bit error;
    logic [31:0] rdata;
    @(posedge clk);
    reg_access(1'b1, R_STATS_CTRL, {19'd0, 5'(k), 7'd0, enable}, rdata, error);
    if (error != refused) fail($sformatf("FE_STATS_CTRL write of k = %0d answered error %0d", k, error));
  endtask

  task automatic stats_release(input logic [1:0] bands);
    reg_write(R_STATS_HELD, {30'd0, bands});
  endtask

  task automatic bank_read(input int band, input [7:0] offset, output [31:0] rdata,
                           output bit error);
    @(posedge clk);
    reg_access_at(1'b0, STATS_BASE + 16'(band * 256) + {8'd0, offset}, 32'd0, rdata, error);
    if (last_wait_cycles > 4) fail($sformatf("bank read answered after %0d cycles", last_wait_cycles));
  endtask

  task automatic expect_bank_word(input int band, input [7:0] offset, input longint expected,
                                  input string name);
    logic [31:0] rdata;
    bit error;
    bank_read(band, offset, rdata, error);
    if (error) fail($sformatf("band %0d %s answered with an error", band, name));
    else if (rdata !== 32'(expected))
      fail($sformatf("band %0d %s = 0x%08h, expected 0x%08h", band, name, rdata, 32'(expected)));
  endtask

  task automatic check_bank(input int band);
    longint iq;
    expect_bank_word(band, 8'h00, b_seq[band], "STATS_SEQ");
    expect_bank_word(band, 8'h04, b_start[band], "STATS_START_LO");
    expect_bank_word(band, 8'h08, b_start[band] >>> 32, "STATS_START_HI");
    expect_bank_word(band, 8'h0c, b_acc[band][F_PRESENT], "STATS_PRESENT");
    expect_bank_word(band, 8'h10, b_acc[band][F_MISSING], "STATS_MISSING");
    expect_bank_word(band, 8'h14, b_acc[band][F_SUM_I], "STATS_SUM_I");
    expect_bank_word(band, 8'h18, b_acc[band][F_SUM_Q], "STATS_SUM_Q");
    expect_bank_word(band, 8'h1c, b_acc[band][F_SUM_II], "STATS_SUM_II");
    expect_bank_word(band, 8'h20, b_acc[band][F_SUM_QQ], "STATS_SUM_QQ");
    iq = b_acc[band][F_SUM_IQ];
    expect_bank_word(band, 8'h24, iq, "STATS_SUM_IQ_LO");
    expect_bank_word(band, 8'h28, iq >>> 32, "STATS_SUM_IQ_HI");
    for (int j = 0; j < 16; j++) begin
      expect_bank_word(band, 8'(8'h40 + 4 * j), b_hist[band][0][j], $sformatf("STATS_HIST_I %0d", j));
      expect_bank_word(band, 8'(8'h80 + 4 * j), b_hist[band][1][j], $sformatf("STATS_HIST_Q %0d", j));
    end
  endtask

  task automatic check_stats_regs();
    logic [31:0] held;
    logic [31:0] lost_l1;
    logic [31:0] lost_l5;
    reg_read(R_STATS_HELD, held);
    reg_read(R_STATS_LOST_L1, lost_l1);
    reg_read(R_STATS_LOST_L5, lost_l5);
    if (held !== {30'd0, m_held[1], m_held[0]})
      fail($sformatf("FE_STATS_HELD %h, expected %0d%0d", held, m_held[1], m_held[0]));
    if (lost_l1 !== 32'(m_lost[0])) fail($sformatf("FE_STATS_LOST_L1 %0d, expected %0d", lost_l1, m_lost[0]));
    if (lost_l5 !== 32'(m_lost[1])) fail($sformatf("FE_STATS_LOST_L5 %0d, expected %0d", lost_l5, m_lost[1]));
  endtask

  task automatic check_all_banks();
    check_stats_regs();
    for (int b = 0; b < NBANDS; b++) check_bank(b);
  endtask

  // wait for the next window to reach its banks or be lost
  task automatic wait_windows(input int n);
    int target;
    target = windows_completed + n;
    while (windows_completed < target || p_valid) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  // Release the banks on an edge relative to the edge at which the next
  // window is ready: 0 is that edge, -1 the one before, 1 the one after.
  task automatic release_near_ready(input logic [1:0] bands, input int offset);
    longint size;
    logic [31:0] rdata;
    bit error;
    size = longint'(1) << m_k;
    do @(posedge clk); while (!(count_valid && count % size == size - 1));
    // the count was taken at this edge; the request is seen one edge later
    repeat (int'(READY_EDGES) - 1 + offset) @(posedge clk);
    reg_access(1'b1, R_STATS_HELD, {30'd0, bands}, rdata, error);
    if (error) fail("FE_STATS_HELD write answered with an error");
  endtask

  task automatic check_map_rules();
    logic [31:0] rdata;
    bit error;
    logic [7:0] unmapped[$] = '{8'h2c, 8'h30, 8'h3c, 8'hc0, 8'hfc};
    foreach (unmapped[i]) begin
      bank_read(0, unmapped[i], rdata, error);
      if (!error || rdata !== 0) fail($sformatf("bank offset 0x%02h not refused", unmapped[i]));
    end
    @(posedge clk);
    reg_access_at(1'b1, STATS_BASE + 16'h0c, 32'h1, rdata, error);
    if (!error) fail("write to STATS_PRESENT not refused");
    for (int j = 0; j < 2; j++) begin
      bank_read(1, j == 0 ? 8'h00 : 8'h40, rdata, error);
      if ((L5_EN == 0) != error) fail($sformatf("L5 bank read answered error %0d", error));
    end
    expect_error(1'b1, R_STATS_LOST_L1);
    expect_error(1'b1, R_STATS_LOST_L5);
  endtask

  // Overflow the FIFO with every sample driven present, so that the fills are
  // exactly the dropped entries the counter checks expect
  task automatic overflow_fifo(input int ns);
    int saved_drop_pct;
    saved_drop_pct = drop_pct;
    drop_pct = 0;
    repeat (8) @(posedge fe_clk);
    hold_core_clock(ns);
    repeat (40) @(posedge fe_clk);
    drop_pct = saved_drop_pct;
  endtask

  task automatic report_stats();
    $display("stats: %0d windows completed (%0d with gaps), %0d copies, %0d FE_STATS pulses, lost %0d/%0d",
             windows_completed, windows_with_gaps, copies, irq_pulses, m_lost[0], m_lost[1]);
    if (irq_pulses != copies) fail("FE_STATS pulses differ from the copies");
    if (p_valid) fail("a window still waiting for its bank at the end");
  endtask

  // -------------------------------------------------------------------------
  // Tests
  // -------------------------------------------------------------------------
  task automatic test_stats_windows();
    logic [31:0] rdata;
    int gaps_before;
    start_capture();
    drop_pct = 5;
    reg_read(R_STATS_CTRL, rdata);
    if (rdata !== 32'h0000_0c00) fail($sformatf("FE_STATS_CTRL reset value %h", rdata));
    check_map_rules();
    stats_ctrl(1'b1, 12);
    // three windows at k = 12, the second spanning a FIFO overflow
    for (int w = 0; w < 3; w++) begin
      if (w == 1) begin
        repeat (1000) @(posedge fe_clk);
        overflow_fifo(2000);
      end
      if (w == 2) begin
        // refused control writes change nothing
        repeat (1500) @(posedge fe_clk);
        stats_ctrl(1'b1, 11, 1'b1);
        stats_ctrl(1'b0, 25, 1'b1);
        stats_ctrl(1'b1, 31, 1'b1);
        reg_read(R_STATS_CTRL, rdata);
        if (rdata !== 32'h0000_0c01) fail($sformatf("FE_STATS_CTRL %h after refused writes", rdata));
      end
      wait_windows(1);
      check_all_banks();
      stats_release(2'b11);
    end
    if (b_seq[0] != 2) fail($sformatf("third window has sequence number %0d", b_seq[0]));
    if (windows_with_gaps == 0) fail("no window spanned a FIFO overflow");
    // both ends of the range are taken
    stats_ctrl(1'b0, 24);
    reg_read(R_STATS_CTRL, rdata);
    if (rdata !== 32'h0000_1800) fail($sformatf("FE_STATS_CTRL %h after k = 24", rdata));
    // a larger window restarts the numbering
    stats_ctrl(1'b1, 14);
    reg_read(R_STATS_CTRL, rdata);
    if (rdata !== 32'h0000_0e01) fail($sformatf("FE_STATS_CTRL %h", rdata));
    gaps_before = windows_with_gaps;
    for (int w = 0; w < 2; w++) begin
      if (w == 0) begin
        while (!m_active) @(posedge clk);
        repeat (3000) @(posedge fe_clk);
        overflow_fifo(1500);
      end
      wait_windows(1);
      check_all_banks();
      if (b_seq[0] != longint'(w)) fail($sformatf("window %0d at k = 14 has sequence number %0d", w, b_seq[0]));
      if (b_acc[0][F_PRESENT] + b_acc[0][F_MISSING] != 16384) fail("window at k = 14 not 2^14 counts");
      stats_release(2'b11);
    end
    if (windows_with_gaps == gaps_before) fail("no window at k = 14 spanned a FIFO overflow");
    // clearing STATS_EN stops the windows and keeps the banks
    stats_ctrl(1'b0, 12);
    repeat (4096 + 500) @(posedge fe_clk);
    if (copies != 5) fail($sformatf("%0d copies, expected 5", copies));
    check_all_banks();
    settle_and_check_counters(1'b1);
    report_stats();
  endtask

  task automatic test_stats_hold();
    longint lost_before;
    start_capture();
    drop_pct = 5;
    stats_ctrl(1'b1, 12);
    wait_windows(1);
    check_all_banks();
    // held banks lose the next windows and do not change
    wait_windows(3);
    check_all_banks();
    if (m_lost[0] != 3 || (L5_EN != 0 && m_lost[1] != 3)) fail("three windows not lost while held");
    // free L1 only
    stats_release(2'b01);
    wait_windows(1);
    check_all_banks();
    if (b_seq[0] != 4) fail($sformatf("L1 bank has sequence number %0d after the release", b_seq[0]));
    // a release on the edge at which the window is ready: copied, and the bit stays set
    lost_before = m_lost[0];
    release_near_ready(2'b11, 0);
    wait_windows(0);
    check_all_banks();
    if (m_lost[0] != lost_before || !m_held[0] || b_seq[0] != 5) fail("release on the ready edge lost the window");
    // one edge early: copied as well
    release_near_ready(2'b11, -1);
    wait_windows(0);
    check_all_banks();
    if (m_lost[0] != lost_before || b_seq[0] != 6) fail("release before the ready edge lost the window");
    // one edge late: lost, and the bank is free afterwards
    release_near_ready(2'b11, 1);
    wait_windows(0);
    check_all_banks();
    if (m_lost[0] != lost_before + 1 || m_held[0]) fail("release after the ready edge did not lose the window");
    // the next window fills the free banks
    wait_windows(1);
    check_all_banks();
    if (b_seq[0] != 8) fail($sformatf("bank sequence number %0d, expected 8", b_seq[0]));
    settle_and_check_counters(1'b1);
    report_stats();
  endtask

  task automatic test_stats_resets();
    logic [31:0] rdata;
    bit error;
    start_capture();
    drop_pct = 5;
    stats_ctrl(1'b1, 12);
    wait_windows(1);
    check_all_banks();
    stats_release(2'b11);
    // an fe reset in mid-window drops it without a sequence number
    repeat (2000) @(posedge fe_clk);
    fe_reset_pulse(4 + $urandom_range(8));
    wait_windows(1);
    check_all_banks();
    if (b_seq[0] != 1) fail($sformatf("window after an fe reset has sequence number %0d", b_seq[0]));
    if (b_start[0] >= 8192) fail($sformatf("window after an fe reset starts at %0d", b_start[0]));
    // a core reset in mid-window, read in the first cycle after it
    repeat (2000) @(posedge fe_clk);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    reg_access(1'b0, R_STATS_CTRL, 32'd0, rdata, error);
    if (error || rdata !== 32'h0000_0c00) fail($sformatf("FE_STATS_CTRL %h after a core reset", rdata));
    check_all_banks();
    reg_write(8'h00, 32'h1);
    stats_ctrl(1'b1, 13);
    wait_windows(1);
    check_all_banks();
    if (b_seq[0] != 0) fail($sformatf("first window after a core reset has sequence number %0d", b_seq[0]));
    stats_release(2'b11);
    // a control write in mid-window drops it and starts again
    repeat (3000) @(posedge fe_clk);
    stats_ctrl(1'b1, 12);
    wait_windows(1);
    check_all_banks();
    if (b_seq[0] != 0) fail($sformatf("first window after a control write has sequence number %0d", b_seq[0]));
    settle_and_check_counters(1'b0);
    report_stats();
  endtask

  // -------------------------------------------------------------------------
  // Accesses placed on a given edge
  // -------------------------------------------------------------------------
  localparam int FIND_LIMIT = 1 << 20;

  function automatic logic [31:0] ctrl_word(input bit enable, input int k);
    return {19'd0, 5'(k), 7'd0, enable};
  endfunction

  // Wait for the cycle in which count_valid carries target, so that the next
  // rising edge takes the count. Returns 0 if the count never comes.
  task automatic find_count(input longint target, output bit found);
    int cycles;
    cycles = 0;
    found = 1'b1;
    do begin
      @(negedge clk);
      if (++cycles > FIND_LIMIT) begin
        fail($sformatf("count %0d never reached the statistics", target));
        found = 1'b0;
        return;
      end
    end while (!(count_valid && count == target));
  endtask

  // Register access taken delay edges after the edge that takes count target.
  // The request is raised at a falling edge because the count is only known
  // once count_valid is up.
  task automatic access_at_count(input bit write, input [15:0] addr, input [31:0] wdata,
                                 input longint target, input int delay, output [31:0] rdata,
                                 output bit error);
    bit found;
    int wait_cycles;
    rdata = '0;
    error = 1'b1;
    watch_count = target;
    find_count(target, found);
    if (!found) return;
    repeat (delay) @(negedge clk);
    reg_req_valid = 1'b1;
    reg_req_write = write;
    reg_req_addr  = addr;
    reg_req_wdata = wdata;
    @(posedge clk);
    reg_req_valid <= 1'b0;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > 64) begin
        fail("register response missing");
        return;
      end
    end while (!reg_rsp_valid);
    last_wait_cycles = wait_cycles;
    rdata = reg_rsp_rdata;
    error = reg_rsp_error;
    if (request_edge - watch_edge != longint'(delay))
      fail($sformatf("request taken %0d edges after count %0d, meant %0d", request_edge - watch_edge,
                     target, delay));
  endtask

  task automatic write_at_count(input [7:0] offset, input [31:0] wdata, input longint target,
                                input int delay);
    logic [31:0] rdata;
    bit error;
    access_at_count(1'b1, BASE + {8'd0, offset}, wdata, target, delay, rdata, error);
    if (error) fail($sformatf("write of 0x%02h on count %0d answered with an error", offset, target));
  endtask

  // last count of the window in progress, waiting for one to open
  task automatic next_last_count(output longint target);
    while (!m_active) @(posedge clk);
    target = m_start + (longint'(1) << m_k) - 1;
  endtask

  // first count of the next aligned window
  task automatic next_first_count(output longint target);
    longint size;
    size = longint'(1) << m_k;
    while (last_taken < 0) @(posedge clk);
    if (m_active) target = m_start + size;
    else target = (last_taken / size + 1) * size;
  endtask

  function automatic logic [31:0] bank_word(input int band, input [7:0] offset);
    if (offset >= 8'h40 && offset < 8'h80) return 32'(b_hist[band][0][(offset-8'h40)/4]);
    if (offset >= 8'h80 && offset < 8'hc0) return 32'(b_hist[band][1][(offset-8'h80)/4]);
    case (offset)
      8'h00: return 32'(b_seq[band]);
      8'h04: return 32'(b_start[band]);
      8'h08: return 32'(b_start[band] >>> 32);
      8'h0c: return 32'(b_acc[band][F_PRESENT]);
      8'h10: return 32'(b_acc[band][F_MISSING]);
      8'h14: return 32'(b_acc[band][F_SUM_I]);
      8'h18: return 32'(b_acc[band][F_SUM_Q]);
      8'h1c: return 32'(b_acc[band][F_SUM_II]);
      8'h20: return 32'(b_acc[band][F_SUM_QQ]);
      8'h24: return 32'(b_acc[band][F_SUM_IQ]);
      8'h28: return 32'(b_acc[band][F_SUM_IQ] >>> 32);
      default: return 32'd0;
    endcase
  endfunction

  function automatic longint bank_length(input int band);
    return b_acc[band][F_PRESENT] + b_acc[band][F_MISSING];
  endfunction

  task automatic expect_held(input [31:0] expected, input string when);
    logic [31:0] held;
    reg_read(R_STATS_HELD, held);
    if (held !== expected) fail($sformatf("FE_STATS_HELD %h %s, expected %h", held, when, expected));
  endtask

  // Leave the banks held by a fresh copy, or free
  task automatic make_banks(input bit held);
    if (held) begin
      if (!m_held[0]) wait_windows(1);
    end else if (m_held[0] || m_held[1]) begin
      stats_release(2'b11);
    end
  endtask

  // -------------------------------------------------------------------------
  // Control writes near a window's end, and reserved control bits
  // -------------------------------------------------------------------------
  typedef struct {
    int delay;
    bit enable;
    int k_new;
    bit held;
  } ctrl_case_t;

  task automatic test_stats_ctrl_edges();
    logic [31:0] rdata;
    bit error;
    ctrl_case_t cases[$];
    longint target;
    longint size_old;
    longint seq_old;
    longint start_old;
    longint lost_before[2];
    longint bank_seq_before;
    int pulses_before;
    int k_old;
    logic [31:0] source_bits;

    source_bits = (L5_EN != 0) ? 32'h0003_0000 : 32'h0001_0000;
    start_capture();
    drop_pct = 5;

    // reserved bits read 0 and leave the write a normal one; bits 16 and 17
    // choose the mitigated source, which gives the same windows with the
    // chain at its reset state
    @(posedge clk);
    reg_access(1'b1, R_STATS_CTRL, 32'hffff_edff, rdata, error);
    if (error) fail("FE_STATS_CTRL write with reserved bits set refused");
    reg_read(R_STATS_CTRL, rdata);
    if (rdata !== (32'h0000_0d01 | source_bits))
      fail($sformatf("FE_STATS_CTRL %h after writing 0xffffedff", rdata));
    wait_windows(1);
    check_all_banks();
    if (bank_length(0) != 8192) fail($sformatf("window of %0d counts after k = 13 with reserved bits", bank_length(0)));
    @(posedge clk);
    reg_access(1'b1, R_STATS_CTRL, 32'hffff_ecfe, rdata, error);
    if (error) fail("FE_STATS_CTRL write of 0xffffecfe refused");
    reg_read(R_STATS_CTRL, rdata);
    if (rdata !== (32'h0000_0c00 | source_bits))
      fail($sformatf("FE_STATS_CTRL %h after writing 0xffffecfe", rdata));
    stats_release(2'b11);

    // a write between the last count and the ready edge leaves that window alone
    cases = '{
        '{delay: 1, enable: 1'b1, k_new: 12, held: 1'b0},
        '{delay: 2, enable: 1'b1, k_new: 13, held: 1'b0},
        '{delay: 1, enable: 1'b1, k_new: 12, held: 1'b1},
        '{delay: 2, enable: 1'b1, k_new: 13, held: 1'b1},
        '{delay: 2, enable: 1'b1, k_new: 12, held: 1'b0},
        '{delay: 1, enable: 1'b0, k_new: 12, held: 1'b0}
    };
    stats_ctrl(1'b1, 12);
    foreach (cases[i]) begin
      // build up a sequence number so that the old one differs from 0
      if (m_seq == 0) begin
        make_banks(1'b0);
        wait_windows(1);
      end
      make_banks(cases[i].held);
      next_last_count(target);
      k_old = m_k;
      size_old = longint'(1) << m_k;
      seq_old = m_seq;
      start_old = m_start;
      lost_before[0] = m_lost[0];
      lost_before[1] = m_lost[1];
      bank_seq_before = b_seq[0];
      pulses_before = irq_pulses;
      write_at_count(R_STATS_CTRL, ctrl_word(cases[i].enable, cases[i].k_new), target, cases[i].delay);
      wait_windows(0);
      $display("control write %0d edges after count %0d: k %0d to %0d, enable %0d, held %0d",
               cases[i].delay, target, k_old, cases[i].k_new, cases[i].enable, cases[i].held);
      if (cases[i].held) begin
        if (m_lost[0] != lost_before[0] + 1 || (L5_EN != 0 && m_lost[1] != lost_before[1] + 1))
          fail("held bank: the finished window was not lost");
        if (b_seq[0] != bank_seq_before) fail("held bank changed");
        if (irq_pulses != pulses_before) fail("FE_STATS pulse for a lost window");
      end else begin
        if (b_seq[0] != seq_old || b_start[0] != start_old || bank_length(0) != size_old)
          fail($sformatf("window finished before the write banked as seq %0d start %0d length %0d, expected %0d %0d %0d",
                         b_seq[0], b_start[0], bank_length(0), seq_old, start_old, size_old));
        if (irq_pulses != pulses_before + 1) fail($sformatf("%0d FE_STATS pulses for one copy", irq_pulses - pulses_before));
        if (m_lost[0] != lost_before[0]) fail("window lost with a free bank");
      end
      check_all_banks();
      if (!cases[i].enable) begin
        // nothing more after STATS_EN is cleared
        stats_release(2'b11);
        repeat (4096 + 200) @(posedge fe_clk);
        if (m_held[0] || p_valid) fail("window banked after STATS_EN was cleared");
        check_all_banks();
        continue;
      end
      // the new run starts at 0 with a window taken after the write
      stats_release(2'b11);
      wait_windows(1);
      check_all_banks();
      if (b_seq[0] != 0 || b_start[0] <= write_count || bank_length(0) != longint'(1) << cases[i].k_new)
        fail($sformatf("first window of the new run: seq %0d start %0d length %0d, write after count %0d",
                       b_seq[0], b_start[0], bank_length(0), write_count));
    end

    // a write on the edge of a window's first or last count: that window is not used
    for (int i = 0; i < 4; i++) begin
      bit on_last;
      int k_new;
      on_last = i[0];
      k_new = (i < 2) ? 12 : 13;
      stats_ctrl(1'b1, 12);
      make_banks(1'b0);
      if (on_last) next_last_count(target);
      else next_first_count(target);
      pulses_before = irq_pulses;
      write_at_count(R_STATS_CTRL, ctrl_word(1'b1, k_new), target, 0);
      if (write_count != target) fail($sformatf("control write not taken with count %0d", target));
      wait_windows(1);
      check_all_banks();
      $display("control write on count %0d (%s count), k = %0d: window at %0d banked", target,
               on_last ? "last" : "first", k_new, b_start[0]);
      if (b_seq[0] != 0 || b_start[0] <= target || bank_length(0) != longint'(1) << k_new)
        fail($sformatf("window after a write on count %0d: seq %0d start %0d length %0d", target,
                       b_seq[0], b_start[0], bank_length(0)));
      if (irq_pulses != pulses_before + 1) fail("the window of the write edge was banked");
    end

    settle_and_check_counters(1'b1);
    report_stats();
  endtask

  // -------------------------------------------------------------------------
  // An fe reset between a window's last count and its ready edge
  // -------------------------------------------------------------------------
  task automatic test_stats_restart_ready();
    longint target;
    longint seq_old;
    longint start_old;
    longint lost_before[2];
    longint bank_seq_before;
    int pulses_before;
    int restarts_before;
    bit found;
    bit held;
    bit taken;
    int taken_sweep;
    int delay;

    taken_sweep = 0;
    start_capture();
    drop_pct = 5;
    stats_ctrl(1'b1, 12);
    wait_windows(1);
    // one lost window so that the counters have something to keep
    wait_windows(1);
    check_all_banks();
    for (int i = 0; i < 4; i++) begin
      delay = i % 2;
      held = (i >= 2);
      make_banks(held);
      next_last_count(target);
      seq_old = m_seq;
      start_old = m_start;
      lost_before[0] = m_lost[0];
      lost_before[1] = m_lost[1];
      bank_seq_before = b_seq[0];
      pulses_before = irq_pulses;
      restarts_before = restarts_seen;
      find_count(target, found);
      // after the edge of the last count, delay edges more, before the ready edge
      repeat (delay + 1) @(negedge clk);
      fe_rst_n = 1'b0;
      repeat (4 + $urandom_range(6)) @(posedge fe_clk);
      fe_release();
      wait_windows(0);
      $display("fe reset %0d.5 edges after count %0d, held %0d", delay, target, held);
      if (held) begin
        if (m_lost[0] != lost_before[0] + 1 || (L5_EN != 0 && m_lost[1] != lost_before[1] + 1))
          fail("held bank: the window finished before the fe reset was not lost");
        if (b_seq[0] != bank_seq_before) fail("held bank changed");
        if (irq_pulses != pulses_before) fail("FE_STATS pulse for a lost window");
      end else begin
        if (b_seq[0] != seq_old || b_start[0] != start_old)
          fail($sformatf("window finished before the fe reset banked as seq %0d start %0d, expected %0d %0d",
                         b_seq[0], b_start[0], seq_old, start_old));
        if (irq_pulses != pulses_before + 1) fail("no FE_STATS pulse for the window before the fe reset");
      end
      check_all_banks();
      // numbering and lost counters go on
      stats_release(2'b11);
      wait_windows(1);
      check_all_banks();
      if (restarts_seen != restarts_before + 1) fail("fe reset not seen as a restart");
      if (b_seq[0] != seq_old + 1 || b_start[0] >= 8192)
        fail($sformatf("window after the fe reset: seq %0d start %0d, expected seq %0d", b_seq[0],
                       b_start[0], seq_old + 1));
    end

    // Resets placed from the clock edge that writes the last count into the
    // FIFO. Whether the core still takes that count depends on the crossing,
    // so the window is expected in the bank only when it was taken.
    for (int cycles = 0; cycles <= 8; cycles++) begin
      int completed_before;
      taken = 1'b0;
      make_banks(1'b0);
      next_last_count(target);
      seq_old = m_seq;
      start_old = m_start;
      pulses_before = irq_pulses;
      completed_before = windows_completed;
      do @(posedge fe_clk);
      while (!(fe_rst_n && u_dut.fifo_s_valid && u_dut.fifo_s_ready && u_dut.fifo_s_data[63:0] == target));
      restarts_before = restarts_seen;
      repeat (cycles) @(negedge clk);
      fe_rst_n = 1'b0;
      repeat (4 + $urandom_range(6)) @(posedge fe_clk);
      fe_release();
      // A count the core has taken waits in the chain's delay line until
      // later counts push it out, so the window is decided once the restart
      // itself has left the chain.
      while (restarts_seen == restarts_before) @(posedge clk);
      wait_windows(0);
      taken = (windows_completed == completed_before + 1);
      $display("fe reset %0d cycles after the last count entered the FIFO: count %0d %s", cycles,
               target, taken ? "taken" : "not taken");
      if (taken) begin
        taken_sweep++;
        if (b_seq[0] != seq_old || b_start[0] != start_old || irq_pulses != pulses_before + 1)
          fail($sformatf("window taken before the fe reset banked as seq %0d start %0d, expected %0d %0d",
                         b_seq[0], b_start[0], seq_old, start_old));
      end else if (irq_pulses != pulses_before) begin
        fail("window dropped by the fe reset was banked");
      end
      check_all_banks();
      stats_release(2'b11);
      wait_windows(1);
      check_all_banks();
      if (b_seq[0] != seq_old + (taken ? 1 : 0))
        fail($sformatf("window after the fe reset: seq %0d, expected %0d", b_seq[0],
                       seq_old + (taken ? 1 : 0)));
    end
    if (taken_sweep == 0) fail("no fe reset landed after the last count was taken");
    settle_and_check_counters(1'b0);
    report_stats();
  endtask

  // -------------------------------------------------------------------------
  // FE_STATS_HELD bits, and releases one edge around the ready edge
  // -------------------------------------------------------------------------
  task automatic test_stats_release_edges();
    logic [31:0] both;
    longint target;
    longint seq_new;
    longint lost_before[2];
    longint bank_seq_before;
    int pulses_before;

    both = (L5_EN != 0) ? 32'h3 : 32'h1;
    start_capture();
    drop_pct = 5;
    stats_ctrl(1'b1, 12);
    wait_windows(1);
    expect_held(both, "after a copy");
    reg_write(R_STATS_HELD, 32'hffff_fffc);
    expect_held(both, "after writing 0xfffffffc");
    reg_write(R_STATS_HELD, 32'h2);
    expect_held(both & 32'h1, "after writing 0x2");
    reg_write(R_STATS_HELD, 32'h3);
    expect_held(32'h0, "after writing 0x3");
    check_all_banks();
    wait_windows(1);
    check_all_banks();
    reg_write(R_STATS_HELD, 32'hffff_ffff);
    expect_held(32'h0, "after writing 0xffffffff");

    // one edge before, on and after the ready edge
    for (int delay = 1; delay <= 3; delay++) begin
      make_banks(1'b1);
      next_last_count(target);
      seq_new = m_seq;
      lost_before[0] = m_lost[0];
      lost_before[1] = m_lost[1];
      bank_seq_before = b_seq[0];
      pulses_before = irq_pulses;
      write_at_count(R_STATS_HELD, 32'h3, target, delay);
      wait_windows(0);
      $display("release %0d edges after count %0d: lost %0d, pulses %0d, bank seq %0d", delay,
               target, m_lost[0] - lost_before[0], irq_pulses - pulses_before, b_seq[0]);
      if (delay < 3) begin
        if (m_lost[0] != lost_before[0] || m_lost[1] != lost_before[1])
          fail($sformatf("release %0d edges after the last count lost the window", delay));
        if (irq_pulses != pulses_before + 1) fail($sformatf("%0d FE_STATS pulses", irq_pulses - pulses_before));
        if (b_seq[0] != seq_new) fail($sformatf("bank seq %0d, expected %0d", b_seq[0], seq_new));
        expect_held(both, "after the copy");
      end else begin
        if (m_lost[0] != lost_before[0] + 1 || (L5_EN != 0 && m_lost[1] != lost_before[1] + 1))
          fail("release after the ready edge did not lose the window");
        if (irq_pulses != pulses_before) fail("FE_STATS pulse for a lost window");
        if (b_seq[0] != bank_seq_before) fail("bank changed by a lost window");
        expect_held(32'h0, "after a late release");
      end
      check_all_banks();
    end
    settle_and_check_counters(1'b1);
    report_stats();
  endtask

  // -------------------------------------------------------------------------
  // Reads of a held bank on the ready edge of a lost window, every word
  // -------------------------------------------------------------------------
  task automatic test_stats_held_read();
    logic [7:0] offsets[$];
    logic [31:0] rdata;
    logic [31:0] expected;
    bit error;
    longint target;
    longint lost_before;
    int bad_words;

    for (int j = 0; j <= 'h28; j += 4) offsets.push_back(8'(j));
    for (int j = 'h40; j < 'hc0; j += 4) offsets.push_back(8'(j));
    start_capture();
    drop_pct = 5;
    stats_ctrl(1'b1, 12);
    wait_windows(1);
    check_all_banks();
    bad_words = 0;
    for (int b = 0; b < NBANDS; b++) begin
      foreach (offsets[i]) begin
        next_last_count(target);
        lost_before = m_lost[b];
        access_at_count(1'b0, STATS_BASE + 16'(b * 256) + {8'd0, offsets[i]}, 32'd0, target,
                        int'(READY_EDGES), rdata, error);
        expected = bank_word(b, offsets[i]);
        if (error || rdata !== expected || last_wait_cycles > 4) begin
          bad_words++;
          fail($sformatf("band %0d offset 0x%02h read on a ready edge: 0x%08h error %0d after %0d cycles, expected 0x%08h",
                         b, offsets[i], rdata, error, last_wait_cycles, expected));
        end
        wait_windows(0);
        if (m_lost[b] != lost_before + 1) fail("window not lost while the bank was held");
      end
    end
    $display("%0d words read on ready edges, %0d wrong", NBANDS * offsets.size(), bad_words);
    check_all_banks();
    settle_and_check_counters(1'b1);
    report_stats();
  endtask
