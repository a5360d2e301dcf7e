// Search front ends and matched filter: the slot registers, two slots, the
// shared 32-lane filter and the assistance reads of both slots on one DMA
// client. Partial sums and the start, end and parameters of each search go to
// cpg_acqpost, which frees partial-sum buffers and finally the slot.
`include "cpg_defs.vh"
`include "cpg_acq_defs.vh"

module cpg_acqmf #(
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,

    // register port
    input                        reg_req_valid,
    input                        reg_req_write,
    input  [`CPG_REG_ADDR_W-1:0] reg_req_addr,
    input  [`CPG_REG_DATA_W-1:0] reg_req_wdata,
    output                       reg_rsp_valid,
    output [`CPG_REG_DATA_W-1:0] reg_rsp_rdata,
    output                       reg_rsp_error,
    output [     `CPG_IRQ_W-1:0] irq_event,
    input                        time_break,

    // band streams
    input                        l1_stream_valid,
    input [    `CPG_INDEX_W-1:0] l1_stream_index,
    input [`CPG_L1_SAMPLE_W-1:0] l1_stream_i,
    input [`CPG_L1_SAMPLE_W-1:0] l1_stream_q,
    input                        l1_stream_ok,
    input                        l5_stream_valid,
    input [    `CPG_INDEX_W-1:0] l5_stream_index,
    input [`CPG_L5_SAMPLE_W-1:0] l5_stream_i,
    input [`CPG_L5_SAMPLE_W-1:0] l5_stream_q,
    input                        l5_stream_ok,

    output [`CPG_NUM_SLOTS-1:0] slot_enable,

    // lookups, one client per slot
    output [              `CPG_NUM_SLOTS-1:0] seg_req_valid,
    input  [              `CPG_NUM_SLOTS-1:0] seg_req_ready,
    output [`CPG_NUM_SLOTS*`CPG_TARGET_W-1:0] seg_req_target,
    input  [              `CPG_NUM_SLOTS-1:0] seg_rsp_valid,
    input  [              `CPG_NUM_SLOTS-1:0] seg_rsp_present,
    input  [   `CPG_NUM_SLOTS*`CPG_SEG_W-1:0] seg_rsp_data,
    output [              `CPG_NUM_SLOTS-1:0] seg_pop_valid,
    output [`CPG_NUM_SLOTS*`CPG_TARGET_W-1:0] seg_pop_target,

    output [              `CPG_NUM_SLOTS-1:0] tcfg_req_valid,
    input  [              `CPG_NUM_SLOTS-1:0] tcfg_req_ready,
    output [`CPG_NUM_SLOTS*`CPG_TARGET_W-1:0] tcfg_req_target,
    input  [              `CPG_NUM_SLOTS-1:0] tcfg_rsp_valid,
    input  [  `CPG_NUM_SLOTS*`CPG_TCFG_W-1:0] tcfg_rsp_data,

    output [                      `CPG_NUM_SLOTS-1:0] code_req_valid,
    input  [                      `CPG_NUM_SLOTS-1:0] code_req_ready,
    output [        `CPG_NUM_SLOTS*`CPG_TARGET_W-1:0] code_req_target,
    output [                      `CPG_NUM_SLOTS-1:0] code_req_secondary,
    output [`CPG_NUM_SLOTS*`CPG_CODE_WORD_ADDR_W-1:0] code_req_word,
    input  [                      `CPG_NUM_SLOTS-1:0] code_rsp_valid,
    input  [     `CPG_NUM_SLOTS*`CPG_CODE_WORD_W-1:0] code_rsp_data,

    // DMA read client (assistance)
    output                       rd_req_valid,
    input                        rd_req_ready,
    output [    `CPG_RING_W-1:0] rd_req_ring,
    output [`CPG_RD_COUNT_W-1:0] rd_req_count,
    input                        rd_data_valid,
    input  [`CPG_AXI_DATA_W-1:0] rd_data,
    input                        rd_data_last,
    input                        rd_done_valid,
    input  [`CPG_RD_COUNT_W-1:0] rd_done_count,
    input                        rd_done_error,

    // to and from cpg_acqpost
    output [                       1:0] post_start,
    output [       2*`CPG_APARAM_W-1:0] post_param,
    output [                       1:0] post_end,
    output [2*`CPG_SEARCH_STATUS_W-1:0] post_end_status,
    output [                       1:0] post_seg_late,
    input  [                       1:0] post_free,
    input  [2*`CPG_SEARCH_STATUS_W-1:0] post_free_status,
    input  [                       1:0] ps_free,
    input  [                      63:0] cell_sat,
    output [                      63:0] mf_sat,
    output                              ps_valid,
    output                              ps_slot,
    output [           `CPG_AHYP_W-1:0] ps_hyp,
    output [                      31:0] ps_data
);

  localparam NUM_CH = L5_EN ? (`CPG_NUM_L1_CH + `CPG_NUM_L5_CH) : `CPG_NUM_L1_CH;
  localparam DW = `CPG_REG_DATA_W;
  localparam SW = `CPG_SEARCH_STATUS_W;
  // Sample read address copies, those of slot 0 first
  localparam SAMP_COPIES0 = L5_EN ? `CPG_AMF_L5_ADDR_COPIES : 1;
  localparam SAMP_COPIES = SAMP_COPIES0 + 1;

  // ---------------------------------------------------------------------------
  // registers
  // ---------------------------------------------------------------------------
  reg [DW-1:0] config_reg[0:1];
  reg [DW-1:0] start_block_reg[0:1];
  reg [DW-1:0] bin_reg[0:1];
  reg [DW-1:0] rate_step_reg[0:1];
  reg [DW-1:0] freq_lo_reg[0:1];
  reg [DW-1:0] freq_hi_reg[0:1];
  reg [DW-1:0] rate_lo_reg[0:1];
  reg [DW-1:0] rate_hi_reg[0:1];
  reg [DW-1:0] code_frac_reg[0:1];
  reg [DW-1:0] code_chip_reg[0:1];
  reg [DW-1:0] code_period_reg[0:1];
  reg [DW-1:0] code_sec_reg[0:1];
  reg [15:0] ps_done_reg[0:1];
  reg [1:0] cmd_start_reg;
  reg [1:0] cmd_abort_reg;
  reg rsp_valid_reg;
  reg [DW-1:0] rsp_rdata_reg;
  reg rsp_error_reg;

  wire slot_area = !reg_req_addr[7];
  wire reg_slot = reg_req_addr[6];
  wire [`CPG_AREG_W-1:0] reg_word = reg_req_addr[5:2];
  wire [`CPG_ASTATE_W-1:0] slot_state[0:1];
  wire [SW-1:0] slot_last[0:1];
  wire [1:0] slot_refused;
  wire [1:0] slot_overrun;
  wire [1:0] slot_seg_late;
  wire [1:0] slot_error;
  wire [1:0] mf_sat_first;
  wire [31:0] mf_busy_cycles;
  wire [31:0] mf_pass_count;
  wire [1:0] mf_ms_done;

  // the band bit exists only where the slot can search L5
  wire [DW-1:0] config_mask = (L5_EN != 0 && !reg_slot) ? 32'h0f0f_3f77 : 32'h0f0f_3f76;

  reg [DW-1:0] read_word;
  reg read_ok;
  reg write_ok;

  always @(*) begin
    read_word = {DW{1'b0}};
    read_ok   = 1'b1;
    write_ok  = 1'b1;
    if (slot_area) begin
      case (reg_word)
        `CPG_AREG_CTRL: read_word = {DW{1'b0}};
        `CPG_AREG_STATUS: begin
          read_word = {
            ps_done_reg[reg_slot],
            5'd0,
            slot_seg_late[reg_slot],
            slot_overrun[reg_slot],
            slot_refused[reg_slot],
            slot_last[reg_slot],
            1'b0,
            slot_state[reg_slot]
          };
          write_ok = 1'b0;
        end
        `CPG_AREG_CONFIG: read_word = config_reg[reg_slot];
        `CPG_AREG_START_BLOCK: read_word = start_block_reg[reg_slot];
        `CPG_AREG_BIN_SPACING: read_word = bin_reg[reg_slot];
        `CPG_AREG_RATE_STEP: read_word = rate_step_reg[reg_slot];
        `CPG_AREG_FREQ_LO: read_word = freq_lo_reg[reg_slot];
        `CPG_AREG_FREQ_HI: read_word = freq_hi_reg[reg_slot];
        `CPG_AREG_RATE_LO: read_word = rate_lo_reg[reg_slot];
        `CPG_AREG_RATE_HI: read_word = rate_hi_reg[reg_slot];
        `CPG_AREG_CODE_FRAC: read_word = code_frac_reg[reg_slot];
        `CPG_AREG_CODE_CHIP: read_word = code_chip_reg[reg_slot];
        `CPG_AREG_CODE_PERIOD: read_word = code_period_reg[reg_slot];
        `CPG_AREG_CODE_SEC: read_word = code_sec_reg[reg_slot];
        `CPG_AREG_SAT_MF: begin
          read_word = mf_sat[reg_slot*32+:32];
          write_ok  = 1'b0;
        end
        default: begin
          read_word = cell_sat[reg_slot*32+:32];
          write_ok  = 1'b0;
        end
      endcase
    end else if (reg_req_addr[7:0] == `CPG_AREG_MF_BUSY) begin
      read_word = mf_busy_cycles;
      write_ok  = 1'b0;
    end else if (reg_req_addr[7:0] == `CPG_AREG_MF_PASSES) begin
      read_word = mf_pass_count;
      write_ok  = 1'b0;
    end else begin
      read_ok  = 1'b0;
      write_ok = 1'b0;
    end
  end

  wire write_now = reg_req_valid && reg_req_write && write_ok;
  integer k;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
      rsp_rdata_reg <= {DW{1'b0}};
      rsp_error_reg <= 1'b0;
      cmd_start_reg <= 2'd0;
      cmd_abort_reg <= 2'd0;
      for (k = 0; k < 2; k = k + 1) begin
        config_reg[k]      <= {DW{1'b0}};
        start_block_reg[k] <= {DW{1'b0}};
        bin_reg[k]         <= {DW{1'b0}};
        rate_step_reg[k]   <= {DW{1'b0}};
        freq_lo_reg[k]     <= {DW{1'b0}};
        freq_hi_reg[k]     <= {DW{1'b0}};
        rate_lo_reg[k]     <= {DW{1'b0}};
        rate_hi_reg[k]     <= {DW{1'b0}};
        code_frac_reg[k]   <= {DW{1'b0}};
        code_chip_reg[k]   <= {DW{1'b0}};
        code_period_reg[k] <= {DW{1'b0}};
        code_sec_reg[k]    <= {DW{1'b0}};
      end
    end else begin
      rsp_valid_reg <= reg_req_valid;
      rsp_rdata_reg <= (reg_req_valid && !reg_req_write && read_ok) ? read_word : {DW{1'b0}};
      rsp_error_reg <= reg_req_valid && (reg_req_write ? !write_ok : !read_ok);
      cmd_start_reg <= 2'd0;
      cmd_abort_reg <= 2'd0;
      if (write_now && slot_area) begin
        case (reg_word)
          `CPG_AREG_CTRL: begin
            cmd_start_reg[reg_slot] <= reg_req_wdata[`CPG_ACTRL_START];
            cmd_abort_reg[reg_slot] <= reg_req_wdata[`CPG_ACTRL_ABORT];
          end
          `CPG_AREG_CONFIG: config_reg[reg_slot] <= reg_req_wdata & config_mask;
          `CPG_AREG_START_BLOCK: start_block_reg[reg_slot] <= reg_req_wdata;
          `CPG_AREG_BIN_SPACING: bin_reg[reg_slot] <= reg_req_wdata;
          `CPG_AREG_RATE_STEP: rate_step_reg[reg_slot] <= reg_req_wdata;
          `CPG_AREG_FREQ_LO: freq_lo_reg[reg_slot] <= reg_req_wdata;
          `CPG_AREG_FREQ_HI: freq_hi_reg[reg_slot] <= reg_req_wdata;
          `CPG_AREG_RATE_LO: rate_lo_reg[reg_slot] <= reg_req_wdata;
          `CPG_AREG_RATE_HI: rate_hi_reg[reg_slot] <= reg_req_wdata;
          `CPG_AREG_CODE_FRAC: code_frac_reg[reg_slot] <= reg_req_wdata;
          `CPG_AREG_CODE_CHIP: code_chip_reg[reg_slot] <= reg_req_wdata & 32'h3fff_00ff;
          `CPG_AREG_CODE_PERIOD: code_period_reg[reg_slot] <= reg_req_wdata;
          `CPG_AREG_CODE_SEC: code_sec_reg[reg_slot] <= reg_req_wdata & 32'h1f1f_07ff;
          default: ;
        endcase
      end
    end
  end

  // partial sums done per search
  always @(posedge clk) begin
    for (k = 0; k < 2; k = k + 1) begin
      if (!rst_n || post_start[k]) begin
        ps_done_reg[k] <= 16'd0;
      end else if (mf_ms_done[k]) begin
        ps_done_reg[k] <= ps_done_reg[k] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // assistance reads of both slots, one request at a time
  // ---------------------------------------------------------------------------
  wire [1:0] dma_want;
  wire [2*`CPG_RING_W-1:0] dma_ring;
  wire [2*`CPG_RD_COUNT_W-1:0] dma_count;
  reg dma_busy_reg;
  reg dma_owner_reg;
  reg dma_rr_reg;

  wire dma_pick = dma_want[dma_rr_reg] ? dma_rr_reg : ~dma_rr_reg;
  wire dma_offer = !dma_busy_reg && (|dma_want);

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_busy_reg  <= 1'b0;
      dma_owner_reg <= 1'b0;
      dma_rr_reg    <= 1'b0;
    end else begin
      if (dma_offer && rd_req_ready) begin
        dma_busy_reg  <= 1'b1;
        dma_owner_reg <= dma_pick;
        dma_rr_reg    <= ~dma_pick;
      end else if (dma_busy_reg && rd_done_valid) begin
        dma_busy_reg <= 1'b0;
      end
    end
  end

  assign rd_req_valid = dma_offer;
  assign rd_req_ring  = dma_ring[dma_pick*`CPG_RING_W+:`CPG_RING_W];
  assign rd_req_count = dma_count[dma_pick*`CPG_RD_COUNT_W+:`CPG_RD_COUNT_W];

  // ---------------------------------------------------------------------------
  // slots
  // ---------------------------------------------------------------------------
  wire [1:0] mf_flush;
  wire [1:0] mf_busy;
  wire [1:0] ms_ready;
  wire [1:0] search_l5;
  wire [7:0] search_mf_shift;
  wire [1:0] samp_rd_en;
  wire [SAMP_COPIES*15-1:0] samp_rd_addr;
  wire [31:0] samp_rd_data;
  wire [1:0] rep_rd_en;
  wire [19:0] rep_rd_addr;
  wire [127:0] rep_rd_data;

  genvar s;
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_slot
      localparam TW = `CPG_TARGET_W;
      localparam COPIES = (s == 0) ? SAMP_COPIES0 : 1;
      localparam FIRST_COPY = (s == 0) ? 0 : SAMP_COPIES0;
      wire [DW-1:0] cfg = config_reg[s];
      wire [DW-1:0] chip_word = code_chip_reg[s];
      wire [DW-1:0] sec_word = code_sec_reg[s];

      cpg_acqmf_slot #(
          .SLOT       (s),
          .L5_SLOT    ((L5_EN != 0) && (s == 0)),
          .NUM_CH     (NUM_CH),
          .SAMP_COPIES(COPIES)
      ) u_slot (
          .clk               (clk),
          .rst_n             (rst_n),
          .cmd_start         (cmd_start_reg[s]),
          .cmd_abort         (cmd_abort_reg[s]),
          .time_break        (time_break),
          .cfg_band          (cfg[`CPG_ACFG_BAND]),
          .cfg_assist        (cfg[`CPG_ACFG_ASSIST]),
          .cfg_map           (cfg[`CPG_ACFG_MAP]),
          .cfg_coh_log2      (cfg[`CPG_ACFG_COH_LOG2]),
          .cfg_noncoh        (cfg[`CPG_ACFG_NONCOH]),
          .cfg_mf_shift      (cfg[`CPG_ACFG_MF_SHIFT]),
          .cfg_fe_shift      (cfg[`CPG_ACFG_FE_SHIFT]),
          .cfg_start_block   (start_block_reg[s]),
          .cfg_bin           (bin_reg[s]),
          .cfg_rate_step     (rate_step_reg[s]),
          .cfg_freq          ({freq_hi_reg[s], freq_lo_reg[s]}),
          .cfg_rate          ({rate_hi_reg[s], rate_lo_reg[s]}),
          .cfg_code_frac     ({chip_word[7:0], code_frac_reg[s]}),
          .cfg_code_chip     (chip_word[29:16]),
          .cfg_code_period   (code_period_reg[s]),
          .cfg_code_sec      (sec_word[10:0]),
          .cfg_sym_len       (sec_word[20:16]),
          .cfg_sym_phase     (sec_word[28:24]),
          .state             (slot_state[s]),
          .last_status       (slot_last[s]),
          .refused           (slot_refused[s]),
          .overrun           (slot_overrun[s]),
          .seg_late          (slot_seg_late[s]),
          .error_pulse       (slot_error[s]),
          .slot_enable       (slot_enable[s]),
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
          .seg_req_valid     (seg_req_valid[s]),
          .seg_req_ready     (seg_req_ready[s]),
          .seg_req_target    (seg_req_target[s*TW+:TW]),
          .seg_rsp_valid     (seg_rsp_valid[s]),
          .seg_rsp_present   (seg_rsp_present[s]),
          .seg_rsp_data      (seg_rsp_data[s*`CPG_SEG_W+:`CPG_SEG_W]),
          .seg_pop_valid     (seg_pop_valid[s]),
          .seg_pop_target    (seg_pop_target[s*TW+:TW]),
          .tcfg_req_valid    (tcfg_req_valid[s]),
          .tcfg_req_ready    (tcfg_req_ready[s]),
          .tcfg_req_target   (tcfg_req_target[s*TW+:TW]),
          .tcfg_rsp_valid    (tcfg_rsp_valid[s]),
          .tcfg_rsp_data     (tcfg_rsp_data[s*`CPG_TCFG_W+:`CPG_TCFG_W]),
          .code_req_valid    (code_req_valid[s]),
          .code_req_ready    (code_req_ready[s]),
          .code_req_target   (code_req_target[s*TW+:TW]),
          .code_req_secondary(code_req_secondary[s]),
          .code_req_word     (code_req_word[s*`CPG_CODE_WORD_ADDR_W+:`CPG_CODE_WORD_ADDR_W]),
          .code_rsp_valid    (code_rsp_valid[s]),
          .code_rsp_data     (code_rsp_data[s*`CPG_CODE_WORD_W+:`CPG_CODE_WORD_W]),
          .dma_req_valid     (dma_want[s]),
          .dma_req_ready     (rd_req_ready && dma_offer && (dma_pick == s[0])),
          .dma_req_ring      (dma_ring[s*`CPG_RING_W+:`CPG_RING_W]),
          .dma_req_count     (dma_count[s*`CPG_RD_COUNT_W+:`CPG_RD_COUNT_W]),
          .dma_data_valid    (rd_data_valid && dma_busy_reg && (dma_owner_reg == s[0])),
          .dma_data          (rd_data),
          .dma_done_valid    (rd_done_valid && dma_busy_reg && (dma_owner_reg == s[0])),
          .dma_done_count    (rd_done_count),
          .dma_done_error    (rd_done_error),
          .ms_ready          (ms_ready[s]),
          .ms_done           (mf_ms_done[s]),
          .mf_flush          (mf_flush[s]),
          .mf_busy           (mf_busy[s]),
          .search_l5         (search_l5[s]),
          .search_mf_shift   (search_mf_shift[s*4+:4]),
          .samp_rd_en        (samp_rd_en[s]),
          .samp_rd_addr      (samp_rd_addr[FIRST_COPY*15+:COPIES*15]),
          .samp_rd_data      (samp_rd_data[s*16+:16]),
          .rep_rd_en         (rep_rd_en[s]),
          .rep_rd_addr       (rep_rd_addr[s*10+:10]),
          .rep_rd_data       (rep_rd_data[s*64+:64]),
          .post_start        (post_start[s]),
          .post_param        (post_param[s*`CPG_APARAM_W+:`CPG_APARAM_W]),
          .post_end          (post_end[s]),
          .post_end_status   (post_end_status[s*SW+:SW]),
          .post_seg_late     (post_seg_late[s]),
          .post_free         (post_free[s]),
          .post_free_status  (post_free_status[s*SW+:SW])
      );

      // unused configuration bits read back as written
      // verilator lint_off UNUSEDSIGNAL
      wire unused_bits = ^{cfg[31:28], cfg[23:20], cfg[15:14], cfg[7], cfg[3], chip_word[31:30],
          chip_word[15:8], sec_word[31:29], sec_word[23:21], sec_word[15:11]};
      // verilator lint_on UNUSEDSIGNAL
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // matched filter
  // ---------------------------------------------------------------------------
  cpg_acqmf_filter #(
      .SAMP_COPIES(SAMP_COPIES)
  ) u_filter (
      .clk         (clk),
      .rst_n       (rst_n),
      .search_start(post_start),
      .ms_ready    (ms_ready),
      .ms_done     (mf_ms_done),
      .flush       (mf_flush),
      .busy        (mf_busy),
      .search_l5   (search_l5),
      .mf_shift    (search_mf_shift),
      .ps_free     (ps_free),
      .samp_rd_en  (samp_rd_en),
      .samp_rd_addr(samp_rd_addr),
      .samp_rd_data(samp_rd_data),
      .rep_rd_en   (rep_rd_en),
      .rep_rd_addr (rep_rd_addr),
      .rep_rd_data (rep_rd_data),
      .ps_valid    (ps_valid),
      .ps_slot     (ps_slot),
      .ps_hyp      (ps_hyp),
      .ps_data     (ps_data),
      .sat_count   (mf_sat),
      .sat_first   (mf_sat_first),
      .busy_cycles (mf_busy_cycles),
      .pass_count  (mf_pass_count)
  );

  // interrupts
  reg [`CPG_IRQ_W-1:0] irq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_reg <= {`CPG_IRQ_W{1'b0}};
    end else begin
      irq_reg                        <= {`CPG_IRQ_W{1'b0}};
      irq_reg[`CPG_IRQ_SEARCH_ERROR] <= |slot_error;
      irq_reg[`CPG_IRQ_ACQ_SAT]      <= |mf_sat_first;
    end
  end

  assign reg_rsp_valid = rsp_valid_reg;
  assign reg_rsp_rdata = rsp_rdata_reg;
  assign reg_rsp_error = rsp_error_reg;
  assign irq_event     = irq_reg;

  // the beat count comes with rd_done_count; word alignment leaves the low bits
  // verilator lint_off UNUSEDSIGNAL
  wire unused_bits = ^{rd_data_last, reg_req_addr[15:8], reg_req_addr[1:0]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
