// Invariants of cpg_bus and its client ports, and the binds of its AXI checkers
`include "cpg_defs.vh"
`include "cpg_bus_defs.vh"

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
    input [`CPG_IRQ_REG_W-1:0] irq_status,
    input [`CPG_IRQ_REG_W-1:0] irq_enable,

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
    input [                `CPG_NUM_WR_CLIENTS-1:0] wr_done_valid,

    // ring move and the lookups of the prediction client
    input skip_req_valid,
    input skip_req_ready,
    input pred_asking,
    input table_sweep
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

      // Requests answered and not yet done, oldest first, and the beat groups
      // (one per taken request, closed by its last beat) not yet matched to a
      // done. A later request's beats may come before an earlier one's done.
      integer entry_beats_q[$];
      integer asked_q[$];
      integer group_q[$];
      integer beats_open;
      integer outstanding;
      integer beats_ahead;

      always @(posedge clk) begin
        if (!rst_n) begin
          entry_beats_q.delete();
          asked_q.delete();
          group_q.delete();
          beats_open  = 0;
          outstanding = 0;
          beats_ahead = 0;
        end else begin
          if (rd_data_valid[c]) begin
            rd_data_expected :
            assert (asked_q.size() > group_q.size())
            else $error("read client %0d: data beat outside a request", c);
            beats_open++;
            if (rd_data_last[c]) begin
              group_q.push_back(beats_open);
              beats_open = 0;
            end
          end
          if (rd_done_valid[c]) begin
            rd_done_expected :
            assert (asked_q.size() > 0 && int'(done_count) <= asked_q[0] &&
                    (done_count == 0 || (group_q.size() > 0 &&
                     group_q[0] == int'(done_count) * entry_beats_q[0])))
            else $error("read client %0d: done with %0d entries, no matching beats", c, done_count);
            if (done_count == 0 && asked_q.size() == 1) begin
              rd_refusal_empty :
              assert (group_q.size() == 0 && beats_open == 0)
              else $error("read client %0d: beats for a refused request", c);
            end
            if (done_count != 0 && group_q.size() > 0) void'(group_q.pop_front());
            if (asked_q.size() > 0) begin
              void'(entry_beats_q.pop_front());
              void'(asked_q.pop_front());
            end
          end
          if (rd_req_valid[c] && rd_req_ready[c]) begin
            entry_beats_q.push_back(
                (ring[7:6] == 2'd0) ? `CPG_PRED_ENTRY_BEATS : `CPG_ASSIST_ENTRY_BEATS);
            asked_q.push_back((count > 16) ? 16 : int'(count));
          end
          outstanding = asked_q.size();
          beats_ahead = group_q.size() + beats_open;
        end
      end

      // When a request that read nothing is done, the dones of the client's
      // earlier requests have all come and taken their beats, so any beat left
      // over or arriving now belongs to a later request.
      rd_empty_done_first :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_done_valid[c] && done_count == 0 |-> beats_ahead == 0 && !rd_data_valid[c])
      else $error("read client %0d: beats of a later request before an empty done", c);

      rd_ready_with_valid :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_req_ready[c] |-> rd_req_valid[c] && outstanding < `CPG_RD_DEPTH)
      else $error("read client %0d: ready without a request or with four outstanding", c);

      rd_req_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_req_valid[c] && !rd_req_ready[c] |=> rd_req_valid[c] &&
          $stable(
          rd_req_ring[c*RW+:RW]
      ) && $stable(
          rd_req_count[c*CW+:CW]
      ))
      else $error("read client %0d dropped or changed its request", c);

      rd_last_with_valid :
      assert property (@(posedge clk) disable iff (!rst_n) rd_data_last[c] |-> rd_data_valid[c])
      else $error("read client %0d: last without a beat", c);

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

  // A ring move is never taken while a lookup of the prediction client is
  // between its pick and its ready pulse, at most one such lookup is picked
  // while a move waits, and the move is taken within 34 cycles once the table
  // has swept its entries after reset
  move_apart_from_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      skip_req_ready |-> skip_req_valid && !pred_asking && !rd_req_ready[`CPG_RD_PRED])
  else $error("ring move taken while a prediction lookup is under way");

  logic skip_asked_before;
  logic pred_asking_before;
  int   lookups_in_move;
  int   move_wait;

  always @(posedge clk) begin
    skip_asked_before  <= skip_req_valid;
    pred_asking_before <= pred_asking;
    if (!rst_n || !skip_req_valid || skip_req_ready) begin
      lookups_in_move <= 0;
    end else if (pred_asking && !pred_asking_before && skip_asked_before) begin
      lookups_in_move <= lookups_in_move + 1;
    end
    if (!rst_n || !skip_req_valid || skip_req_ready || table_sweep) begin
      move_wait <= 0;
    end else begin
      move_wait <= move_wait + 1;
    end
  end

  one_lookup_per_move :
  assert property (@(posedge clk) disable iff (!rst_n) lookups_in_move <= 1)
  else $error("a ring move waited for a second prediction lookup");

  move_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) move_wait <= 33)
  else $error("ring move not taken within 34 cycles");

endmodule

bind cpg_bus cpg_bus_chk u_cpg_bus_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .reg_req_valid (reg_req_valid),
    .reg_req_write (reg_req_write),
    .reg_req_addr  (reg_req_addr),
    .reg_req_wdata (reg_req_wdata),
    .reg_rsp_valid (reg_rsp_valid),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_rvalid (s_axil_rvalid),
    .irq           (irq),
    .irq_status    (u_global.status_reg),
    .irq_enable    (u_global.enable_reg),
    .table_stage   (u_ring.stage_reg),
    .rd_req_valid  (rd_req_valid),
    .rd_req_ready  (rd_req_ready),
    .rd_req_ring   (rd_req_ring),
    .rd_req_count  (rd_req_count),
    .rd_data_valid (rd_data_valid),
    .rd_data_last  (rd_data_last),
    .rd_done_valid (rd_done_valid),
    .rd_done_count (rd_done_count),
    .rd_done_error (rd_done_error),
    .wr_req_valid  (wr_req_valid),
    .wr_req_ready  (wr_req_ready),
    .wr_req_accept (wr_req_accept),
    .wr_req_ring   (wr_req_ring),
    .wr_req_beats  (wr_req_beats),
    .wr_data_valid (wr_data_valid),
    .wr_data_ready (wr_data_ready),
    .wr_data       (wr_data),
    .wr_done_valid (wr_done_valid),
    .skip_req_valid(skip_req_valid),
    .skip_req_ready(skip_req_ready),
    .pred_asking   (u_rd.rd_asking[`CPG_RD_PRED]),
    .table_sweep   (u_ring.sweep_reg)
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

