// Top-level testbench for both builds (define CPG_L1L5 for the L1/L5 build)
`timescale 1ns / 1ps
`include "cpg_defs.vh"

module tb_top;

`ifdef CPG_L1L5
  localparam L5_EN = 1;
`else
  localparam L5_EN = 0;
`endif
  localparam NUM_CH = L5_EN ? 36 : 24;
  localparam NUM_TARGETS = NUM_CH + 2;
  localparam NUM_LANES = L5_EN ? 4 : 2;
  localparam CONFIG_VALUE = (L5_EN << 24) | (2 << 20) | (NUM_LANES << 16) | (NUM_TARGETS << 8) | NUM_CH;

  localparam real CLK_HALF_NS = 1.38889;
  localparam real FE_CLK_HALF_NS = 12.21896;

  // Register map
  localparam [15:0] REG_ID = 16'h0000;
  localparam [15:0] REG_VERSION = 16'h0004;
  localparam [15:0] REG_CONFIG = 16'h0008;
  localparam [15:0] REG_SCRATCH = 16'h000C;
  localparam [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam [15:0] REG_IRQ_ENABLE = 16'h0014;
  localparam [15:0] REG_IRQ_PENDING = 16'h0018;
  localparam [15:0] REG_RING_ERROR0 = 16'h0020;
  localparam [15:0] REG_FE_CTRL = 16'h0200;
  localparam [15:0] REG_FE_STATUS = 16'h0204;
  localparam [15:0] REG_FE_MISSING_L1 = 16'h0208;
  localparam [15:0] REG_FE_MISSING_L5 = 16'h020C;
  localparam [15:0] REG_FE_GAP = 16'h0210;
  localparam [15:0] REG_FE_DROPPED = 16'h0214;
  localparam [15:0] REG_FE_COUNT_LO = 16'h0218;
  localparam [15:0] REG_FE_COUNT_HI = 16'h021C;

  localparam [1:0] OKAY = 2'b00;
  localparam [1:0] SLVERR = 2'b10;
  localparam [1:0] DECERR = 2'b11;

  localparam RING_BASE = 5;
  localparam RING_SIZE = 2;
  localparam RING_HEAD = 3;
  localparam RING_TAIL = 4;
  localparam RING_CTRL = 5;
  localparam RING_STATUS = 6;

  function automatic [15:0] ring_reg(input integer ring, input integer word);
    return 16'h1000 + 16'(32 * ring) + 16'(4 * word);
  endfunction

  // Clocks, resets and pins
  reg clk = 1'b0;
  reg fe_clk = 1'b0;
  reg rst_n = 1'b1;
  reg fe_rst_n = 1'b1;
  reg event_in = 1'b0;
  wire pps;
  wire irq;

  wire [`CPG_AXIL_ADDR_W-1:0] s_axil_awaddr;
  wire [2:0] s_axil_awprot;
  wire s_axil_awvalid;
  wire s_axil_awready;
  wire [31:0] s_axil_wdata;
  wire [3:0] s_axil_wstrb;
  wire s_axil_wvalid;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  wire s_axil_bready;
  wire [`CPG_AXIL_ADDR_W-1:0] s_axil_araddr;
  wire [2:0] s_axil_arprot;
  wire s_axil_arvalid;
  wire s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  wire s_axil_rready;

  wire [`CPG_AXI_ID_W-1:0] m_axi_awid;
  wire [`CPG_AXI_ADDR_W-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_awvalid;
  wire m_axi_awready;
  wire [`CPG_AXI_DATA_W-1:0] m_axi_wdata;
  wire [`CPG_AXI_STRB_W-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_wready;
  wire [`CPG_AXI_ID_W-1:0] m_axi_bid;
  wire [1:0] m_axi_bresp;
  wire m_axi_bvalid;
  wire m_axi_bready;
  wire [`CPG_AXI_ID_W-1:0] m_axi_arid;
  wire [`CPG_AXI_ADDR_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_arvalid;
  wire m_axi_arready;
  wire [`CPG_AXI_ID_W-1:0] m_axi_rid;
  wire [`CPG_AXI_DATA_W-1:0] m_axi_rdata;
  wire [1:0] m_axi_rresp;
  wire m_axi_rlast;
  wire m_axi_rvalid;
  wire m_axi_rready;

  wire l1_valid;
  wire [3:0] l1_i;
  wire [3:0] l1_q;
  wire l5_valid;
  wire [3:0] l5_i;
  wire [3:0] l5_q;

  // clk_hold stops the core clock low, so the sample FIFO overflows.
  // clk_half_ns can slow the core clock below fe_clk for a while.
  bit clk_hold = 1'b0;
  real clk_half_ns = CLK_HALF_NS;
  initial begin
    #(CLK_HALF_NS * $urandom_range(0, 100) / 100.0);
    forever #(clk_half_ns) clk = clk_hold ? 1'b0 : ~clk;
  end

  initial begin
    #(FE_CLK_HALF_NS * $urandom_range(0, 100) / 100.0);
    forever #(FE_CLK_HALF_NS) fe_clk = ~fe_clk;
  end

  // Bus-functional models
  cpg_tb_axil_master #(
      .ADDR_W(`CPG_AXIL_ADDR_W)
  ) u_axil (
      .clk    (clk),
      .rst_n  (rst_n),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .bresp  (s_axil_bresp),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready)
  );

  cpg_tb_axi_mem #(
      .ADDR_W(`CPG_AXI_ADDR_W),
      .DATA_W(`CPG_AXI_DATA_W),
      .ID_W  (`CPG_AXI_ID_W)
  ) u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arcache(m_axi_arcache),
      .arprot (m_axi_arprot),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  cpg_tb_band u_l1 (
      .fe_clk  (fe_clk),
      .fe_rst_n(fe_rst_n),
      .valid   (l1_valid),
      .sample_i(l1_i),
      .sample_q(l1_q)
  );

  cpg_tb_band u_l5 (
      .fe_clk  (fe_clk),
      .fe_rst_n(fe_rst_n),
      .valid   (l5_valid),
      .sample_i(l5_i),
      .sample_q(l5_q)
  );

  // Design
