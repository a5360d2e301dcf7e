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
