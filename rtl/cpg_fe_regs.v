// FE registers and loss counters
`include "cpg_defs.vh"
`include "cpg_fe_defs.vh"
`include "cpg_fe_mit_defs.vh"

module cpg_fe_regs #(
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,

    input                        reg_req_valid,
    input                        reg_req_write,
    input  [`CPG_REG_ADDR_W-1:0] reg_req_addr,
    input  [`CPG_REG_DATA_W-1:0] reg_req_wdata,
    output                       reg_rsp_valid,
    output [`CPG_REG_DATA_W-1:0] reg_rsp_rdata,
    output                       reg_rsp_error,

    output capture_enable,

    // from the fe_clk domain, synchronized here
    input        capturing_fe,
    input [31:0] dropped_gray_fe,

    input                    crossing_reset,
    input                    count_known,
    input [`CPG_COUNT_W-1:0] count,
    input                    missing_l1,
    input                    missing_l5,
    input                    gap_fill,

    // statistics control and status
    output                            stats_enable,
    output [`CPG_FE_STATS_LOG2_W-1:0] stats_log2,
    output [ `CPG_FE_STATS_BANDS-1:0] stats_source,
    output                            stats_restart,
    output [ `CPG_FE_STATS_BANDS-1:0] stats_release,
    input  [ `CPG_FE_STATS_BANDS-1:0] stats_held,
    input  [                    31:0] stats_lost_l1,
    input  [                    31:0] stats_lost_l5
);

  reg                             capture_enable_reg;
  reg  [                    31:0] missing_l1_reg;
  reg  [                    31:0] missing_l5_reg;
  reg  [                    31:0] gap_reg;
  reg  [                    31:0] dropped_reg;
  reg  [                    31:0] count_hi_reg;
  reg                             stats_enable_reg;
  reg  [`CPG_FE_STATS_LOG2_W-1:0] stats_log2_reg;
  reg  [ `CPG_FE_STATS_BANDS-1:0] stats_source_reg;

  reg                             rsp_valid_reg;
  reg  [                    31:0] rsp_rdata_reg;
  reg                             rsp_error_reg;

  wire                            capturing;
  wire [                    31:0] dropped_gray;
  wire [                    31:0] dropped_bin;
  wire [                     7:0] offset;
  reg  [                    31:0] read_data;
  reg                             mapped;
  reg                             writable;
  wire [`CPG_FE_STATS_LOG2_W-1:0] write_log2;
  wire                            write_log2_ok;
  wire                            write_stats_ctrl;
  wire                            write_stats_held;
  wire [ `CPG_FE_STATS_BANDS-1:0] write_source;

  // The caller decodes the region, and the writable fields are narrow
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                     7:0] unused_region = reg_req_addr[15:8];
  wire [                    13:0] unused_wdata_high = reg_req_wdata[31:18];
  wire [                     2:0] unused_wdata_middle = reg_req_wdata[15:13];
  wire [                     5:0] unused_wdata_low = reg_req_wdata[7:2];
  /* verilator lint_on UNUSEDSIGNAL */

  // crossings
  cpg_sync u_capturing_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (capturing_fe),
      .q    (capturing)
  );

  // The drop counter is Gray coded and moves one bit per fe_clk edge, so a
  // plain multi-bit synchronizer sees either the old or the new value.
  cpg_sync #(
      .WIDTH(32)
  ) u_dropped_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (dropped_gray_fe),
      .q    (dropped_gray)
  );

  genvar b;
  generate
    for (b = 0; b < 32; b = b + 1) begin : g_gray
      assign dropped_bin[b] = ^dropped_gray[31:b];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      dropped_reg <= 32'd0;
    end else begin
      dropped_reg <= dropped_bin;
    end
  end

  // loss counters
  always @(posedge clk) begin
    if (!rst_n) begin
      missing_l1_reg <= 32'd0;
      missing_l5_reg <= 32'd0;
      gap_reg        <= 32'd0;
    end else begin
      if (missing_l1) begin
        missing_l1_reg <= missing_l1_reg + 1'b1;
      end
      if (missing_l5) begin
        missing_l5_reg <= missing_l5_reg + 1'b1;
      end
      if (gap_fill) begin
        gap_reg <= gap_reg + 1'b1;
      end
    end
  end

  // decode
  assign offset = reg_req_addr[`CPG_FE_OFFSET_W-1:0];
  assign write_log2 = reg_req_wdata[`CPG_FE_STATS_LOG2];
  assign write_log2_ok = (write_log2 >= `CPG_FE_STATS_LOG2_MIN) &
      (write_log2 <= `CPG_FE_STATS_LOG2_MAX);

  // The L5 source bit of the L1 build reads 0 and ignores writes
  assign write_source[0] = reg_req_wdata[`CPG_FE_STATS_SOURCE_L1];
  assign write_source[1] = (L5_EN != 0) & reg_req_wdata[`CPG_FE_STATS_SOURCE_L5];

  always @(*) begin
    read_data = 32'd0;
    mapped    = 1'b1;
    writable  = 1'b0;
    case (offset)
      `CPG_FE_R_CTRL: begin
        read_data[`CPG_FE_CTRL_CAPTURE] = capture_enable_reg;
        writable = 1'b1;
      end
      `CPG_FE_R_STATUS: begin
        read_data[`CPG_FE_STATUS_CAPTURING] = capturing;
        read_data[`CPG_FE_STATUS_CROSSING_RESET] = crossing_reset;
        read_data[`CPG_FE_STATUS_COUNT_KNOWN] = count_known;
      end
      `CPG_FE_R_MISSING_L1: read_data = missing_l1_reg;
      `CPG_FE_R_MISSING_L5: read_data = (L5_EN != 0) ? missing_l5_reg : 32'd0;
      `CPG_FE_R_GAP: read_data = gap_reg;
      `CPG_FE_R_DROPPED: read_data = dropped_reg;
      `CPG_FE_R_COUNT_LO: read_data = count[31:0];
      `CPG_FE_R_COUNT_HI: read_data = count_hi_reg;
      `CPG_FE_R_STATS_CTRL: begin
        read_data[`CPG_FE_STATS_EN] = stats_enable_reg;
        read_data[`CPG_FE_STATS_LOG2] = stats_log2_reg;
        read_data[`CPG_FE_STATS_SOURCE_L1] = stats_source_reg[0];
        read_data[`CPG_FE_STATS_SOURCE_L5] = stats_source_reg[1];
        writable = write_log2_ok;
      end
      `CPG_FE_R_STATS_HELD: begin
        read_data[`CPG_FE_STATS_BANDS-1:0] = stats_held;
        writable = 1'b1;
      end
      `CPG_FE_R_STATS_LOST_L1: read_data = stats_lost_l1;
      `CPG_FE_R_STATS_LOST_L5: read_data = (L5_EN != 0) ? stats_lost_l5 : 32'd0;
      default: mapped = 1'b0;
    endcase
  end

  // A rejected control write changes nothing, and the accepted one restarts
  // the statistics on the same edge.
  assign write_stats_ctrl = reg_req_valid & reg_req_write & (offset == `CPG_FE_R_STATS_CTRL) &
      write_log2_ok;
  assign write_stats_held = reg_req_valid & reg_req_write & (offset == `CPG_FE_R_STATS_HELD);

  // access
  always @(posedge clk) begin
    if (!rst_n) begin
      capture_enable_reg <= 1'b0;
      stats_enable_reg   <= 1'b0;
      stats_log2_reg     <= `CPG_FE_STATS_LOG2_RESET;
      stats_source_reg   <= {`CPG_FE_STATS_BANDS{1'b0}};
      count_hi_reg       <= 32'd0;
      rsp_valid_reg      <= 1'b0;
      rsp_rdata_reg      <= 32'd0;
      rsp_error_reg      <= 1'b0;
    end else begin
      rsp_valid_reg <= reg_req_valid;
      if (reg_req_valid) begin
        rsp_error_reg <= !mapped | (reg_req_write & !writable);
        rsp_rdata_reg <= (reg_req_write | !mapped) ? 32'd0 : read_data;
        if (reg_req_write & (offset == `CPG_FE_R_CTRL)) begin
          capture_enable_reg <= reg_req_wdata[`CPG_FE_CTRL_CAPTURE];
        end
        if (write_stats_ctrl) begin
          stats_enable_reg <= reg_req_wdata[`CPG_FE_STATS_EN];
          stats_log2_reg   <= write_log2;
          stats_source_reg <= write_source;
        end
        if (!reg_req_write & (offset == `CPG_FE_R_COUNT_LO)) begin
          count_hi_reg <= count[63:32];
        end
      end
    end
  end

  assign reg_rsp_valid = rsp_valid_reg;
  assign reg_rsp_rdata = rsp_rdata_reg;
  assign reg_rsp_error = rsp_error_reg;
  assign capture_enable = capture_enable_reg;
  assign stats_enable = stats_enable_reg;
  assign stats_log2 = stats_log2_reg;
  assign stats_source = stats_source_reg;
  assign stats_restart = write_stats_ctrl;
  assign stats_release = {`CPG_FE_STATS_BANDS{write_stats_held}} & reg_req_wdata[`CPG_FE_STATS_BANDS-1:0];

endmodule
