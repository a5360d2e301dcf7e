// Invariants of cpg_bus and its client ports, and the binds of its AXI checkers
`include "cpg_defs.vh"

module cpg_bus_chk (
    input clk,
    input rst_n,

    // register ports
    input [`CPG_NUM_REG_CLIENTS-1:0] reg_req_valid,
    input                            reg_req_write,
    input [     `CPG_REG_ADDR_W-1:0] reg_req_addr,
    input [     `CPG_REG_DATA_W-1:0] reg_req_wdata,
    input [`CPG_NUM_REG_CLIENTS-1:0] reg_rsp_valid,
    input                            s_axil_bvalid,
    input                            s_axil_rvalid,

    // interrupts
    input                  irq,
    input [`CPG_IRQ_W-1:0] irq_status,
    input [`CPG_IRQ_W-1:0] irq_enable,

    // ring table sequence
    input [4:0] table_stage,

    // DMA read clients
    input [                `CPG_NUM_RD_CLIENTS-1:0] rd_req_valid,
    input [                `CPG_NUM_RD_CLIENTS-1:0] rd_req_ready,
    input [    `CPG_NUM_RD_CLIENTS*`CPG_RING_W-1:0] rd_req_ring,
    input [`CPG_NUM_RD_CLIENTS*`CPG_RD_COUNT_W-1:0] rd_req_count,
    input [                `CPG_NUM_RD_CLIENTS-1:0] rd_data_valid,
    input [                `CPG_NUM_RD_CLIENTS-1:0] rd_data_last,
    input [                `CPG_NUM_RD_CLIENTS-1:0] rd_done_valid,
    input [`CPG_NUM_RD_CLIENTS*`CPG_RD_COUNT_W-1:0] rd_done_count,
    input [                `CPG_NUM_RD_CLIENTS-1:0] rd_done_error,

    // DMA write clients
    input [                `CPG_NUM_WR_CLIENTS-1:0] wr_req_valid,
    input [                `CPG_NUM_WR_CLIENTS-1:0] wr_req_ready,
    input [                `CPG_NUM_WR_CLIENTS-1:0] wr_req_accept,
    input [    `CPG_NUM_WR_CLIENTS*`CPG_RING_W-1:0] wr_req_ring,
    input [`CPG_NUM_WR_CLIENTS*`CPG_WR_BEATS_W-1:0] wr_req_beats,
    input [                `CPG_NUM_WR_CLIENTS-1:0] wr_data_valid,
    input [                `CPG_NUM_WR_CLIENTS-1:0] wr_data_ready,
    input [`CPG_NUM_WR_CLIENTS*`CPG_AXI_DATA_W-1:0] wr_data,
    input [                `CPG_NUM_WR_CLIENTS-1:0] wr_done_valid
);

  localparam NRD = `CPG_NUM_RD_CLIENTS;
  localparam NWR = `CPG_NUM_WR_CLIENTS;
  localparam RW = `CPG_RING_W;
  localparam CW = `CPG_RD_COUNT_W;
  localparam BW = `CPG_WR_BEATS_W;
  localparam DW = `CPG_AXI_DATA_W;

  // register port, one request at a time
  logic [`CPG_NUM_REG_CLIENTS-1:0] reg_pending;

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_pending <= '0;
    end else if (|reg_req_valid) begin
      reg_pending <= reg_req_valid;
    end else if ((|reg_rsp_valid) || s_axil_bvalid || s_axil_rvalid) begin
      reg_pending <= '0;
    end
  end

  reg_req_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      reg_req_valid
  ) && (!(|reg_req_valid) || reg_pending == '0))
  else $error("register request to several units or while one is pending");

  reg_req_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) |reg_req_valid |-> reg_req_addr[1:0] == 2'b00)
  else $error("register request not word aligned");

  reg_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      |reg_pending && !(|reg_rsp_valid) |-> $stable(
      reg_req_addr
  ) && $stable(
      reg_req_write
  ) && $stable(
      reg_req_wdata
  ))
  else $error("register request changed before its response");

  reg_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      |reg_rsp_valid |-> reg_rsp_valid == reg_pending)
  else $error("register response %b from a unit not asked (%b)", reg_rsp_valid, reg_pending);

  // interrupt output follows the enabled status bits
  irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable))
  else $error("irq %0d for status %h enable %h", irq, irq_status, irq_enable);

  table_one_operation :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(table_stage))
  else $error("two ring-table operations in flight");

  genvar c;

  // read clients
  generate
    for (c = 0; c < NRD; c = c + 1) begin : g_rd
      wire [RW-1:0] ring = rd_req_ring[c*RW+:RW];
      wire [CW-1:0] count = rd_req_count[c*CW+:CW];
      wire [CW-1:0] done_count = rd_done_count[c*CW+:CW];
      logic outstanding;
      logic last_seen;
      integer entry_beats;
      integer beats_seen;
      integer asked;

      always @(posedge clk) begin
        if (!rst_n) begin
          outstanding <= 1'b0;
          last_seen   <= 1'b0;
          beats_seen  <= 0;
        end else begin
          if (rd_req_valid[c] && rd_req_ready[c]) begin
            outstanding <= 1'b1;
            last_seen   <= 1'b0;
            beats_seen  <= 0;
            entry_beats <= (ring[7:6] == 2'd0) ? `CPG_PRED_ENTRY_BEATS : `CPG_ASSIST_ENTRY_BEATS;
            asked       <= (count > 16) ? 16 : int'(count);
          end
          if (rd_data_valid[c]) begin
            beats_seen <= beats_seen + 1;
            if (rd_data_last[c]) last_seen <= 1'b1;
          end
          if (rd_done_valid[c]) outstanding <= 1'b0;
        end
      end

      rd_req_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_req_valid[c] && !rd_req_ready[c] |=> rd_req_valid[c] &&
          $stable(
          rd_req_ring[c*RW+:RW]
      ) && $stable(
          rd_req_count[c*CW+:CW]
      ))
      else $error("read client %0d dropped or changed its request", c);

      rd_ready_with_valid :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_req_ready[c] |-> rd_req_valid[c] && !outstanding)
      else $error("read client %0d: ready without a request or with one outstanding", c);

      rd_data_expected :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_data_valid[c] |-> outstanding && !last_seen)
      else $error("read client %0d: data beat outside a request", c);

      rd_last_with_valid :
      assert property (@(posedge clk) disable iff (!rst_n) rd_data_last[c] |-> rd_data_valid[c])
      else $error("read client %0d: last without a beat", c);

      rd_done_expected :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_done_valid[c] |-> outstanding && !rd_data_valid[c] && int'(done_count) <= asked &&
          beats_seen == int'(done_count) * entry_beats && last_seen == (beats_seen != 0))
      else
        $error("read client %0d: done with %0d entries after %0d beats", c, done_count, beats_seen);

      rd_refusal_empty :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_done_valid[c] && done_count == 0 |-> beats_seen == 0)
      else $error("read client %0d: beats for a refused request", c);

      rd_error_known :
      assert property (@(posedge clk) disable iff (!rst_n) rd_done_valid[c] |-> !$isunknown(
          rd_done_error[c]
      ))
      else $error("read client %0d: unknown error flag", c);
    end
  endgenerate

  // write clients
  generate
    for (c = 0; c < NWR; c = c + 1) begin : g_wr
      wire [RW-1:0] ring = wr_req_ring[c*RW+:RW];
      wire [BW-1:0] beats = wr_req_beats[c*BW+:BW];
      logic outstanding;
      integer beats_left;

      always @(posedge clk) begin
        if (!rst_n) begin
          outstanding <= 1'b0;
          beats_left  <= 0;
        end else begin
          if (wr_req_valid[c] && wr_req_ready[c] && wr_req_accept[c]) begin
            outstanding <= 1'b1;
            beats_left  <= int'(beats);
          end
          if (wr_data_valid[c] && wr_data_ready[c]) beats_left <= beats_left - 1;
          if (wr_done_valid[c]) outstanding <= 1'b0;
        end
      end

      wr_req_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          wr_req_valid[c] && !wr_req_ready[c] |=> wr_req_valid[c] &&
          $stable(
          wr_req_ring[c*RW+:RW]
      ) && $stable(
          wr_req_beats[c*BW+:BW]
      ))
      else $error("write client %0d dropped or changed its request", c);

      wr_ready_with_valid :
      assert property (@(posedge clk) disable iff (!rst_n)
          wr_req_ready[c] |-> wr_req_valid[c] && !outstanding && !$isunknown(
          wr_req_accept[c]
      ))
      else $error("write client %0d: ready without a request or with one outstanding", c);

      wr_data_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          wr_data_valid[c] && !wr_data_ready[c] |=> wr_data_valid[c] &&
          $stable(
          wr_data[c*DW+:DW]
      ))
      else $error("write client %0d dropped or changed its data", c);

      wr_data_expected :
      assert property (@(posedge clk) disable iff (!rst_n)
          wr_data_ready[c] |-> outstanding && beats_left > 0)
      else $error("write client %0d: data pulled outside a record", c);

      wr_done_expected :
      assert property (@(posedge clk) disable iff (!rst_n)
          wr_done_valid[c] |-> outstanding && beats_left == 0)
      else $error("write client %0d: done before every beat was taken", c);
    end
  endgenerate