// Register slave: write first, and SLVERR for what it must refuse
module cpg_bus_axil_chk (
    input                            clk,
    input                            rst_n,
    input [    `CPG_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input                            s_axil_awvalid,
    input                            s_axil_awready,
    input [                     3:0] s_axil_wstrb,
    input                            s_axil_wvalid,
    input [                     1:0] s_axil_bresp,
    input                            s_axil_bvalid,
    input                            s_axil_bready,
    input [    `CPG_AXIL_ADDR_W-1:0] s_axil_araddr,
    input                            s_axil_arvalid,
    input                            s_axil_arready,
    input [                    31:0] s_axil_rdata,
    input [                     1:0] s_axil_rresp,
    input                            s_axil_rvalid,
    input                            s_axil_rready,
    input [`CPG_NUM_REG_CLIENTS-1:0] reg_req_valid,
    input                            glb_valid,
    input                            tbl_op_valid
);

  localparam AW = `CPG_AXIL_ADDR_W;

  // unmapped regions of the register map
  function automatic logic unmapped(input logic [AW-1:0] addr);
    unmapped = addr[15] && addr[15:9] != 7'b100_0000;
  endfunction

  logic past_valid;
  logic refused;

  always @(posedge clk) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
      refused    <= 1'b0;
    end else begin
      past_valid <= 1'b1;
      if (s_axil_awvalid && s_axil_awready) begin
        refused <= unmapped(s_axil_awaddr) || s_axil_wstrb != 4'hf;
      end else if (s_axil_arvalid && s_axil_arready) begin
        refused <= unmapped(s_axil_araddr);
      end else if ((s_axil_bvalid && s_axil_bready) || (s_axil_rvalid && s_axil_rready)) begin
        refused <= 1'b0;
      end
    end
  end

  write_first :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && s_axil_arready |-> !$past(
      s_axil_awvalid && s_axil_wvalid
  ))
  else $error("read accepted although a write was offered when it was chosen");

  refused_not_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      refused |-> reg_req_valid == '0 && !glb_valid && !tbl_op_valid)
  else $error("unmapped or partial-strobe access forwarded");

  refused_write_slverr :
  assert property (@(posedge clk) disable iff (!rst_n)
      refused && s_axil_bvalid |-> s_axil_bresp == `CPG_AXI_RESP_SLVERR)
  else $error("unmapped or partial-strobe write not answered with SLVERR");

  refused_read_slverr :
  assert property (@(posedge clk) disable iff (!rst_n)
      refused && s_axil_rvalid |-> s_axil_rresp == `CPG_AXI_RESP_SLVERR && s_axil_rdata == 0)
  else $error("unmapped read not answered with SLVERR and zero data");

endmodule

// DMA writer: a record commits once, after the responses to all its beats,
// carrying the error of any of them. Beats are matched to clients through the
// client data handshakes, since the data path keeps their order.
module cpg_bus_wr_chk (
    input                                           clk,
    input                                           rst_n,
    input [                `CPG_NUM_WR_CLIENTS-1:0] wr_req_ready,
    input [                `CPG_NUM_WR_CLIENTS-1:0] wr_req_accept,
    input [    `CPG_NUM_WR_CLIENTS*`CPG_RING_W-1:0] wr_req_ring,
    input [`CPG_NUM_WR_CLIENTS*`CPG_WR_BEATS_W-1:0] wr_req_beats,
    input [                `CPG_NUM_WR_CLIENTS-1:0] wr_data_valid,
    input [                `CPG_NUM_WR_CLIENTS-1:0] wr_data_ready,
    input                                           op_valid,
    input                                           op_ready,
    input                                           op_commit,
    input [                        `CPG_RING_W-1:0] op_ring,
    input [                                    1:0] op_resp,
    input                                           w_valid,
    input                                           w_ready,
    input                                           w_last,
    input [                    `CPG_AXI_DATA_W-1:0] w_data,
    input                                           b_valid,
    input [                                    1:0] b_resp,

    // write buffer input and skid register
    input                       buffer_push,
    input                       buffer_ready,
    input                       buffer_last,
    input [`CPG_AXI_DATA_W-1:0] buffer_data,
    input                       skid_valid,

    // record state: beats still to cut, bursts loaded and answered, commits
    input [                `CPG_NUM_WR_CLIENTS-1:0] active,
    input [`CPG_NUM_WR_CLIENTS*`CPG_WR_BEATS_W-1:0] left,
    input [                `CPG_NUM_WR_CLIENTS-1:0] error,
    input                                           burst_load,
    input [                                    1:0] burst_load_client,
    input [                                    4:0] burst_load_beats,
    input                                           response_take,
    input [                                    2:0] response_burst,
    input                                           commit_queued,
    input [                                    1:0] commit_queued_client
);

  localparam NC = `CPG_NUM_WR_CLIENTS;
  localparam RW = `CPG_RING_W;
  localparam BW = `CPG_WR_BEATS_W;

  int            beat_client    [ $];
  int            burst_client   [ $];
  int            burst_beats    [ $];
  int            beats_in_burst;
  logic          rec_open       [NC];
  logic          rec_error      [NC];
  int            rec_beats      [NC];
  int            rec_acked      [NC];
  logic [RW-1:0] rec_ring       [NC];
  int            commit_client;
  int            head;

  // beats of the bursts loaded and not yet answered, per client
  int            in_flight      [NC];
  int            head_beats;
  int            head_client;
  int            record_left    [NC];

  always_comb begin
    commit_client = 0;
    for (int c = NC - 1; c >= 0; c--) begin
      if (rec_open[c] && rec_ring[c] == op_ring) commit_client = c;
    end
    head_beats  = (burst_beats.size() > 0) ? burst_beats[0] : 0;
    head_client = (burst_client.size() > 0) ? burst_client[0] : 0;
    for (int c = 0; c < NC; c++) begin
      record_left[c] = active[c] ? int'(left[c*BW+:BW]) : 0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_client.delete();
      burst_client.delete();
      burst_beats.delete();
      beats_in_burst = 0;
      for (int c = 0; c < NC; c++) begin
        rec_open[c] <= 1'b0;
        in_flight[c] = 0;
      end
    end else begin
      if (burst_load) in_flight[burst_load_client] += int'(burst_load_beats);
      for (int c = 0; c < NC; c++) begin
        if (wr_data_valid[c] && wr_data_ready[c]) beat_client.push_back(c);
        if (wr_req_ready[c] && wr_req_accept[c]) begin
          rec_open[c]  <= 1'b1;
          rec_error[c] <= 1'b0;
          rec_beats[c] <= int'(wr_req_beats[c*BW+:BW]);
          rec_acked[c] <= 0;
          rec_ring[c]  <= wr_req_ring[c*RW+:RW];
        end
      end
      if (w_valid && w_ready && beat_client.size() > 0) begin
        head = beat_client.pop_front();
        beats_in_burst = beats_in_burst + 1;
        if (w_last) begin
          burst_client.push_back(head);
          burst_beats.push_back(beats_in_burst);
          beats_in_burst = 0;
        end
      end
      if (b_valid && burst_client.size() > 0) begin
        head = burst_client.pop_front();
        in_flight[head] -= burst_beats[0];
        rec_acked[head] <= rec_acked[head] + burst_beats.pop_front();
        if (b_resp[1]) rec_error[head] <= 1'b1;
      end
      if (op_valid && op_ready && op_commit) rec_open[commit_client] <= 1'b0;
    end
  end

  // Beats pushed into the write buffer and not yet taken on W, oldest first
  logic [`CPG_AXI_DATA_W:0] buffered     [$];
  int                       buffer_level;

  always @(posedge clk) begin
    if (!rst_n) begin
      buffered.delete();
      buffer_level = 0;
    end else begin
      if (w_valid && w_ready) begin
        buffer_in_order :
        assert (buffered.size() > 0 && buffered[0] == {w_last, w_data})
        else $error("W beat %h last %0d not the oldest beat in the write buffer", w_data, w_last);
        if (buffered.size() > 0) void'(buffered.pop_front());
      end
      if (buffer_push) buffered.push_back({buffer_last, buffer_data});
      buffer_level = buffered.size();
    end
  end

  // The output and skid registers behave as a two-entry FIFO, so W is valid
  // exactly when a beat is held and the clients are served while one is free.
  buffer_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_valid == (buffer_level > 0) && buffer_ready == (buffer_level < 2))
  else
    $error(
        "write buffer with %0d beats shows valid %0d, ready %0d",
        buffer_level,
        w_valid,
        buffer_ready
    );

  buffer_push_ready :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_push |-> buffer_ready)
  else $error("beat pushed into a full write buffer");

  skid_behind_output :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> w_valid)
  else $error("skid register holds a beat while W is idle");

  w_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && !w_ready |=> w_valid && $stable(
      w_data
  ) && $stable(
      w_last
  ))
  else $error("W beat withdrawn or changed before WREADY");

  commit_after_every_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op_ready && op_commit |->
      rec_open[commit_client] && rec_acked[commit_client] == rec_beats[commit_client])
  else $error("record committed before the responses to all its beats");

  commit_carries_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op_ready && op_commit |-> op_resp[1] == rec_error[commit_client])
  else $error("record committed without the error of one of its bursts");

  response_after_data :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> burst_client.size() > 0)
  else $error("write response with no burst whose data is complete");

  // Invariants that close the commit proof by induction: the beats of a
  // record are answered, in flight or still to cut, a response ends its
  // record exactly when its client has no other burst and cuts no more, and
  // a record waits for its commit with nothing in flight.
  genvar g;

  generate
    for (g = 0; g < NC; g = g + 1) begin : g_record
      record_beats_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          rec_open[g] |-> rec_acked[g] + in_flight[g] + record_left[g] == rec_beats[g])
      else
        $error(
            "client %0d: %0d beats answered, %0d in flight, %0d to cut, record of %0d",
            g,
            rec_acked[g],
            in_flight[g],
            record_left[g],
            rec_beats[g]
        );

      record_error_kept :
      assert property (@(posedge clk) disable iff (!rst_n) rec_open[g] |-> error[g] == rec_error[g])
      else $error("client %0d: error flag %0d, responses say %0d", g, error[g], rec_error[g]);
    end
  endgenerate

  response_ends_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      response_take |-> int'(response_burst[2:1]) == head_client && response_burst[0] ==
      (in_flight[head_client] == head_beats && !active[head_client]))
  else $error("response to client %0d marked end %0d", response_burst[2:1], response_burst[0]);

  commit_nothing_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_queued |-> !active[commit_queued_client] && in_flight[commit_queued_client] == 0)
  else $error("client %0d queued for its commit with beats still in flight", commit_queued_client);

endmodule

bind cpg_bus_axil cpg_bus_axil_chk u_cpg_bus_axil_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .reg_req_valid (reg_req_valid),
    .glb_valid     (glb_valid),
    .tbl_op_valid  (tbl_op_valid)
);

bind cpg_bus_wr cpg_bus_wr_chk u_cpg_bus_wr_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .wr_req_ready        (wr_req_ready),
    .wr_req_accept       (wr_req_accept),
    .wr_req_ring         (wr_req_ring),
    .wr_req_beats        (wr_req_beats),
    .wr_data_valid       (wr_data_valid),
    .wr_data_ready       (wr_data_ready),
    .op_valid            (op_valid),
    .op_ready            (op_ready),
    .op_commit           (op_commit),
    .op_ring             (op_ring),
    .op_resp             (op_resp),
    .w_valid             (w_valid),
    .w_ready             (w_ready),
    .w_last              (w_last),
    .w_data              (w_data),
    .b_valid             (b_valid),
    .b_resp              (b_resp),
    .buffer_push         (w_push),
    .buffer_ready        (w_buffer_ready),
    .buffer_last         (w_end),
    .buffer_data         (w_beat),
    .skid_valid          (skid_valid_reg),
    .active              (active_reg[`CPG_NUM_WR_CLIENTS-1:0]),
    .left                ({ctx_rem_reg[2], ctx_rem_reg[1], ctx_rem_reg[0]}),
    .error               (ctx_error_reg[`CPG_NUM_WR_CLIENTS-1:0]),
    .burst_load          (aw_load),
    .burst_load_client   (burst_client),
    .burst_load_beats    (len),
    .response_take       (b_take),
    .response_burst      (track_out),
    .commit_queued       (commit_valid),
    .commit_queued_client(commit_client)
);

// DMA reader: each burst continues its request at the next address of the
// current part, each beat reaches the client of its burst one cycle later
// with its data, and a request commits once, after its last beat, in the
// order the requests finished, with its count and its first error.
module cpg_bus_rd_chk (
    input                                       clk,
    input                                       rst_n,
    input [            `CPG_NUM_RD_CLIENTS-1:0] rd_req_ready,
    input [`CPG_NUM_RD_CLIENTS*`CPG_RING_W-1:0] rd_req_ring,
    input [            `CPG_NUM_RD_CLIENTS-1:0] rd_data_valid,
    input [                `CPG_AXI_DATA_W-1:0] rd_data_beat,
    input [            `CPG_NUM_RD_CLIENTS-1:0] rd_data_last,
    input                                       op_valid,
    input                                       op_ready,
    input                                       op_commit,
    input [                    `CPG_RING_W-1:0] op_ring,
    input [                `CPG_RD_COUNT_W-1:0] op_count,
    input [                                1:0] op_resp,
    input                                       res_valid,
    input [                    `CPG_TRES_W-1:0] res_status,
    input [                `CPG_RD_COUNT_W-1:0] res_count,
    input [               `CPG_BEAT_ADDR_W-1:0] res_addr,
    input [               `CPG_BEAT_ADDR_W-1:0] res_base,
    input [                                5:0] res_first_beats,
    input [                                5:0] res_second_beats,
    input                                       ar_valid,
    input                                       ar_ready,
    input [               `CPG_BEAT_ADDR_W-1:0] ar_beat_addr,
    input [                                3:0] ar_len,
    input                                       r_valid,
    input [                `CPG_AXI_DATA_W-1:0] r_data,
    input [                                1:0] r_resp,
    input                                       r_last
);

  localparam NC = `CPG_NUM_RD_CLIENTS;
  localparam RW = `CPG_RING_W;
  localparam NW = `CPG_RD_COUNT_W;
  localparam AW = `CPG_BEAT_ADDR_W;
  localparam DW = `CPG_AXI_DATA_W;

  // lookups answered TAKEN, matched to their client by the ready that follows
  logic          lookup_open;
  logic          taken;
  logic [NW-1:0] taken_count;
  logic [AW-1:0] taken_addr;
  logic [AW-1:0] taken_base;
  logic [   5:0] taken_first;
  logic [   5:0] taken_second;

  // requests still to be cut into bursts, the head one first
  int            req_client   [$];
  logic [RW-1:0] req_ring     [$];
  logic [NW-1:0] req_count    [$];
  logic [AW-1:0] req_addr     [$];
  int            req_part     [$];
  int            req_second   [$];
  logic [AW-1:0] req_base     [$];

  // bursts accepted by memory, and finished requests waiting for their commit
  int            burst_client [$];
  logic          burst_end    [$];
  logic [RW-1:0] done_ring    [$];
  logic [NW-1:0] done_count   [$];
  logic [   1:0] done_resp    [$];

  // per request, by a running number: ring, count and its first error
  int            req_id       [$];
  int            burst_id     [$];
  int            next_id;
  logic [RW-1:0] fly_ring     [int];
  logic [NW-1:0] fly_count    [int];
  logic [   1:0] fly_resp     [int];
  int            head_id;

  // the beat each client must see in the next cycle
  logic          beat_valid;
  int            beat_client;
  logic          beat_last;
  logic [DW-1:0] beat_data;
  int            head;

  logic          burst_ok;
  logic          commit_ok;

  always_comb begin
    burst_ok = 1'b0;
    if (req_addr.size() > 0) begin
      burst_ok = ar_beat_addr == req_addr[0] && int'(ar_len) + 1 <= req_part[0];
    end
    commit_ok = 1'b0;
    if (done_ring.size() > 0) begin
      commit_ok = op_ring == done_ring[0] && op_count == done_count[0] && op_resp == done_resp[0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_open = 1'b0;
      taken       = 1'b0;
      beat_valid  = 1'b0;
      req_client.delete();
      req_id.delete();
      burst_id.delete();
      fly_ring.delete();
      fly_count.delete();
      fly_resp.delete();
      next_id = 0;
      req_ring.delete();
      req_count.delete();
      req_addr.delete();
      req_part.delete();
      req_second.delete();
      req_base.delete();
      burst_client.delete();
      burst_end.delete();
      done_ring.delete();
      done_count.delete();
      done_resp.delete();
    end else begin
      // a taken request joins the queue in its ready cycle
      if (taken) begin
        for (int c = 0; c < NC; c++) begin
          if (rd_req_ready[c]) begin
            req_client.push_back(c);
            req_id.push_back(next_id);
            req_ring.push_back(rd_req_ring[c*RW+:RW]);
            req_count.push_back(taken_count);
            req_addr.push_back(taken_addr);
            req_part.push_back(int'(taken_first));
            req_second.push_back(int'(taken_second));
            req_base.push_back(taken_base);
            fly_ring[next_id]  = rd_req_ring[c*RW+:RW];
            fly_count[next_id] = taken_count;
            fly_resp[next_id]  = `CPG_AXI_RESP_OKAY;
            next_id++;
          end
        end
      end
      taken = 1'b0;
      if (res_valid && lookup_open && res_status == `CPG_TRES_TAKEN) begin
        taken        = 1'b1;
        taken_count  = res_count;
        taken_addr   = res_addr;
        taken_base   = res_base;
        taken_first  = res_first_beats;
        taken_second = res_second_beats;
      end
      if (res_valid) lookup_open = 1'b0;
      if (op_valid && op_ready && !op_commit) lookup_open = 1'b1;

      // a burst takes the next beats of the head request
      if (ar_valid && ar_ready && burst_ok) begin
        burst_client.push_back(req_client[0]);
        burst_id.push_back(req_id[0]);
        req_part[0] = req_part[0] - int'(ar_len) - 1;
        req_addr[0] = req_addr[0] + AW'(ar_len) + 1'b1;
        if (req_part[0] == 0) begin
          req_part[0]   = req_second[0];
          req_second[0] = 0;
          req_addr[0]   = req_base[0];
        end
        burst_end.push_back(req_part[0] == 0);
        if (req_part[0] == 0) begin
          void'(req_client.pop_front());
          void'(req_id.pop_front());
          void'(req_ring.pop_front());
          void'(req_count.pop_front());
          void'(req_addr.pop_front());
          void'(req_part.pop_front());
          void'(req_second.pop_front());
          void'(req_base.pop_front());
        end
      end

      // beats in burst order, one cycle to the client
      beat_valid = 1'b0;
      if (r_valid && burst_client.size() > 0) begin
        head        = burst_client[0];
        head_id     = burst_id[0];
        beat_valid  = 1'b1;
        beat_client = head;
        beat_last   = r_last && burst_end[0];
        beat_data   = r_data;
        if (r_resp[1] && !fly_resp[head_id][1]) fly_resp[head_id] = r_resp;
        if (r_last) begin
          if (burst_end[0]) begin
            done_ring.push_back(fly_ring[head_id]);
            done_count.push_back(fly_count[head_id]);
            done_resp.push_back(fly_resp[head_id]);
            fly_ring.delete(head_id);
            fly_count.delete(head_id);
            fly_resp.delete(head_id);
          end
          void'(burst_client.pop_front());
          void'(burst_id.pop_front());
          void'(burst_end.pop_front());
        end
      end

      if (op_valid && op_ready && op_commit && done_ring.size() > 0) begin
        void'(done_ring.pop_front());
        void'(done_count.pop_front());
        void'(done_resp.pop_front());
      end
    end
  end

  rd_burst_continues :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid && ar_ready |-> burst_ok)
  else
    $error("read burst at %h, %0d beats, not the next part of a request", ar_beat_addr, ar_len + 1);

  rd_beat_routed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_data_valid == (beat_valid ? NC'(1) << beat_client : NC'(0)))
  else $error("read beat to clients %b, expected %0d", rd_data_valid, beat_client);

  rd_beat_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> rd_data_beat == beat_data &&
      rd_data_last == (beat_last ? NC'(1) << beat_client : NC'(0)))
  else $error("read beat to client %0d with wrong data or last flag", beat_client);

  rd_commit_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid && op_ready && op_commit |-> commit_ok)
  else
    $error("read commit of ring %h out of order, early, or with a wrong count or error", op_ring);

endmodule

bind cpg_bus_rd cpg_bus_rd_chk u_cpg_bus_rd_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .rd_req_ready    (rd_req_ready),
    .rd_req_ring     (rd_req_ring),
    .rd_data_valid   (rd_data_valid),
    .rd_data_beat    (rd_data_beat),
    .rd_data_last    (rd_data_last),
    .op_valid        (op_valid),
    .op_ready        (op_ready),
    .op_commit       (op_commit),
    .op_ring         (op_ring),
    .op_count        (op_count),
    .op_resp         (op_resp),
    .res_valid       (res_valid),
    .res_status      (res_status),
    .res_count       (res_count),
    .res_addr        (res_addr),
    .res_base        (res_base),
    .res_first_beats (res_first_beats),
    .res_second_beats(res_second_beats),
    .ar_valid        (ar_valid),
    .ar_ready        (ar_ready),
    .ar_beat_addr    (ar_beat_addr),
    .ar_len          (ar_len),
    .r_valid         (r_valid),
    .r_data          (r_data),
    .r_resp          (r_resp),
    .r_last          (r_last)
);

// Ring table: every write of an entry after the sweep comes from an operation
// on that ring. A commit moves the hardware pointer by its count, wrapping at
// the size, or on an error stops the ring and keeps both pointers. A read
// commit after a ring move keeps HEAD where the move put it. A lookup
// reserves only an enabled ring that is neither busy nor stopped, and only
// through that write, so a stopped ring takes nothing more. A ring move sets
// HEAD to TAIL of an input ring and changes nothing else.
module cpg_bus_ring_chk #(
    parameter L5_EN = 0
) (
    input                       clk,
    input                       rst_n,
    input                       sweep,
    input                       write_stage,
    input                       ram_en,
    input                       ram_we,
    input [                6:0] ram_addr,
    input [   `CPG_RWORD_W-1:0] ram_wdata,
    input                       reg_op_valid,
    input                       reg_op_ready,
    input                       reg_op_write,
    input [    `CPG_RING_W-1:0] reg_op_ring,
    input [    `CPG_RREG_W-1:0] reg_op_offset,
    input                       rd_op_valid,
    input                       rd_op_ready,
    input                       rd_op_commit,
    input [    `CPG_RING_W-1:0] rd_op_ring,
    input [`CPG_RD_COUNT_W-1:0] rd_op_count,
    input [                1:0] rd_op_resp,
    input                       wr_op_valid,
    input                       wr_op_ready,
    input                       wr_op_commit,
    input [    `CPG_RING_W-1:0] wr_op_ring,
    input [                1:0] wr_op_resp,
    input                       skip_op_valid,
    input                       skip_op_ready,
    input [    `CPG_RING_W-1:0] skip_op_ring,
    input                       rd_res_valid,
    input [    `CPG_TRES_W-1:0] rd_res_status,
    input                       wr_res_valid,
    input [    `CPG_TRES_W-1:0] wr_res_status,
    input                       ring_stop_valid,
    input [    `CPG_RING_W-1:0] ring_event_id
);

  localparam NT = L5_EN ? 38 : 26;
  localparam PW = `CPG_RING_PTR_W;
  localparam WW = `CPG_RWORD_W;

  function automatic int row(input logic [`CPG_RING_W-1:0] id);
    if (id[7]) row = 2 * NT + int'(id[2:0]);
    else if (id[6]) row = NT + int'(id[5:0]);
    else row = int'(id[5:0]);
  endfunction

  function automatic logic input_ring(input logic [`CPG_RING_W-1:0] id);
    input_ring = !id[7] && id[5:0] < NT;
  endfunction

  function automatic logic valid_ring(input logic [`CPG_RING_W-1:0] id);
    valid_ring = input_ring(id) || (id >= 8'd128 && id < 8'd128 + `CPG_NUM_OUT_RINGS);
  endfunction

  // table contents as written, and the operation in flight
  logic [         WW-1:0] shadow      [128];
  logic [            2:0] op_code;
  logic [`CPG_RING_W-1:0] op_ring;
  logic [            2:0] op_offset;
  logic [            4:0] op_count;
  logic [            1:0] op_resp;
  logic                   stop_due;
  logic [            2:0] res_code;
  logic                   res_wrote;

  // expected entry after a write of the operation in flight
  logic [         WW-1:0] old_word;
  logic [         WW-1:0] expect_word;
  logic                   write_ok;
  logic                   commit;
  logic                   lookup;

  always_comb begin
    logic [PW:0] sum;
    sum         = '0;
    old_word    = shadow[ram_addr];
    expect_word = old_word;
    commit      = op_code == `CPG_TOP_RD_COMMIT || op_code == `CPG_TOP_WR_COMMIT;
    lookup      = op_code == `CPG_TOP_RD_LOOKUP || op_code == `CPG_TOP_WR_LOOKUP;
    write_ok    = int'(ram_addr) == row(op_ring) && op_code != `CPG_TOP_REG_READ;
    if (commit) begin
      expect_word[`CPG_RWORD_BUSY]  = 1'b0;
      expect_word[`CPG_RWORD_MOVED] = 1'b0;
      if (op_resp[1]) begin
        expect_word[`CPG_RWORD_ENABLE]  = 1'b0;
        expect_word[`CPG_RWORD_STOPPED] = 1'b1;
        expect_word[`CPG_RWORD_RESP]    = op_resp;
      end else if (op_code == `CPG_TOP_WR_COMMIT) begin
        sum = {1'b0, old_word[`CPG_RWORD_TAIL]} + 1'b1;
        expect_word[`CPG_RWORD_TAIL] = (sum == {1'b0, old_word[`CPG_RWORD_SIZE]}) ? '0 : sum[PW-1:0];
      end else if (!old_word[`CPG_RWORD_MOVED]) begin
        sum = {1'b0, old_word[`CPG_RWORD_HEAD]} + (PW + 1)'(op_count);
        expect_word[`CPG_RWORD_HEAD] = (sum >= {1'b0, old_word[`CPG_RWORD_SIZE]}) ?
            sum[PW-1:0] - old_word[`CPG_RWORD_SIZE] : sum[PW-1:0];
      end
      write_ok = write_ok && ram_wdata == expect_word;
    end else if (lookup) begin
      expect_word[`CPG_RWORD_BUSY] = 1'b1;
      if (op_code == `CPG_TOP_RD_LOOKUP) expect_word[`CPG_RWORD_MOVED] = 1'b0;
      write_ok = write_ok && ram_wdata == expect_word && old_word[`CPG_RWORD_ENABLE] &&
          !old_word[`CPG_RWORD_STOPPED] && !old_word[`CPG_RWORD_BUSY];
    end else if (op_code == `CPG_TOP_SKIP) begin
      expect_word[`CPG_RWORD_HEAD] = old_word[`CPG_RWORD_TAIL];
      expect_word[`CPG_RWORD_MOVED] = old_word[`CPG_RWORD_BUSY];
      write_ok = write_ok && input_ring(op_ring) && ram_wdata == expect_word;
    end else begin
      // register writes keep BUSY and move the hardware pointer only while
      // the ring is disabled and idle
      write_ok = write_ok && ram_wdata[`CPG_RWORD_BUSY] == old_word[`CPG_RWORD_BUSY] &&
          ram_wdata[`CPG_RWORD_MOVED] == old_word[`CPG_RWORD_MOVED];
      if (input_ring(
              op_ring
          ) ? ram_wdata[`CPG_RWORD_HEAD] != old_word[`CPG_RWORD_HEAD] :
              ram_wdata[`CPG_RWORD_TAIL] != old_word[`CPG_RWORD_TAIL]) begin
        write_ok = write_ok && !old_word[`CPG_RWORD_ENABLE] && !old_word[`CPG_RWORD_BUSY];
      end
    end
    if (ram_wdata[`CPG_RWORD_SIZE] == 0) begin
      write_ok = write_ok && ram_wdata[`CPG_RWORD_HEAD] == 0 && ram_wdata[`CPG_RWORD_TAIL] == 0;
    end else begin
      write_ok = write_ok && ram_wdata[`CPG_RWORD_HEAD] < ram_wdata[`CPG_RWORD_SIZE] &&
          ram_wdata[`CPG_RWORD_TAIL] < ram_wdata[`CPG_RWORD_SIZE];
    end
  end

  wire table_write = ram_en && ram_we && !sweep;

  always @(posedge clk) begin
    if (ram_en && ram_we) shadow[ram_addr] <= ram_wdata;
    if (!rst_n) begin
      stop_due <= 1'b0;
    end else begin
      stop_due <= table_write && commit && op_resp[1];
      if (write_stage) begin
        res_code  <= op_code;
        res_wrote <= table_write;
      end
      if (reg_op_valid && reg_op_ready) begin
        op_code   <= reg_op_write ? `CPG_TOP_REG_WRITE : `CPG_TOP_REG_READ;
        op_ring   <= reg_op_ring;
        op_offset <= reg_op_offset;
      end
      if (rd_op_valid && rd_op_ready) begin
        op_code  <= rd_op_commit ? `CPG_TOP_RD_COMMIT : `CPG_TOP_RD_LOOKUP;
        op_ring  <= rd_op_ring;
        op_count <= rd_op_count;
        op_resp  <= rd_op_resp;
      end
      if (wr_op_valid && wr_op_ready) begin
        op_code <= wr_op_commit ? `CPG_TOP_WR_COMMIT : `CPG_TOP_WR_LOOKUP;
        op_ring <= wr_op_ring;
        op_resp <= wr_op_resp;
      end
      if (skip_op_valid && skip_op_ready) begin
        op_code <= `CPG_TOP_SKIP;
        op_ring <= skip_op_ring;
      end
    end
  end

  ring_write_expected :
  assert property (@(posedge clk) disable iff (!rst_n) table_write |-> write_ok)
  else
    $error(
        "ring %h entry written with %h by operation %0d, old %h",
        op_ring,
        ram_wdata,
        op_code,
        old_word
    );

  ring_taken_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_res_valid && rd_res_status == `CPG_TRES_TAKEN && res_code == `CPG_TOP_RD_LOOKUP) ||
      (wr_res_valid && wr_res_status == `CPG_TRES_TAKEN && res_code == `CPG_TOP_WR_LOOKUP)
      |-> res_wrote)
  else $error("ring %h taken without reserving its entry", op_ring);

  wire rd_commit_bad = rd_op_valid && rd_op_commit && !valid_ring(rd_op_ring);
  wire wr_commit_bad = wr_op_valid && wr_op_commit && !valid_ring(wr_op_ring);

  ring_commit_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_commit_bad && !wr_commit_bad)
  else $error("commit of an invalid ring: reader %h, writer %h", rd_op_ring, wr_op_ring);

  ring_stop_reported :
  assert property (@(posedge clk) disable iff (!rst_n) ring_stop_valid == stop_due)
  else $error("ring stop event %0d for an error commit %0d", ring_stop_valid, stop_due);

