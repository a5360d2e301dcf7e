// Register file, interrupts, ring table and DMA engines.
//
// The AXI4-Lite slave serves the global registers and the ring table here and
// forwards the other regions to the units. The ring table is shared by the
// slave, the two DMA engines and the ring move of cpg_pred. The engines move
// ring entries over the 128-bit AXI4 master with ID 0 in both directions.
`include "cpg_defs.vh"
`include "cpg_bus_defs.vh"

module cpg_bus #(
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,
    input port_rst_n,

    // register slave
    input  [`CPG_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  [                 2:0] s_axil_awprot,
    input                         s_axil_awvalid,
    output                        s_axil_awready,
    input  [                31:0] s_axil_wdata,
    input  [                 3:0] s_axil_wstrb,
    input                         s_axil_wvalid,
    output                        s_axil_wready,
    output [                 1:0] s_axil_bresp,
    output                        s_axil_bvalid,
    input                         s_axil_bready,
    input  [`CPG_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  [                 2:0] s_axil_arprot,
    input                         s_axil_arvalid,
    output                        s_axil_arready,
    output [                31:0] s_axil_rdata,
    output [                 1:0] s_axil_rresp,
    output                        s_axil_rvalid,
    input                         s_axil_rready,

    // memory master
    output [  `CPG_AXI_ID_W-1:0] m_axi_awid,
    output [`CPG_AXI_ADDR_W-1:0] m_axi_awaddr,
    output [                7:0] m_axi_awlen,
    output [                2:0] m_axi_awsize,
    output [                1:0] m_axi_awburst,
    output [                3:0] m_axi_awcache,
    output [                2:0] m_axi_awprot,
    output                       m_axi_awvalid,
    input                        m_axi_awready,
    output [`CPG_AXI_DATA_W-1:0] m_axi_wdata,
    output [`CPG_AXI_STRB_W-1:0] m_axi_wstrb,
    output                       m_axi_wlast,
    output                       m_axi_wvalid,
    input                        m_axi_wready,
    input  [  `CPG_AXI_ID_W-1:0] m_axi_bid,
    input  [                1:0] m_axi_bresp,
    input                        m_axi_bvalid,
    output                       m_axi_bready,
    output [  `CPG_AXI_ID_W-1:0] m_axi_arid,
    output [`CPG_AXI_ADDR_W-1:0] m_axi_araddr,
    output [                7:0] m_axi_arlen,
    output [                2:0] m_axi_arsize,
    output [                1:0] m_axi_arburst,
    output [                3:0] m_axi_arcache,
    output [                2:0] m_axi_arprot,
    output                       m_axi_arvalid,
    input                        m_axi_arready,
    input  [  `CPG_AXI_ID_W-1:0] m_axi_rid,
    input  [`CPG_AXI_DATA_W-1:0] m_axi_rdata,
    input  [                1:0] m_axi_rresp,
    input                        m_axi_rlast,
    input                        m_axi_rvalid,
    output                       m_axi_rready,

    // unit register ports
    output [                `CPG_NUM_REG_CLIENTS-1:0] reg_req_valid,
    output                                            reg_req_write,
    output [                     `CPG_REG_ADDR_W-1:0] reg_req_addr,
    output [                     `CPG_REG_DATA_W-1:0] reg_req_wdata,
    input  [                `CPG_NUM_REG_CLIENTS-1:0] reg_rsp_valid,
    input  [`CPG_NUM_REG_CLIENTS*`CPG_REG_DATA_W-1:0] reg_rsp_rdata,
    input  [                `CPG_NUM_REG_CLIENTS-1:0] reg_rsp_error,

    // interrupts
    input  [`CPG_IRQ_REG_W-1:0] irq_events,
    output                      irq,

    // DMA read clients
    input  [                `CPG_NUM_RD_CLIENTS-1:0] rd_req_valid,
    output [                `CPG_NUM_RD_CLIENTS-1:0] rd_req_ready,
    input  [    `CPG_NUM_RD_CLIENTS*`CPG_RING_W-1:0] rd_req_ring,
    input  [`CPG_NUM_RD_CLIENTS*`CPG_RD_COUNT_W-1:0] rd_req_count,
    output [                `CPG_NUM_RD_CLIENTS-1:0] rd_data_valid,
    output [`CPG_NUM_RD_CLIENTS*`CPG_AXI_DATA_W-1:0] rd_data,
    output [                `CPG_NUM_RD_CLIENTS-1:0] rd_data_last,
    output [                `CPG_NUM_RD_CLIENTS-1:0] rd_done_valid,
    output [`CPG_NUM_RD_CLIENTS*`CPG_RD_COUNT_W-1:0] rd_done_count,
    output [                `CPG_NUM_RD_CLIENTS-1:0] rd_done_error,

    // DMA write clients
    input  [                `CPG_NUM_WR_CLIENTS-1:0] wr_req_valid,
    output [                `CPG_NUM_WR_CLIENTS-1:0] wr_req_ready,
    output [                `CPG_NUM_WR_CLIENTS-1:0] wr_req_accept,
    input  [    `CPG_NUM_WR_CLIENTS*`CPG_RING_W-1:0] wr_req_ring,
    input  [`CPG_NUM_WR_CLIENTS*`CPG_WR_BEATS_W-1:0] wr_req_beats,
    input  [                `CPG_NUM_WR_CLIENTS-1:0] wr_data_valid,
    output [                `CPG_NUM_WR_CLIENTS-1:0] wr_data_ready,
    input  [`CPG_NUM_WR_CLIENTS*`CPG_AXI_DATA_W-1:0] wr_data,
    output [                `CPG_NUM_WR_CLIENTS-1:0] wr_done_valid,
    output [                `CPG_NUM_WR_CLIENTS-1:0] wr_done_error,

    // ring move
    input                    skip_req_valid,
    output                   skip_req_ready,
    input  [`CPG_RING_W-1:0] skip_req_ring,

    // prediction ring TAIL written
    output                     tail_wake_valid,
    output [`CPG_TARGET_W-1:0] tail_wake_target
);

  localparam AW = `CPG_BEAT_ADDR_W;
  localparam DW = `CPG_REG_DATA_W;
  localparam RW = `CPG_RING_W;

  // Protection and response IDs carry nothing we act on: one ID is used in
  // each direction, and the checkers watch the returned IDs.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                  2:0] unused_awprot = s_axil_awprot;
  wire [                  2:0] unused_arprot = s_axil_arprot;
  wire [    `CPG_AXI_ID_W-1:0] unused_bid = m_axi_bid;
  wire [    `CPG_AXI_ID_W-1:0] unused_rid = m_axi_rid;
  /* verilator lint_on UNUSEDSIGNAL */

  // slave outputs before the reset gate
  wire                         axil_awready;
  wire                         axil_wready;
  wire                         axil_bvalid;
  wire                         axil_arready;
  wire                         axil_rvalid;

  // global registers
  wire                         glb_valid;
  wire                         glb_write;
  wire [`CPG_GLB_OFFSET_W-1:0] glb_offset;
  wire [               DW-1:0] glb_wdata;
  wire [               DW-1:0] glb_rdata;
  wire                         glb_error;

  // table ports
  wire                         tbl_reg_valid;
  wire                         tbl_reg_ready;
  wire                         tbl_reg_write;
  wire [               RW-1:0] tbl_reg_ring;
  wire [      `CPG_RREG_W-1:0] tbl_reg_offset;
  wire [               DW-1:0] tbl_reg_wdata;
  wire                         tbl_reg_res_valid;
  wire                         tbl_reg_res_error;
  wire [               DW-1:0] tbl_reg_res_rdata;

  wire                         tbl_rd_valid;
  wire                         tbl_rd_ready;
  wire                         tbl_rd_commit;
  wire [               RW-1:0] tbl_rd_ring;
  wire [  `CPG_RD_COUNT_W-1:0] tbl_rd_count;
  wire [                  1:0] tbl_rd_resp;
  wire                         tbl_rd_res_valid;
  wire [      `CPG_TRES_W-1:0] tbl_rd_res_status;
  wire                         tbl_rd_res_error;
  wire [  `CPG_RD_COUNT_W-1:0] tbl_rd_res_count;
  wire [               AW-1:0] tbl_rd_res_addr;
  wire [               AW-1:0] tbl_rd_res_base;
  wire [                  5:0] tbl_rd_res_first;
  wire [                  5:0] tbl_rd_res_second;

  wire                         tbl_wr_valid;
  wire                         tbl_wr_ready;
  wire                         tbl_wr_commit;
  wire [               RW-1:0] tbl_wr_ring;
  wire [  `CPG_WR_BEATS_W-1:0] tbl_wr_beats;
  wire [                  1:0] tbl_wr_resp;
  wire                         tbl_wr_res_valid;
  wire [      `CPG_TRES_W-1:0] tbl_wr_res_status;
  wire [               AW-1:0] tbl_wr_res_addr;

  wire                         skip_ready;
  wire                         commit_done;
  wire                         ring_stop_valid;
  wire                         ring_clear_valid;
  wire [               RW-1:0] ring_event_id;

  // master channels before the reset gate
  wire                         ar_valid;
  wire [               AW-1:0] ar_beat_addr;
  wire [                  3:0] ar_len;
  wire                         aw_valid;
  wire [               AW-1:0] aw_beat_addr;
  wire [                  3:0] aw_len;
  wire                         w_valid;
  wire [  `CPG_AXI_DATA_W-1:0] rd_data_beat;

  cpg_bus_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .reg_req_valid (reg_req_valid),
      .reg_req_write (reg_req_write),
      .reg_req_addr  (reg_req_addr),
      .reg_req_wdata (reg_req_wdata),
      .reg_rsp_valid (reg_rsp_valid),
      .reg_rsp_rdata (reg_rsp_rdata),
      .reg_rsp_error (reg_rsp_error),
      .glb_valid     (glb_valid),
      .glb_write     (glb_write),
      .glb_offset    (glb_offset),
      .glb_wdata     (glb_wdata),
      .glb_rdata     (glb_rdata),
      .glb_error     (glb_error),
      .tbl_op_valid  (tbl_reg_valid),
      .tbl_op_ready  (tbl_reg_ready),
      .tbl_op_write  (tbl_reg_write),
      .tbl_op_ring   (tbl_reg_ring),
      .tbl_op_offset (tbl_reg_offset),
      .tbl_op_wdata  (tbl_reg_wdata),
      .tbl_res_valid (tbl_reg_res_valid),
      .tbl_res_error (tbl_reg_res_error),
      .tbl_res_rdata (tbl_reg_res_rdata)
  );

  cpg_bus_global #(
      .L5_EN(L5_EN)
  ) u_global (
      .clk             (clk),
      .rst_n           (rst_n),
      .glb_valid       (glb_valid),
      .glb_write       (glb_write),
      .glb_offset      (glb_offset),
      .glb_wdata       (glb_wdata),
      .glb_rdata       (glb_rdata),
      .glb_error       (glb_error),
      .irq_events      (irq_events),
      .ring_stop_valid (ring_stop_valid),
      .ring_clear_valid(ring_clear_valid),
      .ring_event_id   (ring_event_id),
      .irq             (irq)
  );

  // only the prediction client's bit is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CPG_NUM_RD_CLIENTS-1:0] rd_asking;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`CPG_NUM_RD_CLIENTS-1:0] rd_held;
  wire                           skip_clear;
  reg                            skip_waited_reg;

  // The ring move of cpg_pred waits while a lookup of the prediction read
  // client is between its pick and its ready pulse, so cpg_pred sees ready and
  // skip_req_ready in the order the table served them. Once a move has waited
  // for such a lookup, no new lookup of the client is picked until the move is
  // taken, which bounds its wait to one lookup.
  assign skip_clear = !rd_asking[`CPG_RD_PRED] && !rd_req_ready[`CPG_RD_PRED];
  assign rd_held = {{(`CPG_NUM_RD_CLIENTS - 1) {1'b0}}, skip_req_valid && skip_waited_reg} <<
      `CPG_RD_PRED;

  always @(posedge clk) begin
    if (!rst_n) begin
      skip_waited_reg <= 1'b0;
    end else begin
      skip_waited_reg <= skip_req_valid && !skip_ready && (skip_waited_reg || !skip_clear);
    end
  end

  cpg_bus_ring #(
      .L5_EN(L5_EN)
  ) u_ring (
      .clk                (clk),
      .rst_n              (rst_n),
      .reg_op_valid       (tbl_reg_valid),
      .reg_op_ready       (tbl_reg_ready),
      .reg_op_write       (tbl_reg_write),
      .reg_op_ring        (tbl_reg_ring),
      .reg_op_offset      (tbl_reg_offset),
      .reg_op_wdata       (tbl_reg_wdata),
      .reg_res_valid      (tbl_reg_res_valid),
      .reg_res_error      (tbl_reg_res_error),
      .reg_res_rdata      (tbl_reg_res_rdata),
      .rd_op_valid        (tbl_rd_valid),
      .rd_op_ready        (tbl_rd_ready),
      .rd_op_commit       (tbl_rd_commit),
      .rd_op_ring         (tbl_rd_ring),
      .rd_op_count        (tbl_rd_count),
      .rd_op_resp         (tbl_rd_resp),
      .rd_res_valid       (tbl_rd_res_valid),
      .rd_res_status      (tbl_rd_res_status),
      .rd_res_error       (tbl_rd_res_error),
      .rd_res_count       (tbl_rd_res_count),
      .rd_res_addr        (tbl_rd_res_addr),
      .rd_res_base        (tbl_rd_res_base),
      .rd_res_first_beats (tbl_rd_res_first),
      .rd_res_second_beats(tbl_rd_res_second),
      .wr_op_valid        (tbl_wr_valid),
      .wr_op_ready        (tbl_wr_ready),
      .wr_op_commit       (tbl_wr_commit),
      .wr_op_ring         (tbl_wr_ring),
      .wr_op_beats        (tbl_wr_beats),
      .wr_op_resp         (tbl_wr_resp),
      .wr_res_valid       (tbl_wr_res_valid),
      .wr_res_status      (tbl_wr_res_status),
      .wr_res_addr        (tbl_wr_res_addr),
      .skip_op_valid      (skip_req_valid && skip_clear),
      .skip_op_ready      (skip_ready),
      .skip_op_ring       (skip_req_ring),
      .tail_wake_valid    (tail_wake_valid),
      .tail_wake_target   (tail_wake_target),
      .commit_done        (commit_done),
      .ring_stop_valid    (ring_stop_valid),
      .ring_clear_valid   (ring_clear_valid),
      .ring_event_id      (ring_event_id)
  );

  cpg_bus_rd u_rd (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_req_valid    (rd_req_valid & ~rd_held),
      .rd_req_ready    (rd_req_ready),
      .rd_req_ring     (rd_req_ring),
      .rd_req_count    (rd_req_count),
      .rd_data_valid   (rd_data_valid),
      .rd_data_beat    (rd_data_beat),
      .rd_data_last    (rd_data_last),
      .rd_done_valid   (rd_done_valid),
      .rd_done_count   (rd_done_count),
      .rd_done_error   (rd_done_error),
      .rd_asking       (rd_asking),
      .op_valid        (tbl_rd_valid),
      .op_ready        (tbl_rd_ready),
      .op_commit       (tbl_rd_commit),
      .op_ring         (tbl_rd_ring),
      .op_count        (tbl_rd_count),
      .op_resp         (tbl_rd_resp),
      .res_valid       (tbl_rd_res_valid),
      .res_status      (tbl_rd_res_status),
      .res_error       (tbl_rd_res_error),
      .res_count       (tbl_rd_res_count),
      .res_addr        (tbl_rd_res_addr),
      .res_base        (tbl_rd_res_base),
      .res_first_beats (tbl_rd_res_first),
      .res_second_beats(tbl_rd_res_second),
      .commit_done     (commit_done),
      .ar_valid        (ar_valid),
      .ar_ready        (m_axi_arready),
      .ar_beat_addr    (ar_beat_addr),
      .ar_len          (ar_len),
      .r_valid         (m_axi_rvalid),
      .r_data          (m_axi_rdata),
      .r_resp          (m_axi_rresp),
      .r_last          (m_axi_rlast)
  );

  cpg_bus_wr u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_req_valid (wr_req_valid),
      .wr_req_ready (wr_req_ready),
      .wr_req_accept(wr_req_accept),
      .wr_req_ring  (wr_req_ring),
      .wr_req_beats (wr_req_beats),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .wr_data      (wr_data),
      .wr_done_valid(wr_done_valid),
      .wr_done_error(wr_done_error),
      .op_valid     (tbl_wr_valid),
      .op_ready     (tbl_wr_ready),
      .op_commit    (tbl_wr_commit),
      .op_ring      (tbl_wr_ring),
      .op_beats     (tbl_wr_beats),
      .op_resp      (tbl_wr_resp),
      .res_valid    (tbl_wr_res_valid),
      .res_status   (tbl_wr_res_status),
      .res_addr     (tbl_wr_res_addr),
      .commit_done  (commit_done),
      .aw_valid     (aw_valid),
      .aw_ready     (m_axi_awready),
      .aw_beat_addr (aw_beat_addr),
      .aw_len       (aw_len),
      .w_valid      (w_valid),
      .w_ready      (m_axi_wready),
      .w_data       (m_axi_wdata),
      .w_last       (m_axi_wlast),
      .b_valid      (m_axi_bvalid),
      .b_resp       (m_axi_bresp)
  );

  assign rd_data        = {`CPG_NUM_RD_CLIENTS{rd_data_beat}};

  // Valid and ready outputs of the AXI ports are gated with the reset because
  // the core's reset asserts asynchronously, and nothing may be offered or
  // taken before the next edge clears the registers. They take port_rst_n,
  // which equals rst_n on every edge but drives only these gates.
  assign s_axil_awready = axil_awready & port_rst_n;
  assign s_axil_wready  = axil_wready & port_rst_n;
  assign s_axil_bvalid  = axil_bvalid & port_rst_n;
  assign s_axil_arready = axil_arready & port_rst_n;
  assign s_axil_rvalid  = axil_rvalid & port_rst_n;
  assign m_axi_awvalid  = aw_valid & port_rst_n;
  assign m_axi_wvalid   = w_valid & port_rst_n;
  assign m_axi_bready   = port_rst_n;
  assign m_axi_arvalid  = ar_valid & port_rst_n;
  assign m_axi_rready   = port_rst_n;
  assign skip_req_ready = skip_ready & rst_n;

  // fixed burst attributes
  assign m_axi_awid     = {`CPG_AXI_ID_W{1'b0}};
  assign m_axi_awaddr   = {aw_beat_addr, 4'd0};
  assign m_axi_awlen    = {4'd0, aw_len};
  assign m_axi_awsize   = 3'b100;
  assign m_axi_awburst  = 2'b01;
  assign m_axi_awcache  = 4'b0010;
  assign m_axi_awprot   = 3'b000;
  assign m_axi_wstrb    = {`CPG_AXI_STRB_W{1'b1}};
  assign m_axi_arid     = {`CPG_AXI_ID_W{1'b0}};
  assign m_axi_araddr   = {ar_beat_addr, 4'd0};
  assign m_axi_arlen    = {4'd0, ar_len};
  assign m_axi_arsize   = 3'b100;
  assign m_axi_arburst  = 2'b01;
  assign m_axi_arcache  = 4'b0010;
  assign m_axi_arprot   = 3'b000;

endmodule