endmodule

bind cpg_bus cpg_bus_chk u_cpg_bus_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .reg_req_valid(reg_req_valid),
    .reg_req_write(reg_req_write),
    .reg_req_addr (reg_req_addr),
    .reg_req_wdata(reg_req_wdata),
    .reg_rsp_valid(reg_rsp_valid),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_rvalid(s_axil_rvalid),
    .irq          (irq),
    .irq_status   (u_global.status_reg),
    .irq_enable   (u_global.enable_reg),
    .table_stage  (u_ring.stage_reg),
    .rd_req_valid (rd_req_valid),
    .rd_req_ready (rd_req_ready),
    .rd_req_ring  (rd_req_ring),
    .rd_req_count (rd_req_count),
    .rd_data_valid(rd_data_valid),
    .rd_data_last (rd_data_last),
    .rd_done_valid(rd_done_valid),
    .rd_done_count(rd_done_count),
    .rd_done_error(rd_done_error),
    .wr_req_valid (wr_req_valid),
    .wr_req_ready (wr_req_ready),
    .wr_req_accept(wr_req_accept),
    .wr_req_ring  (wr_req_ring),
    .wr_req_beats (wr_req_beats),
    .wr_data_valid(wr_data_valid),
    .wr_data_ready(wr_data_ready),
    .wr_data      (wr_data),
    .wr_done_valid(wr_done_valid)
);

bind cpg_bus cpg_axil_chk #(
    .ADDR_W(`CPG_AXIL_ADDR_W)
) u_cpg_axil_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .awaddr (s_axil_awaddr),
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
    .arvalid(s_axil_arvalid),
    .arready(s_axil_arready),
    .rdata  (s_axil_rdata),
    .rresp  (s_axil_rresp),
    .rvalid (s_axil_rvalid),
    .rready (s_axil_rready)
);

bind cpg_bus cpg_axi_chk #(
    .ID_W           (`CPG_AXI_ID_W),
    .ADDR_W         (`CPG_AXI_ADDR_W),
    .DATA_W         (`CPG_AXI_DATA_W),
    .MAX_BEATS      (`CPG_AXI_MAX_BURST),
    .MAX_OUTSTANDING(`CPG_AXI_MAX_OUTSTANDING)
) u_cpg_axi_chk (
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
