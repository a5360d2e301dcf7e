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
  int                 read_latency;
  int                 flush_per_mille;
  int                 wake_pct;
  int                 done_with_last_pct;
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
  wire   [`CPG_IRQ_W-1:0] irq_event;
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

  logic               flush_valid;
  logic  [       5:0] flush_target;
  logic  [      31:0] flush_block;
  wire                flush_done;
  wire                skip_req_valid;
  logic               skip_req_ready;
  wire   [       7:0] skip_req_ring;
  logic               tail_wake_valid;
  logic  [       5:0] tail_wake_target;

  cpg_pred #(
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
      .target_enable   (target_enable),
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
      .seg_req_valid   (seg_req_valid),
      .seg_req_ready   (seg_req_ready),
      .seg_req_target  (seg_req_target),
      .seg_rsp_valid   (seg_rsp_valid),
      .seg_rsp_present (seg_rsp_present),
      .seg_rsp_data    (seg_rsp_data),
      .seg_pop_valid   (seg_pop_valid),
      .seg_pop_target  (seg_pop_target),
      .flush_valid     (flush_valid),
      .flush_target    (flush_target),
      .flush_block     (flush_block),
      .flush_done      (flush_done),
      .skip_req_valid  (skip_req_valid),
      .skip_req_ready  (skip_req_ready),
      .skip_req_ring   (skip_req_ring),
      .tail_wake_valid (tail_wake_valid),
      .tail_wake_target(tail_wake_target)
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
  // Model: rings in memory, the queues and the requests in flight
  // ---------------------------------------------------------------------------
  seg_t   ring           [NT] [$];
  bit     ring_stopped   [NT];
  int     ring_stop_cycle[NT];
  seg_t   queue          [NT] [$];
  longint next_start     [NT];
  int     posted;

  // Reader model. A request waits as long as its target is stalled, is then
  // picked and gets ready a few cycles later, and joins the requests in flight.
  // The ring is read in the ready cycle. As in the bus, no ring move is taken
  // from the cycle after a pick to the ready cycle, and a move that had to wait
  // for a pick holds further picks until it is taken. Once its latency
  // has passed it sends its beats, in request order but possibly before the
  // done of an earlier request, and its done 1 to 4 cycles after its last beat
  // and after every earlier done. An open request that reads nothing holds
  // back the beats of later ones until its done, which may come with the next
  // beat.
  localparam LIST = 8;

  bit          accept_busy;
  int          accept_target;
  int          accept_count;
  int          accept_wait;
  bit          accept_dropped;
  bit          accept_picked;
  bit          accept_flushed;
  int          stall_target;
  int          last_wait_cycle;

  int          read_head;
  int          read_open;
  int          read_target          [LIST];
  int          read_count           [LIST];
  bit          read_error           [LIST];
  bit          read_dropped         [LIST];
  bit          read_moved           [LIST];
  int          read_due             [LIST];
  int          read_beat            [LIST];
  int          read_done_at         [LIST];
  seg_t        read_entries         [LIST] [DEPTH];
  int          max_open;
  bit          in_reset;
  int          beats_early;
  int          beats_at_empty_done;
  int          dones_with_last;

  // a request whose done is in the next cycle, then its commit
  bit          ending_due;
  int          ending_target;
  bit          ending_dropped;
  seg_t        ending_entries       [   $];
  bit          commit_due;
  int          commit_target;
  bit          commit_dropped;
  seg_t        commit_entries       [   $];

  // flushes and ring moves
  bit          trim_due;
  int          trim_target;
  logic [31:0] trim_block;
  bit          flush_pending;
  int          flush_pending_target;
  int          flush_start_cycle;
  bit          flush_open;
  bit          done_expected;
  bit          skip_stall;
  int          flushes;
  int          flushes_broken;
  int          moves;
  int          trimmed;
  int          moved_requests;
  bit          move_now;
  bit          skip_waited;
  int          skip_wait;
  int          flush_valid_cycle;
  int          flush_answer_most;
  int          waiting_kept;
  int          waiting_dropped;

  // counts the registers must match
  int          fetches;
  int          entries_taken;
  int          fetch_errors;
  int          dropped_requests;
  int          pops_together;
  int          pop_meets_commit;
  int          double_pops;
  int          lookups_checked;
  int          lookups_present;

  // first commit of each target, for the fetch time
  bit          measure_on;
  int          first_commit         [  NT];

  // clients: client c owns targets t with t % 7 == c
  bit          clients_on;
  bit          break_now;
  bit          posting_on;
  bit          enable_want          [  NT];
  int          enable_hold          [  NT];
  logic [ 5:0] client_target        [  NC];
  bit          expect_present       [  NC] [    $];
  seg_t        expect_data          [  NC] [    $];
  int          expect_target        [  NC] [    $];
  bit          pop_next             [  NC];
  int          pop_which            [  NC];
  int          lookup_requests      [   $];
  int          pop_requests         [   $];
  int          wake_requests        [   $];
  bit          flush_req;
  int          flush_req_target;
  logic [31:0] flush_req_block;
  bit          flush_req_break;

  function automatic bit is_l5(int t);
    return L5_EN && t >= 24 && t < NUM_CH;
  endfunction

  // switch tracking index of a segment
  function automatic logic [63:0] switch_index(int t, seg_t seg);
    return is_l5(t) ? seg[63:0] : {1'b0, seg[63:1]};
  endfunction

  function automatic bit at_or_after(int t, seg_t seg, logic [31:0] block);
    logic [63:0] distance;
    distance = switch_index(t, seg) - {22'd0, block, 10'd0};
    return !distance[63];
  endfunction

  // receiver count of a switch tracking index
  function automatic logic [63:0] start_of(int t, logic [63:0] index);
    return is_l5(t) ? index : {index[62:0], 1'b0};
  endfunction

  // Segments of one ring follow each other in switch order
  function automatic seg_t new_segment(int t);
    seg_t s;
    posted++;
    s = {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
    next_start[t] += 2 * $urandom_range(1, 3000);
    s[63:0]  = 64'(next_start[t]);
    s[79:64] = 16'(posted);
    s[85:80] = 6'(t);
    return s;
  endfunction

  function automatic seg_t segment_at(int t, logic [63:0] index);
    seg_t s;
    s = new_segment(t);
    s[63:0] = start_of(t, index);
    next_start[t] = longint'(s[63:0]);
    return s;
  endfunction

  function automatic int owned_target(int c);
    int choices = (NT - 1 - c) / NC + 1;
    return c + NC * $urandom_range(0, choices - 1);
  endfunction

  // a request of the target loses its entries in this cycle
  function automatic bit killed(int t);
    return !target_enable[t] || time_break || (flush_valid && int'(flush_target) == t);
  endfunction

  // a request waiting for ready loses its entries in this cycle
  function automatic bit waiting_killed(int t);
    return !target_enable[t] || time_break;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_step();
    end else begin
      in_reset = 0;
      step();
    end
  end

  task automatic reset_step();
    accept_busy = 0;
    skip_waited = 0;
    skip_wait   = 0;
    read_open   = 0;
    read_head   = 0;
    rd_req_ready   <= 1'b0;
    rd_data_valid  <= 1'b0;
    rd_data_last   <= 1'b0;
    rd_done_valid  <= 1'b0;
    rd_done_count  <= '0;
    rd_done_error  <= 1'b0;
    seg_req_valid  <= '0;
    seg_pop_valid  <= '0;
    skip_req_ready <= 1'b0;
    ending_due = 0;
    commit_due = 0;
    trim_due = 0;
    flush_pending = 0;
    flush_open = 0;
    done_expected = 0;
    for (int t = 0; t < NT; t++) queue[t].delete();
    for (int c = 0; c < NC; c++) begin
      expect_present[c].delete();
      expect_data[c].delete();
      expect_target[c].delete();
      pop_next[c] = 0;
    end
    if (in_reset && (skip_req_valid === 1'b1 || flush_done === 1'b1)) begin
      fail("ring move or flush answer in reset");
    end
    in_reset = 1;
  endtask

  // One cycle: the events of the cycle that just ended, in the order the
  // queues take them, then the stimulus of the next cycle.
  task automatic step();
    int pops_this_cycle;
    bit flushed[NT];

    // disabled targets and time breaks empty the queues
    for (int t = 0; t < NT; t++) begin
      flushed[t] = !target_enable[t] || time_break;
      if (flushed[t]) queue[t].delete();
    end

    // the trim of a flush seen in the cycle before goes first
    if (trim_due) begin
      seg_t kept[$];
      for (int i = 0; i < queue[trim_target].size(); i++) begin
        if (at_or_after(trim_target, queue[trim_target][i], trim_block)) begin
          trimmed++;
        end else begin
          kept.push_back(queue[trim_target][i]);
        end
      end
      queue[trim_target] = kept;
      trim_due = 0;
    end
    if (flush_valid && !time_break) begin
      trim_due    = 1;
      trim_target = int'(flush_target);
      trim_block  = flush_block;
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
        if (measure_on && first_commit[commit_target] < 0 && commit_entries.size() > 0) begin
          first_commit[commit_target] = cycles;
        end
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
      if (killed(ending_target)) ending_dropped = 1;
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

    flush_step();
    dma_step();
    skip_step();
    client_step();
  endtask

  // Flush answers and ring moves. The move is asked for in the cycle after
  // the flush.
  task automatic flush_step();
    if (flush_done !== done_expected) begin
      fail($sformatf("flush_done %0d, expected %0d", flush_done, done_expected));
    end
    if (flush_done) begin
      flush_open = 0;
      if (cycles - flush_valid_cycle > flush_answer_most) begin
        flush_answer_most = cycles - flush_valid_cycle;
      end
    end
    done_expected = 0;
    move_now = skip_req_valid && skip_req_ready;

    if (skip_req_valid) begin
      if (!flush_pending) begin
        fail("ring move without a flush");
      end else if (int'(skip_req_ring) != flush_pending_target) begin
        fail($sformatf("ring move of ring %0d, flush of %0d", skip_req_ring, flush_pending_target));
      end
    end else if (flush_pending && cycles > flush_start_cycle) begin
      fail($sformatf("flush of target %0d: no ring move asked", flush_pending_target));
    end

    if (skip_req_valid && skip_req_ready) begin
      int t;
      t = int'(skip_req_ring);
      ring[t].delete();
      for (int n = 0; n < read_open; n++) begin
        int i;
        i = (read_head + n) % LIST;
        if (read_target[i] == t) begin
          read_moved[i] = 1;
          moved_requests++;
        end
      end
      moves++;
      done_expected = 1;
      flush_pending = 0;
    end else if (flush_pending && time_break) begin
      done_expected = 1;
      flush_pending = 0;
      flushes_broken++;
    end

    if (flush_valid) begin
      flushes++;
      flush_valid_cycle = cycles;
      if (accept_busy && accept_target == int'(flush_target)) accept_flushed = 1;
      if (flush_pending) fail("flush while another one is pending");
      if (time_break) begin
        done_expected = 1;
        flushes_broken++;
      end else begin
        flush_pending        = 1;
        flush_pending_target = int'(flush_target);
        flush_start_cycle    = cycles;
      end
    end
  endtask

  // The bus side of a move: never in the cycles from a pick to its ready, and
  // after a random wait of at most a few cycles, or held while skip_stall is set
  task automatic skip_step();
    bit asking;
    asking = accept_busy && accept_picked;
    if (!skip_req_valid || move_now) begin
      skip_waited = 0;
      skip_wait   = 0;
    end else begin
      skip_wait++;
      if (asking) skip_waited = 1;
    end
    skip_req_ready <= !asking && !skip_stall && (skip_wait >= 4 || $urandom_range(0, 2) == 0);
  endtask

  task automatic send_beat(int i);
    seg_t entry;
    entry = read_entries[i][read_beat[i]/2];
    rd_data_valid <= 1'b1;
    rd_data       <= (read_beat[i] % 2 == 0) ? entry[127:0] : entry[255:128];
    rd_data_last  <= (read_beat[i] == 2 * read_count[i] - 1);
    if (i != read_head) beats_early++;
    read_beat[i]++;
    if (read_beat[i] == 2 * read_count[i]) begin
      // the done may also come with the last beat
      if ($urandom_range(0, 99) < done_with_last_pct) begin
        read_done_at[i] = cycles;
      end else begin
        read_done_at[i] = cycles + $urandom_range(1, 4);
      end
    end
  endtask

  task automatic send_done(int i);
    int t;
    t = read_target[i];
    rd_done_valid <= 1'b1;
    rd_done_count <= 5'(read_count[i]);
    rd_done_error <= read_error[i];
    if (read_error[i]) begin
      fetch_errors++;
      if (!ring_stopped[t]) begin
        ring_stopped[t]    = 1;
        ring_stop_cycle[t] = cycles;
      end
    end else if (!read_moved[i]) begin
      for (int n = 0; n < read_count[i]; n++) void'(ring[t].pop_front());
    end
    ending_due     = 1;
    ending_target  = t;
    ending_dropped = read_dropped[i] || read_error[i];
    ending_entries.delete();
    for (int n = 0; n < read_count[i]; n++) ending_entries.push_back(read_entries[i][n]);
    read_head = (read_head + 1) % LIST;
    read_open--;
  endtask

  // The reader takes no request while a request that read nothing is owed its done
  function automatic bit empty_owed();
    empty_owed = 0;
    for (int n = 0; n < read_open; n++) begin
      if (read_count[(read_head+n)%LIST] == 0) empty_owed = 1;
    end
  endfunction

  // Reader: acceptance, latency, beats with gaps, dones and errors
  task automatic dma_step();
    rd_req_ready  <= 1'b0;
    rd_data_valid <= 1'b0;
    rd_data_last  <= 1'b0;
    rd_done_valid <= 1'b0;

    if (accept_busy && waiting_killed(accept_target)) accept_dropped = 1;
    for (int n = 0; n < read_open; n++) begin
      int i;
      i = (read_head + n) % LIST;
      if (killed(read_target[i])) read_dropped[i] = 1;
    end

    // acceptance
    if (!accept_busy) begin
      if (rd_req_valid) begin
        accept_busy    = 1;
        accept_target  = int'(rd_req_ring);
        accept_count   = int'(rd_req_count);
        accept_dropped = waiting_killed(accept_target);
        accept_picked  = 0;
        accept_flushed = flush_valid && int'(flush_target) == accept_target;
        accept_wait    = $urandom_range(0, 3);
        if (accept_count == 0 || accept_count > DEPTH - queue[accept_target].size()) begin
          fail($sformatf(
               "request for %0d entries of target %0d, which holds %0d",
               accept_count,
               accept_target,
               queue[accept_target].size()
               ));
        end
        if (read_open >= `CPG_PRED_INFLIGHT) fail("request beyond four in flight");
        if (flush_pending && accept_target == flush_pending_target &&
            cycles > flush_start_cycle) begin
          fail($sformatf("request of target %0d while its flush holds it", accept_target));
        end
        for (int n = 0; n < read_open; n++) begin
          if (read_target[(read_head+n)%LIST] == accept_target) begin
            fail($sformatf("second request for target %0d in flight", accept_target));
          end
        end
      end
    end else if (rd_req_ready) begin
      int i;
      i = (read_head + read_open) % LIST;
      fetches++;
      // taken before the move of a flush of its target: dropped
      if (move_now) fail("ready in the cycle of a ring move");
      read_target[i]  = accept_target;
      read_dropped[i] = accept_dropped ||
          (flush_pending && flush_pending_target == accept_target);
      read_moved[i]   = 0;
      if (accept_flushed) begin
        if (read_dropped[i]) waiting_dropped++;
        else waiting_kept++;
      end
      if (ring_stopped[accept_target]) begin
        read_count[i] = 0;
        read_error[i] = 1;
      end else begin
        read_count[i] = (ring[accept_target].size() < accept_count) ?
            ring[accept_target].size() : accept_count;
        read_error[i] = (read_count[i] > 0) && ($urandom_range(0, 99) < error_pct);
        for (int n = 0; n < read_count[i]; n++) read_entries[i][n] = ring[accept_target][n];
      end
      read_due[i]   = cycles + ((read_latency > 0) ? read_latency : $urandom_range(1, 20));
      read_beat[i]    = 0;
      // a request that reads nothing is done once the earlier ones are
      read_done_at[i] = (read_count[i] == 0) ? cycles + $urandom_range(1, 4) : -1;
      read_open++;
      if (read_open > max_open) max_open = read_open;
      accept_busy = 0;
    end else if (!accept_picked && (accept_target == stall_target || empty_owed() ||
                                    (skip_req_valid && skip_waited))) begin
      last_wait_cycle = cycles;
    end else begin
      last_wait_cycle = cycles;
      accept_picked   = 1;
      if (accept_wait == 0) begin
        rd_req_ready <= 1'b1;
      end else begin
        accept_wait--;
      end
    end

    // answers: a due done first, then a beat, then a done that came due with
    // that beat
    begin
      bit done_sent;
      bit empty_before;
      done_sent = 0;
      empty_before = 0;
      if (read_open > 0 && read_done_at[read_head] >= 0 &&
          read_beat[read_head] == 2 * read_count[read_head] && cycles >= read_done_at[read_head]) begin
        empty_before = (read_count[read_head] == 0);
        send_done(read_head);
        done_sent = 1;
      end
      for (int n = 0; n < read_open; n++) begin
        int i;
        i = (read_head + n) % LIST;
        if (read_count[i] == 0) break;
        if (read_beat[i] < 2 * read_count[i]) begin
          if (cycles >= read_due[i] && $urandom_range(0, 3) != 0) begin
            send_beat(i);
            if (empty_before) beats_at_empty_done++;
          end
          break;
        end
      end
      if (!done_sent && read_open > 0 && read_done_at[read_head] == cycles &&
          read_beat[read_head] == 2 * read_count[read_head] && read_count[read_head] > 0) begin
        send_done(read_head);
        dones_with_last++;
      end
    end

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
        // the test's own lookups go through the last client
        if (!clients_on && c == NC - 1 && lookup_requests.size() > 0) begin
          seg_req_valid[c] <= 1'b1;
          seg_req_target[c*6+:6] <= 6'(lookup_requests.pop_front());
        end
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
    if (!clients_on && pop_requests.size() > 0) begin
      seg_pop_valid[NC-1] <= 1'b1;
      seg_pop_target[(NC-1)*6+:6] <= 6'(pop_requests.pop_front());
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

  // Enables, time breaks, flushes, TAIL wakes and ring posting
  always @(posedge clk) begin
    if (!rst_n) begin
      time_break      <= 1'b0;
      flush_valid     <= 1'b0;
      tail_wake_valid <= 1'b0;
      flush_req = 0;
      wake_requests.delete();
    end else begin
      time_break <= break_now || (clients_on && ($urandom_range(0, 999) < break_per_mille));
      break_now = 0;

      // random flushes name a block at or next to one of the target's segments
      if (clients_on && !flush_open && !flush_req && $urandom_range(0, 999) < flush_per_mille) begin
        int   t;
        seg_t known[$];
        t                = $urandom_range(0, NUM_CH - 1);
        known            = {queue[t], ring[t]};
        flush_req        = 1;
        flush_req_target = t;
        flush_req_block  = $urandom();
        flush_req_break  = 0;
        if (known.size() > 0) begin
          flush_req_block = 32'(switch_index(t, known[$urandom_range(0, known.size()-1)]) >> 10) +
              32'($urandom_range(0, 1));
        end
      end
      flush_valid <= flush_req;
      if (flush_req) begin
        flush_target <= 6'(flush_req_target);
        flush_block  <= flush_req_block;
        if (flush_req_break) time_break <= 1'b1;
        flush_open = 1;
        flush_req  = 0;
      end

      tail_wake_valid <= 1'b0;
      if (wake_requests.size() > 0) begin
        tail_wake_valid  <= 1'b1;
        tail_wake_target <= 6'(wake_requests.pop_front());
      end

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
          if ($urandom_range(0, 99) < wake_pct && wake_requests.size() < 4)
            wake_requests.push_back(t);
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
    while (accept_busy || read_open > 0 || rd_req_valid || ending_due || commit_due || flush_open ||
           flush_req || wake_requests.size() > 0) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  // Wait until the model has no request in flight, without the retry tick
  task automatic quiet();
    repeat (8) @(posedge clk);
    while (accept_busy || read_open > 0 || rd_req_valid || ending_due || commit_due ||
           wake_requests.size() > 0) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  function automatic bit reading(int t);
    for (int n = 0; n < read_open; n++) if (read_target[(read_head+n)%LIST] == t) return 1;
    return 0;
  endfunction

  // Wait until no request of the target is in flight
  task automatic quiet_target(int t);
    bit busy;
    do begin
      @(posedge clk);
      busy = (accept_busy && accept_target == t) || (ending_due && ending_target == t) ||
          (commit_due && commit_target == t);
      if (reading(t)) busy = 1;
    end while (busy);
    repeat (4) @(posedge clk);
  endtask

  task automatic check_level(int t);
    logic [31:0] data;
    bit          error;
    reg_expect(LEVEL_TARGET, 32'(t), 0, 1);
    reg_access(0, LEVEL, 0, data, error);
    if (error || data[2:0] != 3'(queue[t].size())) begin
      fail($sformatf("target %0d: level 0x%0h, expected %0d entries", t, data, queue[t].size()));
    end
  endtask

  task automatic check_levels();
    for (int t = 0; t < NT; t++) check_level(t);
  endtask

  // Counters are read with every target disabled, so no fetch is running
  task automatic check_counters();
    enable_all(0);
    settle();
    reg_expect(FETCH_COUNT, 32'(fetches));
    reg_expect(ENTRY_COUNT, 32'(entries_taken));
    reg_expect(ERROR_COUNT, 32'(fetch_errors));
  endtask

  // A lookup through the last client, checked against the model
  task automatic lookup(int t);
    int checked;
    checked = lookups_checked;
    lookup_requests.push_back(t);
    repeat (20) @(posedge clk);
    if (lookups_checked != checked + 1) fail($sformatf("lookup of target %0d not answered", t));
  endtask

  task automatic send_flush(int t, logic [31:0] block, bit with_break = 0);
    flush_req_target = t;
    flush_req_block  = block;
    flush_req_break  = with_break;
    flush_req        = 1;
    while (flush_req) @(posedge clk);
  endtask

  task automatic wait_flush_done(int limit = 2000);
    int waited;
    waited = 0;
    while (flush_open || flush_req) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("flush not answered in %0d cycles", limit));
        break;
      end
    end
  endtask

  // Wait until the model's queue of the target holds the count
  task automatic wait_level(int t, int count, int limit);
    int waited;
    waited = 0;
    while (queue[t].size() != count) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("target %0d holds %0d, expected %0d", t, queue[t].size(), count));
        break;
      end
    end
  endtask

  // Empty a target's queue by disabling it for a few cycles
  task automatic empty_target(int t);
    enable_want[t] = 0;
    repeat (4) @(posedge clk);
    enable_want[t] = 1;
    repeat (4) @(posedge clk);
  endtask

  task automatic enable_all(bit on);
    for (int t = 0; t < NT; t++) begin
      enable_want[t] = on;
      enable_hold[t] = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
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
    $display("         %0d flushes (%0d cut short), %0d segments trimmed, %0d moved requests",
             flushes, flushes_broken, trimmed, moved_requests);
    $display("         %0d requests waiting at a flush kept, %0d dropped, longest answer %0d cycles",
             waiting_kept, waiting_dropped, flush_answer_most);
    $display("         at most %0d requests in flight, %0d beats before an earlier done", max_open,
             beats_early);
    $display("         %0d beats with an empty done, %0d last beats with their done",
             beats_at_empty_done, dones_with_last);
    if (done_with_last_pct > 0 && dones_with_last == 0) fail("no done with its last beat");
    if (beats_early == 0) fail("no beat before an earlier done");
    if (lookups_present < 200 || entries_taken < 100) fail("too little traffic");
    if (pops_together == 0 || pop_meets_commit == 0) fail("pop cases not reached");
    if (error_pct > 0 && fetch_errors == 0) fail("no error injected");
    if (toggle_per_mille > 0 && dropped_requests == 0) fail("no request dropped");
    if (max_open != `CPG_PRED_INFLIGHT) fail($sformatf("at most %0d requests in flight", max_open));
    if (flush_per_mille > 0 && (moves < 5 || trimmed < 5)) fail("too few flushes");
  endtask

  task automatic test_flush();
    // fill, disable one target: flushed at once, lookups empty, refilled on enable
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
    read_latency = 400;
    while (!(read_open > 0 && read_target[read_head] == 2)) @(posedge clk);
    reg_access(0, LEVEL, 0, data, error);
    if (data[8] != 1) fail($sformatf("request in flight: level 0x%0h", data));
    repeat (1000) @(posedge clk);
    settle();
    reg_access(0, LEVEL, 0, data, error);
    if (data[2:0] != 1 || data[8] != 0) fail($sformatf("one segment: level 0x%0h", data));
    read_latency = 0;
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

  // Channel targets of both bands: the first and last channel of each band
  function automatic void flush_targets(ref int targets[$]);
    targets = {0, 5, 23};
    if (L5_EN) targets = {targets, 24, 30, 35};
  endfunction

  // Fill target t with n segments of which the first kept switch before the
  // block, with the switches next to the block's first sample, and flush it
  task automatic flush_case(int t, int n, int kept, logic [31:0] block, int extra);
    logic [63:0] first;
    first = {22'd0, block, 10'd0};
    empty_target(t);
    ring[t].delete();
    for (int i = 0; i < n + extra; i++) begin
      logic [63:0] index;
      if (i < kept) begin
        // the last kept segment switches on the sample before the block
        index = first - {32'd0, 32'(2 * (kept - i))} + (is_l5(t) ? 64'd0 : 64'd1);
      end else begin
        index = first + {32'd0, 32'(3000 * (i - kept))};
      end
      ring[t].push_back(segment_at(t, index));
    end
    wake_requests.push_back(t);
    wait_level(t, n, 400);
    quiet();
    check_level(t);

    send_flush(t, block);
    wait_flush_done();
    if (queue[t].size() != kept) begin
      fail($sformatf("target %0d: %0d of %0d kept, expected %0d", t, queue[t].size(), n, kept));
    end
    if (ring[t].size() != 0) fail("ring not moved");
    check_level(t);
    if (kept > 0) lookup(t);

    // what software writes after the answer is fetched
    ring[t].push_back(segment_at(t, first + 64'd4000));
    wake_requests.push_back(t);
    wait_level(t, (kept < DEPTH) ? kept + 1 : kept, 400);
    quiet();
    check_level(t);
    lookup(t);
  endtask

  task automatic test_aiding_flush();
    int targets[$];
    flush_targets(targets);
    enable_all(1);
    repeat (1200) @(posedge clk);
    quiet();
    for (int round = 0; round < 3; round++) begin
      foreach (targets[i]) begin
        for (int n = 0; n <= DEPTH; n++) begin
          for (int kept = 0; kept <= n; kept++) begin
            flush_case(targets[i], n, kept, $urandom_range(32'h0010_0000, 32'h7fff_0000),
                       (n == DEPTH) ? 2 : 0);
          end
        end
      end
    end
    $display("flush: %0d flushes, %0d ring moves, %0d segments trimmed", flushes, moves, trimmed);
    if (moves != flushes) fail("a flush without its ring move");
    check_counters();
  endtask

  // A flush meeting a request in flight, then one waiting for ready
  task automatic test_flush_in_flight();
    int targets[$];
    int t;
    flush_targets(targets);
    enable_all(1);
    repeat (1200) @(posedge clk);
    quiet();
    foreach (targets[i]) begin
      logic [31:0] block;
      logic [63:0] first;
      t = targets[i];
      block = $urandom_range(32'h0010_0000, 32'h7fff_0000);
      first = {22'd0, block, 10'd0};

      // four queued, two popped; the refill is in flight when the flush comes
      read_latency = 300;
      empty_target(t);
      ring[t].delete();
      ring[t].push_back(segment_at(t, first - 64'd6000));
      ring[t].push_back(segment_at(t, first - 64'd4000));
      ring[t].push_back(segment_at(t, first - 64'd2000));
      ring[t].push_back(segment_at(t, first));
      ring[t].push_back(segment_at(t, first + 64'd2000));
      ring[t].push_back(segment_at(t, first + 64'd4000));
      wake_requests.push_back(t);
      wait_level(t, DEPTH, 6000);
      quiet_target(t);
      pop_requests.push_back(t);
      pop_requests.push_back(t);
      while (!reading(t)) @(posedge clk);
      repeat (20) @(posedge clk);
      send_flush(t, block);
      wait_flush_done();
      if (queue[t].size() != 1)
        fail($sformatf("target %0d kept %0d, expected 1", t, queue[t].size()));
      quiet_target(t);
      check_level(t);
      lookup(t);

      // A request waiting for ready does not hold the move back. It is taken
      // after the move and reads the segment software writes after the answer.
      read_latency = 0;
      stall_target = t;
      pop_requests.push_back(t);
      while (!(accept_busy && accept_target == t)) @(posedge clk);
      repeat (5) @(posedge clk);
      send_flush(t, block - 32'd8);
      wait_flush_done(40);
      ring[t].push_back(segment_at(t, first + 64'd6000));
      repeat (50) @(posedge clk);
      stall_target = -1;
      quiet_target(t);
      if (queue[t].size() != 1)
        fail($sformatf("target %0d kept %0d, expected 1", t, queue[t].size()));
      check_level(t);
      lookup(t);

      // the target fetches normally again
      ring[t].push_back(segment_at(t, first + 64'd8000));
      wake_requests.push_back(t);
      wait_level(t, 2, 400);
      quiet_target(t);
      check_level(t);
    end
    read_latency = 0;
    $display("flush in flight: %0d flushes, %0d moved requests, %0d dropped", flushes,
             moved_requests, dropped_requests);
    if (moved_requests < targets.size()) fail("too few requests met a ring move");
    if (waiting_kept < targets.size()) fail("too few waiting requests taken after a move");
    check_counters();
  endtask

  // A flush of a target that is about to be picked: a queue of four with more
  // segments in its ring loses one to a pop, and the flush follows the pop
  // after 0 to 15 cycles, so some flush comes just after the pick.
  task automatic test_flush_pick();
    int targets[$];
    flush_targets(targets);
    enable_all(1);
    repeat (1200) @(posedge clk);
    quiet();
    foreach (targets[i]) begin
      int t;
      t = targets[i];
      for (int d = 0; d < 16; d++) begin
        logic [63:0] first;
        empty_target(t);
        ring[t].delete();
        first = switch_index(t, new_segment(t));
        for (int k = 0; k < 8; k++) ring[t].push_back(segment_at(t, first + 64'(4096 * k)));
        wake_requests.push_back(t);
        wait_level(t, DEPTH, 2000);
        quiet_target(t);
        pop_requests.push_back(t);
        while (pop_requests.size() > 0) @(posedge clk);
        repeat (d) @(posedge clk);
        send_flush(t, 32'((first + 64'(4096 * 12)) >> 10));
        wait_flush_done();
        quiet_target(t);
        if (ring[t].size() != 0) fail("ring not moved");
        check_level(t);
      end
    end
    $display("flush at a pick: %0d flushes, %0d moved requests, %0d waiting kept, %0d dropped",
             flushes, moved_requests, waiting_kept, waiting_dropped);
    check_counters();
  endtask

  // A flush while a request of the target waits 100 to 500 cycles for ready.
  // The flush is answered within a few cycles, software then writes new
  // segments, and the request taken after the move brings them in behind the
  // segments the trim kept. Every segment written after the answer must reach
  // the queue in order.
  task automatic test_flush_wait();
    int targets[$];
    flush_targets(targets);
    enable_all(1);
    repeat (1200) @(posedge clk);
    quiet();
    for (int round = 0; round < 4; round++) begin
      foreach (targets[i]) begin
        int t;
        int kept;
        int added;
        int hold;
        int start;
        logic [31:0] block;
        logic [63:0] first;
        t     = targets[i];
        kept  = $urandom_range(0, DEPTH - 1);
        added = $urandom_range(1, 6);
        hold  = $urandom_range(100, 500);
        block = $urandom_range(32'h0010_0000, 32'h7fff_0000);
        first = {22'd0, block, 10'd0};

        // kept segments switch before the block, the rest at or after it
        empty_target(t);
        ring[t].delete();
        for (int k = 0; k < DEPTH + 2; k++) begin
          logic [63:0] index;
          if (k < kept) index = first - {32'd0, 32'(2000 * (kept - k))};
          else index = first + {32'd0, 32'(2000 * (k - kept))};
          ring[t].push_back(segment_at(t, index));
        end
        wake_requests.push_back(t);
        wait_level(t, DEPTH, 2000);
        quiet_target(t);

        // a pop makes room, and the refill waits for ready
        stall_target = t;
        pop_requests.push_back(t);
        while (!(accept_busy && accept_target == t)) @(posedge clk);
        if (kept > 0) kept--;
        repeat ($urandom_range(0, 20)) @(posedge clk);
        start = cycles;
        send_flush(t, block);
        wait_flush_done(40);
        if (cycles - start > 40) fail($sformatf("flush answered after %0d cycles", cycles - start));
        if (queue[t].size() != kept) begin
          fail($sformatf("target %0d kept %0d, expected %0d", t, queue[t].size(), kept));
        end

        // software's segments after the answer, read by the waiting request
        for (int k = 0; k < added; k++) begin
          ring[t].push_back(segment_at(t, first + {32'd0, 32'(4096 * (k + 20))}));
        end
        if ($urandom_range(0, 1) == 0) wake_requests.push_back(t);
        while (cycles - start < hold) @(posedge clk);
        stall_target = -1;
        wait_level(t, (kept + added < DEPTH) ? kept + added : DEPTH, 4000);
        quiet_target(t);
        check_level(t);

        // every added segment comes through, in order
        while (ring[t].size() > 0 || queue[t].size() > 0) begin
          lookup(t);
          pop_requests.push_back(t);
          while (pop_requests.size() > 0) @(posedge clk);
          if (ring[t].size() > 0) wake_requests.push_back(t);
          repeat (60) @(posedge clk);
          quiet_target(t);
        end
        check_level(t);
      end
    end
    $display("flush while a request waits: %0d flushes, %0d waiting requests kept, %0d dropped",
             flushes, waiting_kept, waiting_dropped);
    $display("longest flush answer %0d cycles", flush_answer_most);
    if (waiting_kept < 4 * targets.size()) fail("waiting requests not taken after the move");
    if (moves != flushes) fail("a flush without its ring move");
    check_counters();
  endtask

  // A time break cuts a flush short at once
  task automatic test_flush_break();
    int targets[$];
    int t;
    int moves_before;
    flush_targets(targets);
    enable_all(1);
    repeat (1200) @(posedge clk);
    quiet();
    moves_before = moves;
    foreach (targets[i]) begin
      logic [31:0] block;
      logic [63:0] first;
      t = targets[i];
      block = $urandom_range(32'h0010_0000, 32'h7fff_0000);
      first = {22'd0, block, 10'd0};

      // in the cycle of the flush
      ring[t].push_back(segment_at(t, first + 64'd2000));
      wake_requests.push_back(t);
      wait_level(t, 1, 400);
      quiet();
      send_flush(t, block, 1);
      wait_flush_done(4);
      quiet();

      // while the move waits for the bus
      ring[t].push_back(segment_at(t, first + 64'd4000));
      wake_requests.push_back(t);
      wait_level(t, 1, 400);
      quiet();
      skip_stall = 1;
      send_flush(t, block);
      repeat (30) @(posedge clk);
      if (!skip_req_valid) fail("no ring move asked");
      break_now = 1;
      wait_flush_done(8);
      skip_stall = 0;
      quiet();

      // while a request of the target waits for ready
      ring[t].push_back(segment_at(t, first + 64'd6000));
      wake_requests.push_back(t);
      wait_level(t, 1, 400);
      quiet();
      stall_target = t;
      skip_stall = 1;
      pop_requests.push_back(t);
      while (!(accept_busy && accept_target == t)) @(posedge clk);
      send_flush(t, block);
      repeat (20) @(posedge clk);
      if (!skip_req_valid) fail("no ring move asked while a request waits");
      break_now = 1;
      wait_flush_done(8);
      skip_stall = 0;
      stall_target = -1;
      quiet();
      if (queue[t].size() != 0) fail($sformatf("target %0d holds %0d", t, queue[t].size()));

      // the target fetches normally
      ring[t].push_back(segment_at(t, first + 64'd8000));
      wake_requests.push_back(t);
      wait_level(t, 1, 400);
      quiet();
      check_level(t);
      empty_target(t);
    end
    $display("flush at a time break: %0d flushes, %0d cut short", flushes, flushes_broken);
    if (flushes_broken != 3 * targets.size()) fail("flushes not cut short");
    if (moves != moves_before) fail("ring moved by a flush cut short");
    check_counters();
  endtask

  // A TAIL write wakes a resting target without the retry tick
  task automatic test_tail_wake();
    logic [31:0] data;
    bit          error;
    int          worst;
    // one target at a time, so no other request stands in the way
    enable_all(0);
    repeat (1200) @(posedge clk);
    quiet();
    worst = 0;
    for (int k = 0; k < 16; k++) begin
      int t;
      int waited;
      t = (5 * k) % NT;
      enable_want[t] = 1;
      repeat (4) @(posedge clk);
      quiet();
      repeat ($urandom_range(0, 1023)) @(posedge clk);
      reg_expect(LEVEL_TARGET, 32'(t), 0, 1);
      // a retry tick may have started requests of the targets enabled before,
      // and the reader takes no request behind an empty read whose done is
      // still owed, so the target may wait its turn before it comes to rest
      waited = 0;
      do begin
        quiet();
        reg_access(0, LEVEL, 0, data, error);
        waited++;
      end while ((data[8] || !data[9]) && waited < 400);
      if (data[9] != 1) fail($sformatf("target %0d not resting: level 0x%0h", t, data));

      // half of them with a request of the target in flight, whose short
      // answer must not put the target back to rest
      if (k % 2 == 1) begin
        read_latency   = 200;
        enable_want[t] = 0;
        repeat (4) @(posedge clk);
        enable_want[t] = 1;
        while (!reading(t)) @(posedge clk);
      end
      ring[t].push_back(new_segment(t));
      wake_requests.push_back(t);
      waited = 0;
      while (queue[t].size() == 0 && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      read_latency = 0;
      if (waited > worst) worst = waited;
      if (waited > ((k % 2 == 1) ? 460 : 60)) begin
        fail($sformatf("target %0d served %0d cycles after the wake", t, waited));
      end
      quiet();
      enable_want[t] = 0;
    end
    $display("TAIL wake: served at most %0d cycles after the wake", worst);
    check_counters();
  endtask

  // Every target given a segment at once, rings empty, reads at a fixed latency
  task automatic test_fetch_time();
    int worst;
    int worst_target;
    int start;
    enable_all(1);
    repeat (1200 + $urandom_range(0, 1023)) @(posedge clk);
    for (int t = 0; t < NT; t++) begin
      first_commit[t] = -1;
      ring[t].push_back(new_segment(t));
      wake_requests.push_back(t);
    end
    measure_on = 1;
    start = cycles;
    while (cycles - start <= 40000) begin
      int missing;
      missing = 0;
      for (int t = 0; t < NT; t++) if (first_commit[t] < 0) missing++;
      if (missing == 0) break;
      @(posedge clk);
    end
    measure_on = 0;
    worst = -1;
    worst_target = 0;
    for (int t = 0; t < NT; t++) begin
      int taken;
      taken = (first_commit[t] < 0) ? 40000 : first_commit[t] - start;
      if (taken > worst) begin
        worst = taken;
        worst_target = t;
      end
    end
    $display("fetch time: %0d targets, read latency %0d cycles, %0d requests in flight at most",
             NT, read_latency, max_open);
    $display("fetch time: worst %0d cycles (target %0d), required at most 16900", worst,
             worst_target);
    if (worst > 16900) fail("fetch time above 16900 cycles");
    if (max_open != `CPG_PRED_INFLIGHT) fail("fewer than four requests in flight");
    read_latency = 0;
    settle();
    check_levels();
    check_counters();
  endtask

  // Reset in the middle of a flush, then the first accesses
  task automatic test_reset_flush();
    logic [31:0] data;
    bit          error;
    int          t;
    enable_all(1);
    t = L5_EN ? 30 : 7;
    ring[t].push_back(new_segment(t));
    ring[t].push_back(new_segment(t));
    wake_requests.push_back(t);
    wait_level(t, 2, 2000);
    quiet();
    skip_stall = 1;
    send_flush(t, 32'(switch_index(t, queue[t][1]) >> 10));
    repeat (30) @(posedge clk);
    if (!skip_req_valid) fail("no ring move asked");

    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    fetches       = 0;
    entries_taken = 0;
    fetch_errors  = 0;
    skip_stall    = 0;
    @(posedge clk);
    rst_n <= 1'b1;
    reg_access(0, FETCH_COUNT, 0, data, error, 1);
    if (error || data != 0) fail($sformatf("fetch count %0d in the first cycle after reset", data));
    if (skip_req_valid || flush_done) fail("ring move or flush answer after reset");
    check_levels();

    // the queue is lost with the reset, and a new flush runs as usual
    ring[t].push_back(new_segment(t));
    ring[t].push_back(segment_at(t, switch_index(t, ring[t][0]) + 64'd4096));
    wake_requests.push_back(t);
    wait_level(t, 2, 2000);
    quiet();
    send_flush(t, 32'(switch_index(t, queue[t][1]) >> 10));
    wait_flush_done();
    if (queue[t].size() != 1)
      fail($sformatf("target %0d kept %0d, expected 1", t, queue[t].size()));
    check_level(t);
    check_counters();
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
    stall_target = -1;
    last_wait_cycle = 0;
    max_open = 0;
    beats_early = 0;
    beats_at_empty_done = 0;
    dones_with_last = 0;
    skip_stall = 0;
    flush_answer_most = 0;
    waiting_kept = 0;
    waiting_dropped = 0;
    flushes = 0;
    flushes_broken = 0;
    moves = 0;
    trimmed = 0;
    moved_requests = 0;
    measure_on = 0;
    reg_req_valid = 1'b0;
    reg_req_write = 1'b0;
    reg_req_addr = '0;
    reg_req_wdata = '0;
    target_enable = '0;
    seg_req_target = '0;
    seg_pop_target = '0;
    rd_data = '0;
    flush_valid = 1'b0;
    flush_target = '0;
    flush_block = '0;
    skip_req_ready = 1'b0;
    tail_wake_valid = 1'b0;
    tail_wake_target = '0;
    for (int t = 0; t < NT; t++) begin
      ring_stopped[t] = 0;
      enable_want[t]  = 0;
      enable_hold[t]  = 0;
      next_start[t]   = 2 * longint'($urandom_range(32'h0100_0000, 32'h7fff_ffff));
      first_commit[t] = -1;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "traffic";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("run_cycles=%d", run_cycles)) run_cycles = 40000;
    if (!$value$plusargs("error_pct=%d", error_pct)) error_pct = 0;
    if (!$value$plusargs("toggle_per_mille=%d", toggle_per_mille)) toggle_per_mille = 0;
    if (!$value$plusargs("break_per_mille=%d", break_per_mille)) break_per_mille = 0;
    if (!$value$plusargs("pop_pct=%d", pop_pct)) pop_pct = 5;
    if (!$value$plusargs("read_latency=%d", read_latency)) read_latency = 0;
    if (!$value$plusargs("flush_per_mille=%d", flush_per_mille)) flush_per_mille = 0;
    if (!$value$plusargs("wake_pct=%d", wake_pct)) wake_pct = 0;
    if (!$value$plusargs("done_with_last_pct=%d", done_with_last_pct)) done_with_last_pct = 0;

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test_name)
      "traffic":         run_traffic();
      "flush":           test_flush();
      "registers":       test_registers();
      "reset":           test_reset();
      "aiding_flush":    test_aiding_flush();
      "flush_in_flight": test_flush_in_flight();
      "flush_break":     test_flush_break();
      "flush_pick":      test_flush_pick();
      "tail_wake":       test_tail_wake();
      "fetch_time":      test_fetch_time();
      "reset_flush":     test_reset_flush();
      "flush_wait":      test_flush_wait();
      default:           fail($sformatf("unknown test %s", test_name));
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