`ifdef CPG_L1L5
  cpg_top_l1l5 u_dut (
      .l5_valid(l5_valid),
      .l5_i    (l5_i),
      .l5_q    (l5_q),
`else
  cpg_top_l1 u_dut (
`endif
      .clk           (clk),
      .rst_n         (rst_n),
      .fe_clk        (fe_clk),
      .fe_rst_n      (fe_rst_n),
      .l1_valid      (l1_valid),
      .l1_i          (l1_i),
      .l1_q          (l1_q),
      .pps           (pps),
      .event_in      (event_in),
      .irq           (irq),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready)
  );

  // Test state
  string  test_name;
  string  root;
  longint core_cycles = 0;
  longint fe_cycles = 0;
  longint max_cycles = 2000000;
  integer errors = 0;

  // Edges that a reset synchronizer adds in front of the units. The interface
  // specification counts its first-access edges from the units' own resets.
  integer reset_sync_edges = 0;

  always @(posedge clk) core_cycles <= core_cycles + 1;
  always @(posedge fe_clk) fe_cycles <= fe_cycles + 1;

  task automatic fail(input string message);
    errors = errors + 1;
    $error("%s", message);
  endtask

  `include "tb_top_reset_pins.svh"

  function automatic integer total_errors();
    return errors + u_axil.errors + u_mem.errors + u_l1.errors + u_l5.errors;
  endfunction

  task automatic finish;
    if (reset_falls_checked == 0) fail("the reset pin monitor saw no fall of rst_n");
    $display("%t %s", $realtime, reset_pin_summary());
    if (total_errors() == 0) begin
      $display("%t %s: %0d core cycles, %0d register accesses", $realtime, test_name, core_cycles,
               u_axil.reads + u_axil.writes);
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL");
      $fatal(1, "%s: %0d errors", test_name, total_errors());
    end
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (core_cycles > max_cycles) begin
      $display("RESULT: FAIL");
      $fatal(1, "watchdog: %0d core cycles", core_cycles);
    end
  end

  // Resets
  task automatic wait_core(input integer cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_fe(input integer cycles);
    repeat (cycles) @(posedge fe_clk);
  endtask

  // Assert asynchronously at a random point, release right after a clock edge
  task automatic core_reset(input integer cycles);
    #($urandom_range(0, 2777) / 1000.0);
    rst_n = 1'b0;
    wait_core(cycles);
    rst_n <= 1'b1;
  endtask

  task automatic fe_reset(input integer cycles);
    #($urandom_range(0, 24437) / 1000.0);
    fe_rst_n = 1'b0;
    wait_fe(cycles);
    fe_rst_n <= 1'b1;
  endtask

  task automatic read64(input logic [15:0] lo, input logic [15:0] hi, output longint value);
    logic [31:0] low_word, high_word;
    u_axil.read(lo, low_word);
    u_axil.read(hi, high_word);
    value = {high_word, low_word};
  endtask

  task automatic read_fe_count(output longint value);
    read64(REG_FE_COUNT_LO, REG_FE_COUNT_HI, value);
  endtask

  // Power-on: both resets, then the core, then capture. The resets start high
  // so that their fall at time 0 is an edge for the asynchronous assertion.
  task automatic power_on;
    rst_n    = 1'b0;
    fe_rst_n = 1'b0;
    wait_fe(4);
    wait_core(20);
    rst_n <= 1'b1;
    wait_core(400);
    u_axil.write(REG_FE_CTRL, 32'h1);
    wait_fe(8);
    @(posedge fe_clk);
    fe_rst_n <= 1'b1;
    wait_fe(64);
  endtask

  // ---------------------------------------------------------------------
  // Register smoke
  // ---------------------------------------------------------------------
  task automatic unmapped_access(input logic [15:0] addr);
    logic [31:0] data;
    u_axil.read(addr, data, SLVERR);
    u_axil.write(addr, 32'h5A5A_5A5A, SLVERR);
  endtask

  task automatic test_smoke;
    logic [31:0] data;
    logic [31:0] value;
    logic [ 1:0] wresp;
    logic [ 1:0] rresp;
    bit          write_first;
    integer      ring;

    power_on();

    // identification
    u_axil.read_check(REG_ID, 32'h4350_4701);
    u_axil.read_check(REG_VERSION, 32'h0001_0001);
    u_axil.read_check(REG_CONFIG, CONFIG_VALUE);
    u_axil.write(REG_ID, 32'h0, SLVERR);
    u_axil.read_check(REG_ID, 32'h4350_4701);
    u_axil.write(REG_CONFIG, 32'hFFFF_FFFF, SLVERR);
    u_axil.read_check(REG_CONFIG, CONFIG_VALUE);

    // scratch
    u_axil.read_check(REG_SCRATCH, 32'h0);
    repeat (4) begin
      value = $urandom;
      u_axil.write(REG_SCRATCH, value);
      u_axil.read_check(REG_SCRATCH, value);
    end
    u_axil.write_resp(REG_SCRATCH, ~value, 4'h3, wresp);
    if (wresp !== SLVERR) fail("partial-strobe write not refused");
    u_axil.read_check(REG_SCRATCH, value);

    // unmapped addresses
    unmapped_access(16'h001C);
    unmapped_access(16'h0034);
    unmapped_access(16'h00FC);
    unmapped_access(16'h8A00);
    unmapped_access(16'h8BFC);
    unmapped_access(16'h8200);
    unmapped_access(16'hC3F0);
    unmapped_access(16'hFFFC);
    unmapped_access(ring_reg(0, 7));
    unmapped_access(ring_reg(NUM_TARGETS, 0));
    unmapped_access(ring_reg(63, 0));
    unmapped_access(ring_reg(64 + NUM_TARGETS, 2));
    unmapped_access(ring_reg(133, 0));
    unmapped_access(ring_reg(255, 0));

    // interrupt registers use bits 21:0
    u_axil.write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    u_axil.read_check(REG_IRQ_ENABLE, 32'h003F_FFFF);
    u_axil.read(REG_IRQ_STATUS, data);
    u_axil.read_check(REG_IRQ_PENDING, data & 32'h003F_FFFF);
    u_axil.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    u_axil.write(REG_IRQ_ENABLE, 32'h0);
    u_axil.read_check(REG_IRQ_PENDING, 32'h0);
    wait_core(2);
    if (irq !== 1'b0) fail("irq high with nothing enabled");
    u_axil.write(REG_IRQ_PENDING, 32'h0, SLVERR);
    for (integer word = 0; word < 5; word++) u_axil.read_check(REG_RING_ERROR0 + 16'(4 * word), 32'h0);

    // a write and a read in one cycle: the write first
    value = $urandom;
    u_axil.write_read_together(REG_SCRATCH, value, REG_SCRATCH, wresp, data, rresp, write_first);
    if (!write_first) fail("read served before the write that came with it");
    if (wresp !== OKAY || rresp !== OKAY || data !== value)
      fail($sformatf("write and read together: %0d %0d %h, expected %h", wresp, rresp, data, value));
    u_axil.write_read_together(16'h8200, ~value, REG_SCRATCH, wresp, data, rresp, write_first);
    if (!write_first || wresp !== SLVERR || rresp !== OKAY || data !== value)
      fail("unmapped write and read together");
    u_axil.write_read_together(REG_SCRATCH, ~value, 16'h9000, wresp, data, rresp, write_first);
    if (!write_first || wresp !== OKAY || rresp !== SLVERR || data !== 32'h0)
      fail("write and unmapped read together");
    u_axil.read_check(REG_SCRATCH, ~value);

    // ring table rules on an output ring and an input ring
    ring = integer'(`CPG_RING_ACQ_RESULT);
    for (integer word = 0; word < 7; word++) u_axil.read_check(ring_reg(ring, word), 32'h0);
    u_axil.write(ring_reg(ring, 0), 32'h1234_567F);
    u_axil.read_check(ring_reg(ring, 0), 32'h1234_5670);
    u_axil.write(ring_reg(ring, 1), 32'hFFFF_FF12);
    u_axil.read_check(ring_reg(ring, 1), 32'h0000_0012);
    u_axil.write(ring_reg(ring, RING_SIZE), 32'd1, SLVERR);
    u_axil.write(ring_reg(ring, RING_SIZE), 32'd65536, SLVERR);
    u_axil.write(ring_reg(ring, RING_CTRL), 32'h1, SLVERR);
    u_axil.write(ring_reg(ring, RING_SIZE), 32'd8);
    u_axil.read_check(ring_reg(ring, RING_SIZE), 32'd8);
    u_axil.write(ring_reg(ring, RING_TAIL), 32'd3);
    u_axil.write(ring_reg(ring, RING_HEAD), 32'd8, SLVERR);
    u_axil.write(ring_reg(ring, RING_HEAD), 32'd2);
    u_axil.write(ring_reg(ring, RING_SIZE), 32'd8);
    u_axil.read_check(ring_reg(ring, RING_HEAD), 32'd0);
    u_axil.read_check(ring_reg(ring, RING_TAIL), 32'd0);
    u_axil.write(ring_reg(ring, RING_CTRL), 32'hFFFF_FFFF);
    u_axil.read_check(ring_reg(ring, RING_CTRL), 32'h1);
    u_axil.write(ring_reg(ring, 0), 32'h0, SLVERR);
    u_axil.write(ring_reg(ring, 1), 32'h0, SLVERR);
    u_axil.write(ring_reg(ring, RING_SIZE), 32'd4, SLVERR);
    u_axil.write(ring_reg(ring, RING_TAIL), 32'd1, SLVERR);
    u_axil.write(ring_reg(ring, RING_HEAD), 32'd5);
    u_axil.read_check(ring_reg(ring, RING_HEAD), 32'd5);
    u_axil.write(ring_reg(ring, RING_STATUS), 32'h0, SLVERR);
    u_axil.read_check(ring_reg(ring, RING_STATUS), 32'h0);
    u_axil.read_check(ring_reg(ring, 0), 32'h1234_5670);
    u_axil.write(ring_reg(ring, RING_CTRL), 32'h0);
    u_axil.write(ring_reg(ring, RING_TAIL), 32'd7);
    u_axil.read_check(ring_reg(ring, RING_TAIL), 32'd7);

    ring = integer'(`CPG_RING_ASSIST_BASE) + NUM_TARGETS - 1;
    u_axil.write(ring_reg(ring, RING_SIZE), 32'd65535);
    u_axil.write(ring_reg(ring, RING_CTRL), 32'h1);
    u_axil.write(ring_reg(ring, RING_HEAD), 32'd1, SLVERR);
    u_axil.write(ring_reg(ring, RING_TAIL), 32'd0);
    u_axil.write(ring_reg(ring, RING_TAIL), 32'd65535, SLVERR);
    u_axil.write(ring_reg(ring, RING_CTRL), 32'h0);
    u_axil.write(ring_reg(ring, RING_HEAD), 32'd65534);
    u_axil.read_check(ring_reg(ring, RING_HEAD), 32'd65534);

    finish();
  endtask

  // ---------------------------------------------------------------------
  // Each domain's reset alone, in mid-traffic
  // ---------------------------------------------------------------------
  bit traffic_on = 1'b0;
  integer traffic_accesses = 0;

  // Register traffic that a core reset can cut at any point
  task automatic register_traffic;
    logic [31:0] value;
    logic [31:0] data;
    logic [ 1:0] resp;
    while (traffic_on) begin
      if (!rst_n) begin
        @(posedge clk);
        continue;
      end
      value = $urandom;
      u_axil.write_resp(REG_SCRATCH, value, 4'hF, resp);
      if (!u_axil.last_aborted) begin
        if (resp !== OKAY) fail("scratch write refused during traffic");
        u_axil.read_resp(REG_SCRATCH, data, resp);
        if (!u_axil.last_aborted && (resp !== OKAY || data !== value))
          fail($sformatf("scratch %h during traffic, expected %h", data, value));
      end
      u_axil.read_resp(REG_FE_COUNT_LO, data, resp);
      traffic_accesses++;
    end
  endtask

  task automatic check_first_access_after_core_reset(input bit use_write);
    integer      accept_edge;
    logic [31:0] data;
    logic [ 1:0] resp;
    if (use_write) begin
      u_axil.write_after_reset(REG_SCRATCH, 32'hC0DE_0001, accept_edge, resp);
      if (resp !== OKAY) fail("first write after reset refused");
    end else begin
      u_axil.read_after_reset(REG_ID, accept_edge, data, resp);
      if (resp !== OKAY || data !== 32'h4350_4701) fail($sformatf("first read after reset: %h", data));
    end
    if (accept_edge != 2 + reset_sync_edges)
      fail($sformatf("first %s after reset accepted on edge %0d, expected %0d",
                     use_write ? "write" : "read", accept_edge, 2 + reset_sync_edges));
  endtask

  task automatic core_reset_in_traffic(input integer number);
    longint      count_before;
    longint      count_after;
    logic [31:0] dropped_before;
    logic [31:0] dropped_after;
    logic [31:0] data;
    integer      hold;

    read_fe_count(count_before);
    u_axil.read(REG_FE_DROPPED, dropped_before);
    traffic_on = 1'b1;
    fork
      register_traffic();
    join_none
    wait_core($urandom_range(5, 300));
    hold = (number == 0) ? 1 : $urandom_range(1, 200);

    // the access in flight now is cut by the reset, and the traffic then ends
    traffic_on = 1'b0;
    fork
      core_reset(hold);
      check_first_access_after_core_reset(number[0]);
    join
    wait fork;

    // registers cleared, time kept
    if (number % 2 == 0) u_axil.read_check(REG_SCRATCH, 32'h0);
    else u_axil.read_check(REG_SCRATCH, 32'hC0DE_0001);
    u_axil.read_check(REG_IRQ_STATUS, 32'h0);
    u_axil.read_check(REG_FE_CTRL, 32'h0);
    wait_fe(40);
    u_axil.read_check(REG_FE_STATUS, 32'h5, 32'h7);
    u_axil.read_check(REG_FE_GAP, 32'h0);
    read_fe_count(count_after);
    if (count_after <= count_before) fail($sformatf("count %0d after a core reset, %0d before", count_after, count_before));
    if (count_after > u_l1.count || count_after < u_l1.count - 64)
      fail($sformatf("count %0d after a core reset, band port at %0d", count_after, u_l1.count));
    u_axil.read(REG_FE_DROPPED, dropped_after);
    if (dropped_after == dropped_before) fail("no entries dropped while the core was in reset");
    u_axil.write(REG_FE_CTRL, 32'h1);
  endtask

  task automatic fe_reset_in_traffic(input integer number);
    longint      count_after;
    logic [31:0] missing_before;
    logic [31:0] missing_after;
    logic [31:0] data;

    u_axil.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    u_axil.write(REG_IRQ_ENABLE, 32'h1 << `CPG_IRQ_TIME_BREAK);
    u_axil.read(REG_FE_MISSING_L1, missing_before);
    traffic_on = 1'b1;
    fork
      register_traffic();
    join_none
    wait_core($urandom_range(5, 300));
    u_l1.drop(200, 1);

    // register traffic goes on through the fe reset and right after it
    fe_reset((number == 0) ? 1 : $urandom_range(1, 20));
    wait_fe(300);
    traffic_on = 1'b0;
    wait fork;
    u_l1.drop(-1, 0);

    u_axil.read_check(REG_IRQ_STATUS, 32'h1 << `CPG_IRQ_TIME_BREAK, 32'h1 << `CPG_IRQ_TIME_BREAK);
    if (irq !== 1'b1) fail("no interrupt for the time break");
    read_fe_count(count_after);
    if (count_after > u_l1.count || count_after < u_l1.count - 64)
      fail($sformatf("count %0d after an fe reset, band port at %0d", count_after, u_l1.count));
    u_axil.read(REG_FE_MISSING_L1, missing_after);
    if (missing_after - missing_before != 1)
      fail($sformatf("%0d missing samples after an fe reset with one dropped valid",
                     missing_after - missing_before));
    u_axil.read_check(REG_FE_STATUS, 32'h5, 32'h7);
    u_axil.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    u_axil.write(REG_IRQ_ENABLE, 32'h0);
    wait_core(2);
    if (irq !== 1'b0) fail("interrupt still high after clearing");
  endtask

  task automatic test_resets;
    integer rounds;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    power_on();
    for (integer round = 0; round < rounds; round++) begin
      core_reset_in_traffic(round);
      fe_reset_in_traffic(round);
    end
    finish();
  endtask

  // ---------------------------------------------------------------------
  // Model runs, register scripts and the measurement ring
  // ---------------------------------------------------------------------
  localparam [15:0] REG_BLOCK_L1 = 16'h0C40;
  localparam [15:0] REG_MEAS_CTRL = 16'h0500;
  localparam [15:0] REG_MEAS_RECORDS = 16'h0508;
  localparam [15:0] REG_MEAS_DROPPED = 16'h050C;
  localparam [39:0] MEAS_RING_BASE = 40'h01_2340_0000;
  localparam MEAS_RING_SIZE = 64;
  localparam RECORD_BEATS = 2 + 2 * NUM_CH;

  integer records_file = 0;
  integer meas_ring_size = MEAS_RING_SIZE;
  integer records_seen = 0;
  integer meas_head = 0;

  task automatic run_model(input string arguments);
    string command;
    integer status;
    command = {"PYTHONPATH=", root, "/dv/model python3 -m cpg_model ", arguments};
    $display("%t model: %s", $realtime, arguments);
    status = $system(command);
    if (status != 0) fail($sformatf("model command failed (%0d): %s", status, arguments));
  endtask

  // A command of one of the model's own modules (cpg_model.<module>)
  task automatic run_model_in(input string module_name, input string arguments);
    string command;
    integer status;
    command = {"PYTHONPATH=", root, "/dv/model python3 -m cpg_model.", module_name, " ", arguments};
    $display("%t model: %s %s", $realtime, module_name, arguments);
    status = $system(command);
    if (status != 0) fail($sformatf("model command failed (%0d): %s %s", status, module_name, arguments));
  endtask

  // Lines: W addr data, R addr data mask, Q addr data mask cycles (poll until
  // equal), M addr beat, P cycles, # comment
  task automatic run_script(input string path);
    integer file;
    integer got;
    string line;
    logic [15:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic [39:0] memory_addr;
    logic [127:0] beat;
    integer cycles;
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(line, file) > 0) begin
      if (line.len() < 2) continue;
      case (line.getc(0))
        "W": begin
          got = $sscanf(line, "W %h %h", addr, data);
          u_axil.write(addr, data);
        end
        "R": begin
          got = $sscanf(line, "R %h %h %h", addr, data, mask);
          u_axil.read_check(addr, data, mask);
        end
        "Q": begin
          got = $sscanf(line, "Q %h %h %h %d", addr, data, mask, cycles);
          poll(addr, data, mask, cycles);
        end
        "M": begin
          got = $sscanf(line, "M %h %h", memory_addr, beat);
          u_mem.poke(memory_addr, beat);
        end
        "P": begin
          got = $sscanf(line, "P %d", cycles);
          wait_core(cycles);
        end
        default: ;
      endcase
    end
    $fclose(file);
  endtask

  task automatic poll(input logic [15:0] addr, input logic [31:0] data, input logic [31:0] mask,
                      input integer cycles);
    logic [31:0] value;
    longint      deadline;
    deadline = core_cycles + longint'(cycles);
    forever begin
      u_axil.read(addr, value);
      if ((value & mask) == (data & mask)) return;
      if (core_cycles > deadline) begin
        fail($sformatf("%h stayed %h, waited for %h (mask %h)", addr, value, data, mask));
        return;
      end
      wait_core(16);
    end
  endtask

  task automatic open_measurement_ring;
    integer ring;
    ring = integer'(`CPG_RING_MEAS);
    u_axil.write(ring_reg(ring, 0), MEAS_RING_BASE[31:0]);
    u_axil.write(ring_reg(ring, 1), 32'(MEAS_RING_BASE[39:32]));
    u_axil.write(ring_reg(ring, RING_SIZE), meas_ring_size);
    u_axil.write(ring_reg(ring, RING_CTRL), 32'h1);
    u_axil.write(REG_MEAS_CTRL, 32'h1);
    meas_head = 0;
    if (records_file == 0) records_file = $fopen("records.hex", "w");
    if (records_file == 0) fail("cannot write records.hex");
  endtask

  // Copy every record the ring holds to records.hex and hand the entries back
  task automatic collect_records;
    logic [31:0] tail;
    logic [39:0] entry;
    u_axil.read(ring_reg(integer'(`CPG_RING_MEAS), RING_TAIL), tail);
    if (tail == meas_head) return;
    while (meas_head != tail) begin
      entry = MEAS_RING_BASE + 40'(meas_head) * 40'(16 * RECORD_BEATS);
      for (integer beat = 0; beat < RECORD_BEATS; beat++)
        $fwrite(records_file, "%032h%s", u_mem.peek(entry + 40'(16 * beat)),
                beat == RECORD_BEATS - 1 ? "\n" : " ");
      meas_head = (meas_head + 1) % meas_ring_size;
      records_seen++;
    end
    $fflush(records_file);
    u_axil.write(ring_reg(integer'(`CPG_RING_MEAS), RING_HEAD), meas_head);
  endtask

  localparam [15:0] REG_IRQ_RING_ERROR4 = 16'h0030;

  localparam [15:0] REG_EPOCH_NUMBER = 16'h0114;

  logic [31:0] first_epoch = 0;
  bit     collecting = 1'b1;
  string  check_options = "";

  task automatic start_channels(output longint start_block);
    logic [31:0] block;
    u_axil.read(REG_BLOCK_L1, block);
    start_block = longint'(block) + 4;
    run_model($sformatf("start --dir . --block %0d", start_block));
    run_script("start.txt");
  endtask

  // Wall-clock mark for measuring the simulator's rate
  task automatic mark_rate(input string name);
    $display("%t rate mark %s at core cycle %0d", $realtime, name, core_cycles);
    void'($system($sformatf("date +'rate mark %s wall %%s.%%N'", name)));
  endtask

  task automatic wait_records(input integer count);
    integer target;
    target = records_seen + count;
    while (records_seen < target) begin
      wait_core(4000);
      collect_records();
    end
  endtask

  // Hold the core clock well inside an L1 block so that only that block loses samples
  task automatic overflow_fifo;
    longint      first;
    longint      last;
    logic [31:0] dropped_before;
    logic [31:0] dropped_after;
    u_axil.read(REG_FE_DROPPED, dropped_before);
    while (u_l1.count % 2048 != 400) @(posedge fe_clk);
    first = u_l1.count - 64;
    clk_hold = 1'b1;
    wait_fe(300);
    clk_hold = 1'b0;
    last = u_l1.count + 64;
    wait_core(200);
    u_axil.read(REG_FE_DROPPED, dropped_after);
    if (dropped_after == dropped_before) fail("holding the core clock dropped no sample");
    u_axil.read_check(REG_IRQ_STATUS, 32'h1 << `CPG_IRQ_FE_LOSS, 32'h1 << `CPG_IRQ_FE_LOSS);
    check_options = {check_options, $sformatf(" --lost %0d %0d", first, last)};
  endtask

  // Let the ring fill: records are refused and counted
  task automatic fill_ring;
    logic [31:0] dropped;
    integer      first_epoch;
    first_epoch = integer'((u_l1.count - 40920) / 40920);
    collecting = 1'b0;
    wait_core(360000 * (meas_ring_size + 2));
    u_axil.read(REG_MEAS_DROPPED, dropped);
    if (dropped == 0) fail("a full measurement ring dropped no record");
    u_axil.read_check(REG_IRQ_STATUS, 32'h1 << `CPG_IRQ_MEAS_DROP, 32'h1 << `CPG_IRQ_MEAS_DROP);
    collecting = 1'b1;
    collect_records();
    check_options = {check_options, $sformatf(" --allow-missing %0d %0d", first_epoch,
                                              (u_l1.count - 40920) / 40920 + 1)};
  endtask

  // An error response on the next record's entry stops the ring
  task automatic ring_error;
    logic [31:0] tail;
    logic [39:0] entry;
    integer      first_epoch;
    integer      ring;
    ring = integer'(`CPG_RING_MEAS);
    u_axil.read(ring_reg(ring, RING_TAIL), tail);
    entry = MEAS_RING_BASE + 40'(tail) * 40'(16 * RECORD_BEATS);
    first_epoch = integer'((u_l1.count - 40920) / 40920);
    u_mem.add_error(entry + 40'(16 * (RECORD_BEATS / 2)), entry + 40'(16 * (RECORD_BEATS / 2) + 15), SLVERR);
    wait_core(360000 * 2);
    u_axil.read_check(ring_reg(ring, RING_STATUS), 32'h5, 32'h7);
    u_axil.read_check(ring_reg(ring, RING_CTRL), 32'h0);
    u_axil.read_check(REG_IRQ_RING_ERROR4, 32'h1);
    u_axil.read_check(REG_IRQ_STATUS, 32'h1 << `CPG_IRQ_RING_ERROR, 32'h1 << `CPG_IRQ_RING_ERROR);
    u_axil.read_check(ring_reg(ring, RING_TAIL), tail);
    u_mem.clear_errors();
    u_axil.write(ring_reg(ring, RING_CTRL), 32'h1);
    u_axil.read_check(ring_reg(ring, RING_STATUS), 32'h4, 32'h5);
    u_axil.read_check(REG_IRQ_RING_ERROR4, 32'h0);
    check_options = {check_options, $sformatf(" --allow-missing %0d %0d", first_epoch,
                                              (u_l1.count - 40920) / 40920 + 1)};
  endtask

  // Core reset with bursts outstanding, then setup and START again
  task automatic restart_after_core_reset(output longint start_block, output longint first_count);
    fork
      core_reset(4);
      check_first_access_after_core_reset(1'b0);
    join
    if (u_mem.writes_outstanding != 0 || u_mem.reads_outstanding != 0)
      fail("memory channels not cleared by the reset");
    u_axil.write(REG_FE_CTRL, 32'h1);
    run_script("setup.txt");
    wait_core(16);
    u_axil.read(REG_EPOCH_NUMBER, first_epoch);
    open_measurement_ring();
    records_seen = 0;
    start_channels(start_block);
    first_count = 2 * 1024 * start_block;
  endtask

  // Scenario run: samples from the model, channels started from the truth,
  // records read from memory and compared by the model
  task automatic test_track(input string scenario);
    longint start_block;
    longint end_count;
    longint last_count;
    longint first_count;
    integer bursts_before;

    integer length_ms;
    string  length;
    length = "";
    if ($value$plusargs("scenario_ms=%d", length_ms)) length = $sformatf(" --ms %0d", length_ms);
    run_model($sformatf("scenario --name %s --build %s --out .%s", scenario, L5_EN ? "l1l5" : "l1", length));
    u_l1.open_file("band_l1.hex");
    if (L5_EN) u_l5.open_file("band_l5.hex");
    if (!$value$plusargs("end_count=%d", end_count)) end_count = 40920 * 3;
    void'($value$plusargs("ring_size=%d", meas_ring_size));
    if ($test$plusargs("backpressure")) begin
      u_mem.set_rates(35, 40, 35, 45, 45);
      u_mem.b_delay_max = 24;
      u_axil.ready_pct = 60;
    end
    if ($test$plusargs("bias")) check_options = " --bias-limit 0.01";
    if (total_errors() != 0) finish();

    power_on();
    run_script("setup.txt");
    wait_core(16);
    u_axil.read(REG_EPOCH_NUMBER, first_epoch);
    open_measurement_ring();
    start_channels(start_block);
    first_count = 0;

    if ($test$plusargs("reset_dma")) begin
      // a core reset with write bursts outstanding, then a fresh start
      wait_records(1);
      bursts_before = u_mem.write_bursts;
      while (u_mem.writes_outstanding == 0 || u_mem.write_bursts == bursts_before) @(posedge clk);
      restart_after_core_reset(start_block, first_count);
    end
    if ($test$plusargs("reset_read")) begin
      // a core reset while the segment fetch is in flight
      while (u_mem.reads_outstanding == 0) @(posedge clk);
      restart_after_core_reset(start_block, first_count);
    end
    if ($test$plusargs("fifo_overflow")) begin
      wait_records(1);
      overflow_fifo();
    end
    if ($test$plusargs("ring_full")) begin
      wait_records(1);
      fill_ring();
    end
    if ($test$plusargs("ring_error")) begin
      wait_records(1);
      ring_error();
    end

    mark_rate("run");
    while (u_l1.count < end_count) begin
      wait_core(4000);
      if (collecting) collect_records();
    end
    mark_rate("end");
    last_count = u_l1.count - 3 * 2048;
    wait_core(20000);
    collect_records();
    $fclose(records_file);
    $display("%t %0d records collected up to count %0d", $realtime, records_seen, u_l1.count);
    run_model($sformatf({"check --dir . --block %0d --records records.hex --last-count %0d",
                         " --first-count %0d --first-epoch %0d%s"}, start_block, last_count,
                        first_count, first_epoch, check_options));
    finish();
  endtask

  // ---------------------------------------------------------------------
  // Search on slot 0 and handover of its first peak
  // ---------------------------------------------------------------------
  localparam [15:0] REG_SLOT0_STATUS = 16'h0804;
  localparam [15:0] REG_RESULT_NEXT = 16'h0900;
  localparam [15:0] REG_LAST0 = 16'h0904;
  localparam [15:0] REG_FLOOR0 = 16'h090C;
  localparam [15:0] REG_CHAN_ACCEPTED = 16'h0C50;
  localparam [39:0] RESULT_RING_BASE = 40'h01_4000_0000;
  localparam SEARCH_BLOCK = 40;
  localparam HANDOVER_CHANNEL = 0;

  logic [31:0] result_words[32];

  // model run, setup and the search command
  task automatic begin_search(input string search_case, input bit handover);
    integer      ring;
    logic [31:0] block;

    run_model($sformatf("search --case %s --build %s --out .%s", search_case, L5_EN ? "l1l5" : "l1",
                        handover ? " --handover" : ""));
    u_l1.open_file("band_l1.hex");
    if (L5_EN) u_l5.open_file("band_l5.hex");
    if (total_errors() != 0) finish();

    power_on();
    run_script("setup.txt");
    wait_core(16);
    u_axil.read(REG_EPOCH_NUMBER, first_epoch);
    if (handover) open_measurement_ring();

    ring = integer'(`CPG_RING_ACQ_RESULT);
    u_axil.write(ring_reg(ring, 0), RESULT_RING_BASE[31:0]);
    u_axil.write(ring_reg(ring, 1), 32'(RESULT_RING_BASE[39:32]));
    u_axil.write(ring_reg(ring, RING_SIZE), 32'd4);
    u_axil.write(ring_reg(ring, RING_CTRL), 32'h1);
    u_axil.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);

    // the search must be armed before its start block
    u_axil.read(search_case == "l5" ? 16'h0C44 : REG_BLOCK_L1, block);
    if (block + 4 > SEARCH_BLOCK) fail($sformatf("setup ended in block %0d, search starts at %0d", block, SEARCH_BLOCK));
    run_script("search.txt");
    mark_rate("search");
  endtask

  task automatic run_search(input string search_case, input bit handover);
    integer      ring;
    logic [31:0] tail;
    logic [31:0] status;
    logic [31:0] value;
    integer      file;

    begin_search(search_case, handover);
    ring = integer'(`CPG_RING_ACQ_RESULT);

    // record
    tail = 0;
    while (tail == 0 && core_cycles < max_cycles - 20000) begin
      wait_core(4000);
      u_axil.read(ring_reg(ring, RING_TAIL), tail);
      if (handover) collect_records();
    end
    mark_rate("record");
    if (tail == 0) begin
      u_axil.read(REG_SLOT0_STATUS, status);
      u_axil.read(REG_IRQ_STATUS, value);
      fail($sformatf("no result record, slot 0 STATUS %08h, IRQ_STATUS %08h", status, value));
      finish();
    end
    if (tail != 1) fail($sformatf("result ring tail %0d after one search", tail));
    for (integer word = 0; word < 32; word++) begin
      value = u_mem.peek32(RESULT_RING_BASE + 40'(4 * word));
      result_words[word] = value;
    end
    file = $fopen("record.hex", "w");
    for (integer word = 0; word < 32; word++) $fwrite(file, "%08h\n", result_words[word]);
    $fclose(file);
    $display("%t record: header %08h floor %0d peak 0 %0d at %04h", $realtime, result_words[0], result_words[3],
             result_words[20], result_words[28][15:0]);

    // slot and result registers
    u_axil.read(REG_SLOT0_STATUS, status);
    if (status[2:0] != 0 || status[7:4] != 0 || status[9:8] != 0)
      fail($sformatf("slot 0 STATUS %08h after its search", status));
    u_axil.read_check(REG_RESULT_NEXT, 32'h1, 32'hFFFF);
    u_axil.read_check(REG_LAST0, 32'h8000_0000, 32'h800F_FFFF);
    u_axil.read_check(REG_FLOOR0, result_words[3]);
    u_axil.read_check(REG_IRQ_STATUS, 32'h1 << `CPG_IRQ_SEARCH_DONE,
                      (32'h1 << `CPG_IRQ_SEARCH_DONE) | (32'h1 << `CPG_IRQ_SEARCH_ERROR));
    run_model("search-check --dir . --record record.hex --number 0");
  endtask

  task automatic test_search(input string search_case);
    run_search(search_case, 1'b0);
    finish();
  endtask

  // An fe reset of 1 to 60 fe_clk cycles while slot 0 takes samples ends the
  // search with TIME_BREAK, in a record and in STATUS
  task automatic test_search_fe_reset_slot(input string search_case);
    integer      ring;
    logic [31:0] tail;
    logic [31:0] status;
    logic [31:0] header;
    integer      cycles;

    begin_search(search_case, 1'b0);
    ring = integer'(`CPG_RING_ACQ_RESULT);
    do begin
      wait_core(2000);
      u_axil.read(REG_SLOT0_STATUS, status);
    end while (status[2:0] != 3'd3 && core_cycles < max_cycles - 20000);
    if (status[2:0] != 3'd3) begin
      fail($sformatf("slot 0 never took samples, STATUS %08h", status));
      finish();
    end
    wait_core(20000);
    cycles = $urandom_range(1, 60);
    $display("%t fe reset of %0d cycles during the search", $realtime, cycles);
    fe_reset(cycles);

    tail = 0;
    while (tail == 0 && core_cycles < max_cycles - 20000) begin
      wait_core(4000);
      u_axil.read(ring_reg(ring, RING_TAIL), tail);
    end
    if (tail != 1) fail($sformatf("result ring tail %0d after one search", tail));
    header = u_mem.peek32(RESULT_RING_BASE);
    if (header[19:16] != 4'd5) fail($sformatf("record status %0d after an fe reset", header[19:16]));
    u_axil.read(REG_SLOT0_STATUS, status);
    if (status[2:0] != 0 || status[7:4] != 4'd5 || status[9:8] != 0)
      fail($sformatf("slot 0 STATUS %08h after an fe reset", status));
    u_axil.read_check(REG_IRQ_STATUS, 32'h1 << `CPG_IRQ_SEARCH_ERROR, 32'h1 << `CPG_IRQ_SEARCH_ERROR);
    u_axil.read_check(REG_IRQ_STATUS, 32'h1 << `CPG_IRQ_TIME_BREAK, 32'h1 << `CPG_IRQ_TIME_BREAK);
    finish();
  endtask

  // HANDOVER of the first peak to channel 0, then pull-in with the records
  // compared by the model
  task automatic test_handover;
    logic [15:0] base;
    logic [31:0] block;
    logic [31:0] status;
    logic [31:0] result;
    logic [31:0] accepted;
    logic [31:0] armed;
    longint      deadline;
    longint      end_count;
    longint      last_count;
    integer      aiding_word;
    string       aiding_options;

    run_search("l1", 1'b1);
    base = 16'h4000 + 16'(128 * HANDOVER_CHANNEL);
    aiding_options = "";
    if ($value$plusargs("aiding_word=%d", aiding_word)) begin
      // the engine's answer takes the staged aiding word
      open_handover_drec_ring();
      u_axil.write(base + 16'h6C, 32'(aiding_word));
      aiding_options = $sformatf(" --word %0d --disc disc.hex", aiding_word);
    end
    u_axil.read(REG_CHAN_ACCEPTED, accepted);
    u_axil.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    u_axil.read(REG_BLOCK_L1, block);
    u_axil.write(base + 16'h68, 32'h0000_0000);
    u_axil.write(base + 16'h00, 32'h3);

    // in progress, or already armed
    u_axil.read(base + 16'h60, result);
    u_axil.read(base + 16'h0C, status);
    if (!((result == 32'hF && status[2:0] == 1) || (result == 32'h7 && status[2:0] == 2)))
      fail($sformatf("RESULT %02h STATUS %08h right after HANDOVER", result, status));
    deadline = core_cycles + 20000;
    while (status[2:0] == 1 && core_cycles < deadline) u_axil.read(base + 16'h0C, status);

    u_axil.read_check(base + 16'h60, 32'h7, 32'hFF);
    u_axil.read(base + 16'h0C, status);
    if (status[2:0] != 2 || status[6:4] != 1 || status[15:8] != 1 || status[23:16] != 1 || !status[24])
      fail($sformatf("STATUS %08h after the handover, expected PULL_IN by command, run 1, sequence 1, enabled",
                     status));
    u_axil.read(base + 16'h64, armed);
    if (armed < block + 2 || armed > block + 3)
      fail($sformatf("armed at block %0d, BLOCK_L1 read %0d before the command", armed, block));
    u_axil.read_check(REG_CHAN_ACCEPTED, accepted + 1);
    u_axil.read_check(REG_IRQ_STATUS, 32'h1 << `CPG_IRQ_CHAN_STATE,
                      (32'h1 << `CPG_IRQ_CHAN_STATE) | (32'h1 << `CPG_IRQ_CHAN_CMD));
    $display("%t handover armed at block %0d", $realtime, armed);

    // pull-in
    end_count = 2 * 1024 * longint'(armed) + 40920 * 8;
    while (u_l1.count < end_count) begin
      wait_core(4000);
      collect_records();
      collect_drec_records();
    end
    mark_rate("end");
    last_count = u_l1.count - 3 * 2048;
    wait_core(20000);
    collect_records();
    collect_drec_records();
    $fclose(records_file);
    if (drec_file != 0) $fclose(drec_file);
    u_axil.read(base + 16'h0C, status);
    if (status[2:0] != 2 || status[25] != 1'b1)
      fail($sformatf("STATUS %08h after pull-in, expected PULL_IN and running", status));
    $display("%t %0d records collected up to count %0d", $realtime, records_seen, u_l1.count);
    run_model($sformatf({"handover-check --dir . --record record.hex --peak 0 --block %0d --records records.hex",
                         " --last-count %0d --first-epoch %0d%s"}, armed, last_count, first_epoch, aiding_options));
    finish();
  endtask

  `include "tb_top_vector_tests.svh"
  `include "tb_top_bias_tests.svh"
  `include "tb_top_time_tests.svh"
  `include "tb_top_reset_tests.svh"
  `include "tb_top_assist_tests.svh"
  `include "tb_top_acq_tests.svh"
  `include "tb_top_aiding_tests.svh"
  `include "tb_top_mit_tests.svh"
  `include "tb_top_chan_tests.svh"

  // ---------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------
  initial begin
    root = `__FILE__;
    root = root.substr(0, root.len() - 17);
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("reset_sync_edges=%d", reset_sync_edges));
    u_l1.first_edge = 3 + reset_sync_edges;
    u_l5.first_edge = 3 + reset_sync_edges;
    $display("test %s, build %s", test_name, L5_EN ? "L1/L5" : "L1");
    case (test_name)
      "smoke":  test_smoke();
      "resets": test_resets();
      "fetch_all": test_fetch_all();
      "record_load": test_record_load();
      "vector_loop": test_vector_loop();
      // One call per task. Verilator copies a task's body into every call, and
      // five calls of test_track made its largest C++ file 2.6 times larger.
      "track_one", "track_all", "segment", "bias", "bias_zero", "seg_code_meas", "track_short":
        test_track(test_name);
      "wipe", "mismatch": test_assist(test_name);
      "search_l1", "search_l5": test_search(test_name.substr(7, 8));
      "search_fe_reset_slot_l1", "search_fe_reset_slot_l5": test_search_fe_reset_slot(test_name.substr(21, 22));
      "bias_pull": test_bias_pull();
      "handover": test_handover();
      "handover_late": test_handover_late();
      "search_pair": test_search_pair();
      "pps": test_pps();
      "pps_steer": test_pps_steer();
      "pps_resets": test_pps_resets();
      "pps_late": test_pps_late();
      "pps_disable", "pps_enable_window": test_pps_disable(test_name == "pps_enable_window");
      "events": test_events();
      "events_second": test_events_second();
      "stats": test_stats();
      "stats_track": test_stats_track();
      "fe_reset_burst": test_fe_reset_burst();
      "aiding_records", "aiding_switch", "aiding_restart", "aiding_weak", "corr_consecutive", "corr_parity_seq",
      "run_reuse":
        test_aiding(test_name);
      "mit_tone", "mit_pulses": test_mit_track(test_name.substr(4, test_name.len() - 1));
      "mit_fe_reset": test_mit_fe_reset();
      "mit_search": test_mit_search();
      "mit_regs": test_mit_regs();
      "search_fe_reset": test_search_fe_reset();
      "mbox_seq_wrap": test_mbox_seq_wrap();
      default: begin
        $display("RESULT: FAIL");
        $fatal(1, "unknown test %s", test_name);
      end
    endcase
  end

endmodule
