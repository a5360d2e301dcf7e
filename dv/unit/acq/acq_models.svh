// Models around the block: lookup servers, DMA reader and writer, register
// access and the band streams.

int unsigned rng_state = 32'h1234_5678;

function automatic int unsigned rnd();
  rng_state = rng_state * 1664525 + 1013904223;
  return rng_state >> 8;
endfunction

// ---------------------------------------------------------------------------
// registers
// ---------------------------------------------------------------------------
task automatic reg_access(input logic [15:0] addr, input bit write, input logic [31:0] wdata,
                          output logic [31:0] rdata, output bit error);
  bit post;
  int wait_cycles;
  post = (addr[15:8] == 8'h09);
  @(posedge clk);
  reg_req_write <= write;
  reg_req_addr <= addr;
  reg_req_wdata <= wdata;
  if (post) post_reg_req_valid <= 1'b1;
  else mf_reg_req_valid <= 1'b1;
  @(posedge clk);
  mf_reg_req_valid <= 1'b0;
  post_reg_req_valid <= 1'b0;
  wait_cycles = 0;
  while (!(post ? post_reg_rsp_valid : mf_reg_rsp_valid)) begin
    @(posedge clk);
    wait_cycles++;
    if (wait_cycles > 64) begin
      $error("register %h unanswered", addr);
      break;
    end
  end
  rdata = post ? post_reg_rsp_rdata : mf_reg_rsp_rdata;
  error = post ? post_reg_rsp_error : mf_reg_rsp_error;
endtask

task automatic reg_write(input logic [15:0] addr, input logic [31:0] wdata);
  logic [31:0] rdata;
  bit error;
  reg_access(addr, 1'b1, wdata, rdata, error);
  if (error) $error("write to %h refused", addr);
endtask

task automatic reg_read(input logic [15:0] addr, output logic [31:0] rdata);
  bit error;
  reg_access(addr, 1'b0, 32'd0, rdata, error);
  if (error) $error("read of %h refused", addr);
endtask

// ---------------------------------------------------------------------------
// lookup servers: two-cycle answers in order
// ---------------------------------------------------------------------------
logic [255:0] seg_queue[2][4];
int seg_head[2];
int seg_count[2];
bit [1:0] enable_seen = '0;
int ready_percent = 80;

task automatic load_segments(input int slot);
  logic [255:0] seg;
  seg_count[slot] = 0;
  seg_head[slot] = 0;
  seg = '0;
  seg[63:0] = 64'(1024 * get(slot, "start_block") * (get(slot, "band") == 0 ? 2 : 1));
  seg[127:64] = get(slot, "seg_f");
  seg[191:128] = get(slot, "seg_r");
  seg[223:192] = 32'(get(slot, "seg_j"));
  seg[255:224] = 32'(get(slot, "seg_g"));
  seg_queue[slot][0] = seg;
  seg_count[slot] = 1;
  if (get(slot, "seg2_start") != 0) begin
    seg[63:0] = get(slot, "seg2_start");
    seg[127:64] = get(slot, "seg2_f");
    seg[191:128] = get(slot, "seg2_r");
    seg[223:192] = 32'(get(slot, "seg2_j"));
    seg[255:224] = 32'(get(slot, "seg2_g"));
    seg_queue[slot][1] = seg;
    seg_count[slot] = 2;
  end
endtask

logic [1:0] seg_pipe_valid[2];
logic [1:0] seg_pipe_present[2];
logic [255:0] seg_pipe_data[2][2];
logic [1:0] tcfg_pipe_valid[2];
logic [1:0] code_pipe_valid[2];
logic [63:0] code_pipe_data[2][2];

function automatic logic [127:0] tcfg_word(int slot);
  logic [127:0] value;
  value = '0;
  value[13:0] = 14'(get(slot, "code_len"));
  value[25:14] = 12'(get(slot, "sec_len"));
  value[26] = get(slot, "boc") != 0;
  value[27] = get(slot, "band") != 0;
  value[63:32] = 32'(get(slot, "kaid"));
  value[103:64] = 40'(get(slot, "code_nom"));
  return value;
endfunction

always @(posedge clk) begin
  for (int s = 0; s < 2; s++) begin
    seg_req_ready[s] <= (rnd() % 100) < ready_percent;
    tcfg_req_ready[s] <= (rnd() % 100) < ready_percent;
    code_req_ready[s] <= (rnd() % 100) < ready_percent;

    // the queue refills when the slot is enabled again, as cpg_pred's does
    if (!slot_enable[s]) begin
      enable_seen[s] <= 1'b0;
    end else if (!enable_seen[s]) begin
      enable_seen[s] <= 1'b1;
      if (case_on[s]) load_segments(s);
    end
    if (seg_pop_valid[s] && seg_count[s] > 0) begin
      seg_head[s] = seg_head[s] + 1;
      seg_count[s] = seg_count[s] - 1;
    end

    seg_pipe_valid[s] <= {seg_pipe_valid[s][0], seg_req_valid[s] && seg_req_ready[s]};
    seg_pipe_present[s] <= {seg_pipe_present[s][0], seg_count[s] > 0};
    seg_pipe_data[s][1] <= seg_pipe_data[s][0];
    seg_pipe_data[s][0] <= seg_queue[s][seg_head[s]%4];
    seg_rsp_valid[s] <= seg_pipe_valid[s][1];
    seg_rsp_present[s] <= seg_pipe_present[s][1];
    seg_rsp_data[256*s+:256] <= seg_pipe_data[s][1];

    tcfg_pipe_valid[s] <= {tcfg_pipe_valid[s][0], tcfg_req_valid[s] && tcfg_req_ready[s]};
    tcfg_rsp_valid[s] <= tcfg_pipe_valid[s][1];
    tcfg_rsp_data[128*s+:128] <= case_on[s] ? tcfg_word(s) : '0;

    code_pipe_valid[s] <= {code_pipe_valid[s][0], code_req_valid[s] && code_req_ready[s]};
    code_pipe_data[s][1] <= code_pipe_data[s][0];
    if (case_on[s]) begin
      code_pipe_data[s][0] <= code_req_secondary[s] ? secondary_word(s, int'(code_req_word[8*s+:8])) :
          primary_word(s, int'(code_req_word[8*s+:8]));
    end
    code_rsp_valid[s] <= code_pipe_valid[s][1];
    code_rsp_data[64*s+:64] <= code_pipe_data[s][1];
  end
end

// ---------------------------------------------------------------------------
// DMA reader: assistance rings of the slots
// ---------------------------------------------------------------------------
int assist_next[2];
int assist_limit[2];
bit read_busy = 1'b0;

task automatic serve_read(input int slot, input int count);
  int given;
  given = 0;
  repeat (2 + rnd() % 6) @(posedge clk);
  while (given < count && assist_next[slot] < assist_limit[slot]) begin
    rd_data_valid <= 1'b1;
    rd_data <= assist_word(slot, assist_next[slot]);
    rd_data_last <= (given == count - 1) || (assist_next[slot] + 1 == assist_limit[slot]);
    assist_next[slot]++;
    given++;
    @(posedge clk);
    rd_data_valid <= 1'b0;
    rd_data_last <= 1'b0;
    if (rnd() % 4 == 0) @(posedge clk);
  end
  repeat (1 + rnd() % 3) @(posedge clk);
  rd_done_valid <= 1'b1;
  rd_done_count <= 5'(given);
  rd_done_error <= 1'b0;
  @(posedge clk);
  rd_done_valid <= 1'b0;
endtask

always @(posedge clk) begin
  rd_req_ready <= 1'b0;
  if (rst_n && rd_req_valid && !rd_req_ready && !read_busy && (rnd() % 4 == 0)) begin
    rd_req_ready <= 1'b1;
    read_busy = 1'b1;
    fork
      begin
        int slot;
        int count;
        @(posedge clk);
        slot = int'(rd_req_ring) - 64 - NUM_CH;
        count = int'(rd_req_count);
        if (slot < 0 || slot > 1) $error("read of ring %0d", rd_req_ring);
        else serve_read(slot, count);
        read_busy = 1'b0;
      end
    join_none
  end
end

// ---------------------------------------------------------------------------
// DMA writer: result records and maps
// ---------------------------------------------------------------------------
logic [1023:0] records[$];
logic [127:0] map_beats[2][8192];
int map_records[2];
bit refuse_map = 1'b0;
bit refuse_results = 1'b0;
int write_ready_percent = 70;

initial begin
  wr_req_ready = 1'b0;
  forever begin
    @(posedge clk);
    if (wr_req_valid && rst_n) begin
      int ring;
      int beats;
      bit accept;
      logic [1023:0] got;
      repeat (rnd() % 5) @(posedge clk);
      ring = int'(wr_req_ring);
      beats = int'(wr_req_beats);
      accept = (ring == 129) ? !refuse_results : !refuse_map;
      wr_req_ready <= 1'b1;
      wr_req_accept <= accept;
      @(posedge clk);
      wr_req_ready <= 1'b0;
      wr_req_accept <= 1'b0;
      if (accept) begin
        int taken;
        taken = 0;
        while (taken < beats) begin
          wr_data_ready <= (rnd() % 100) < write_ready_percent;
          @(posedge clk);
          if (wr_data_valid && wr_data_ready) begin
            if (ring == 129) got[128*taken+:128] = wr_data;
            else map_beats[ring-130][taken] = wr_data;
            taken++;
          end
        end
        wr_data_ready <= 1'b0;
        repeat (3 + rnd() % 8) @(posedge clk);
        wr_done_valid <= 1'b1;
        wr_done_error <= 1'b0;
        @(posedge clk);
        wr_done_valid <= 1'b0;
        if (ring == 129) records.push_back(got);
        else map_records[ring-130]++;
      end
    end
  end
end

// ---------------------------------------------------------------------------
// band streams: the slot whose case holds the band drives it
// ---------------------------------------------------------------------------
bit stream_run[2];
longint stream_t[2];
longint gap_at[2] = '{-1, -1};

// From sample restart_at on, the indices go on from restart_index. With
// restart_break the stream restarts as after an fe reset in the core: the L5
// sample of the restart count comes one cycle before time_break, and the L1
// pair of an odd restart count comes with time_break and ok low, because its
// even half was dropped.
longint restart_at[2] = '{-1, -1};
longint restart_index[2] = '{0, 0};
bit restart_break[2] = '{1'b0, 1'b0};

task automatic drive_stream(input int slot);
  int value_i;
  int value_q;
  int gap;
  int idle;
  longint first;
  longint count;
  longint index;
  bit ok;
  bit l5;
  gap = int'(get(slot, "feed_gap"));
  first = get(slot, "first_index");
  count = get(slot, "n_samples");
  l5 = get(slot, "band") != 0;
  stream_t[slot] = 0;
  while (stream_run[slot] && stream_t[slot] < count) begin
    tracking_sample(slot, stream_t[slot], value_i, value_q);
    index = first + stream_t[slot];
    ok = (stream_t[slot] != gap_at[slot]);
    if (restart_at[slot] >= 0 && stream_t[slot] >= restart_at[slot]) begin
      index = restart_index[slot] + stream_t[slot] - restart_at[slot];
      if (restart_break[slot] && !l5 && stream_t[slot] == restart_at[slot]) begin
        ok = 1'b0;
        value_i = 0;
        value_q = 0;
      end
    end
    @(posedge clk);
    if (l5) begin
      l5_stream_valid <= 1'b1;
      l5_stream_index <= index;
      l5_stream_i <= 5'(value_i);
      l5_stream_q <= 5'(value_q);
      l5_stream_ok <= ok;
    end else begin
      l1_stream_valid <= 1'b1;
      l1_stream_index <= index;
      l1_stream_i <= 6'(value_i);
      l1_stream_q <= 6'(value_q);
      l1_stream_ok <= ok;
    end
    // The forks below must read no local of this task. Two streams run this
    // task at once, and the coverage build then shares such a local between
    // both calls, so the L5 slot would drive the L1 stream.
    if (restart_break[slot] && stream_t[slot] == restart_at[slot]) begin
      if (l5) begin
        fork
          begin
            @(posedge clk);
            time_break <= 1'b1;
            @(posedge clk);
            time_break <= 1'b0;
          end
        join_none
      end else begin
        fork
          begin
            time_break <= 1'b1;
            @(posedge clk);
            time_break <= 1'b0;
          end
        join_none
      end
    end
    stream_t[slot]++;
    // one sample every gap cycles, or seven in every eight cycles at gap 1
    idle = (gap <= 1) ? ((stream_t[slot] % 7 == 0) ? 1 : 0) : gap - 1;
    repeat (idle) begin
      @(posedge clk);
      if (l5) l5_stream_valid <= 1'b0;
      else l1_stream_valid <= 1'b0;
    end
  end
  @(posedge clk);
  if (l5) l5_stream_valid <= 1'b0;
  else l1_stream_valid <= 1'b0;
endtask
