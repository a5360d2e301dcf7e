// Reset check of a top from unknown register values (define CPG_L1L5 for the L1/L5 build)
//
// Every register starts at x. We hold both resets, release them, and then
// expect every handshake and event output of the top to be known on each core
// clock edge for a while, with the inputs held idle. Data outputs may stay x
// while their valid is low, so they are only counted. While rst_n is still
// low, the AXI valid and ready outputs must already be 0.
`timescale 1ns / 1ps
`include "cpg_defs.vh"

module tb_reset_x;

  localparam real CLK_HALF_NS = 1.38889;
  localparam real FE_CLK_HALF_NS = 12.21896;
  localparam integer RESET_CYCLES = 40;
  localparam integer SETTLE_CYCLES = 16;
  localparam integer CHECK_CYCLES = 400;

  reg clk = 1'b0;
  reg fe_clk = 1'b0;
  reg rst_n = 1'b0;
  reg fe_rst_n = 1'b0;

  always #(CLK_HALF_NS) clk = ~clk;
  always #(FE_CLK_HALF_NS) fe_clk = ~fe_clk;

  // control outputs
  wire pps;
  wire irq;
  wire s_axil_awready;
  wire s_axil_wready;
  wire s_axil_bvalid;
  wire s_axil_arready;
  wire s_axil_rvalid;
  wire m_axi_awvalid;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire m_axi_arvalid;
  wire m_axi_rready;

  // data outputs
  wire [1:0] s_axil_bresp;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire [`CPG_AXI_ID_W-1:0] m_axi_awid;
  wire [`CPG_AXI_ADDR_W-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire [`CPG_AXI_DATA_W-1:0] m_axi_wdata;
  wire [`CPG_AXI_STRB_W-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire [`CPG_AXI_ID_W-1:0] m_axi_arid;
  wire [`CPG_AXI_ADDR_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;

  // Design with idle inputs
`ifdef CPG_L1L5
  cpg_top_l1l5 u_dut (
      .l5_valid(1'b0),
      .l5_i    (4'd0),
      .l5_q    (4'd0),
`else
  cpg_top_l1 u_dut (
`endif
      .clk           (clk),
      .rst_n         (rst_n),
      .fe_clk        (fe_clk),
      .fe_rst_n      (fe_rst_n),
      .l1_valid      (1'b0),
      .l1_i          (4'd0),
      .l1_q          (4'd0),
      .pps           (pps),
      .event_in      (1'b0),
      .irq           (irq),
      .s_axil_awaddr ({`CPG_AXIL_ADDR_W{1'b0}}),
      .s_axil_awprot (3'd0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (32'd0),
      .s_axil_wstrb  (4'd0),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b1),
      .s_axil_araddr ({`CPG_AXIL_ADDR_W{1'b0}}),
      .s_axil_arprot (3'd0),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b1),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (1'b0),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (1'b0),
      .m_axi_bid     ({`CPG_AXI_ID_W{1'b0}}),
      .m_axi_bresp   (2'd0),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (1'b0),
      .m_axi_rid     ({`CPG_AXI_ID_W{1'b0}}),
      .m_axi_rdata   ({`CPG_AXI_DATA_W{1'b0}}),
      .m_axi_rresp   (2'd0),
      .m_axi_rlast   (1'b0),
      .m_axi_rvalid  (1'b0),
      .m_axi_rready  (m_axi_rready)
  );

  wire [11:0] control = {
    pps,
    irq,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready
  };

  wire [`CPG_AXI_DATA_W+`CPG_AXI_STRB_W+2*`CPG_AXI_ADDR_W+2*`CPG_AXI_ID_W+76:0] data = {
    s_axil_bresp,
    s_axil_rdata,
    s_axil_rresp,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot
  };

  integer cycle;
  integer bit_index;
  integer control_faults = 0;
  integer data_cycles = 0;

  // AXI valid and ready outputs held at 0 in reset
  `include "tb_reset_pin_names.svh"

  wire [RESET_PIN_COUNT-1:0] handshake = control[RESET_PIN_COUNT-1:0];
  integer reset_checks = 0;
  integer reset_faults = 0;
  integer reset_index;

  // rst_n is low from time 0 and never falls, so the asynchronous assertion
  // has no edge to act on and the outputs may stay unknown until the first
  // rising edge of clk has cleared the reset synchronizer. From the falling
  // edge after it they must be exactly 0 on every edge and every change
  // until the release.
  initial begin
    @(posedge clk);
    @(negedge clk);
    while (rst_n === 1'b0) begin
      reset_checks = reset_checks + 1;
      if (handshake !== {RESET_PIN_COUNT{1'b0}}) begin
        if (reset_faults < 10) begin
          for (reset_index = 0; reset_index < RESET_PIN_COUNT; reset_index = reset_index + 1) begin
            if (handshake[reset_index] !== 1'b0) begin
              $display("%s is %b in reset at %0.3f ns", reset_pin_name(reset_index),
                       handshake[reset_index], $realtime);
            end
          end
        end
        reset_faults = reset_faults + 1;
      end
      @(clk or handshake);
    end
  end

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge fe_clk);
    fe_rst_n = 1'b1;
    repeat (SETTLE_CYCLES) @(posedge clk);

    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        if (control_faults < 10) begin
          for (bit_index = 0; bit_index < 12; bit_index = bit_index + 1) begin
            if ($isunknown(control[bit_index])) begin
              $display("control output bit %0d (0 is m_axi_rready, 11 is pps) is %b at cycle %0d",
                       bit_index, control[bit_index], cycle);
            end
          end
        end
        control_faults = control_faults + 1;
      end
      if ($isunknown(data)) begin
        data_cycles = data_cycles + 1;
      end
    end

    $display("reset checks %0d, with an AXI valid or ready output not 0 %0d", reset_checks,
             reset_faults);
    $display("cycles checked %0d, cycles with an unknown control output %0d", CHECK_CYCLES,
             control_faults);
    $display("cycles with an unknown data output %0d (not a fault while its valid is low)",
             data_cycles);
    if (reset_checks == 0) $error("no check of the AXI outputs in reset");
    if (reset_faults != 0) $error("AXI valid or ready outputs not 0 in reset");
    if (control_faults != 0) $error("control outputs unknown after reset");
    if (control_faults == 0 && reset_faults == 0 && reset_checks != 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL");
    end
    $finish;
  end

endmodule
