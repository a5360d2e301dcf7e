// AXI4 memory slave: sparse 128-bit memory, one ID, in-order responses
module cpg_tb_axi_mem #(
    parameter ADDR_W = 40,
    parameter DATA_W = 128,
    parameter ID_W   = 4
) (
    input clk,
    input rst_n,

    input      [    ID_W-1:0] awid,
    input      [  ADDR_W-1:0] awaddr,
    input      [         7:0] awlen,
    input      [         2:0] awsize,
    input      [         1:0] awburst,
    input      [         3:0] awcache,
    input      [         2:0] awprot,
    input                     awvalid,
    output reg                awready,
    input      [  DATA_W-1:0] wdata,
    input      [DATA_W/8-1:0] wstrb,
    input                     wlast,
    input                     wvalid,
    output reg                wready,
    output     [    ID_W-1:0] bid,
    output reg [         1:0] bresp,
    output reg                bvalid,
    input                     bready,
    input      [    ID_W-1:0] arid,
    input      [  ADDR_W-1:0] araddr,
    input      [         7:0] arlen,
    input      [         2:0] arsize,
    input      [         1:0] arburst,
    input      [         3:0] arcache,
    input      [         2:0] arprot,
    input                     arvalid,
    output reg                arready,
    output     [    ID_W-1:0] rid,
    output reg [  DATA_W-1:0] rdata,
    output reg [         1:0] rresp,
    output reg                rlast,
    output reg                rvalid,
    input                     rready
);

  localparam BEAT_BYTES = DATA_W / 8;
  localparam MAX_OUTSTANDING = 4;
  localparam [1:0] OKAY = 2'b00;

  typedef struct {
    logic [ADDR_W-1:0] addr;
    integer            beats;
    longint            due;
  } burst_t;

  typedef struct {
    logic [DATA_W-1:0]   data;
    logic [DATA_W/8-1:0] strb;
    logic                last;
  } beat_t;

  typedef struct {
    logic [1:0] resp;
    longint     due;
  } response_t;

  typedef struct {
    logic [ADDR_W-1:0] lo;
    logic [ADDR_W-1:0] hi;
    logic [1:0]        resp;
  } error_range_t;

  // Contents, kept across resets
  logic         [DATA_W-1:0] mem                        [longint unsigned];

  // Channel state, cleared by rst_n
  burst_t                    aw_queue                   [$];
  beat_t                     w_queue                    [$];
  response_t                 b_queue                    [$];
  burst_t                    ar_queue                   [$];
  integer                    r_beat;
  logic         [       1:0] r_burst_resp;
  error_range_t              errors_at                  [$];

  // Settings
  integer                    aw_ready_pct = 100;
  integer                    w_ready_pct = 100;
  integer                    ar_ready_pct = 100;
  integer                    r_valid_pct = 100;
  integer                    b_valid_pct = 100;
  integer                    b_delay_max = 0;

  // Cycles from an AR handshake to the first beat of its burst, at least
  integer                    read_latency = 0;

  // Counters
  longint                    cycle = 0;
  integer                    errors = 0;
  integer                    write_bursts = 0;
  integer                    read_bursts = 0;
  integer                    write_beats = 0;
  integer                    read_beats = 0;
  integer                    error_responses = 0;
  integer                    writes_outstanding = 0;
  integer                    reads_outstanding = 0;
  integer                    max_writes_outstanding = 0;
  integer                    max_reads_outstanding = 0;

  initial void'($value$plusargs("mem_read_latency=%d", read_latency));

  assign bid = '0;
  assign rid = '0;

  task automatic fail(input string message);
    errors = errors + 1;
    $error("axi_mem: %s", message);
  endtask

  // Test interface
  task automatic set_rates(input integer aw, input integer w, input integer ar, input integer r,
                           input integer b);
    aw_ready_pct = aw;
    w_ready_pct  = w;
    ar_ready_pct = ar;
    r_valid_pct  = r;
    b_valid_pct  = b;
  endtask

  task automatic add_error(input logic [ADDR_W-1:0] lo, input logic [ADDR_W-1:0] hi,
                           input logic [1:0] resp);
    error_range_t range;
    range.lo   = lo;
    range.hi   = hi;
    range.resp = resp;
    errors_at.push_back(range);
  endtask

  task automatic clear_errors;
    errors_at.delete();
  endtask

  function automatic logic [1:0] response_for(input logic [ADDR_W-1:0] addr);
    foreach (errors_at[index]) begin
      if (addr >= errors_at[index].lo && addr <= errors_at[index].hi) return errors_at[index].resp;
    end
    return OKAY;
  endfunction

  function automatic logic [DATA_W-1:0] peek(input logic [ADDR_W-1:0] addr);
    longint unsigned key;
    key = longint'(addr) / BEAT_BYTES;
    return mem.exists(key) ? mem[key] : '0;
  endfunction

  task automatic poke(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data);
    mem[longint'(addr)/BEAT_BYTES] = data;
  endtask

  function automatic logic [31:0] peek32(input logic [ADDR_W-1:0] addr);
    logic [DATA_W-1:0] beat;
    beat = peek(addr);
    return beat[32*addr[3:2]+:32];
  endfunction

  task automatic poke32(input logic [ADDR_W-1:0] addr, input logic [31:0] data);
    logic [DATA_W-1:0] beat;
    beat = peek(addr);
    beat[32*addr[3:2]+:32] = data;
    poke(addr, beat);
  endtask

  task automatic fill(input logic [ADDR_W-1:0] addr, input integer bytes,
                      input logic [DATA_W-1:0] pattern);
    for (integer offset = 0; offset < bytes; offset += BEAT_BYTES)
      poke(addr + ADDR_W'(offset), pattern);
  endtask

  function automatic bit burst_ok(input logic [ADDR_W-1:0] addr, input logic [7:0] len,
                                  input logic [2:0] size, input logic [1:0] burst,
                                  input logic [3:0] cache, input logic [2:0] prot,
                                  input logic [ID_W-1:0] id, output string why);
    why = "";
    if (size !== 3'b100) why = "size is not 16 bytes";
    else if (burst !== 2'b01) why = "burst is not INCR";
    else if (len > 8'd15) why = "burst longer than 16 beats";
    else if (addr[3:0] !== 4'h0) why = "address not beat aligned";
    else if ({1'b0, addr[11:0]} + (({5'b0, len} + 13'd1) << 4) > 13'h1000)
      why = "burst crosses 4 KB";
    else if (cache !== 4'b0010) why = "cache is not 4'b0010";
    else if (prot !== 3'b000) why = "prot is not 0";
    else if (id !== '0) why = "ID is not 0";
    return why == "";
  endfunction

  // Address and data channels
  always @(posedge clk) begin
    string why;
    cycle <= cycle + 1;
    if (!rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      ar_queue.delete();
      r_beat = 0;
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      bvalid  <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      bresp   <= OKAY;
      rresp   <= OKAY;
      rdata   <= '0;
      writes_outstanding = 0;
      reads_outstanding  = 0;
    end else begin
      // AW
      if (awvalid && awready) begin
        burst_t burst;
        if (!burst_ok(awaddr, awlen, awsize, awburst, awcache, awprot, awid, why))
          fail($sformatf("write burst at %h: %s", awaddr, why));
        burst.addr  = awaddr;
        burst.beats = integer'(awlen) + 1;
        aw_queue.push_back(burst);
        write_bursts++;
        writes_outstanding++;
        if (writes_outstanding > max_writes_outstanding)
          max_writes_outstanding = writes_outstanding;
        if (writes_outstanding > MAX_OUTSTANDING) fail("more than four write bursts outstanding");
      end

      // W
      if (wvalid && wready) begin
        beat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        if (wstrb !== '1) fail($sformatf("write strobe %h", wstrb));
        if ($isunknown(wdata)) fail($sformatf("unknown bits in write data %h", wdata));
        w_queue.push_back(beat);
        write_beats++;
      end

      // Bursts whose beats have all arrived
      while (aw_queue.size() > 0 && w_queue.size() >= aw_queue[0].beats) begin
        burst_t    burst;
        response_t response;
        burst = aw_queue.pop_front();
        response.resp = OKAY;
        for (integer index = 0; index < burst.beats; index++) begin
          beat_t beat;
          logic [1:0] resp;
          logic [ADDR_W-1:0] addr;
          beat = w_queue.pop_front();
          addr = burst.addr + ADDR_W'(index * BEAT_BYTES);
          if (beat.last !== (index == burst.beats - 1))
            fail($sformatf("WLAST wrong on beat %0d of the burst at %h", index, burst.addr));
          resp = response_for(addr);
          if (resp == OKAY) poke(addr, beat.data);
          else if (response.resp == OKAY) response.resp = resp;
        end
        if (response.resp != OKAY) error_responses++;
        response.due = cycle + longint'($urandom_range(0, b_delay_max));
        b_queue.push_back(response);
      end
      if (w_queue.size() > 16 * MAX_OUTSTANDING + 16) fail("write data far ahead of addresses");

      // B
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        writes_outstanding--;
        void'(b_queue.pop_front());
      end
      if ((!bvalid || bready) && b_queue.size() > 0) begin
        if (b_queue[0].due <= cycle && $urandom_range(1, 100) <= b_valid_pct) begin
          bvalid <= 1'b1;
          bresp  <= b_queue[0].resp;
        end
      end

      // AR
      if (arvalid && arready) begin
        burst_t burst;
        if (!burst_ok(araddr, arlen, arsize, arburst, arcache, arprot, arid, why))
          fail($sformatf("read burst at %h: %s", araddr, why));
        burst.addr  = araddr;
        burst.beats = integer'(arlen) + 1;
        burst.due   = cycle + longint'(read_latency) - 1;
        ar_queue.push_back(burst);
        read_bursts++;
        reads_outstanding++;
        if (reads_outstanding > max_reads_outstanding) max_reads_outstanding = reads_outstanding;
        if (reads_outstanding > MAX_OUTSTANDING) fail("more than four read bursts outstanding");
      end

      // R
      if (rvalid && rready) begin
        rvalid <= 1'b0;
        read_beats++;
        r_beat++;
        if (rresp != OKAY) error_responses++;
        if (r_beat == ar_queue[0].beats) begin
          void'(ar_queue.pop_front());
          r_beat = 0;
          reads_outstanding--;
        end
      end
      // RVALID is seen one cycle after it is set, so the first beat is set at due
      if ((!rvalid || rready) && ar_queue.size() > 0 && (r_beat != 0 || cycle >= ar_queue[0].due) &&
          $urandom_range(
              1, 100
          ) <= r_valid_pct) begin
        logic [ADDR_W-1:0] addr;
        addr = ar_queue[0].addr + ADDR_W'(r_beat * BEAT_BYTES);
        rresp  <= response_for(addr);
        rdata  <= response_for(addr) == OKAY ? peek(addr) : {DATA_W / 32{32'hDEAD_BEEF}};
        rlast  <= r_beat == ar_queue[0].beats - 1;
        rvalid <= 1'b1;
      end

      awready <= $urandom_range(1, 100) <= aw_ready_pct;
      wready  <= $urandom_range(1, 100) <= w_ready_pct;
      arready <= $urandom_range(1, 100) <= ar_ready_pct;
    end
  end

  // Master-side rules
  reg reset_seen = 1'b0;
  always @(posedge clk) begin
    if (reset_seen && (awvalid || wvalid || arvalid)) fail("master valid during reset");
    reset_seen <= !rst_n;
  end

  property hold_until_ready(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  aw_hold :
  assert property (hold_until_ready(awvalid, awready, {awaddr, awlen, awsize, awburst, awcache}))
  else fail("AW changed before AWREADY");
  w_hold :
  assert property (hold_until_ready(wvalid, wready, {wdata, wstrb, wlast}))
  else fail("W changed before WREADY");
  ar_hold :
  assert property (hold_until_ready(arvalid, arready, {araddr, arlen, arsize, arburst, arcache}))
  else fail("AR changed before ARREADY");
  // BREADY and RREADY stay high once the master is out of reset
  integer cycles_out_of_reset = 0;
  always @(posedge clk) begin
    cycles_out_of_reset <= rst_n ? cycles_out_of_reset + 1 : 0;
    if (rst_n && cycles_out_of_reset > 300 && (bready !== 1'b1 || rready !== 1'b1))
      fail($sformatf(
           "BREADY %b RREADY %b %0d cycles after reset", bready, rready, cycles_out_of_reset));
  end

endmodule
