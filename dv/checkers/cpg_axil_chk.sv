// AXI4-Lite slave rules for a slave that serves one transaction at a time
module cpg_axil_chk #(
    parameter ADDR_W        = 16,
    parameter RESPONSE_WAIT = 2000
) (
    input              clk,
    input              rst_n,
    input [ADDR_W-1:0] awaddr,
    input              awvalid,
    input              awready,
    input [      31:0] wdata,
    input [       3:0] wstrb,
    input              wvalid,
    input              wready,
    input [       1:0] bresp,
    input              bvalid,
    input              bready,
    input [ADDR_W-1:0] araddr,
    input              arvalid,
    input              arready,
    input [      31:0] rdata,
    input [       1:0] rresp,
    input              rvalid,
    input              rready
);

  wire aw_hs = awvalid && awready;
  wire w_hs = wvalid && wready;
  wire b_hs = bvalid && bready;
  wire ar_hs = arvalid && arready;
  wire r_hs = rvalid && rready;

  // reset history: low now, one edge ago or two edges ago
  logic rst_q1;
  logic rst_q2;
  logic write_pending;
  logic read_pending;
  integer pending_cycles;

  always @(posedge clk) begin
    rst_q1 <= rst_n;
    rst_q2 <= rst_q1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_pending  <= 1'b0;
      read_pending   <= 1'b0;
      pending_cycles <= 0;
    end else begin
      if (aw_hs) write_pending <= 1'b1;
      else if (b_hs) write_pending <= 1'b0;
      if (ar_hs) read_pending <= 1'b1;
      else if (r_hs) read_pending <= 1'b0;
      pending_cycles <= (write_pending || read_pending) && !b_hs && !r_hs ? pending_cycles + 1 : 0;
    end
  end

  // ready and valid outputs in and right after reset
  ready_low_after_reset :
  assert property (@(posedge clk) (!rst_n || !rst_q1 || !rst_q2) |-> !awready && !wready && !arready)
  else $error("ready high in reset or in the first cycle after");

  response_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !bvalid && !rvalid)
  else $error("response valid in reset");

  // master side
  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ))
  else $error("AWVALID dropped or AWADDR changed while stalled");

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ))
  else $error("WVALID dropped or W changed while stalled");

  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ))
  else $error("ARVALID dropped or ARADDR changed while stalled");

  // slave side
  b_held :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else $error("BVALID dropped or BRESP changed while stalled");

  r_held :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else $error("RVALID dropped or R changed while stalled");

  b_code :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> bresp == 2'b00 || bresp == 2'b10)
  else $error("write response other than OKAY or SLVERR");

  r_code :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rresp == 2'b00 || rresp == 2'b10)
  else $error("read response other than OKAY or SLVERR");

  // one transaction at a time, address and data together
  aw_with_w :
  assert property (@(posedge clk) disable iff (!rst_n) aw_hs == w_hs)
  else $error("write address and data accepted in different cycles");

  one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      (aw_hs || ar_hs) |-> !write_pending && !read_pending && !(aw_hs && ar_hs))
  else $error("transaction accepted while another is in progress");

  // a response for each request and none without one
  b_for_write :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> write_pending)
  else $error("write response without a write");

  r_for_read :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> read_pending)
  else $error("read response without a read");

  response_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) pending_cycles < RESPONSE_WAIT)
  else $error("no response %0d cycles after the request", RESPONSE_WAIT);

endmodule
