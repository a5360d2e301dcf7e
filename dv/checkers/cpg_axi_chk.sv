// AXI4 master rules, for masters with one ID and INCR bursts of full beats
module cpg_axi_chk #(
    parameter ID_W            = 4,
    parameter ADDR_W          = 40,
    parameter DATA_W          = 128,
    parameter MAX_BEATS       = 16,
    parameter MAX_OUTSTANDING = 4,
    parameter LIVE_CYCLES     = 100000
) (
    input                clk,
    input                rst_n,
    input [    ID_W-1:0] awid,
    input [  ADDR_W-1:0] awaddr,
    input [         7:0] awlen,
    input [         2:0] awsize,
    input [         1:0] awburst,
    input [         3:0] awcache,
    input [         2:0] awprot,
    input                awvalid,
    input                awready,
    input [  DATA_W-1:0] wdata,
    input [DATA_W/8-1:0] wstrb,
    input                wlast,
    input                wvalid,
    input                wready,
    input [    ID_W-1:0] bid,
    input [         1:0] bresp,
    input                bvalid,
    input                bready,
    input [    ID_W-1:0] arid,
    input [  ADDR_W-1:0] araddr,
    input [         7:0] arlen,
    input [         2:0] arsize,
    input [         1:0] arburst,
    input [         3:0] arcache,
    input [         2:0] arprot,
    input                arvalid,
    input                arready,
    input [    ID_W-1:0] rid,
    input [  DATA_W-1:0] rdata,
    input [         1:0] rresp,
    input                rlast,
    input                rvalid,
    input                rready
);

  localparam integer BEAT_SHIFT = $clog2(DATA_W / 8);
  localparam [2:0] BEAT_SIZE = 3'(BEAT_SHIFT);
  localparam integer BEAT_BYTES = DATA_W / 8;

  wire aw_hs = awvalid && awready;
  wire w_hs = wvalid && wready;
  wire b_hs = bvalid && bready;
  wire ar_hs = arvalid && arready;
  wire r_hs = rvalid && rready;

  // Outstanding bursts and beat bookkeeping. Lengths are kept in queues, and
  // the properties read only the integral summaries below them.
  integer ar_outstanding;
  integer aw_outstanding;
  integer w_beat;
  integer r_beat;
  integer aw_idle_cycles;
  integer ar_idle_cycles;
  int unsigned aw_lengths[$];
  int unsigned w_lengths[$];
  int unsigned ar_lengths[$];
  logic w_len_known;
  int unsigned w_len_now;
  logic r_len_known;
  int unsigned r_len_now;
  int unsigned aw_queued;
  int unsigned w_queued;
  int unsigned aw_front;
  int unsigned w_front;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_outstanding <= 0;
      aw_outstanding <= 0;
      w_beat <= 0;
      r_beat <= 0;
      aw_lengths.delete();
      w_lengths.delete();
      ar_lengths.delete();
    end else begin
      ar_outstanding <= ar_outstanding + (ar_hs ? 1 : 0) - ((r_hs && rlast) ? 1 : 0);
      aw_outstanding <= aw_outstanding + (aw_hs ? 1 : 0) - (b_hs ? 1 : 0);
      if (b_hs) begin
        void'(aw_lengths.pop_front());
        void'(w_lengths.pop_front());
      end
      if (aw_hs) aw_lengths.push_back(int'(awlen) + 1);
      if (w_hs) begin
        if (wlast) begin
          w_lengths.push_back(w_beat + 1);
          w_beat <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end
      if (r_hs && rlast) void'(ar_lengths.pop_front());
      if (ar_hs) ar_lengths.push_back(int'(arlen) + 1);
      if (r_hs) r_beat <= rlast ? 0 : r_beat + 1;
    end
    aw_queued   <= aw_lengths.size();
    w_queued    <= w_lengths.size();
    aw_front    <= (aw_lengths.size() > 0) ? aw_lengths[0] : 0;
    w_front     <= (w_lengths.size() > 0) ? w_lengths[0] : 0;
    w_len_known <= (aw_lengths.size() > w_lengths.size());
    w_len_now   <= (aw_lengths.size() > w_lengths.size()) ? aw_lengths[w_lengths.size()] : 0;
    r_len_known <= (ar_lengths.size() > 0);
    r_len_now   <= (ar_lengths.size() > 0) ? ar_lengths[0] : 0;
  end

  // progress: a burst in flight gets its response
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_idle_cycles <= 0;
      ar_idle_cycles <= 0;
    end else begin
      aw_idle_cycles <= (aw_outstanding == 0 || b_hs || w_hs) ? 0 : aw_idle_cycles + 1;
      ar_idle_cycles <= (ar_outstanding == 0 || r_hs) ? 0 : ar_idle_cycles + 1;
    end
  end

  // nothing offered in reset
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !awvalid && !wvalid && !arvalid)
  else $error("AXI master valid high during reset");

  // valid held and payload stable while stalled
  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ) && $stable(
      awlen
  ) && $stable(
      awid
  ) && $stable(
      awsize
  ) && $stable(
      awburst
  ) && $stable(
      awcache
  ) && $stable(
      awprot
  ))
  else $error("AW dropped or changed while stalled");

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ) && $stable(
      wlast
  ))
  else $error("W dropped or changed while stalled");

  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ) && $stable(
      arlen
  ) && $stable(
      arid
  ) && $stable(
      arsize
  ) && $stable(
      arburst
  ) && $stable(
      arcache
  ) && $stable(
      arprot
  ))
  else $error("AR dropped or changed while stalled");

  // burst shape
  aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awid == '0 && awsize == BEAT_SIZE && awburst == 2'b01 &&
      awlen < MAX_BEATS && awaddr[BEAT_SHIFT-1:0] == '0)
  else
    $error(
        "AW burst shape: id %0d size %0d burst %0d len %0d addr %h",
        awid,
        awsize,
        awburst,
        awlen,
        awaddr
    );

  ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arid == '0 && arsize == BEAT_SIZE && arburst == 2'b01 &&
      arlen < MAX_BEATS && araddr[BEAT_SHIFT-1:0] == '0)
  else
    $error(
        "AR burst shape: id %0d size %0d burst %0d len %0d addr %h",
        arid,
        arsize,
        arburst,
        arlen,
        araddr
    );

  aw_no_4k_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> int'(awaddr[11:0]) + (int'(awlen) + 1) * BEAT_BYTES <= 4096)
  else $error("AW burst at %h, %0d beats, crosses 4 KB", awaddr, awlen + 1);

  ar_no_4k_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> int'(araddr[11:0]) + (int'(arlen) + 1) * BEAT_BYTES <= 4096)
  else $error("AR burst at %h, %0d beats, crosses 4 KB", araddr, arlen + 1);

  full_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> &wstrb)
  else $error("partial write strobe");

  // beat counts
  wlast_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_hs && w_len_known |-> wlast == (w_beat + 1 == w_len_now))
  else $error("WLAST %0d on beat %0d of a %0d-beat burst", wlast, w_beat + 1, w_len_now);

  w_not_past_length :
  assert property (@(posedge clk) disable iff (!rst_n) w_hs && !w_len_known |-> w_beat < MAX_BEATS)
  else $error("write data runs past the longest burst");

  rlast_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_hs |-> r_len_known && rlast == (r_beat + 1 == r_len_now))
  else $error("RLAST %0d on beat %0d of a %0d-beat burst", rlast, r_beat + 1, r_len_now);

  // responses only for bursts in flight, with the ID used
  b_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_hs |-> aw_outstanding > 0 && w_queued > 0 && bid == '0)
  else $error("write response without a complete burst, or with ID %0d", bid);

  r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) r_hs |-> ar_outstanding > 0 && rid == '0)
  else $error("read data without a burst in flight, or with ID %0d", rid);

  // at most MAX_OUTSTANDING bursts each way
  aw_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_outstanding + (aw_hs ? 1 : 0) <= MAX_OUTSTANDING)
  else $error("more than %0d write bursts outstanding", MAX_OUTSTANDING);

  ar_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_outstanding + (ar_hs ? 1 : 0) <= MAX_OUTSTANDING)
  else $error("more than %0d read bursts outstanding", MAX_OUTSTANDING);

  // write data never belongs to more bursts than the address channel will give
  w_bursts_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_hs && wlast |-> w_queued < aw_queued + MAX_OUTSTANDING)
  else $error("write data far ahead of its addresses");

  w_length_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_hs |-> aw_queued > 0 && w_queued > 0 && aw_front == w_front)
  else $error("write burst of %0d beats for an AW of %0d", w_front, aw_front);

  progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_idle_cycles < LIVE_CYCLES && ar_idle_cycles < LIVE_CYCLES)
  else $error("AXI burst stuck for %0d cycles", LIVE_CYCLES);

endmodule
