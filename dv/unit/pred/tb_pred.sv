// Testbench for cpg_pred
`timescale 1ns / 1ps
`include "cpg_defs.vh"

module tb_pred #(
    parameter L5_EN = 0
);

  localparam NUM_CH = L5_EN ? 36 : 24;
  localparam NT = NUM_CH + 2;
  localparam NC = `CPG_NUM_SEG_CLIENTS;
  localparam DEPTH = 4;

  // register map
  localparam [15:0] FETCH_COUNT = 16'h0600;
  localparam [15:0] ENTRY_COUNT = 16'h0604;
  localparam [15:0] ERROR_COUNT = 16'h0608;
  localparam [15:0] LEVEL_TARGET = 16'h060c;
  localparam [15:0] LEVEL = 16'h0610;

  typedef logic [255:0] seg_t;

  // Settings
  string              test_name;
  int                 max_cycles;
  int                 run_cycles;
  int                 error_pct;
  int                 toggle_per_mille;
  int                 break_per_mille;
  int                 pop_pct;
  int                 cycles;
  int                 errors;

  // Design ports
  logic               clk;
  logic               rst_n;
  logic               reg_req_valid;
  logic               reg_req_write;
  logic  [      15:0] reg_req_addr;
  logic  [      31:0] reg_req_wdata;
  wire                reg_rsp_valid;
  wire   [      31:0] reg_rsp_rdata;
  wire                reg_rsp_error;
  wire   [      19:0] irq_event;
  logic               time_break;
  logic  [      37:0] target_enable;

  wire                rd_req_valid;
  logic               rd_req_ready;
  wire   [       7:0] rd_req_ring;
  wire   [       4:0] rd_req_count;
  logic               rd_data_valid;
  logic  [     127:0] rd_data;
  logic               rd_data_last;
  logic               rd_done_valid;
  logic  [       4:0] rd_done_count;
  logic               rd_done_error;

  logic  [    NC-1:0] seg_req_valid;
  wire   [    NC-1:0] seg_req_ready;
  logic  [  NC*6-1:0] seg_req_target;
  wire   [    NC-1:0] seg_rsp_valid;
  wire   [    NC-1:0] seg_rsp_present;
  wire   [NC*256-1:0] seg_rsp_data;
  logic  [    NC-1:0] seg_pop_valid;
  logic  [  NC*6-1:0] seg_pop_target;

  cpg_pred #(
      .L5_EN(L5_EN)
  ) u_dut (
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
      .target_enable  (target_enable),
      .rd_req_valid   (rd_req_valid),
      .rd_req_ready   (rd_req_ready),
      .rd_req_ring    (rd_req_ring),
      .rd_req_count   (rd_req_count),
      .rd_data_valid  (rd_data_valid),
      .rd_data        (rd_data),
      .rd_data_last   (rd_data_last),
      .rd_done_valid  (rd_done_valid),
      .rd_done_count  (rd_done_count),
      .rd_done_error  (rd_done_error),
      .seg_req_valid  (seg_req_valid),
      .seg_req_ready  (seg_req_ready),
      .seg_req_target (seg_req_target),
      .seg_rsp_valid  (seg_rsp_valid),
      .seg_rsp_present(seg_rsp_present),
      .seg_rsp_data   (seg_rsp_data),
      .seg_pop_valid  (seg_pop_valid),
      .seg_pop_target (seg_pop_target)
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #1.389 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > max_cycles) begin
      $display("RESULT: FAIL");
      $fatal(1, "watchdog: %0d cycles", cycles);
    end
  end

  // ---------------------------------------------------------------------------
  // Model: rings in memory, the queues and the request in flight
  // ---------------------------------------------------------------------------
  seg_t ring           [NT] [$];
  bit   ring_stopped   [NT];
  int   ring_stop_cycle[NT];
  seg_t queue          [NT] [$];
  int   posted;

  // stub DMA reader
  typedef enum {
    DMA_IDLE,
    DMA_ACCEPT,
    DMA_LATENCY,
    DMA_BEATS,
    DMA_DONE
  } dma_state_t;

  dma_state_t       dma_state;
  int               dma_wait;
  int               dma_target;
  int               dma_count;
  bit               dma_error;
  bit               dma_dropped;
  int               dma_beat;
  seg_t             dma_entries      [ $];

  // a request whose done is in the next cycle, then its commit
  bit               ending_due;
  int               ending_target;
  bit               ending_dropped;
  seg_t             ending_entries   [ $];
  bit               commit_due;
  int               commit_target;
  bit               commit_dropped;
  seg_t             commit_entries   [ $];

  // counts the registers must match
  int               fetches;
  int               entries_taken;
  int               fetch_errors;
  int               dropped_requests;
  int               pops_together;
  int               pop_meets_commit;
  int               double_pops;
  int               lookups_checked;
  int               lookups_present;

  // clients: client c owns targets t with t % 6 == c
  bit               clients_on;
  bit               break_now;
  bit               posting_on;
  bit               enable_want      [NT];
  int               enable_hold      [NT];
  logic       [5:0] client_target    [NC];
  bit               expect_present   [NC] [$];
  seg_t             expect_data      [NC] [$];
  int               expect_target    [NC] [$];
  bit               pop_next         [NC];
  int               pop_which        [NC];

  function automatic seg_t new_segment(int t);
    seg_t s;
    posted++;
    s = {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
    s[15:0] = 16'(posted);
    s[21:16] = 6'(t);
    return s;
  endfunction

  function automatic int owned_target(int c);
    int choices = (NT - 1 - c) / NC + 1;
    return c + NC * $urandom_range(0, choices - 1);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_step();
    end else begin
      step();
    end
  end

  task automatic reset_step();
    dma_state = DMA_IDLE;
    rd_req_ready  <= 1'b0;
    rd_data_valid <= 1'b0;
    rd_data_last  <= 1'b0;
    rd_done_valid <= 1'b0;
    rd_done_count <= '0;
    rd_done_error <= 1'b0;
    seg_req_valid <= '0;
    seg_pop_valid <= '0;
    ending_due = 0;
    commit_due = 0;
    dma_entries.delete();
    for (int t = 0; t < NT; t++) queue[t].delete();
    for (int c = 0; c < NC; c++) begin
      expect_present[c].delete();
      expect_data[c].delete();
      expect_target[c].delete();
      pop_next[c] = 0;
    end
  endtask

  // One cycle: the events of the cycle that just ended, in the order the
  // queues take them, then the stimulus of the next cycle.
  task automatic step();
    int pops_this_cycle;
    bit flushed[NT];

    // flushes
    for (int t = 0; t < NT; t++) begin
      flushed[t] = !target_enable[t] || time_break;
      if (flushed[t]) queue[t].delete();
    end

    // pops, taken only from entries already held
    pops_this_cycle = 0;
    for (int c = 0; c < NC; c++) begin
      if (seg_pop_valid[c]) begin
        int t;
        t = int'(seg_pop_target[c*6+:6]);
        pops_this_cycle++;
        if (t < NT && !flushed[t] && queue[t].size() > 0) begin
          void'(queue[t].pop_front());
        end
        if (commit_due && t == commit_target) pop_meets_commit++;
      end
    end
    if (pops_this_cycle >= 2) pops_together++;

    // the commit of the request whose done came in the cycle before
    if (commit_due) begin
      if (!commit_dropped && !flushed[commit_target]) begin
        foreach (commit_entries[i]) queue[commit_target].push_back(commit_entries[i]);
        entries_taken += commit_entries.size();
        if (queue[commit_target].size() > DEPTH) begin
          fail($sformatf(
               "target %0d queue overflows to %0d", commit_target, queue[commit_target].size()));
        end
      end else begin
        dropped_requests++;
      end
      commit_due = 0;
    end

    // the done of this cycle is committed in the next
    if (ending_due) begin
      if (!target_enable[ending_target] || time_break) ending_dropped = 1;
      commit_due     = 1;
      commit_target  = ending_target;
      commit_dropped = ending_dropped;
      commit_entries = ending_entries;
      ending_due     = 0;
    end

    // lookups accepted in this cycle see the queues as they now stand
    for (int c = 0; c < NC; c++) begin
      if (seg_req_valid[c] && seg_req_ready[c]) begin
        int t;
        bit present;
        t = int'(seg_req_target[c*6+:6]);
        present = (t < NT) && (queue[t].size() > 0);
        expect_present[c].push_back(present);
        expect_data[c].push_back(present ? queue[t][0] : '0);
        expect_target[c].push_back(t);
      end
    end

    // answers
    for (int c = 0; c < NC; c++) begin
      if (seg_rsp_valid[c]) begin
        if (expect_present[c].size() == 0) begin
          fail($sformatf("client %0d: answer without a lookup", c));
        end else begin
          bit   present;
          seg_t data;
          int   t;
          present = expect_present[c].pop_front();
          data = expect_data[c].pop_front();
          t = expect_target[c].pop_front();
          lookups_checked++;
          if (seg_rsp_present[c] !== present) begin
            fail($sformatf(
                 "client %0d target %0d: present %0d, expected %0d",
                 c,
                 t,
                 seg_rsp_present[c],
                 present
                 ));
          end else if (present) begin
            lookups_present++;
            if (seg_rsp_data[c*256+:256] !== data) begin
              fail($sformatf(
                   "client %0d target %0d: segment %h, expected %h",
                   c,
                   t,
                   seg_rsp_data[c*256+:256],
                   data
                   ));
            end
            if (t % NC == c && $urandom_range(0, 99) < pop_pct) begin
              pop_next[c]  = 1;
              pop_which[c] = t;
            end
          end
        end
      end
    end

    dma_step();
    client_step();
  endtask

  // Stub DMA reader: random acceptance delay, latency, beat gaps and errors
  task automatic dma_step();
    rd_req_ready  <= 1'b0;
    rd_data_valid <= 1'b0;
    rd_data_last  <= 1'b0;
    rd_done_valid <= 1'b0;
    if (dma_state != DMA_IDLE && (!target_enable[dma_target] || time_break)) begin
      dma_dropped = 1;
    end
    case (dma_state)
      DMA_IDLE: begin
        if (rd_req_valid) begin
          dma_target  = int'(rd_req_ring);
          dma_dropped = !target_enable[dma_target] || time_break;
          dma_wait    = $urandom_range(0, 3);
          dma_state   = DMA_ACCEPT;
          if (rd_req_count == 0 || int'(rd_req_count) > DEPTH - queue[dma_target].size()) begin
            fail($sformatf(
                 "request for %0d entries of target %0d, which holds %0d",
                 rd_req_count,
                 dma_target,
                 queue[dma_target].size()
                 ));
          end
        end
      end
      DMA_ACCEPT: begin
        if (rd_req_ready) begin
          fetches++;
          dma_entries.delete();
          if (ring_stopped[dma_target]) begin
            dma_count = 0;
            dma_error = 1;
          end else begin
            dma_count = (ring[dma_target].size() < int'(rd_req_count)) ? ring[dma_target].size() :
                int'(rd_req_count);
            dma_error = (dma_count > 0) && ($urandom_range(0, 99) < error_pct);
            for (int i = 0; i < dma_count; i++) dma_entries.push_back(ring[dma_target][i]);
          end
          dma_beat  = 0;
          dma_wait  = $urandom_range(1, 20);
          dma_state = DMA_LATENCY;
        end else if (dma_wait == 0) begin
          rd_req_ready <= 1'b1;
        end else begin
          dma_wait--;
        end
      end
      DMA_LATENCY: begin
        if (dma_wait > 0) begin
          dma_wait--;
        end else begin
          dma_state = (dma_count > 0) ? DMA_BEATS : DMA_DONE;
          dma_wait  = $urandom_range(1, 4);
        end
      end
      DMA_BEATS: begin
        if ($urandom_range(0, 3) != 0) begin
          seg_t entry;
          entry = dma_entries[dma_beat/2];
          rd_data_valid <= 1'b1;
          rd_data       <= (dma_beat % 2 == 0) ? entry[127:0] : entry[255:128];
          rd_data_last  <= (dma_beat == 2 * dma_count - 1);
          dma_beat++;
          if (dma_beat == 2 * dma_count) begin
            dma_state = DMA_DONE;
            dma_wait  = $urandom_range(1, 4);
          end
        end
      end
      default: begin
        if (dma_wait > 1) begin
          dma_wait--;
        end else begin
          rd_done_valid <= 1'b1;
          rd_done_count <= 5'(dma_count);
          rd_done_error <= dma_error;
          if (dma_error) begin
            fetch_errors++;
            if (!ring_stopped[dma_target]) begin
              ring_stopped[dma_target]    = 1;
              ring_stop_cycle[dma_target] = cycles;
            end
          end else begin
            for (int i = 0; i < dma_count; i++) void'(ring[dma_target].pop_front());
          end
          ending_due     = 1;
          ending_target  = dma_target;
          ending_dropped = dma_dropped || dma_error;
          ending_entries = dma_entries;
          dma_state      = DMA_IDLE;
        end
      end
    endcase

    // software restarts a stopped ring after a while
    for (int t = 0; t < NT; t++) begin
      if (ring_stopped[t] && cycles - ring_stop_cycle[t] > 3000) ring_stopped[t] = 0;
    end
  endtask

  // Lookups and pops of the next cycle
  task automatic client_step();
    for (int c = 0; c < NC; c++) begin
      if (!(seg_req_valid[c] && !seg_req_ready[c])) begin
        int pick;
        int t;
        pick = $urandom_range(0, 19);
        t = (pick == 0) ?
            $urandom_range(NT, 63) : (pick < 4) ? $urandom_range(0, NT - 1) : owned_target(c);
        seg_req_valid[c] <= clients_on && ($urandom_range(0, 3) != 0);
        seg_req_target[c*6+:6] <= 6'(t);
      end
    end

    // pops after a present answer, blind ones, and two clients on one target
    for (int c = 0; c < NC; c++) begin
      bit blind;
      blind = clients_on && ($urandom_range(0, 1999) == 0);
      seg_pop_valid[c] <= pop_next[c] || blind;
      seg_pop_target[c*6+:6] <= pop_next[c] ? 6'(pop_which[c]) : 6'(owned_target(c));
      pop_next[c] = 0;
    end
    // the owner pops in the cycle a commit arrives for the same target
    if (clients_on && commit_due && $urandom_range(0, 1) == 0) begin
      seg_pop_valid[commit_target%NC] <= 1'b1;
      seg_pop_target[(commit_target%NC)*6+:6] <= 6'(commit_target);
    end
    if (clients_on && $urandom_range(0, 499) == 0) begin
      int t;
      t = owned_target(0);
      seg_pop_valid[0] <= 1'b1;
      seg_pop_valid[1] <= 1'b1;
      seg_pop_target[5:0] <= 6'(t);
      seg_pop_target[11:6] <= 6'(t);
      double_pops++;
    end
  endtask

  // Enables, time breaks and ring posting
  always @(posedge clk) begin
    if (!rst_n) begin
      time_break <= 1'b0;
    end else begin
      time_break <= break_now || (clients_on && ($urandom_range(0, 999) < break_per_mille));
      break_now = 0;
      for (int t = 0; t < NT; t++) begin
        if (enable_hold[t] > 0) begin
          enable_hold[t]--;
        end else if (clients_on && $urandom_range(0, 999) < toggle_per_mille) begin
          enable_want[t] = !enable_want[t];
          // short gaps fall inside one request, long ones cover several
          enable_hold[t] = enable_want[t] ? $urandom_range(200, 3000) :
              ($urandom_range(0, 1) == 0) ? $urandom_range(0, 12) : $urandom_range(13, 600);
        end
        target_enable[t] <= enable_want[t];
        if (posting_on && ring[t].size() < 6 && $urandom_range(0, 99) < 5) begin
          ring[t].push_back(new_segment(t));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register master
  // ---------------------------------------------------------------------------
  `include "reg_master.svh"

  task automatic reg_expect(input logic [15:0] addr, input logic [31:0] value,
                            input bit expect_error = 0, input bit write = 0);
    logic [31:0] data;
    bit          error;
    reg_access(write, addr, value, data, error);
    if (error != expect_error) begin
      fail($sformatf(
           "%s 0x%04h: error %0d, expected %0d", write ? "write" : "read", addr, error, expect_error
           ));
    end else if (!write && !expect_error && data !== value) begin
      fail($sformatf("read 0x%04h: 0x%08h, expected 0x%08h", addr, data, value));
    end
  endtask

  // Wait until no request is in flight and no target wants one
  task automatic settle();
    clients_on = 0;
    posting_on = 0;
    repeat (1100) @(posedge clk);
    while (dma_state != DMA_IDLE || rd_req_valid || ending_due || commit_due) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic check_levels();
    logic [31:0] data;
    bit          error;
    for (int t = 0; t < NT; t++) begin
      reg_expect(LEVEL_TARGET, 32'(t), 0, 1);
      reg_access(0, LEVEL, 0, data, error);
      if (error || data[2:0] != 3'(queue[t].size())) begin
        fail($sformatf("target %0d: level 0x%0h, expected %0d entries", t, data, queue[t].size()));
      end
    end
  endtask

  // Counters are read with every target disabled, so no fetch is running
  task automatic check_counters();
    enable_all(0);
    settle();
    reg_expect(FETCH_COUNT, 32'(fetches));
    reg_expect(ENTRY_COUNT, 32'(entries_taken));
    reg_expect(ERROR_COUNT, 32'(fetch_errors));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic enable_all(bit on);
    for (int t = 0; t < NT; t++) begin
      enable_want[t] = on;
      enable_hold[t] = 0;
    end
  endtask

  task automatic run_traffic();
    enable_all(1);
    posting_on = 1;
    clients_on = 1;
    repeat (run_cycles) @(posedge clk);
    settle();
    check_levels();
    check_counters();
    $display(
        "traffic: %0d fetches, %0d entries, %0d errors, %0d dropped, %0d lookups (%0d present)",
        fetches, entries_taken, fetch_errors, dropped_requests, lookups_checked, lookups_present);
    $display(
        "         %0d cycles with two or more pops, %0d pops meeting a commit, %0d double pops",
        pops_together, pop_meets_commit, double_pops);
    if (lookups_present < 200 || entries_taken < 100) fail("too little traffic");
    if (pops_together == 0 || pop_meets_commit == 0) fail("pop cases not reached");
    if (error_pct > 0 && fetch_errors == 0) fail("no error injected");
    if (toggle_per_mille > 0 && dropped_requests == 0) fail("no request dropped");
  endtask

  task automatic test_flush();
    // fill, disable one target: flushed at once, lookups empty, refilled on enable
    logic [31:0] data;
    bit          error;
    enable_all(1);
    for (int t = 0; t < NT; t++) begin
      repeat (6) ring[t].push_back(new_segment(t));
    end
    repeat (3000) @(posedge clk);
    settle();
    check_levels();
    for (int t = 0; t < NT; t++) begin
      if (queue[t].size() != DEPTH) fail($sformatf("target %0d holds %0d", t, queue[t].size()));
    end

    enable_want[3] = 0;
    repeat (3) @(posedge clk);
    reg_expect(LEVEL_TARGET, 32'd3, 0, 1);
    reg_expect(LEVEL, 32'd0);
    enable_want[3] = 1;
    repeat (100) @(posedge clk);
    settle();
    check_levels();
    if (queue[3].size() != 2) fail($sformatf("target 3 refilled to %0d", queue[3].size()));

    // a time break empties everything, and the rest of each ring comes in
    @(posedge clk);
    break_now = 1;
    repeat (2) @(posedge clk);
    settle();
    check_levels();
    for (int t = 0; t < NT; t++) begin
      if (queue[t].size() != (t == 3 ? 0 : 2)) begin
        fail($sformatf("target %0d holds %0d after the break", t, queue[t].size()));
      end
    end
    check_counters();
  endtask

  task automatic test_registers();
    logic [31:0] data;
    bit          error;
    reg_expect(FETCH_COUNT, 32'd0);
    reg_expect(ENTRY_COUNT, 32'd0);
    reg_expect(ERROR_COUNT, 32'd0);
    reg_expect(LEVEL_TARGET, 32'd0);
    reg_expect(LEVEL_TARGET, 32'hffff_ff27, 0, 1);
    reg_expect(LEVEL_TARGET, 32'h27);
    reg_expect(LEVEL, 32'd0);
    reg_expect(FETCH_COUNT, 32'd1, 1, 1);
    reg_expect(ENTRY_COUNT, 32'd1, 1, 1);
    reg_expect(ERROR_COUNT, 32'd1, 1, 1);
    reg_expect(LEVEL, 32'd1, 1, 1);
    for (logic [15:0] offset = 16'h14; offset < 16'h100; offset += 4) begin
      reg_access(0, 16'h0600 + offset, 0, data, error);
      if (!error) fail($sformatf("read 0x%04h accepted", 16'h0600 + offset));
      reg_access(1, 16'h0600 + offset, 0, data, error);
      if (!error) fail($sformatf("write 0x%04h accepted", 16'h0600 + offset));
    end

    // the level of a target with one request in flight and one resting
    enable_all(0);
    enable_want[2] = 1;
    repeat (60) @(posedge clk);
    reg_expect(LEVEL_TARGET, 32'd2, 0, 1);
    reg_access(0, LEVEL, 0, data, error);
    if (data[9] != 1 || data[2:0] != 0) fail($sformatf("empty ring: level 0x%0h", data));
    ring[2].push_back(new_segment(2));
    repeat (2000) @(posedge clk);
    settle();
    reg_access(0, LEVEL, 0, data, error);
    if (data[2:0] != 1) fail($sformatf("one segment: level 0x%0h", data));
    check_counters();
  endtask

  task automatic test_reset();
    logic [31:0] data;
    bit          error;
    run_cycles = 3000;
    enable_all(1);
    posting_on = 1;
    clients_on = 1;
    repeat (run_cycles) @(posedge clk);

    // reset in mid-traffic; the stub reader is reset with the core
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    clients_on    = 0;
    fetches       = 0;
    entries_taken = 0;
    fetch_errors  = 0;
    @(posedge clk);
    rst_n <= 1'b1;
    reg_access(0, FETCH_COUNT, 0, data, error, 1);
    if (error || data != 0) fail($sformatf("fetch count %0d in the first cycle after reset", data));
    check_levels();
    clients_on = 1;
    repeat (run_cycles) @(posedge clk);
    settle();
    check_levels();
    check_counters();
    if (lookups_present < 100) fail("too little traffic after reset");
  endtask

  initial begin
    errors = 0;
    cycles = 0;
    posted = 0;
    fetches = 0;
    entries_taken = 0;
    fetch_errors = 0;
    dropped_requests = 0;
    pops_together = 0;
    pop_meets_commit = 0;
    double_pops = 0;
    lookups_checked = 0;
    lookups_present = 0;
    clients_on = 0;
    posting_on = 0;
    break_now = 0;
    reg_req_valid = 1'b0;
    reg_req_write = 1'b0;
    reg_req_addr = '0;
    reg_req_wdata = '0;
    target_enable = '0;
    seg_req_target = '0;
    seg_pop_target = '0;
    rd_data = '0;
    for (int t = 0; t < NT; t++) begin
      ring_stopped[t] = 0;
      enable_want[t]  = 0;
      enable_hold[t]  = 0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "traffic";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("run_cycles=%d", run_cycles)) run_cycles = 40000;
    if (!$value$plusargs("error_pct=%d", error_pct)) error_pct = 0;
    if (!$value$plusargs("toggle_per_mille=%d", toggle_per_mille)) toggle_per_mille = 0;
    if (!$value$plusargs("break_per_mille=%d", break_per_mille)) break_per_mille = 0;
    if (!$value$plusargs("pop_pct=%d", pop_pct)) pop_pct = 5;

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test_name)
      "traffic":   run_traffic();
      "flush":     test_flush();
      "registers": test_registers();
      "reset":     test_reset();
      default:     fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (10) @(posedge clk);
    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL");
    end
    $finish;
  end

endmodule

// The L1/L5 build of the same testbench
module tb_pred_l1l5;
  tb_pred #(.L5_EN(1)) u_tb ();
endmodule
