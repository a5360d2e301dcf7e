// Testbench for cpg_bus
`timescale 1ns / 1ps
`include "cpg_defs.vh"

module tb_bus #(
    parameter L5_EN = 0
);

  localparam NT = L5_EN ? 38 : 26;
  localparam NUM_CH = L5_EN ? 36 : 24;
  localparam NRC = `CPG_NUM_REG_CLIENTS;
  localparam NRD = `CPG_NUM_RD_CLIENTS;
  localparam NWR = `CPG_NUM_WR_CLIENTS;
  localparam MEAS_BEATS = 2 + 2 * NUM_CH;
  localparam DW = `CPG_AXI_DATA_W;
  localparam RW = `CPG_RING_W;
  localparam CW = `CPG_RD_COUNT_W;
  localparam BW = `CPG_WR_BEATS_W;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;

  // register offsets
  localparam logic [15:0] GLB_ID = 16'h000;
  localparam logic [15:0] GLB_VERSION = 16'h004;
  localparam logic [15:0] GLB_CONFIG = 16'h008;
  localparam logic [15:0] GLB_SCRATCH = 16'h00c;
  localparam logic [15:0] GLB_IRQ_STATUS = 16'h010;
  localparam logic [15:0] GLB_IRQ_ENABLE = 16'h014;
  localparam logic [15:0] GLB_IRQ_PENDING = 16'h018;
  localparam logic [15:0] GLB_RING_ERROR0 = 16'h020;
  localparam int R_BASE_LO = 'h00;
  localparam int R_BASE_HI = 'h04;
  localparam int R_SIZE = 'h08;
  localparam int R_HEAD = 'h0c;
  localparam int R_TAIL = 'h10;
  localparam int R_CTRL = 'h14;
  localparam int R_STATUS = 'h18;

  string                        test_name;
  int                           max_cycles;
  int                           cycles;
  int                           errors;
  logic                         clk;
  logic                         rst_n;

  // AXI4-Lite master side
  logic        [          15:0] s_awaddr;
  logic                         s_awvalid;
  wire                          s_awready;
  logic        [          31:0] s_wdata;
  logic        [           3:0] s_wstrb;
  logic                         s_wvalid;
  wire                          s_wready;
  wire         [           1:0] s_bresp;
  wire                          s_bvalid;
  logic                         s_bready;
  logic        [          15:0] s_araddr;
  logic                         s_arvalid;
  wire                          s_arready;
  wire         [          31:0] s_rdata;
  wire         [           1:0] s_rresp;
  wire                          s_rvalid;
  logic                         s_rready;

  // AXI4 master side
  wire         [           3:0] m_awid;
  wire         [          39:0] m_awaddr;
  wire         [           7:0] m_awlen;
  wire         [           2:0] m_awsize;
  wire         [           1:0] m_awburst;
  wire         [           3:0] m_awcache;
  wire         [           2:0] m_awprot;
  wire                          m_awvalid;
  wire                          m_awready;
  wire         [        DW-1:0] m_wdata;
  wire         [          15:0] m_wstrb;
  wire                          m_wlast;
  wire                          m_wvalid;
  wire                          m_wready;
  wire         [           3:0] m_bid;
  wire         [           1:0] m_bresp;
  wire                          m_bvalid;
  wire                          m_bready;
  wire         [           3:0] m_arid;
  wire         [          39:0] m_araddr;
  wire         [           7:0] m_arlen;
  wire         [           2:0] m_arsize;
  wire         [           1:0] m_arburst;
  wire         [           3:0] m_arcache;
  wire         [           2:0] m_arprot;
  wire                          m_arvalid;
  wire                          m_arready;
  wire         [           3:0] m_rid;
  wire         [        DW-1:0] m_rdata;
  wire         [           1:0] m_rresp;
  wire                          m_rlast;
  wire                          m_rvalid;
  wire                          m_rready;

  // register ports
  wire         [       NRC-1:0] reg_req_valid;
  wire                          reg_req_write;
  wire         [          15:0] reg_req_addr;
  wire         [          31:0] reg_req_wdata;
  wire         [       NRC-1:0] reg_rsp_valid;
  wire         [    NRC*32-1:0] reg_rsp_rdata;
  wire         [       NRC-1:0] reg_rsp_error;
  logic                         stub_mute        [NRC];
  logic        [           7:0] stub_latency     [NRC];
  int unsigned                  stub_requests    [NRC];
  int unsigned                  stub_faults      [NRC];
  logic        [          15:0] stub_last_addr   [NRC];
  logic                         stub_last_write  [NRC];
  logic        [          31:0] stub_last_wdata  [NRC];

  logic        [`CPG_IRQ_REG_W-1:0] irq_events;
  wire                          irq;

  // DMA clients, driven per client and packed below
  logic                         rd_valid_q       [NRD];
  logic        [        RW-1:0] rd_ring_q        [NRD];
  logic        [        CW-1:0] rd_count_q       [NRD];
  logic                         wr_valid_q       [NWR];
  logic        [        RW-1:0] wr_ring_q        [NWR];
  logic        [        BW-1:0] wr_beats_q       [NWR];
  logic                         wr_dvalid_q      [NWR];
  logic        [        DW-1:0] wr_data_q        [NWR];

  wire         [       NRD-1:0] rd_req_valid;
  wire         [       NRD-1:0] rd_req_ready;
  wire         [    NRD*RW-1:0] rd_req_ring;
  wire         [    NRD*CW-1:0] rd_req_count;
  wire         [       NRD-1:0] rd_data_valid;
  wire         [    NRD*DW-1:0] rd_data;
  wire         [       NRD-1:0] rd_data_last;
  wire         [       NRD-1:0] rd_done_valid;
  wire         [    NRD*CW-1:0] rd_done_count;
  wire         [       NRD-1:0] rd_done_error;
  wire         [       NWR-1:0] wr_req_valid;
  wire         [       NWR-1:0] wr_req_ready;
  wire         [       NWR-1:0] wr_req_accept;
  wire         [    NWR*RW-1:0] wr_req_ring;
  wire         [    NWR*BW-1:0] wr_req_beats;
  wire         [       NWR-1:0] wr_data_valid;
  wire         [       NWR-1:0] wr_data_ready;
  wire         [    NWR*DW-1:0] wr_data;
  wire         [       NWR-1:0] wr_done_valid;
  wire         [       NWR-1:0] wr_done_error;

  // ring move and TAIL wake
  logic                         skip_valid_q;
  logic        [        RW-1:0] skip_ring_q;
  wire                          skip_ready;
  wire                          tail_wake_valid;
  wire         [           5:0] tail_wake_target;

  genvar gi;
  generate
    for (gi = 0; gi < NRD; gi++) begin : g_rd_pack
      assign rd_req_valid[gi]        = rd_valid_q[gi];
      assign rd_req_ring[gi*RW+:RW]  = rd_ring_q[gi];
      assign rd_req_count[gi*CW+:CW] = rd_count_q[gi];
    end
    for (gi = 0; gi < NWR; gi++) begin : g_wr_pack
      assign wr_req_valid[gi]        = wr_valid_q[gi];
      assign wr_req_ring[gi*RW+:RW]  = wr_ring_q[gi];
      assign wr_req_beats[gi*BW+:BW] = wr_beats_q[gi];
      assign wr_data_valid[gi]       = wr_dvalid_q[gi];
      assign wr_data[gi*DW+:DW]      = wr_data_q[gi];
    end
  endgenerate

  cpg_bus #(
      .L5_EN(L5_EN)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .port_rst_n      (rst_n),
      .s_axil_awaddr   (s_awaddr),
      .s_axil_awprot   (3'b000),
      .s_axil_awvalid  (s_awvalid),
      .s_axil_awready  (s_awready),
      .s_axil_wdata    (s_wdata),
      .s_axil_wstrb    (s_wstrb),
      .s_axil_wvalid   (s_wvalid),
      .s_axil_wready   (s_wready),
      .s_axil_bresp    (s_bresp),
      .s_axil_bvalid   (s_bvalid),
      .s_axil_bready   (s_bready),
      .s_axil_araddr   (s_araddr),
      .s_axil_arprot   (3'b000),
      .s_axil_arvalid  (s_arvalid),
      .s_axil_arready  (s_arready),
      .s_axil_rdata    (s_rdata),
      .s_axil_rresp    (s_rresp),
      .s_axil_rvalid   (s_rvalid),
      .s_axil_rready   (s_rready),
      .m_axi_awid      (m_awid),
      .m_axi_awaddr    (m_awaddr),
      .m_axi_awlen     (m_awlen),
      .m_axi_awsize    (m_awsize),
      .m_axi_awburst   (m_awburst),
      .m_axi_awcache   (m_awcache),
      .m_axi_awprot    (m_awprot),
      .m_axi_awvalid   (m_awvalid),
      .m_axi_awready   (m_awready),
      .m_axi_wdata     (m_wdata),
      .m_axi_wstrb     (m_wstrb),
      .m_axi_wlast     (m_wlast),
      .m_axi_wvalid    (m_wvalid),
      .m_axi_wready    (m_wready),
      .m_axi_bid       (m_bid),
      .m_axi_bresp     (m_bresp),
      .m_axi_bvalid    (m_bvalid),
      .m_axi_bready    (m_bready),
      .m_axi_arid      (m_arid),
      .m_axi_araddr    (m_araddr),
      .m_axi_arlen     (m_arlen),
      .m_axi_arsize    (m_arsize),
      .m_axi_arburst   (m_arburst),
      .m_axi_arcache   (m_arcache),
      .m_axi_arprot    (m_arprot),
      .m_axi_arvalid   (m_arvalid),
      .m_axi_arready   (m_arready),
      .m_axi_rid       (m_rid),
      .m_axi_rdata     (m_rdata),
      .m_axi_rresp     (m_rresp),
      .m_axi_rlast     (m_rlast),
      .m_axi_rvalid    (m_rvalid),
      .m_axi_rready    (m_rready),
      .reg_req_valid   (reg_req_valid),
      .reg_req_write   (reg_req_write),
      .reg_req_addr    (reg_req_addr),
      .reg_req_wdata   (reg_req_wdata),
      .reg_rsp_valid   (reg_rsp_valid),
      .reg_rsp_rdata   (reg_rsp_rdata),
      .reg_rsp_error   (reg_rsp_error),
      .irq_events      (irq_events),
      .irq             (irq),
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
      .wr_req_valid    (wr_req_valid),
      .wr_req_ready    (wr_req_ready),
      .wr_req_accept   (wr_req_accept),
      .wr_req_ring     (wr_req_ring),
      .wr_req_beats    (wr_req_beats),
      .wr_data_valid   (wr_data_valid),
      .wr_data_ready   (wr_data_ready),
      .wr_data         (wr_data),
      .wr_done_valid   (wr_done_valid),
      .wr_done_error   (wr_done_error),
      .skip_req_valid  (skip_valid_q),
      .skip_req_ready  (skip_ready),
      .skip_req_ring   (skip_ring_q),
      .tail_wake_valid (tail_wake_valid),
      .tail_wake_target(tail_wake_target)
  );

  bus_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_awid),
      .awaddr (m_awaddr),
      .awlen  (m_awlen),
      .awvalid(m_awvalid),
      .awready(m_awready),
      .wdata  (m_wdata),
      .wlast  (m_wlast),
      .wvalid (m_wvalid),
      .wready (m_wready),
      .bid    (m_bid),
      .bresp  (m_bresp),
      .bvalid (m_bvalid),
      .bready (m_bready),
      .arid   (m_arid),
      .araddr (m_araddr),
      .arlen  (m_arlen),
      .arvalid(m_arvalid),
      .arready(m_arready),
      .rid    (m_rid),
      .rdata  (m_rdata),
      .rresp  (m_rresp),
      .rlast  (m_rlast),
      .rvalid (m_rvalid),
      .rready (m_rready)
  );

  generate
    for (gi = 0; gi < NRC; gi++) begin : g_stub
      bus_reg_stub #(
          .INDEX(gi)
      ) u_stub (
          .clk        (clk),
          .rst_n      (rst_n),
          .mute       (stub_mute[gi]),
          .max_latency(stub_latency[gi]),
          .req_valid  (reg_req_valid[gi]),
          .req_write  (reg_req_write),
          .req_addr   (reg_req_addr),
          .req_wdata  (reg_req_wdata),
          .rsp_valid  (reg_rsp_valid[gi]),
          .rsp_rdata  (reg_rsp_rdata[gi*32+:32]),
          .rsp_error  (reg_rsp_error[gi]),
          .requests   (stub_requests[gi]),
          .faults     (stub_faults[gi]),
          .last_addr  (stub_last_addr[gi]),
          .last_write (stub_last_write[gi]),
          .last_wdata (stub_last_wdata[gi])
      );
    end
  endgenerate

  // clock and watchdog
  initial begin
    clk = 1'b0;
    forever #1.389 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > max_cycles) begin
      $display("RESULT: FAIL");
      $fatal(1, "watchdog after %0d cycles", cycles);
    end
  end

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference rules of the rings
  // ---------------------------------------------------------------------------
  longint unsigned       ring_base   [256];
  int                    ring_size   [256];
  int                    ring_head   [256];
  int                    ring_tail   [256];
  int                    ring_tail_hi[256];
  int                    ring_head_hi[256];
  bit                    ring_enabled[256];
  bit                    ring_stopped[256];
  logic            [1:0] ring_resp   [256];

  function automatic bit is_input_ring(int id);
    return (id >= 0 && id < NT) || (id >= 64 && id < 64 + NT);
  endfunction

  function automatic bit is_output_ring(int id);
    return id >= 128 && id <= 132;
  endfunction

  function automatic int entry_beats(int id);
    if (id < 64) return 2;
    if (id < 128) return 1;
    if (id == 128) return MEAS_BEATS;
    if (id == 129 || id == 132) return 8;
    return 8192;
  endfunction

  function automatic longint unsigned entry_addr(int id, int index);
    return ring_base[id] + longint'(index) * entry_beats(id) * 16;
  endfunction

  function automatic int ring_count(int id, int tail, int head);
    return (tail - head + ring_size[id]) % ring_size[id];
  endfunction

  function automatic logic [15:0] ring_reg(int id, int offset);
    return 16'h1000 + 16'(id * 32 + offset);
  endfunction

  function automatic logic [DW-1:0] random_beat();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // ---------------------------------------------------------------------------
  // AXI4-Lite master
  // ---------------------------------------------------------------------------
  bit axil_busy;
  int last_aw_cycle;
  int last_ar_cycle;
  int last_b_cycle;
  int last_r_cycle;
  int response_ready_pct;

  task automatic axil_lock();
    while (axil_busy) @(posedge clk);
    axil_busy = 1'b1;
  endtask

  task automatic axil_unlock();
    axil_busy = 1'b0;
  endtask

  task automatic wait_b(output logic [1:0] resp);
    s_bready <= ($urandom_range(99) < response_ready_pct);
    forever begin
      @(posedge clk);
      if (!rst_n) break;
      if (s_bvalid && s_bready) begin
        resp = s_bresp;
        last_b_cycle = cycles;
        break;
      end
      s_bready <= ($urandom_range(99) < response_ready_pct);
    end
    s_bready <= 1'b0;
  endtask

  task automatic wait_r(output logic [31:0] data, output logic [1:0] resp);
    s_rready <= ($urandom_range(99) < response_ready_pct);
    forever begin
      @(posedge clk);
      if (!rst_n) break;
      if (s_rvalid && s_rready) begin
        data = s_rdata;
        resp = s_rresp;
        last_r_cycle = cycles;
        break;
      end
      s_rready <= ($urandom_range(99) < response_ready_pct);
    end
    s_rready <= 1'b0;
  endtask

  // One process drives every ordinary access, so that its code exists once.
  // Address and data are offered together, or the data a few cycles late.
  bit          engine_request;
  bit          engine_done;
  bit          engine_write;
  logic [15:0] engine_addr;
  logic [31:0] engine_wdata;
  logic [ 3:0] engine_strb;
  logic [31:0] engine_rdata;
  logic [ 1:0] engine_resp;

  task automatic engine_write_access();
    int w_lag;
    bit aw_done;
    bit w_done;
    w_lag   = ($urandom_range(3) == 0) ? $urandom_range(3, 1) : 0;
    aw_done = 0;
    w_done  = 0;
    s_awaddr  <= engine_addr;
    s_awvalid <= 1'b1;
    if (w_lag == 0) begin
      s_wdata  <= engine_wdata;
      s_wstrb  <= engine_strb;
      s_wvalid <= 1'b1;
    end
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (!rst_n) begin
        s_awvalid <= 1'b0;
        s_wvalid  <= 1'b0;
        return;
      end
      if (s_awvalid && s_awready) begin
        aw_done = 1;
        last_aw_cycle = cycles;
        s_awvalid <= 1'b0;
      end
      if (s_wvalid && s_wready) begin
        w_done = 1;
        s_wvalid <= 1'b0;
      end
      if (!w_done && !s_wvalid) begin
        w_lag--;
        if (w_lag <= 0) begin
          s_wdata  <= engine_wdata;
          s_wstrb  <= engine_strb;
          s_wvalid <= 1'b1;
        end
      end
    end
    wait_b(engine_resp);
  endtask

  task automatic engine_read_access();
    s_araddr  <= engine_addr;
    s_arvalid <= 1'b1;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        s_arvalid <= 1'b0;
        return;
      end
      if (s_arready) break;
    end
    last_ar_cycle = cycles;
    s_arvalid <= 1'b0;
    wait_r(engine_rdata, engine_resp);
  endtask

  initial begin : axil_engine
    forever begin
      @(posedge clk);
      if (engine_request && !engine_done && rst_n) begin
        if (engine_write) engine_write_access();
        else engine_read_access();
        engine_done = 1'b1;
      end
    end
  end

  task automatic axil_write_raw(input logic [15:0] addr, input logic [31:0] data,
                                input logic [3:0] strb, output logic [1:0] resp);
    engine_write   = 1'b1;
    engine_addr    = addr;
    engine_wdata   = data;
    engine_strb    = strb;
    engine_done    = 1'b0;
    engine_request = 1'b1;
    while (!engine_done) @(posedge clk);
    engine_request = 1'b0;
    resp = engine_resp;
  endtask

  task automatic axil_read_raw(input logic [15:0] addr, output logic [31:0] data,
                               output logic [1:0] resp);
    engine_write   = 1'b0;
    engine_addr    = addr;
    engine_done    = 1'b0;
    engine_request = 1'b1;
    while (!engine_done) @(posedge clk);
    engine_request = 1'b0;
    data = engine_rdata;
    resp = engine_resp;
  endtask

  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    axil_lock();
    axil_write_raw(addr, data, strb, resp);
    axil_unlock();
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    axil_lock();
    axil_read_raw(addr, data, resp);
    axil_unlock();
  endtask

  task automatic write_checked(input logic [15:0] addr, input logic [31:0] data,
                               input logic [1:0] exp_resp);
    logic [1:0] resp;
    axil_write_raw(addr, data, 4'hf, resp);
    if (resp !== exp_resp)
      fail($sformatf("write %h <= %h: response %0d, expected %0d", addr, data, resp, exp_resp));
  endtask

  task automatic expect_write(input logic [15:0] addr, input logic [31:0] data,
                              input logic [1:0] exp_resp);
    axil_lock();
    write_checked(addr, data, exp_resp);
    axil_unlock();
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] exp_data,
                             input logic [1:0] exp_resp);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(addr, data, resp);
    if (resp !== exp_resp || data !== exp_data)
      fail(
          $sformatf(
          "read %h: %h response %0d, expected %h response %0d", addr, data, resp, exp_data, exp_resp
          ));
  endtask

  task automatic read_reg(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil_read(addr, data, resp);
    if (resp !== OKAY) fail($sformatf("read %h: response %0d", addr, resp));
  endtask

  // ---------------------------------------------------------------------------
  // Ring set-up through the register map
  // ---------------------------------------------------------------------------
  task automatic setup_ring(int id, longint unsigned base, int size);
    axil_lock();
    write_checked(ring_reg(id, R_CTRL), 0, OKAY);
    write_checked(ring_reg(id, R_BASE_LO), base[31:0], OKAY);
    write_checked(ring_reg(id, R_BASE_HI), {24'd0, base[39:32]}, OKAY);
    write_checked(ring_reg(id, R_SIZE), size, OKAY);
    write_checked(ring_reg(id, R_CTRL), 1, OKAY);
    axil_unlock();
    ring_base[id]    = base;
    ring_size[id]    = size;
    ring_head[id]    = 0;
    ring_tail[id]    = 0;
    ring_tail_hi[id] = 0;
    ring_head_hi[id] = 0;
    ring_enabled[id] = 1;
    ring_stopped[id] = 0;
  endtask

  // Fill entries at the tail of an input ring, then publish them
  task automatic produce(int id, int count);
    int index;
    index = ring_tail_hi[id];
    for (int e = 0; e < count; e++) begin
      for (int b = 0; b < entry_beats(id); b++)
      u_mem.poke(entry_addr(id, index) + b * 16, random_beat());
      index = (index + 1) % ring_size[id];
    end
    ring_tail_hi[id] = index;
    expect_write(ring_reg(id, R_TAIL), index, OKAY);
    ring_tail[id] = index;
  endtask

  // Free entries of an output ring up to its tail
  task automatic consume(int id, int index);
    axil_lock();
    ring_head_hi[id] = index;
    write_checked(ring_reg(id, R_HEAD), index, OKAY);
    ring_head[id] = index;
    axil_unlock();
  endtask

  // Everything written so far, for a ring that is set up
  task automatic consume_all(int id);
    axil_lock();
    if (ring_size[id] > 0 && ring_head[id] != ring_tail[id]) begin
      ring_head_hi[id] = ring_tail[id];
      write_checked(ring_reg(id, R_HEAD), ring_tail[id], OKAY);
      ring_head[id] = ring_head_hi[id];
    end
    axil_unlock();
  endtask

  task automatic check_stopped(int id, logic [1:0] code);
    logic [31:0] status;
    logic [31:0] summary;
    read_reg(ring_reg(id, R_STATUS), status);
    if (status[0] !== 1'b1 || status[2:1] !== code)
      fail($sformatf("ring %0d: STATUS %h after an error %0d", id, status, code));
    read_reg(GLB_RING_ERROR0 + 16'((id / 32) * 4), summary);
    if (summary[id%32] !== 1'b1) fail($sformatf("ring %0d: RING_ERROR bit clear", id));
    expect_read(ring_reg(id, R_CTRL), 0, OKAY);
  endtask

  task automatic restart_ring(int id);
    logic [31:0] status;
    logic [31:0] summary;
    expect_write(ring_reg(id, R_CTRL), 1, OKAY);
    read_reg(ring_reg(id, R_STATUS), status);
    if (status[0] !== 1'b0) fail($sformatf("ring %0d: still stopped after enable", id));
    read_reg(GLB_RING_ERROR0 + 16'((id / 32) * 4), summary);
    if (summary[id%32] !== 1'b0) fail($sformatf("ring %0d: RING_ERROR bit still set", id));
    ring_enabled[id] = 1;
    ring_stopped[id] = 0;
  endtask

  // ---------------------------------------------------------------------------
  // DMA read clients
  // ---------------------------------------------------------------------------
  logic [DW-1:0] rd_beats       [NRD] [$];
  bit            rd_last_seen   [NRD];
  bit            rd_done_seen   [NRD];
  int            rd_done_n      [NRD];
  bit            rd_done_err    [NRD];
  int            rd_requests;
  int            rd_entries;
  int            rd_errors_seen;

  always @(posedge clk) begin
    for (int c = 0; c < NRD; c++) begin
      if (rst_n && rd_data_valid[c]) begin
        rd_beats[c].push_back(rd_data[c*DW+:DW]);
        if (rd_data_last[c]) rd_last_seen[c] = 1;
      end
      if (rst_n && rd_done_valid[c]) begin
        rd_done_seen[c] = 1;
        rd_done_n[c] = int'(rd_done_count[c*CW+:CW]);
        rd_done_err[c] = rd_done_error[c];
      end
    end
  end

  task automatic rd_request(int c, int ring, int count);
    rd_beats[c].delete();
    rd_last_seen[c] = 0;
    rd_done_seen[c] = 0;
    rd_ring_q[c]  <= RW'(ring);
    rd_count_q[c] <= CW'(count);
    rd_valid_q[c] <= 1'b1;
    forever begin
      @(posedge clk);
      if (rd_req_ready[c]) break;
    end
    rd_valid_q[c] <= 1'b0;
    while (!rd_done_seen[c]) @(posedge clk);
    rd_requests++;
  endtask

  // Expected outcome of a read of an enabled ring that has no other reader
  task automatic check_read_result(int c, int ring, int count, int lower, int upper);
    int n;
    int index;
    bit expect_error;
    logic [1:0] first_code;
    n = rd_done_n[c];
    if (n < lower || n > upper)
      fail($sformatf(
           "client %0d ring %0d: %0d entries, expected %0d to %0d", c, ring, n, lower, upper));
    if (rd_beats[c].size() != n * entry_beats(ring))
      fail($sformatf(
           "client %0d ring %0d: %0d beats for %0d entries", c, ring, rd_beats[c].size(), n));
    if (n > 0 && !rd_last_seen[c]) fail($sformatf("client %0d: no last beat", c));
    expect_error = 0;
    first_code = OKAY;
    index = ring_head[ring];
    for (int e = 0; e < n; e++) begin
      for (int b = 0; b < entry_beats(ring); b++) begin
        longint unsigned addr = entry_addr(ring, index) + b * 16;
        logic [1:0] code = u_mem.read_code(addr);
        int k = e * entry_beats(ring) + b;
        if (code != OKAY && !expect_error) begin
          expect_error = 1;
          first_code   = code;
        end
        if (k < rd_beats[c].size() && rd_beats[c][k] !== u_mem.peek(addr))
          fail($sformatf(
               "client %0d ring %0d entry %0d beat %0d: %h, expected %h",
               c,
               ring,
               index,
               b,
               rd_beats[c][k],
               u_mem.peek(
                   addr
               )
               ));
      end
      index = (index + 1) % ring_size[ring];
    end
    if (rd_done_err[c] !== expect_error)
      fail($sformatf(
           "client %0d ring %0d: error %0d, expected %0d", c, ring, rd_done_err[c], expect_error));
    if (expect_error) begin
      ring_enabled[ring] = 0;
      ring_stopped[ring] = 1;
      ring_resp[ring] = first_code;
      rd_errors_seen++;
    end else begin
      ring_head[ring] = index;
      ring_head_hi[ring] = index;
      rd_entries += n;
    end
  endtask

  task automatic expect_refused_read(int c, int ring, int count, bit error);
    rd_request(c, ring, count);
    if (rd_done_n[c] != 0 || rd_done_err[c] !== error || rd_beats[c].size() != 0)
      fail($sformatf(
           "client %0d ring %0d: %0d entries error %0d, expected a refusal (error %0d)",
           c,
           ring,
           rd_done_n[c],
           rd_done_err[c],
           error
           ));
  endtask

  // ---------------------------------------------------------------------------
  // DMA write clients
  // ---------------------------------------------------------------------------
  bit wr_done_seen[NWR];
  bit wr_done_err[NWR];
  bit wr_accepted[NWR];
  int wr_accept_cycle[NWR];
  int wr_records;
  int wr_errors_seen;
  int wr_refusals;

  always @(posedge clk) begin
    for (int c = 0; c < NWR; c++) begin
      if (rst_n && wr_done_valid[c]) begin
        wr_done_seen[c] = 1;
        wr_done_err[c]  = wr_done_error[c];
      end
      if (rst_n && wr_req_ready[c] && wr_req_accept[c]) wr_accept_cycle[c] = cycles;
    end
  end

  task automatic wr_record(int c, int ring, int beats, ref logic [DW-1:0] data[$],
                           input int valid_pct);
    int k;
    wr_done_seen[c] = 0;
    wr_ring_q[c]  <= RW'(ring);
    wr_beats_q[c] <= BW'(beats);
    wr_valid_q[c] <= 1'b1;
    forever begin
      @(posedge clk);
      if (wr_req_ready[c]) break;
    end
    wr_valid_q[c] <= 1'b0;
    wr_accepted[c] = wr_req_accept[c];
    if (!wr_accepted[c]) begin
      wr_refusals++;
      return;
    end
    k = 0;
    while (k < beats) begin
      if (!wr_dvalid_q[c] && $urandom_range(99) < valid_pct) begin
        wr_dvalid_q[c] <= 1'b1;
        wr_data_q[c]   <= data[k];
      end
      @(posedge clk);
      if (wr_dvalid_q[c] && wr_data_ready[c]) begin
        k++;
        if (k < beats && $urandom_range(99) < valid_pct) begin
          wr_data_q[c] <= data[k];
        end else begin
          wr_dvalid_q[c] <= 1'b0;
        end
      end
    end
    while (!wr_done_seen[c]) @(posedge clk);
    wr_records++;
  endtask

  // Outcome of a record into an output ring that this client alone writes
  task automatic check_write_result(int c, int ring, int beats, ref logic [DW-1:0] data[$],
                                    input bit may_refuse, input bit must_refuse);
    bit expect_error;
    logic [1:0] first_code;
    longint unsigned addr;
    if (!wr_accepted[c]) begin
      if (!may_refuse) fail($sformatf("client %0d ring %0d: record refused", c, ring));
      return;
    end
    if (must_refuse) begin
      fail($sformatf("client %0d ring %0d: record accepted into a full ring", c, ring));
      return;
    end
    expect_error = 0;
    first_code   = OKAY;
    for (int b = 0; b < beats; b++) begin
      logic [1:0] code = u_mem.write_code(entry_addr(ring, ring_tail[ring]) + b * 16);
      if (code != OKAY && !expect_error) begin
        expect_error = 1;
        first_code   = code;
      end
    end
    if (wr_done_err[c] !== expect_error)
      fail($sformatf(
           "client %0d ring %0d: error %0d, expected %0d", c, ring, wr_done_err[c], expect_error));
    if (expect_error) begin
      ring_enabled[ring] = 0;
      ring_stopped[ring] = 1;
      ring_resp[ring] = first_code;
      wr_errors_seen++;
      return;
    end
    for (int b = 0; b < beats; b++) begin
      addr = entry_addr(ring, ring_tail[ring]) + b * 16;
      if (u_mem.peek(addr) !== data[b])
        fail($sformatf(
             "client %0d ring %0d entry %0d beat %0d: %h in memory, expected %h",
             c,
             ring,
             ring_tail[ring],
             b,
             u_mem.peek(
                 addr
             ),
             data[b]
             ));
    end
    if (beats < entry_beats(ring)) begin
      addr = entry_addr(ring, ring_tail[ring]) + beats * 16;
      if (u_mem.peek(addr) !== u_mem.fill_pattern(addr >> 4))
        fail($sformatf("client %0d ring %0d: beat past the record was written", c, ring));
    end
    ring_tail[ring] = (ring_tail[ring] + 1) % ring_size[ring];
  endtask

  // Clear the beats of an entry back to the memory's fill pattern
  task automatic scrub_entry(int ring, int index);
    for (int b = 0; b < entry_beats(ring); b++) begin
      longint unsigned addr = entry_addr(ring, index) + b * 16;
      u_mem.mem.delete(addr >> 4);
    end
  endtask

  function automatic void make_record(ref logic [DW-1:0] data[$], input int beats);
    data.delete();
    for (int b = 0; b < beats; b++) data.push_back(random_beat());
  endfunction

  // ---------------------------------------------------------------------------
  // Ring move and TAIL wake
  // ---------------------------------------------------------------------------
  int tail_wakes;
  int tail_wake_last;
  int tail_wake_cycle;

  always @(posedge clk) begin
    if (rst_n && tail_wake_valid) begin
      tail_wakes++;
      tail_wake_last  = int'(tail_wake_target);
      tail_wake_cycle = cycles;
    end
  end

  // Moves HEAD to TAIL, holding the request until the bus takes it
  task automatic ring_move(int ring);
    skip_ring_q  <= RW'(ring);
    skip_valid_q <= 1'b1;
    forever begin
      @(posedge clk);
      if (skip_ready) break;
    end
    skip_valid_q <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Write bursts on AW with the cycle of their handshake
  // ---------------------------------------------------------------------------
  longint unsigned aw_seen_addr [$];
  int              aw_seen_cycle[$];

  always @(posedge clk) begin
    if (rst_n && m_awvalid && m_awready) begin
      aw_seen_addr.push_back(64'(m_awaddr));
      aw_seen_cycle.push_back(cycles);
    end
  end

  // ---------------------------------------------------------------------------
  // Memory backpressure changes every few hundred cycles
  // ---------------------------------------------------------------------------
  bit traffic_done;

  task automatic vary_backpressure();
    while (!traffic_done) begin
      u_mem.aw_ready_pct = $urandom_range(100, 10);
      u_mem.w_ready_pct  = $urandom_range(100, 10);
      u_mem.ar_ready_pct = $urandom_range(100, 10);
      u_mem.r_valid_pct  = $urandom_range(100, 10);
      u_mem.b_valid_pct  = $urandom_range(100, 10);
      repeat ($urandom_range(400, 50)) @(posedge clk);
    end
    u_mem.aw_ready_pct = 100;
    u_mem.w_ready_pct  = 100;
    u_mem.ar_ready_pct = 100;
    u_mem.r_valid_pct  = 100;
    u_mem.b_valid_pct  = 100;
  endtask

  `include "tb_bus_tests.svh"

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  task automatic reset_idle();
    s_awvalid = 1'b0;
    s_wvalid = 1'b0;
    s_arvalid = 1'b0;
    s_bready = 1'b0;
    s_rready = 1'b0;
    s_awaddr = '0;
    s_araddr = '0;
    s_wdata = '0;
    s_wstrb = '0;
    irq_events = '0;
    axil_busy = 1'b0;
    engine_request = 1'b0;
    engine_done = 1'b0;
    for (int c = 0; c < NRD; c++) begin
      rd_valid_q[c] = 1'b0;
      rd_ring_q[c]  = '0;
      rd_count_q[c] = '0;
    end
    skip_valid_q = 1'b0;
    skip_ring_q  = '0;
    for (int c = 0; c < NWR; c++) begin
      wr_valid_q[c]  = 1'b0;
      wr_ring_q[c]   = '0;
      wr_beats_q[c]  = '0;
      wr_dvalid_q[c] = 1'b0;
      wr_data_q[c]   = '0;
    end
  endtask

  // Each test runs in a process of its own once the testbench is out of reset
  bit started;
  bit known_test;

  task automatic finish_test();
    repeat (20) @(posedge clk);
    for (int k = 0; k < NRC; k++) begin
      if (stub_faults[k] != 0) fail($sformatf("stub %0d reported %0d faults", k, stub_faults[k]));
    end
    $display("reads %0d (%0d entries, %0d errors), records %0d (%0d errors, %0d refusals)",
             rd_requests, rd_entries, rd_errors_seen, wr_records, wr_errors_seen, wr_refusals);
    $display("%0d bursts end at 4 KB, at most %0d read and %0d write bursts in the memory",
             u_mem.bursts_at_4k, u_mem.most_reads, u_mem.most_writes);
    $display("%0d cycles, %0d errors", cycles, errors);
    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL");
    end
    $finish;
  endtask

  initial begin
    started = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "axil";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    known_test = (test_name == "axil" || test_name == "dma_read" || test_name == "dma_write" ||
                  test_name == "dma_mixed" || test_name == "reset" || test_name == "disc" ||
                  test_name == "three_writers" || test_name == "ring_move" ||
                  test_name == "tail_wake" || test_name == "read_depth" ||
                  test_name == "reset_aiding" || test_name == "move_order");
    cycles = 0;
    errors = 0;
    response_ready_pct = 70;
    traffic_done = 0;
    rd_requests = 0;
    rd_entries = 0;
    rd_errors_seen = 0;
    tail_wakes = 0;
    tail_wake_last = -1;
    tail_wake_cycle = 0;
    wr_records = 0;
    wr_errors_seen = 0;
    wr_refusals = 0;
    for (int k = 0; k < NRC; k++) begin
      stub_mute[k]    = 1'b0;
      stub_latency[k] = 8'd20;
    end
    for (int id = 0; id < 256; id++) begin
      ring_base[id] = 0;
      ring_size[id] = 0;
      ring_head[id] = 0;
      ring_tail[id] = 0;
      ring_tail_hi[id] = 0;
      ring_head_hi[id] = 0;
      ring_enabled[id] = 0;
      ring_stopped[id] = 0;
      ring_resp[id] = OKAY;
    end
    reset_idle();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    started = 1;
    if (!known_test) begin
      fail($sformatf("unknown test %s", test_name));
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "axil") begin
      test_axil();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "dma_read") begin
      test_dma_read();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "dma_write") begin
      test_dma_write();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "dma_mixed") begin
      test_dma_mixed();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "reset") begin
      test_reset();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "disc") begin
      test_disc();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "three_writers") begin
      test_three_writers();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "ring_move") begin
      test_ring_move();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "tail_wake") begin
      test_tail_wake();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "read_depth") begin
      test_read_depth();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "reset_aiding") begin
      test_reset_aiding();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "move_order") begin
      test_move_order();
      finish_test();
    end
  end

endmodule

// The same testbench in the L1/L5 build
module tb_bus_l1l5;
  tb_bus #(.L5_EN(1)) u_tb ();
endmodule
