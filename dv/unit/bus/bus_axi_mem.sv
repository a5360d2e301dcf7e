// AXI4 memory slave with random backpressure and injected error responses
module bus_axi_mem #(
    parameter ID_W   = 4,
    parameter ADDR_W = 40,
    parameter DATA_W = 128
) (
    input                     clk,
    input                     rst_n,
    input        [  ID_W-1:0] awid,
    input        [ADDR_W-1:0] awaddr,
    input        [       7:0] awlen,
    input                     awvalid,
    output logic              awready,
    input        [DATA_W-1:0] wdata,
    input                     wlast,
    input                     wvalid,
    output logic              wready,
    output logic [  ID_W-1:0] bid,
    output logic [       1:0] bresp,
    output logic              bvalid,
    input                     bready,
    input        [  ID_W-1:0] arid,
    input        [ADDR_W-1:0] araddr,
    input        [       7:0] arlen,
    input                     arvalid,
    output logic              arready,
    output logic [  ID_W-1:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [       1:0] rresp,
    output logic              rlast,
    output logic              rvalid,
    input                     rready
);

  localparam BEAT_SHIFT = $clog2(DATA_W / 8);

  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    logic [ID_W-1:0] id;
    longint unsigned due;
  } burst_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    logic [1:0]      code;
    int              owner;
  } region_t;

  // backpressure, in percent of cycles a ready or valid is offered
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned ar_ready_pct = 100;
  int unsigned r_valid_pct = 100;
  int unsigned b_valid_pct = 100;

  // read latency in cycles from AR to the first beat, drawn per burst
  int unsigned r_latency_min = 0;
  int unsigned r_latency_max = 0;
  longint unsigned now;

  // contents by beat address, and error regions in bytes [lo, hi)
  logic [DATA_W-1:0] mem[longint unsigned];
  region_t read_errors[$];
  region_t write_errors[$];

  // burst logs for directed checks
  burst_t ar_log[$];
  burst_t aw_log[$];
  int unsigned bursts_at_4k;
  int unsigned most_reads;
  int unsigned most_writes;

  burst_t aw_queue[$];
  burst_t ar_queue[$];
  logic [DATA_W-1:0] w_queue[$];
  logic [1:0] b_queue[$];
  logic [ID_W-1:0] b_ids[$];
  int unsigned r_beat;

  function automatic logic [DATA_W-1:0] fill_pattern(longint unsigned beat_addr);
    return {4{beat_addr[31:0] ^ 32'h5a5a_0000}};
  endfunction

  function automatic logic [DATA_W-1:0] peek(longint unsigned byte_addr);
    longint unsigned beat_addr = byte_addr >> BEAT_SHIFT;
    return mem.exists(beat_addr) ? mem[beat_addr] : fill_pattern(beat_addr);
  endfunction

  function automatic void poke(longint unsigned byte_addr, logic [DATA_W-1:0] data);
    mem[byte_addr>>BEAT_SHIFT] = data;
  endfunction

  function automatic logic [1:0] read_code(longint unsigned addr);
    foreach (read_errors[i]) begin
      if (addr >= read_errors[i].lo && addr < read_errors[i].hi) return read_errors[i].code;
    end
    return 2'b00;
  endfunction

  function automatic logic [1:0] write_code(longint unsigned addr);
    foreach (write_errors[i]) begin
      if (addr >= write_errors[i].lo && addr < write_errors[i].hi) return write_errors[i].code;
    end
    return 2'b00;
  endfunction

  function automatic void add_read_error(longint unsigned lo, longint unsigned hi, logic [1:0] code,
                                         int owner);
    region_t region;
    region.lo = lo;
    region.hi = hi;
    region.code = code;
    region.owner = owner;
    read_errors.push_back(region);
  endfunction

  function automatic void add_write_error(longint unsigned lo, longint unsigned hi,
                                          logic [1:0] code, int owner);
    region_t region;
    region.lo = lo;
    region.hi = hi;
    region.code = code;
    region.owner = owner;
    write_errors.push_back(region);
  endfunction

  function automatic void clear_owner(int owner);
    for (int i = read_errors.size() - 1; i >= 0; i--) begin
      if (read_errors[i].owner == owner) read_errors.delete(i);
    end
    for (int i = write_errors.size() - 1; i >= 0; i--) begin
      if (write_errors[i].owner == owner) write_errors.delete(i);
    end
  endfunction

  function automatic void clear_errors();
    read_errors.delete();
    write_errors.delete();
  endfunction

  function automatic bit offer(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  initial begin
    now          = 0;
    bursts_at_4k = 0;
    most_reads   = 0;
    most_writes  = 0;
  end

  // Channel state resets with rst_n; contents survive
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_queue.delete();
      ar_queue.delete();
      w_queue.delete();
      b_queue.delete();
      b_ids.delete();
      r_beat = 0;
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      bvalid  <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      bresp   <= 2'b00;
      rresp   <= 2'b00;
      bid     <= '0;
      rid     <= '0;
    end else begin
      burst_t burst;
      logic [1:0] code;
      logic [DATA_W-1:0] beat;
      longint unsigned beat_addr;

      now++;

      // address and data acceptance
      if (awvalid && awready) begin
        burst.addr  = 64'(awaddr);
        burst.beats = int'(awlen) + 1;
        burst.id    = awid;
        burst.due   = now;
        aw_queue.push_back(burst);
        aw_log.push_back(burst);
        if (((awaddr + burst.beats * (DATA_W / 8)) % 4096) == 0) bursts_at_4k++;
      end
      if (wvalid && wready) w_queue.push_back(wdata);
      if (arvalid && arready) begin
        burst.addr  = 64'(araddr);
        burst.beats = int'(arlen) + 1;
        burst.id    = arid;
        burst.due   = now + 64'($urandom_range(r_latency_max, r_latency_min));
        ar_queue.push_back(burst);
        ar_log.push_back(burst);
        if (((araddr + burst.beats * (DATA_W / 8)) % 4096) == 0) bursts_at_4k++;
      end
      if (ar_queue.size() > most_reads) most_reads = ar_queue.size();
      if (aw_queue.size() + b_queue.size() > most_writes)
        most_writes = aw_queue.size() + b_queue.size();
      awready <= offer(aw_ready_pct);
      wready  <= offer(w_ready_pct);
      arready <= offer(ar_ready_pct);

      // a write completes once its address and all its beats are here
      if (aw_queue.size() > 0 && w_queue.size() >= aw_queue[0].beats) begin
        burst = aw_queue.pop_front();
        code  = 2'b00;
        for (int unsigned i = 0; i < burst.beats; i++) begin
          if (code == 2'b00) code = write_code(burst.addr + i * (DATA_W / 8));
        end
        for (int unsigned i = 0; i < burst.beats; i++) begin
          beat = w_queue.pop_front();
          if (code == 2'b00) poke(burst.addr + i * (DATA_W / 8), beat);
        end
        b_queue.push_back(code);
        b_ids.push_back(burst.id);
      end

      // write responses
      if (bvalid && bready) begin
        bvalid <= 1'b0;
      end
      if ((!bvalid || bready) && b_queue.size() > 0 && offer(b_valid_pct)) begin
        bvalid <= 1'b1;
        bresp  <= b_queue.pop_front();
        bid    <= b_ids.pop_front();
      end

      // read data, one beat at a time in burst order
      if (rvalid && rready) begin
        rvalid <= 1'b0;
        if (rlast) begin
          void'(ar_queue.pop_front());
          r_beat = 0;
        end else begin
          r_beat = r_beat + 1;
        end
      end
      if ((!rvalid || rready) && ar_queue.size() > 0 && (r_beat > 0 || ar_queue[0].due <= now) &&
          offer(
              r_valid_pct
          )) begin
        beat_addr = ar_queue[0].addr + r_beat * (DATA_W / 8);
        rvalid <= 1'b1;
        rdata  <= peek(beat_addr);
        rresp  <= read_code(beat_addr);
        rlast  <= (r_beat + 1 == ar_queue[0].beats);
        rid    <= ar_queue[0].id;
      end
    end
  end

endmodule
