// Snapshot intake of the measurement records.
//
// Lanes are served round-robin, one snapshot per cycle, with no stall behind
// the grant. A taken snapshot is matched by epoch number against the open
// record buffers while the channel's latest loop status is read, and is
// written as a finished 32-byte entry into the record RAM in the next cycle.
`include "cpg_defs.vh"

module cpg_meas_snap #(
    parameter NUM_CH = 24,
    parameter ADDR_W = $clog2(NUM_CH) + 1
) (
    input clk,
    input rst_n,

    // lanes
    input  [            `CPG_MAX_LANES-1:0] snap_valid,
    output [            `CPG_MAX_LANES-1:0] snap_ready,
    input  [`CPG_MAX_LANES*`CPG_SNAP_W-1:0] snap_data,

    // loop status
    input                    lstat_valid,
    input [   `CPG_CH_W-1:0] lstat_channel,
    input [`CPG_LSTAT_W-1:0] lstat_data,
    input                    status_clear,

    // open buffers
    input [                   1:0] buffer_open,
    input [2*`CPG_EPOCH_NUM_W-1:0] buffer_epoch,

    // entry writes
    output                      entry_valid,
    output                      entry_buffer,
    output [$clog2(NUM_CH)-1:0] entry_index,
    output [        ADDR_W-1:0] entry_addr,
    output [   `CPG_SNAP_W-1:0] entry_data,
    output                      discard,
    output                      busy
);

  localparam NL = `CPG_MAX_LANES;
  localparam INDEX_W = $clog2(NUM_CH);
  localparam [31:0] LAST_CH_WORD = NUM_CH - 1;
  localparam [`CPG_CH_W-1:0] LAST_CH = LAST_CH_WORD[`CPG_CH_W-1:0];
  localparam [INDEX_W-1:0] LAST_INDEX = LAST_CH_WORD[INDEX_W-1:0];
  localparam [31:0] BUFFER1_BASE_WORD = NUM_CH;
  localparam [ADDR_W-1:0] BUFFER1_BASE = BUFFER1_BASE_WORD[ADDR_W-1:0];
  localparam STATUS_W = 24;

  // round-robin grant
  reg     [         NL-1:0] grant;
  reg                       grant_any;
  reg     [`CPG_LANE_W-1:0] grant_lane;
  reg     [`CPG_LANE_W-1:0] candidate;
  reg     [`CPG_LANE_W-1:0] next_lane_reg;
  integer                   step;

  always @* begin
    grant      = {NL{1'b0}};
    grant_any  = 1'b0;
    grant_lane = {`CPG_LANE_W{1'b0}};
    candidate  = {`CPG_LANE_W{1'b0}};
    for (step = 0; step < NL; step = step + 1) begin
      candidate = next_lane_reg + step[`CPG_LANE_W-1:0];
      if (!grant_any && snap_valid[candidate]) begin
        grant_any        = 1'b1;
        grant[candidate] = 1'b1;
        grant_lane       = candidate;
      end
    end
  end

  wire take = rst_n && grant_any;
  assign snap_ready = take ? grant : {NL{1'b0}};

  // stage 1: taken snapshot
  reg                   s1_valid_reg;
  reg [`CPG_SNAP_W-1:0] s1_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      next_lane_reg <= {`CPG_LANE_W{1'b0}};
      s1_valid_reg  <= 1'b0;
    end else begin
      s1_valid_reg <= take;
      if (take) begin
        next_lane_reg <= grant_lane + 1'b1;
        s1_data_reg   <= snap_data[grant_lane*`CPG_SNAP_W+:`CPG_SNAP_W];
      end
    end
  end

  wire [`CPG_CH_W-1:0] s1_channel = s1_data_reg[`CPG_SNAP_CHANNEL];
  wire [INDEX_W-1:0] s1_index = s1_channel[INDEX_W-1:0];
  wire [`CPG_EPOCH_NUM_W-1:0] s1_epoch = s1_data_reg[`CPG_SNAP_EPOCH];
  // verilator lint_off UNUSEDSIGNAL
  // The snapshot flags above LATE_CORR and the loop status bits above Costas
  // have no place in an entry.
  wire [9:0] s1_flags = s1_data_reg[`CPG_SNAP_FLAGS];
  wire unused_status = &{1'b0, lstat_data[`CPG_LSTAT_W-1:`CPG_LSTAT_COSTAS+1]};
  // verilator lint_on UNUSEDSIGNAL
  wire s1_channel_ok = (s1_channel <= LAST_CH);
  wire match0 = buffer_open[0] && (buffer_epoch[0+:`CPG_EPOCH_NUM_W] == s1_epoch);
  wire match1 = buffer_open[1] && (buffer_epoch[`CPG_EPOCH_NUM_W+:`CPG_EPOCH_NUM_W] == s1_epoch);
  wire s1_keep = s1_valid_reg && s1_channel_ok && (match0 || match1);

  // latest loop status per channel
  reg [NUM_CH-1:0] status_seen_reg;
  wire status_write = lstat_valid && (lstat_channel <= LAST_CH);
  wire [INDEX_W-1:0] status_index = lstat_channel[INDEX_W-1:0];
  wire [STATUS_W-1:0] status_rdata;

  cpg_ram_1r1w #(
      .WIDTH (STATUS_W),
      .DEPTH (NUM_CH),
      .ADDR_W(INDEX_W)
  ) u_status_ram (
      .clk    (clk),
      .wr_en  (status_write),
      .wr_addr(status_index),
      .wr_data({lstat_data[`CPG_LSTAT_COSTAS:`CPG_LSTAT_PHASE_LOCK], lstat_data[`CPG_LSTAT_CN0]}),
      .rd_en  (s1_keep),
      .rd_addr(s1_index),
      .rd_data(status_rdata)
  );

  // stage 2: entry
  reg                 s2_valid_reg;
  reg                 s2_buffer_reg;
  reg                 s2_status_seen_reg;
  reg [`CPG_CH_W-1:0] s2_channel_reg;
  reg [          3:0] s2_flags_reg;
  reg [       255:48] s2_fields_reg;
  reg                 discard_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg       <= 1'b0;
      s2_buffer_reg      <= 1'b0;
      s2_status_seen_reg <= 1'b0;
      s2_channel_reg     <= {`CPG_CH_W{1'b0}};
      discard_reg        <= 1'b0;
      status_seen_reg    <= {NUM_CH{1'b0}};
    end else begin
      s2_valid_reg <= s1_keep;
      discard_reg  <= s1_valid_reg && !s1_keep;
      if (s1_keep) begin
        s2_buffer_reg      <= !match0;
        s2_status_seen_reg <= (s1_index <= LAST_INDEX) ? status_seen_reg[s1_index] : 1'b0;
        s2_channel_reg     <= s1_channel;
        s2_flags_reg       <= s1_flags[`CPG_SFLAG_LATE_CORR:`CPG_SFLAG_VALID];
        s2_fields_reg      <= s1_data_reg[255:48];
      end
      if (status_clear) begin
        status_seen_reg <= {NUM_CH{1'b0}};
      end else if (status_write) begin
        status_seen_reg[status_index] <= 1'b1;
      end
    end
  end

  wire [STATUS_W-1:0] s2_status = s2_status_seen_reg ? status_rdata : {STATUS_W{1'b0}};
  wire [ INDEX_W-1:0] s2_index = s2_channel_reg[INDEX_W-1:0];
  wire [  ADDR_W-1:0] s2_channel_wide = {1'b0, s2_index};

  assign entry_valid = s2_valid_reg;
  assign entry_buffer = s2_buffer_reg;
  assign entry_index = s2_index;
  assign entry_addr = s2_buffer_reg ? BUFFER1_BASE + s2_channel_wide : s2_channel_wide;
  assign entry_data = {
    s2_status[23:16],
    {2'b00, s2_channel_reg},
    s2_status[15:0],
    s2_fields_reg[`CPG_SNAP_CODE_RATE],
    s2_fields_reg[`CPG_SNAP_FREQ],
    s2_fields_reg[`CPG_SNAP_CARRIER_FRAC],
    s2_fields_reg[`CPG_SNAP_CYCLES],
    s2_fields_reg[`CPG_SNAP_CODE_FRAC],
    12'd0,
    s2_flags_reg,
    s2_fields_reg[`CPG_SNAP_CHIP],
    s2_fields_reg[`CPG_SNAP_PERIOD]
  };
  assign discard = discard_reg;
  assign busy = s1_valid_reg || s2_valid_reg;

endmodule