endmodule

bind cpg_bus_ring cpg_bus_ring_chk #(
    .L5_EN(L5_EN)
) u_cpg_bus_ring_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .sweep          (sweep_reg),
    .write_stage    (stage_reg[4]),
    .ram_en         (ram_en),
    .ram_we         (ram_we),
    .ram_addr       (7'(ram_addr)),
    .ram_wdata      (ram_wdata),
    .reg_op_valid   (reg_op_valid),
    .reg_op_ready   (reg_op_ready),
    .reg_op_write   (reg_op_write),
    .reg_op_ring    (reg_op_ring),
    .reg_op_offset  (reg_op_offset),
    .rd_op_valid    (rd_op_valid),
    .rd_op_ready    (rd_op_ready),
    .rd_op_commit   (rd_op_commit),
    .rd_op_ring     (rd_op_ring),
    .rd_op_count    (rd_op_count),
    .rd_op_resp     (rd_op_resp),
    .wr_op_valid    (wr_op_valid),
    .wr_op_ready    (wr_op_ready),
    .wr_op_commit   (wr_op_commit),
    .wr_op_ring     (wr_op_ring),
    .wr_op_resp     (wr_op_resp),
    .skip_op_valid  (skip_op_valid),
    .skip_op_ready  (skip_op_ready),
    .skip_op_ring   (skip_op_ring),
    .rd_res_valid   (rd_res_valid),
    .rd_res_status  (rd_res_status),
    .wr_res_valid   (wr_res_valid),
    .wr_res_status  (wr_res_status),
    .ring_stop_valid(ring_stop_valid),
    .ring_event_id  (ring_event_id)
);
