// Cooperstown-GNSS core shared by both builds.
//
// The core wires the units together. Samples arrive from cpg_fe as one tracking
// stream per band, feed the correlator rings, the search front ends and the time
// base, and leave as dumps, snapshots and records. Every unit reaches the
// register file through its own request and response port on cpg_bus, and every
// table that another unit reads is served through a lookup port owned by its
// single writer.
`include "cpg_defs.vh"
`include "cpg_fe_mit_defs.vh"

module cpg_core #(
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,
    input fe_clk,
    input fe_rst_n,

    // band ports
    input                        l1_valid,
    input [`CPG_FE_SAMPLE_W-1:0] l1_i,
    input [`CPG_FE_SAMPLE_W-1:0] l1_q,
    input                        l5_valid,
    input [`CPG_FE_SAMPLE_W-1:0] l5_i,
    input [`CPG_FE_SAMPLE_W-1:0] l5_q,

    // timing pins
    output pps,
    input  event_in,
    output irq,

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
    output                       m_axi_rready
);

  localparam NRC = `CPG_NUM_REG_CLIENTS;
  localparam NRD = `CPG_NUM_RD_CLIENTS;
  localparam NWR = `CPG_NUM_WR_CLIENTS;
  localparam NL = `CPG_MAX_LANES;
  localparam NSEG = `CPG_NUM_SEG_CLIENTS;
  localparam NTC = `CPG_NUM_TCFG_CLIENTS;
  localparam NCC = `CPG_NUM_CODE_CLIENTS;
  localparam NCH = `CPG_MAX_CH;
  localparam NT = `CPG_MAX_TARGETS;

  // reset release
  wire core_rst_n;
  wire port_rst_n;
  wire fe_core_rst_n;

  cpg_reset_sync #(
      .OUTPUTS(2)
  ) u_core_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out({port_rst_n, core_rst_n})
  );

  cpg_reset_sync u_fe_reset_sync (
      .clk      (fe_clk),
      .rst_n_in (fe_rst_n),
      .rst_n_out(fe_core_rst_n)
  );

  // register ports
  wire [                NRC-1:0] reg_req_valid;
  wire                           reg_req_write;
  wire [    `CPG_REG_ADDR_W-1:0] reg_req_addr;
  wire [    `CPG_REG_DATA_W-1:0] reg_req_wdata;
  wire [                NRC-1:0] reg_rsp_valid;
  wire [NRC*`CPG_REG_DATA_W-1:0] reg_rsp_rdata;
  wire [                NRC-1:0] reg_rsp_error;

  // interrupt events, one vector per unit
  wire [     `CPG_IRQ_REG_W-1:0] irq_event_fe;
  wire [         `CPG_IRQ_W-1:0] irq_event_time;
  wire [         `CPG_IRQ_W-1:0] irq_event_pred;
  wire [         `CPG_IRQ_W-1:0] irq_event_gen;
  wire [         `CPG_IRQ_W-1:0] irq_event_corr;
  wire [         `CPG_IRQ_W-1:0] irq_event_loop;
  wire [         `CPG_IRQ_W-1:0] irq_event_chan;
  wire [         `CPG_IRQ_W-1:0] irq_event_meas;
  wire [         `CPG_IRQ_W-1:0] irq_event_acq;
  wire [         `CPG_IRQ_W-1:0] irq_event_units;
  wire [     `CPG_IRQ_REG_W-1:0] irq_events;

  assign irq_event_units = irq_event_time | irq_event_pred | irq_event_gen | irq_event_corr |
      irq_event_loop | irq_event_chan | irq_event_meas | irq_event_acq;
  assign irq_events = irq_event_fe | {{(`CPG_IRQ_REG_W - `CPG_IRQ_W) {1'b0}}, irq_event_units};

  // DMA read clients
  wire [                NRD-1:0] rd_req_valid;
  wire [                NRD-1:0] rd_req_ready;
  wire [    NRD*`CPG_RING_W-1:0] rd_req_ring;
  wire [NRD*`CPG_RD_COUNT_W-1:0] rd_req_count;
  wire [                NRD-1:0] rd_data_valid;
  wire [NRD*`CPG_AXI_DATA_W-1:0] rd_data;
  wire [                NRD-1:0] rd_data_last;
  wire [                NRD-1:0] rd_done_valid;
  wire [NRD*`CPG_RD_COUNT_W-1:0] rd_done_count;
  wire [                NRD-1:0] rd_done_error;

  // DMA write clients
  wire [                NWR-1:0] wr_req_valid;
  wire [                NWR-1:0] wr_req_ready;
  wire [                NWR-1:0] wr_req_accept;
  wire [    NWR*`CPG_RING_W-1:0] wr_req_ring;
  wire [NWR*`CPG_WR_BEATS_W-1:0] wr_req_beats;
  wire [                NWR-1:0] wr_data_valid;
  wire [                NWR-1:0] wr_data_ready;
  wire [NWR*`CPG_AXI_DATA_W-1:0] wr_data;
  wire [                NWR-1:0] wr_done_valid;
  wire [                NWR-1:0] wr_done_error;

  // ring move and TAIL wake
  wire                           skip_req_valid;
  wire                           skip_req_ready;
  wire [        `CPG_RING_W-1:0] skip_req_ring;
  wire                           tail_wake_valid;
  wire [      `CPG_TARGET_W-1:0] tail_wake_target;

  // tracking streams
  wire                           l1_stream_valid;
  wire [       `CPG_INDEX_W-1:0] l1_stream_index;
  wire [   `CPG_L1_SAMPLE_W-1:0] l1_stream_i;
  wire [   `CPG_L1_SAMPLE_W-1:0] l1_stream_q;
  wire                           l1_stream_ok;
  wire                           l5_stream_valid;
  wire [       `CPG_INDEX_W-1:0] l5_stream_index;
  wire [   `CPG_L5_SAMPLE_W-1:0] l5_stream_i;
  wire [   `CPG_L5_SAMPLE_W-1:0] l5_stream_q;
  wire                           l5_stream_ok;

  // receiver count and time break
  wire                           count_valid;
  wire [       `CPG_COUNT_W-1:0] count;
  wire                           fe_restart;
  wire                           time_break;

  // PPS and events across the crossing
  wire                           pps_req_valid;
  wire                           pps_req_ready;
  wire [       `CPG_COUNT_W-1:0] pps_req_count;
  wire [                   31:0] pps_req_width;
  wire                           pps_done_valid;
  wire                           pps_done_late;
  wire                           event_valid;
  wire [       `CPG_COUNT_W-1:0] event_count;

  // epochs
  wire [       `CPG_INDEX_W-1:0] l1_epoch_index;
  wire [       `CPG_INDEX_W-1:0] l5_epoch_index;
  wire [   `CPG_EPOCH_NUM_W-1:0] l1_epoch_number;
  wire [   `CPG_EPOCH_NUM_W-1:0] l5_epoch_number;
  wire                           epoch_enable;
  wire                           epoch_valid;
  wire [       `CPG_EPOCH_W-1:0] epoch_data;

  // block summaries of the mitigation chains, and the flags they give each epoch
  wire                           l1_summary_valid;
  wire [ `CPG_MIT_SUMMARY_W-1:0] l1_summary;
  wire                           l5_summary_valid;
  wire [ `CPG_MIT_SUMMARY_W-1:0] l5_summary;
  wire                           l1_mit_valid;
  wire [   `CPG_EPOCH_NUM_W-1:0] l1_mit_number;
  wire [ `CPG_MIT_SUMMARY_W-1:0] l1_mit_flags;
  wire                           l5_mit_valid;
  wire [   `CPG_EPOCH_NUM_W-1:0] l5_mit_number;
  wire [ `CPG_MIT_SUMMARY_W-1:0] l5_mit_flags;

  // segment lookups (lanes, then search slots)
  wire [               NSEG-1:0] seg_req_valid;
  wire [               NSEG-1:0] seg_req_ready;
  wire [ NSEG*`CPG_TARGET_W-1:0] seg_req_target;
  wire [               NSEG-1:0] seg_rsp_valid;
  wire [               NSEG-1:0] seg_rsp_present;
  wire [    NSEG*`CPG_SEG_W-1:0] seg_rsp_data;
  wire [               NSEG-1:0] seg_pop_valid;
  wire [ NSEG*`CPG_TARGET_W-1:0] seg_pop_target;
  wire [                 NT-1:0] target_enable;
  wire [                NCH-1:0] chan_enable;
  wire [     `CPG_NUM_SLOTS-1:0] slot_enable;

  // Targets are the build's channels followed by the two slots, so the slots
  // sit right after channel 23 in the L1 build.
  generate
    if (L5_EN) begin : g_target_enable_l1l5
      assign target_enable = {slot_enable, chan_enable};
    end else begin : g_target_enable_l1
      wire unused_l5_enable = ^chan_enable[NCH-1:`CPG_NUM_L1_CH];

      assign target_enable = {
        {(NT - `CPG_NUM_L1_CH - `CPG_NUM_SLOTS) {1'b0}},
        slot_enable,
        chan_enable[`CPG_NUM_L1_CH-1:0]
      };
    end
  endgenerate

  // target configuration lookups (lanes, slots, handover)
  wire [                      NTC-1:0] tcfg_req_valid;
  wire [                      NTC-1:0] tcfg_req_ready;
  wire [        NTC*`CPG_TARGET_W-1:0] tcfg_req_target;
  wire [                      NTC-1:0] tcfg_rsp_valid;
  wire [          NTC*`CPG_TCFG_W-1:0] tcfg_rsp_data;

  // code memory reads (lanes, slots)
  wire [                      NCC-1:0] code_req_valid;
  wire [                      NCC-1:0] code_req_ready;
  wire [        NCC*`CPG_TARGET_W-1:0] code_req_target;
  wire [                      NCC-1:0] code_req_secondary;
  wire [NCC*`CPG_CODE_WORD_ADDR_W-1:0] code_req_word;
  wire [                      NCC-1:0] code_rsp_valid;
  wire [     NCC*`CPG_CODE_WORD_W-1:0] code_rsp_data;

  // correction table and command mailbox lookups (lanes)
  wire [                       NL-1:0] ctab_req_valid;
  wire [                       NL-1:0] ctab_req_ready;
  wire [             NL*`CPG_CH_W-1:0] ctab_req_channel;
  wire [                       NL-1:0] ctab_req_parity;
  wire [                       NL-1:0] ctab_rsp_valid;
  wire [           NL*`CPG_CORR_W-1:0] ctab_rsp_data;
  wire [                       NL-1:0] mbox_req_valid;
  wire [                       NL-1:0] mbox_req_ready;
  wire [             NL*`CPG_CH_W-1:0] mbox_req_channel;
  wire [                       NL-1:0] mbox_rsp_valid;
  wire [            NL*`CPG_CMD_W-1:0] mbox_rsp_data;

  // lane outputs
  wire [                       NL-1:0] dump_valid;
  wire [                       NL-1:0] dump_ready;
  wire [           NL*`CPG_DUMP_W-1:0] dump_data;
  wire [                       NL-1:0] snap_valid;
  wire [                       NL-1:0] snap_ready;
  wire [           NL*`CPG_SNAP_W-1:0] snap_data;
  wire [                       NL-1:0] lane_done_valid;
  wire [          NL*`CPG_BLOCK_W-1:0] lane_done_block;
  wire [                      NCH-1:0] chan_running;
  wire [           NCH*`CPG_RUN_W-1:0] chan_run;
  wire [           NCH*`CPG_SEQ_W-1:0] chan_cmd_seq;

  // loop and channel control
  wire                                 loop_cmd_valid;
  wire [                `CPG_CH_W-1:0] loop_cmd_channel;
  wire [               `CPG_RUN_W-1:0] loop_cmd_run;
  wire [                          1:0] loop_cmd_kind;
  wire [              `CPG_MODE_W-1:0] loop_cmd_mode;
  wire [               `CPG_AID_W-1:0] loop_cmd_aiding;
  wire                                 loop_aid_valid;
  wire [                `CPG_CH_W-1:0] loop_aid_channel;
  wire [               `CPG_AID_W-1:0] loop_aid_word;
  wire [             `CPG_BLOCK_W-1:0] loop_aid_block;
  wire                                 flush_valid;
  wire [            `CPG_TARGET_W-1:0] flush_target;
  wire [             `CPG_BLOCK_W-1:0] flush_block;
  wire                                 flush_done;
  wire                                 lstat_valid;
  wire [                `CPG_CH_W-1:0] lstat_channel;
  wire [             `CPG_LSTAT_W-1:0] lstat_data;

  // handover lookups into the result table
  wire                                 ho_req_valid;
  wire                                 ho_req_ready;
  wire [                         15:0] ho_req_result;
  wire [                          2:0] ho_req_peak;
  wire                                 ho_rsp_valid;
  wire                                 ho_rsp_ok;
  wire [              `CPG_SEED_W-1:0] ho_rsp_seed;

  // bus and register file
  cpg_bus #(
      .L5_EN(L5_EN)
  ) u_bus (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .port_rst_n      (port_rst_n),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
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
      .skip_req_valid  (skip_req_valid),
      .skip_req_ready  (skip_req_ready),
      .skip_req_ring   (skip_req_ring),
      .tail_wake_valid (tail_wake_valid),
      .tail_wake_target(tail_wake_target)
  );

  // band capture and crossing
  cpg_fe #(
      .L5_EN(L5_EN)
  ) u_fe (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .fe_clk          (fe_clk),
      .fe_rst_n        (fe_core_rst_n),
      .l1_valid        (l1_valid),
      .l1_i            (l1_i),
      .l1_q            (l1_q),
      .l5_valid        (l5_valid),
      .l5_i            (l5_i),
      .l5_q            (l5_q),
      .pps             (pps),
      .event_in        (event_in),
      .reg_req_valid   (reg_req_valid[`CPG_RC_FE]),
      .reg_req_write   (reg_req_write),
      .reg_req_addr    (reg_req_addr),
      .reg_req_wdata   (reg_req_wdata),
      .reg_rsp_valid   (reg_rsp_valid[`CPG_RC_FE]),
      .reg_rsp_rdata   (reg_rsp_rdata[`CPG_RC_FE*`CPG_REG_DATA_W+:`CPG_REG_DATA_W]),
      .reg_rsp_error   (reg_rsp_error[`CPG_RC_FE]),
      .irq_event       (irq_event_fe),
      .l1_stream_valid (l1_stream_valid),
      .l1_stream_index (l1_stream_index),
      .l1_stream_i     (l1_stream_i),
      .l1_stream_q     (l1_stream_q),
      .l1_stream_ok    (l1_stream_ok),
      .l5_stream_valid (l5_stream_valid),
      .l5_stream_index (l5_stream_index),
      .l5_stream_i     (l5_stream_i),
      .l5_stream_q     (l5_stream_q),
      .l5_stream_ok    (l5_stream_ok),
      .count_valid     (count_valid),
      .count           (count),
      .fe_restart      (fe_restart),
      .l1_summary_valid(l1_summary_valid),
      .l1_summary      (l1_summary),
      .l5_summary_valid(l5_summary_valid),
      .l5_summary      (l5_summary),
      .pps_req_valid   (pps_req_valid),
      .pps_req_ready   (pps_req_ready),
      .pps_req_count   (pps_req_count),
      .pps_req_width   (pps_req_width),
      .pps_done_valid  (pps_done_valid),
      .pps_done_late   (pps_done_late),
      .event_valid     (event_valid),
      .event_count     (event_count)
  );

  // time base
  cpg_time #(
      .L5_EN(L5_EN)
  ) u_time (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .reg_req_valid   (reg_req_valid[`CPG_RC_TIME]),
      .reg_req_write   (reg_req_write),
      .reg_req_addr    (reg_req_addr),
      .reg_req_wdata   (reg_req_wdata),
      .reg_rsp_valid   (reg_rsp_valid[`CPG_RC_TIME]),
      .reg_rsp_rdata   (reg_rsp_rdata[`CPG_RC_TIME*`CPG_REG_DATA_W+:`CPG_REG_DATA_W]),
      .reg_rsp_error   (reg_rsp_error[`CPG_RC_TIME]),
      .irq_event       (irq_event_time),
      .l1_stream_valid (l1_stream_valid),
      .l1_stream_index (l1_stream_index),
      .l5_stream_valid (l5_stream_valid),
      .l5_stream_index (l5_stream_index),
      .count_valid     (count_valid),
      .count           (count),
      .fe_restart      (fe_restart),
      .time_break      (time_break),
      .l1_summary_valid(l1_summary_valid),
      .l1_summary      (l1_summary),
      .l5_summary_valid(l5_summary_valid),
      .l5_summary      (l5_summary),
      .l1_epoch_index  (l1_epoch_index),
      .l1_epoch_number (l1_epoch_number),
      .l5_epoch_index  (l5_epoch_index),
      .l5_epoch_number (l5_epoch_number),
      .epoch_enable    (epoch_enable),
      .epoch_valid     (epoch_valid),
      .epoch_data      (epoch_data),
      .l1_mit_valid    (l1_mit_valid),
      .l1_mit_number   (l1_mit_number),
      .l1_mit_flags    (l1_mit_flags),
      .l5_mit_valid    (l5_mit_valid),
      .l5_mit_number   (l5_mit_number),
      .l5_mit_flags    (l5_mit_flags),
      .pps_req_valid   (pps_req_valid),
      .pps_req_ready   (pps_req_ready),
      .pps_req_count   (pps_req_count),
      .pps_req_width   (pps_req_width),
      .pps_done_valid  (pps_done_valid),
      .pps_done_late   (pps_done_late),
      .event_valid     (event_valid),
      .event_count     (event_count)
  );

  // prediction segments
  cpg_pred #(
      .L5_EN(L5_EN)
  ) u_pred (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .reg_req_valid   (reg_req_valid[`CPG_RC_PRED]),
      .reg_req_write   (reg_req_write),
      .reg_req_addr    (reg_req_addr),
      .reg_req_wdata   (reg_req_wdata),
      .reg_rsp_valid   (reg_rsp_valid[`CPG_RC_PRED]),
      .reg_rsp_rdata   (reg_rsp_rdata[`CPG_RC_PRED*`CPG_REG_DATA_W+:`CPG_REG_DATA_W]),
      .reg_rsp_error   (reg_rsp_error[`CPG_RC_PRED]),
      .irq_event       (irq_event_pred),
      .time_break      (time_break),
      .target_enable   (target_enable),
      .flush_valid     (flush_valid),
      .flush_target    (flush_target),
      .flush_block     (flush_block),
      .flush_done      (flush_done),
      .skip_req_valid  (skip_req_valid),
      .skip_req_ready  (skip_req_ready),
      .skip_req_ring   (skip_req_ring),
      .tail_wake_valid (tail_wake_valid),
      .tail_wake_target(tail_wake_target),
      .rd_req_valid    (rd_req_valid[`CPG_RD_PRED]),
      .rd_req_ready    (rd_req_ready[`CPG_RD_PRED]),
      .rd_req_ring     (rd_req_ring[`CPG_RD_PRED*`CPG_RING_W+:`CPG_RING_W]),
      .rd_req_count    (rd_req_count[`CPG_RD_PRED*`CPG_RD_COUNT_W+:`CPG_RD_COUNT_W]),
      .rd_data_valid   (rd_data_valid[`CPG_RD_PRED]),
      .rd_data         (rd_data[`CPG_RD_PRED*`CPG_AXI_DATA_W+:`CPG_AXI_DATA_W]),
      .rd_data_last    (rd_data_last[`CPG_RD_PRED]),
      .rd_done_valid   (rd_done_valid[`CPG_RD_PRED]),
      .rd_done_count   (rd_done_count[`CPG_RD_PRED*`CPG_RD_COUNT_W+:`CPG_RD_COUNT_W]),
      .rd_done_error   (rd_done_error[`CPG_RD_PRED]),
      .seg_req_valid   (seg_req_valid),
      .seg_req_ready   (seg_req_ready),
      .seg_req_target  (seg_req_target),
      .seg_rsp_valid   (seg_rsp_valid),
      .seg_rsp_present (seg_rsp_present),
      .seg_rsp_data    (seg_rsp_data),
      .seg_pop_valid   (seg_pop_valid),
      .seg_pop_target  (seg_pop_target)
  );

  // code memory and target configuration
  cpg_gen #(
      .L5_EN(L5_EN)
  ) u_gen (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .reg_req_valid     (reg_req_valid[`CPG_RC_GEN]),
      .reg_req_write     (reg_req_write),
      .reg_req_addr      (reg_req_addr),
      .reg_req_wdata     (reg_req_wdata),
      .reg_rsp_valid     (reg_rsp_valid[`CPG_RC_GEN]),
      .reg_rsp_rdata     (reg_rsp_rdata[`CPG_RC_GEN*`CPG_REG_DATA_W+:`CPG_REG_DATA_W]),
      .reg_rsp_error     (reg_rsp_error[`CPG_RC_GEN]),
      .irq_event         (irq_event_gen),
      .tcfg_req_valid    (tcfg_req_valid),
      .tcfg_req_ready    (tcfg_req_ready),
      .tcfg_req_target   (tcfg_req_target),
      .tcfg_rsp_valid    (tcfg_rsp_valid),
      .tcfg_rsp_data     (tcfg_rsp_data),
      .code_req_valid    (code_req_valid),
      .code_req_ready    (code_req_ready),
      .code_req_target   (code_req_target),
      .code_req_secondary(code_req_secondary),
      .code_req_word     (code_req_word),
      .code_rsp_valid    (code_rsp_valid),
      .code_rsp_data     (code_rsp_data)
  );

  // correlator rings and lanes
  cpg_corr #(
      .L5_EN(L5_EN)
  ) u_corr (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .reg_req_valid     (reg_req_valid[`CPG_RC_CORR]),
      .reg_req_write     (reg_req_write),
      .reg_req_addr      (reg_req_addr),
      .reg_req_wdata     (reg_req_wdata),
      .reg_rsp_valid     (reg_rsp_valid[`CPG_RC_CORR]),
      .reg_rsp_rdata     (reg_rsp_rdata[`CPG_RC_CORR*`CPG_REG_DATA_W+:`CPG_REG_DATA_W]),
      .reg_rsp_error     (reg_rsp_error[`CPG_RC_CORR]),
      .irq_event         (irq_event_corr),
      .time_break        (time_break),
      .l1_stream_valid   (l1_stream_valid),
      .l1_stream_index   (l1_stream_index),
      .l1_stream_i       (l1_stream_i),
      .l1_stream_q       (l1_stream_q),
      .l1_stream_ok      (l1_stream_ok),
      .l5_stream_valid   (l5_stream_valid),
      .l5_stream_index   (l5_stream_index),
      .l5_stream_i       (l5_stream_i),
      .l5_stream_q       (l5_stream_q),
      .l5_stream_ok      (l5_stream_ok),
      .epoch_enable      (epoch_enable),
      .l1_epoch_index    (l1_epoch_index),
      .l1_epoch_number   (l1_epoch_number),
      .l5_epoch_index    (l5_epoch_index),
      .l5_epoch_number   (l5_epoch_number),
      .seg_req_valid     (seg_req_valid[NL-1:0]),
      .seg_req_ready     (seg_req_ready[NL-1:0]),
      .seg_req_target    (seg_req_target[NL*`CPG_TARGET_W-1:0]),
      .seg_rsp_valid     (seg_rsp_valid[NL-1:0]),
      .seg_rsp_present   (seg_rsp_present[NL-1:0]),
      .seg_rsp_data      (seg_rsp_data[NL*`CPG_SEG_W-1:0]),
      .seg_pop_valid     (seg_pop_valid[NL-1:0]),
      .seg_pop_target    (seg_pop_target[NL*`CPG_TARGET_W-1:0]),
      .tcfg_req_valid    (tcfg_req_valid[NL-1:0]),
      .tcfg_req_ready    (tcfg_req_ready[NL-1:0]),
      .tcfg_req_target   (tcfg_req_target[NL*`CPG_TARGET_W-1:0]),
      .tcfg_rsp_valid    (tcfg_rsp_valid[NL-1:0]),
      .tcfg_rsp_data     (tcfg_rsp_data[NL*`CPG_TCFG_W-1:0]),
      .code_req_valid    (code_req_valid[NL-1:0]),
      .code_req_ready    (code_req_ready[NL-1:0]),
      .code_req_target   (code_req_target[NL*`CPG_TARGET_W-1:0]),
      .code_req_secondary(code_req_secondary[NL-1:0]),
      .code_req_word     (code_req_word[NL*`CPG_CODE_WORD_ADDR_W-1:0]),
      .code_rsp_valid    (code_rsp_valid[NL-1:0]),
      .code_rsp_data     (code_rsp_data[NL*`CPG_CODE_WORD_W-1:0]),
      .ctab_req_valid    (ctab_req_valid),
      .ctab_req_ready    (ctab_req_ready),
      .ctab_req_channel  (ctab_req_channel),
      .ctab_req_parity   (ctab_req_parity),
      .ctab_rsp_valid    (ctab_rsp_valid),
      .ctab_rsp_data     (ctab_rsp_data),
      .mbox_req_valid    (mbox_req_valid),
      .mbox_req_ready    (mbox_req_ready),
      .mbox_req_channel  (mbox_req_channel),
      .mbox_rsp_valid    (mbox_rsp_valid),
      .mbox_rsp_data     (mbox_rsp_data),
      .dump_valid        (dump_valid),
      .dump_ready        (dump_ready),
      .dump_data         (dump_data),
      .snap_valid        (snap_valid),
      .snap_ready        (snap_ready),
      .snap_data         (snap_data),
      .lane_done_valid   (lane_done_valid),
      .lane_done_block   (lane_done_block),
      .chan_running      (chan_running),
      .chan_run          (chan_run),
      .chan_cmd_seq      (chan_cmd_seq)
  );

  // tracking loops
  cpg_loop #(
      .L5_EN(L5_EN)
  ) u_loop (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .reg_req_valid   (reg_req_valid[`CPG_RC_LOOP]),
      .reg_req_write   (reg_req_write),
      .reg_req_addr    (reg_req_addr),
      .reg_req_wdata   (reg_req_wdata),
      .reg_rsp_valid   (reg_rsp_valid[`CPG_RC_LOOP]),
      .reg_rsp_rdata   (reg_rsp_rdata[`CPG_RC_LOOP*`CPG_REG_DATA_W+:`CPG_REG_DATA_W]),
      .reg_rsp_error   (reg_rsp_error[`CPG_RC_LOOP]),
      .irq_event       (irq_event_loop),
      .time_break      (time_break),
      .dump_valid      (dump_valid),
      .dump_ready      (dump_ready),
      .dump_data       (dump_data),
      .ctab_req_valid  (ctab_req_valid),
      .ctab_req_ready  (ctab_req_ready),
      .ctab_req_channel(ctab_req_channel),
      .ctab_req_parity (ctab_req_parity),
      .ctab_rsp_valid  (ctab_rsp_valid),
      .ctab_rsp_data   (ctab_rsp_data),
      .loop_cmd_valid  (loop_cmd_valid),
      .loop_cmd_channel(loop_cmd_channel),
      .loop_cmd_run    (loop_cmd_run),
      .loop_cmd_kind   (loop_cmd_kind),
      .loop_cmd_mode   (loop_cmd_mode),
      .loop_cmd_aiding (loop_cmd_aiding),
      .loop_aid_valid  (loop_aid_valid),
      .loop_aid_channel(loop_aid_channel),
      .loop_aid_word   (loop_aid_word),
      .loop_aid_block  (loop_aid_block),
      .lstat_valid     (lstat_valid),
      .lstat_channel   (lstat_channel),
      .lstat_data      (lstat_data),
      .wr_req_valid    (wr_req_valid[`CPG_WR_LOOP]),
      .wr_req_ready    (wr_req_ready[`CPG_WR_LOOP]),
      .wr_req_accept   (wr_req_accept[`CPG_WR_LOOP]),
      .wr_req_ring     (wr_req_ring[`CPG_WR_LOOP*`CPG_RING_W+:`CPG_RING_W]),
      .wr_req_beats    (wr_req_beats[`CPG_WR_LOOP*`CPG_WR_BEATS_W+:`CPG_WR_BEATS_W]),
      .wr_data_valid   (wr_data_valid[`CPG_WR_LOOP]),
      .wr_data_ready   (wr_data_ready[`CPG_WR_LOOP]),
      .wr_data         (wr_data[`CPG_WR_LOOP*`CPG_AXI_DATA_W+:`CPG_AXI_DATA_W]),
      .wr_done_valid   (wr_done_valid[`CPG_WR_LOOP]),
      .wr_done_error   (wr_done_error[`CPG_WR_LOOP]),
      .rd_req_valid    (rd_req_valid[`CPG_RD_LOOP]),
      .rd_req_ready    (rd_req_ready[`CPG_RD_LOOP]),
      .rd_req_ring     (rd_req_ring[`CPG_RD_LOOP*`CPG_RING_W+:`CPG_RING_W]),
      .rd_req_count    (rd_req_count[`CPG_RD_LOOP*`CPG_RD_COUNT_W+:`CPG_RD_COUNT_W]),
      .rd_data_valid   (rd_data_valid[`CPG_RD_LOOP]),
      .rd_data         (rd_data[`CPG_RD_LOOP*`CPG_AXI_DATA_W+:`CPG_AXI_DATA_W]),
      .rd_data_last    (rd_data_last[`CPG_RD_LOOP]),
      .rd_done_valid   (rd_done_valid[`CPG_RD_LOOP]),
      .rd_done_count   (rd_done_count[`CPG_RD_LOOP*`CPG_RD_COUNT_W+:`CPG_RD_COUNT_W]),
      .rd_done_error   (rd_done_error[`CPG_RD_LOOP])
  );

  // channel control and handover
  cpg_chan #(
      .L5_EN(L5_EN)
  ) u_chan (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .reg_req_valid   (reg_req_valid[`CPG_RC_CHAN]),
      .reg_req_write   (reg_req_write),
      .reg_req_addr    (reg_req_addr),
      .reg_req_wdata   (reg_req_wdata),
      .reg_rsp_valid   (reg_rsp_valid[`CPG_RC_CHAN]),
      .reg_rsp_rdata   (reg_rsp_rdata[`CPG_RC_CHAN*`CPG_REG_DATA_W+:`CPG_REG_DATA_W]),
      .reg_rsp_error   (reg_rsp_error[`CPG_RC_CHAN]),
      .irq_event       (irq_event_chan),
      .time_break      (time_break),
      .l1_stream_valid (l1_stream_valid),
      .l1_stream_index (l1_stream_index),
      .l5_stream_valid (l5_stream_valid),
      .l5_stream_index (l5_stream_index),
      .mbox_req_valid  (mbox_req_valid),
      .mbox_req_ready  (mbox_req_ready),
      .mbox_req_channel(mbox_req_channel),
      .mbox_rsp_valid  (mbox_rsp_valid),
      .mbox_rsp_data   (mbox_rsp_data),
      .chan_running    (chan_running),
      .chan_run        (chan_run),
      .chan_cmd_seq    (chan_cmd_seq),
      .chan_enable     (chan_enable),
      .loop_cmd_valid  (loop_cmd_valid),
      .loop_cmd_channel(loop_cmd_channel),
      .loop_cmd_run    (loop_cmd_run),
      .loop_cmd_kind   (loop_cmd_kind),
      .loop_cmd_mode   (loop_cmd_mode),
      .loop_cmd_aiding (loop_cmd_aiding),
      .loop_aid_valid  (loop_aid_valid),
      .loop_aid_channel(loop_aid_channel),
      .loop_aid_word   (loop_aid_word),
      .loop_aid_block  (loop_aid_block),
      .flush_valid     (flush_valid),
      .flush_target    (flush_target),
      .flush_block     (flush_block),
      .flush_done      (flush_done),
      .lstat_valid     (lstat_valid),
      .lstat_channel   (lstat_channel),
      .lstat_data      (lstat_data),
      .ho_req_valid    (ho_req_valid),
      .ho_req_ready    (ho_req_ready),
      .ho_req_result   (ho_req_result),
      .ho_req_peak     (ho_req_peak),
      .ho_rsp_valid    (ho_rsp_valid),
      .ho_rsp_ok       (ho_rsp_ok),
      .ho_rsp_seed     (ho_rsp_seed),
      .tcfg_req_valid  (tcfg_req_valid[`CPG_TCFG_CLIENT_CHAN]),
      .tcfg_req_ready  (tcfg_req_ready[`CPG_TCFG_CLIENT_CHAN]),
      .tcfg_req_target (tcfg_req_target[`CPG_TCFG_CLIENT_CHAN*`CPG_TARGET_W+:`CPG_TARGET_W]),
      .tcfg_rsp_valid  (tcfg_rsp_valid[`CPG_TCFG_CLIENT_CHAN]),
      .tcfg_rsp_data   (tcfg_rsp_data[`CPG_TCFG_CLIENT_CHAN*`CPG_TCFG_W+:`CPG_TCFG_W]),
      .seg_req_valid   (seg_req_valid[`CPG_SEG_CLIENT_CHAN]),
      .seg_req_ready   (seg_req_ready[`CPG_SEG_CLIENT_CHAN]),
      .seg_req_target  (seg_req_target[`CPG_SEG_CLIENT_CHAN*`CPG_TARGET_W+:`CPG_TARGET_W]),
      .seg_rsp_valid   (seg_rsp_valid[`CPG_SEG_CLIENT_CHAN]),
      .seg_rsp_present (seg_rsp_present[`CPG_SEG_CLIENT_CHAN]),
      .seg_rsp_data    (seg_rsp_data[`CPG_SEG_CLIENT_CHAN*`CPG_SEG_W+:`CPG_SEG_W]),
      .seg_pop_valid   (seg_pop_valid[`CPG_SEG_CLIENT_CHAN]),
      .seg_pop_target  (seg_pop_target[`CPG_SEG_CLIENT_CHAN*`CPG_TARGET_W+:`CPG_TARGET_W]),
      .rd_req_valid    (rd_req_valid[`CPG_RD_CHAN]),
      .rd_req_ready    (rd_req_ready[`CPG_RD_CHAN]),
      .rd_req_ring     (rd_req_ring[`CPG_RD_CHAN*`CPG_RING_W+:`CPG_RING_W]),
      .rd_req_count    (rd_req_count[`CPG_RD_CHAN*`CPG_RD_COUNT_W+:`CPG_RD_COUNT_W]),
      .rd_data_valid   (rd_data_valid[`CPG_RD_CHAN]),
      .rd_data         (rd_data[`CPG_RD_CHAN*`CPG_AXI_DATA_W+:`CPG_AXI_DATA_W]),
      .rd_data_last    (rd_data_last[`CPG_RD_CHAN]),
      .rd_done_valid   (rd_done_valid[`CPG_RD_CHAN]),
      .rd_done_count   (rd_done_count[`CPG_RD_CHAN*`CPG_RD_COUNT_W+:`CPG_RD_COUNT_W]),
      .rd_done_error   (rd_done_error[`CPG_RD_CHAN])
  );

  // measurement records
  cpg_meas #(
      .L5_EN(L5_EN)
  ) u_meas (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .reg_req_valid  (reg_req_valid[`CPG_RC_MEAS]),
      .reg_req_write  (reg_req_write),
      .reg_req_addr   (reg_req_addr),
      .reg_req_wdata  (reg_req_wdata),
      .reg_rsp_valid  (reg_rsp_valid[`CPG_RC_MEAS]),
      .reg_rsp_rdata  (reg_rsp_rdata[`CPG_RC_MEAS*`CPG_REG_DATA_W+:`CPG_REG_DATA_W]),
      .reg_rsp_error  (reg_rsp_error[`CPG_RC_MEAS]),
      .irq_event      (irq_event_meas),
      .time_break     (time_break),
      .epoch_valid    (epoch_valid),
      .epoch_data     (epoch_data),
      .l1_mit_valid   (l1_mit_valid),
      .l1_mit_number  (l1_mit_number),
      .l1_mit_flags   (l1_mit_flags),
      .l5_mit_valid   (l5_mit_valid),
      .l5_mit_number  (l5_mit_number),
      .l5_mit_flags   (l5_mit_flags),
      .snap_valid     (snap_valid),
      .snap_ready     (snap_ready),
      .snap_data      (snap_data),
      .lane_done_valid(lane_done_valid),
      .lane_done_block(lane_done_block),
      .chan_running   (chan_running),
      .lstat_valid    (lstat_valid),
      .lstat_channel  (lstat_channel),
      .lstat_data     (lstat_data),
      .wr_req_valid   (wr_req_valid[`CPG_WR_MEAS]),
      .wr_req_ready   (wr_req_ready[`CPG_WR_MEAS]),
      .wr_req_accept  (wr_req_accept[`CPG_WR_MEAS]),
      .wr_req_ring    (wr_req_ring[`CPG_WR_MEAS*`CPG_RING_W+:`CPG_RING_W]),
      .wr_req_beats   (wr_req_beats[`CPG_WR_MEAS*`CPG_WR_BEATS_W+:`CPG_WR_BEATS_W]),
      .wr_data_valid  (wr_data_valid[`CPG_WR_MEAS]),
      .wr_data_ready  (wr_data_ready[`CPG_WR_MEAS]),
      .wr_data        (wr_data[`CPG_WR_MEAS*`CPG_AXI_DATA_W+:`CPG_AXI_DATA_W]),
      .wr_done_valid  (wr_done_valid[`CPG_WR_MEAS]),
      .wr_done_error  (wr_done_error[`CPG_WR_MEAS])
  );

  // acquisition: front ends, matched filter and post-processing
  cpg_acq #(
      .L5_EN(L5_EN)
  ) u_acq (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .mf_reg_req_valid  (reg_req_valid[`CPG_RC_ACQMF]),
      .post_reg_req_valid(reg_req_valid[`CPG_RC_ACQPOST]),
      .reg_req_write     (reg_req_write),
      .reg_req_addr      (reg_req_addr),
      .reg_req_wdata     (reg_req_wdata),
      .mf_reg_rsp_valid  (reg_rsp_valid[`CPG_RC_ACQMF]),
      .mf_reg_rsp_rdata  (reg_rsp_rdata[`CPG_RC_ACQMF*`CPG_REG_DATA_W+:`CPG_REG_DATA_W]),
      .mf_reg_rsp_error  (reg_rsp_error[`CPG_RC_ACQMF]),
      .post_reg_rsp_valid(reg_rsp_valid[`CPG_RC_ACQPOST]),
      .post_reg_rsp_rdata(reg_rsp_rdata[`CPG_RC_ACQPOST*`CPG_REG_DATA_W+:`CPG_REG_DATA_W]),
      .post_reg_rsp_error(reg_rsp_error[`CPG_RC_ACQPOST]),
      .irq_event         (irq_event_acq),
      .time_break        (time_break),
      .l1_stream_valid   (l1_stream_valid),
      .l1_stream_index   (l1_stream_index),
      .l1_stream_i       (l1_stream_i),
      .l1_stream_q       (l1_stream_q),
      .l1_stream_ok      (l1_stream_ok),
      .l5_stream_valid   (l5_stream_valid),
      .l5_stream_index   (l5_stream_index),
      .l5_stream_i       (l5_stream_i),
      .l5_stream_q       (l5_stream_q),
      .l5_stream_ok      (l5_stream_ok),
      .slot_enable       (slot_enable),
      .seg_req_valid     (seg_req_valid[`CPG_SEG_CLIENT_CHAN-1:NL]),
      .seg_req_ready     (seg_req_ready[`CPG_SEG_CLIENT_CHAN-1:NL]),
      .seg_req_target    (seg_req_target[`CPG_SEG_CLIENT_CHAN*`CPG_TARGET_W-1:NL*`CPG_TARGET_W]),
      .seg_rsp_valid     (seg_rsp_valid[`CPG_SEG_CLIENT_CHAN-1:NL]),
      .seg_rsp_present   (seg_rsp_present[`CPG_SEG_CLIENT_CHAN-1:NL]),
      .seg_rsp_data      (seg_rsp_data[`CPG_SEG_CLIENT_CHAN*`CPG_SEG_W-1:NL*`CPG_SEG_W]),
      .seg_pop_valid     (seg_pop_valid[`CPG_SEG_CLIENT_CHAN-1:NL]),
      .seg_pop_target    (seg_pop_target[`CPG_SEG_CLIENT_CHAN*`CPG_TARGET_W-1:NL*`CPG_TARGET_W]),
      .tcfg_req_valid    (tcfg_req_valid[`CPG_TCFG_CLIENT_CHAN-1:NL]),
      .tcfg_req_ready    (tcfg_req_ready[`CPG_TCFG_CLIENT_CHAN-1:NL]),
      .tcfg_req_target   (tcfg_req_target[`CPG_TCFG_CLIENT_CHAN*`CPG_TARGET_W-1:NL*`CPG_TARGET_W]),
      .tcfg_rsp_valid    (tcfg_rsp_valid[`CPG_TCFG_CLIENT_CHAN-1:NL]),
      .tcfg_rsp_data     (tcfg_rsp_data[`CPG_TCFG_CLIENT_CHAN*`CPG_TCFG_W-1:NL*`CPG_TCFG_W]),
      .code_req_valid    (code_req_valid[NCC-1:NL]),
      .code_req_ready    (code_req_ready[NCC-1:NL]),
      .code_req_target   (code_req_target[NCC*`CPG_TARGET_W-1:NL*`CPG_TARGET_W]),
      .code_req_secondary(code_req_secondary[NCC-1:NL]),
      .code_req_word     (code_req_word[NCC*`CPG_CODE_WORD_ADDR_W-1:NL*`CPG_CODE_WORD_ADDR_W]),
      .code_rsp_valid    (code_rsp_valid[NCC-1:NL]),
      .code_rsp_data     (code_rsp_data[NCC*`CPG_CODE_WORD_W-1:NL*`CPG_CODE_WORD_W]),
      .ho_req_valid      (ho_req_valid),
      .ho_req_ready      (ho_req_ready),
      .ho_req_result     (ho_req_result),
      .ho_req_peak       (ho_req_peak),
      .ho_rsp_valid      (ho_rsp_valid),
      .ho_rsp_ok         (ho_rsp_ok),
      .ho_rsp_seed       (ho_rsp_seed),
      .rd_req_valid      (rd_req_valid[`CPG_RD_ACQMF]),
      .rd_req_ready      (rd_req_ready[`CPG_RD_ACQMF]),
      .rd_req_ring       (rd_req_ring[`CPG_RD_ACQMF*`CPG_RING_W+:`CPG_RING_W]),
      .rd_req_count      (rd_req_count[`CPG_RD_ACQMF*`CPG_RD_COUNT_W+:`CPG_RD_COUNT_W]),
      .rd_data_valid     (rd_data_valid[`CPG_RD_ACQMF]),
      .rd_data           (rd_data[`CPG_RD_ACQMF*`CPG_AXI_DATA_W+:`CPG_AXI_DATA_W]),
      .rd_data_last      (rd_data_last[`CPG_RD_ACQMF]),
      .rd_done_valid     (rd_done_valid[`CPG_RD_ACQMF]),
      .rd_done_count     (rd_done_count[`CPG_RD_ACQMF*`CPG_RD_COUNT_W+:`CPG_RD_COUNT_W]),
      .rd_done_error     (rd_done_error[`CPG_RD_ACQMF]),
      .wr_req_valid      (wr_req_valid[`CPG_WR_ACQ]),
      .wr_req_ready      (wr_req_ready[`CPG_WR_ACQ]),
      .wr_req_accept     (wr_req_accept[`CPG_WR_ACQ]),
      .wr_req_ring       (wr_req_ring[`CPG_WR_ACQ*`CPG_RING_W+:`CPG_RING_W]),
      .wr_req_beats      (wr_req_beats[`CPG_WR_ACQ*`CPG_WR_BEATS_W+:`CPG_WR_BEATS_W]),
      .wr_data_valid     (wr_data_valid[`CPG_WR_ACQ]),
      .wr_data_ready     (wr_data_ready[`CPG_WR_ACQ]),
      .wr_data           (wr_data[`CPG_WR_ACQ*`CPG_AXI_DATA_W+:`CPG_AXI_DATA_W]),
      .wr_done_valid     (wr_done_valid[`CPG_WR_ACQ]),
      .wr_done_error     (wr_done_error[`CPG_WR_ACQ])
  );

endmodule
