// AXI4-Lite master for the register slave
module cpg_tb_axil_master #(
    parameter ADDR_W = 16
) (
    input clk,
    input rst_n,

    output reg [ADDR_W-1:0] awaddr,
    output     [       2:0] awprot,
    output reg              awvalid,
    input                   awready,
    output reg [      31:0] wdata,
    output reg [       3:0] wstrb,
    output reg              wvalid,
    input                   wready,
    input      [       1:0] bresp,
    input                   bvalid,
    output reg              bready,
    output reg [ADDR_W-1:0] araddr,
    output     [       2:0] arprot,
    output reg              arvalid,
    input                   arready,
    input      [      31:0] rdata,
    input      [       1:0] rresp,
    input                   rvalid,
    output reg              rready
);

  localparam [1:0] OKAY = 2'b00;
  localparam [1:0] SLVERR = 2'b10;

  integer errors = 0;
  integer writes = 0;
  integer reads = 0;
  integer timeout_cycles = 100000;
  integer ready_pct = 100;
  integer aborted = 0;
  bit     last_aborted = 1'b0;

  assign awprot = 3'b000;
  assign arprot = 3'b000;

  initial begin
    awaddr  = '0;
    awvalid = 1'b0;
    wdata   = '0;
    wstrb   = 4'h0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    araddr  = '0;
    arvalid = 1'b0;
    rready  = 1'b0;
  end

  task automatic fail(input string message);
    errors = errors + 1;
    $error("axil: %s", message);
  endtask

  // A core reset ends every transaction in flight
  task automatic abort;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    bready  <= 1'b0;
    rready  <= 1'b0;
    aborted++;
    last_aborted = 1'b1;
  endtask

  // Response channel readiness, randomly delayed
  task automatic wait_ready_delay;
    while ($urandom_range(1, 100) > ready_pct) @(posedge clk);
  endtask

  task automatic wait_handshake_aw_w;
    integer cycles;
    bit aw_done, w_done;
    cycles  = 0;
    aw_done = 1'b0;
    w_done  = 1'b0;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (!rst_n) begin
        abort();
        return;
      end
      if (awvalid && awready) begin
        aw_done = 1'b1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        w_done = 1'b1;
        wvalid <= 1'b0;
      end
      cycles++;
      if (cycles > timeout_cycles) begin
        fail($sformatf("no AW/W handshake for %h", awaddr));
        awvalid <= 1'b0;
        wvalid  <= 1'b0;
        return;
      end
    end
  endtask

  task automatic wait_b(output logic [1:0] resp);
    integer cycles;
    cycles = 0;
    resp   = 2'bxx;
    wait_ready_delay();
    bready <= 1'b1;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        abort();
        return;
      end
      if (bvalid && bready) begin
        resp = bresp;
        bready <= 1'b0;
        return;
      end
      cycles++;
      if (cycles > timeout_cycles) begin
        fail("no write response");
        bready <= 1'b0;
        return;
      end
    end
  endtask

  task automatic wait_r(output logic [31:0] data, output logic [1:0] resp);
    integer cycles;
    cycles = 0;
    data   = 'x;
    resp   = 2'bxx;
    wait_ready_delay();
    rready <= 1'b1;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        abort();
        return;
      end
      if (rvalid && rready) begin
        data = rdata;
        resp = rresp;
        rready <= 1'b0;
        return;
      end
      cycles++;
      if (cycles > timeout_cycles) begin
        fail("no read response");
        rready <= 1'b0;
        return;
      end
    end
  endtask

  task automatic write_resp(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    last_aborted = 1'b0;
    resp = 2'bxx;
    awaddr  <= addr;
    awvalid <= 1'b1;
    wdata   <= data;
    wstrb   <= strb;
    wvalid  <= 1'b1;
    wait_handshake_aw_w();
    if (last_aborted) return;
    wait_b(resp);
    writes++;
  endtask

  task automatic read_resp(input logic [ADDR_W-1:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    integer cycles;
    last_aborted = 1'b0;
    data = 'x;
    resp = 2'bxx;
    araddr  <= addr;
    arvalid <= 1'b1;
    cycles = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        abort();
        return;
      end
      if (arvalid && arready) break;
      cycles++;
      if (cycles > timeout_cycles) begin
        fail($sformatf("no AR handshake for %h", addr));
        break;
      end
    end
    arvalid <= 1'b0;
    wait_r(data, resp);
    reads++;
  endtask

  // Checked accesses
  task automatic write(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                       input logic [1:0] expected = OKAY);
    logic [1:0] resp;
    write_resp(addr, data, 4'hF, resp);
    if (last_aborted) return;
    if (resp !== expected)
      fail($sformatf("write %h: response %0d, expected %0d", addr, resp, expected));
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, output logic [31:0] data,
                      input logic [1:0] expected = OKAY);
    logic [1:0] resp;
    read_resp(addr, data, resp);
    if (last_aborted) return;
    if (resp !== expected)
      fail($sformatf("read %h: response %0d, expected %0d", addr, resp, expected));
    if (resp == SLVERR && data !== 32'h0)
      fail($sformatf("read %h: failed read returned %h", addr, data));
  endtask

  task automatic read_check(input logic [ADDR_W-1:0] addr, input logic [31:0] expected_data,
                            input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    read(addr, data);
    if (last_aborted) return;
    if ((data & mask) !== (expected_data & mask))
      fail($sformatf("read %h: %h, expected %h (mask %h)", addr, data, expected_data, mask));
  endtask

  task automatic write64(input logic [ADDR_W-1:0] addr, input logic [63:0] data);
    write(addr, data[31:0]);
    write(addr + 4, data[63:32]);
  endtask

  // A write and a read raised in one cycle. Returns which response came first.
  task automatic write_read_together(input logic [ADDR_W-1:0] waddr, input logic [31:0] data,
                                     input logic [ADDR_W-1:0] raddr, output logic [1:0] wresp,
                                     output logic [31:0] rdata_out, output logic [1:0] rresp_out,
                                     output bit write_first);
    integer cycles;
    bit aw_done, w_done, ar_done, b_done, r_done;
    integer b_cycle, r_cycle, aw_cycle, ar_cycle;
    awaddr  <= waddr;
    awvalid <= 1'b1;
    wdata   <= data;
    wstrb   <= 4'hF;
    wvalid  <= 1'b1;
    araddr  <= raddr;
    arvalid <= 1'b1;
    bready  <= 1'b1;
    rready  <= 1'b1;
    {aw_done, w_done, ar_done, b_done, r_done} = '0;
    cycles = 0;
    b_cycle = 0;
    r_cycle = 0;
    aw_cycle = 0;
    ar_cycle = 0;
    while (!(b_done && r_done)) begin
      @(posedge clk);
      cycles++;
      if (awvalid && awready) begin
        aw_done  = 1'b1;
        aw_cycle = cycles;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        w_done = 1'b1;
        wvalid <= 1'b0;
      end
      if (arvalid && arready) begin
        ar_done  = 1'b1;
        ar_cycle = cycles;
        arvalid <= 1'b0;
      end
      if (bvalid && bready && !b_done) begin
        b_done  = 1'b1;
        b_cycle = cycles;
        wresp   = bresp;
        bready <= 1'b0;
      end
      if (rvalid && rready && !r_done) begin
        r_done = 1'b1;
        r_cycle = cycles;
        rdata_out = rdata;
        rresp_out = rresp;
        rready <= 1'b0;
      end
      if (cycles > timeout_cycles) begin
        fail("write and read together: no completion");
        break;
      end
    end
    write_first = aw_done && ar_done && (aw_cycle < ar_cycle) && (b_cycle < r_cycle);
    writes++;
    reads++;
  endtask

  // Raise a read right after edge 0 of a core reset release and return the
  // edge (counted from edge 0) on which it was accepted
  task automatic read_after_reset(input logic [ADDR_W-1:0] addr, output integer accept_edge,
                                  output logic [31:0] data, output logic [1:0] resp);
    integer edge_number;
    do @(posedge clk); while (!rst_n);
    last_aborted = 1'b0;
    araddr  <= addr;
    arvalid <= 1'b1;
    edge_number = 0;
    accept_edge = -1;
    while (accept_edge < 0) begin
      @(posedge clk);
      edge_number++;
      if (arvalid && arready) accept_edge = edge_number;
      if (edge_number > timeout_cycles) begin
        fail("no AR handshake after reset");
        break;
      end
    end
    arvalid <= 1'b0;
    wait_r(data, resp);
    reads++;
  endtask

  task automatic write_after_reset(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                                   output integer accept_edge, output logic [1:0] resp);
    integer edge_number;
    do @(posedge clk); while (!rst_n);
    last_aborted = 1'b0;
    awaddr  <= addr;
    awvalid <= 1'b1;
    wdata   <= data;
    wstrb   <= 4'hF;
    wvalid  <= 1'b1;
    edge_number = 0;
    accept_edge = -1;
    while (accept_edge < 0) begin
      @(posedge clk);
      edge_number++;
      if (awvalid && awready && wvalid && wready) accept_edge = edge_number;
      else if ((awvalid && awready) || (wvalid && wready)) fail("AW and W accepted apart");
      if (edge_number > timeout_cycles) begin
        fail("no AW/W handshake after reset");
        break;
      end
    end
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    wait_b(resp);
    writes++;
  endtask

  // Handshake rules the slave must keep
  reg [1:0] bresp_held;
  reg [31:0] rdata_held;
  reg [1:0] rresp_held;
  reg bvalid_last = 1'b0;
  reg rvalid_last = 1'b0;
  reg bready_last = 1'b0;
  reg rready_last = 1'b0;
  reg reset_seen = 1'b0;
  always @(posedge clk) begin
    // the slave resets on the first edge that samples rst_n low
    if (reset_seen && (awready || wready || arready || bvalid || rvalid))
      fail("slave active during reset");
    reset_seen <= !rst_n;
    if (bvalid_last && !bready_last && (!bvalid || bresp !== bresp_held))
      fail("BVALID or BRESP changed before BREADY");
    if (rvalid_last && !rready_last && (!rvalid || rdata !== rdata_held || rresp !== rresp_held))
      fail("RVALID, RDATA or RRESP changed before RREADY");
    if (rst_n && (awready !== wready) && (awready || wready) && awvalid && wvalid)
      fail("AWREADY and WREADY not together");
    bvalid_last <= bvalid && rst_n;
    rvalid_last <= rvalid && rst_n;
    bready_last <= bready;
    rready_last <= rready;
    bresp_held  <= bresp;
    rdata_held  <= rdata;
    rresp_held  <= rresp;
  end

endmodule
