// Command mailbox of the tracking channels.
//
// One 640-bit entry per channel sits in a single-port RAM. The command engine
// writes whole entries and the lanes read them through the lookup port. A write
// takes the port ahead of any lookup, and lookups are served round-robin, one
// per cycle, answered in the next cycle. Entries never written since reset or
// the last time break read back as all zeros.
`include "cpg_defs.vh"

module cpg_chan_mbox #(
    parameter NUM_CH = 24
) (
    input clk,
    input rst_n,
    input time_break,

    // entry write
    input                      wr_valid,
    input [$clog2(NUM_CH)-1:0] wr_index,
    input [    `CPG_CMD_W-1:0] wr_data,

    // lane lookups
    input  [           `CPG_MAX_LANES-1:0] mbox_req_valid,
    output [           `CPG_MAX_LANES-1:0] mbox_req_ready,
    input  [ `CPG_MAX_LANES*`CPG_CH_W-1:0] mbox_req_channel,
    output [           `CPG_MAX_LANES-1:0] mbox_rsp_valid,
    output [`CPG_MAX_LANES*`CPG_CMD_W-1:0] mbox_rsp_data
);

  localparam NL = `CPG_MAX_LANES;
  localparam INDEX_W = $clog2(NUM_CH);
  localparam [31:0] LAST_CH_WORD = NUM_CH - 1;
  localparam [`CPG_CH_W-1:0] LAST_CH = LAST_CH_WORD[`CPG_CH_W-1:0];
  localparam [INDEX_W-1:0] LAST_INDEX = LAST_CH_WORD[INDEX_W-1:0];

  reg     [         NL-1:0] grant;
  reg     [  `CPG_CH_W-1:0] grant_channel;
  reg     [`CPG_LANE_W-1:0] grant_lane;
  reg                       grant_any;
  integer                   step;
  reg     [`CPG_LANE_W-1:0] candidate;

  reg     [`CPG_LANE_W-1:0] next_lane_reg;
  reg     [         NL-1:0] rsp_valid_reg;
  reg                       rsp_written_reg;
  reg     [     NUM_CH-1:0] written_reg;

  wire                      lookup;
  wire                      channel_ok;
  wire                      ram_en;
  wire    [    INDEX_W-1:0] ram_addr;
  wire    [    INDEX_W-1:0] grant_index = grant_channel[INDEX_W-1:0];
  wire    [ `CPG_CMD_W-1:0] ram_rdata;
  wire    [ `CPG_CMD_W-1:0] rsp_entry;

  // round-robin grant, starting at the lane after the last one served
  always @* begin
    grant         = {NL{1'b0}};
    grant_any     = 1'b0;
    grant_lane    = {`CPG_LANE_W{1'b0}};
    grant_channel = {`CPG_CH_W{1'b0}};
    candidate     = {`CPG_LANE_W{1'b0}};
    for (step = 0; step < NL; step = step + 1) begin
      candidate = next_lane_reg + step[`CPG_LANE_W-1:0];
      if (!grant_any && mbox_req_valid[candidate]) begin
        grant_any        = 1'b1;
        grant[candidate] = 1'b1;
        grant_lane       = candidate;
        grant_channel    = mbox_req_channel[candidate*`CPG_CH_W+:`CPG_CH_W];
      end
    end
  end

  assign lookup         = rst_n && !wr_valid && grant_any;
  assign mbox_req_ready = lookup ? grant : {NL{1'b0}};
  assign channel_ok     = (grant_channel <= LAST_CH);

  // RAM port: a write first, else the granted lookup
  assign ram_en         = wr_valid || lookup;
  assign ram_addr       = wr_valid ? wr_index : (channel_ok ? grant_index : {INDEX_W{1'b0}});

  cpg_ram_sp #(
      .WIDTH (`CPG_CMD_W),
      .DEPTH (NUM_CH),
      .ADDR_W(INDEX_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (wr_valid),
      .addr (ram_addr),
      .wdata(wr_data),
      .rdata(ram_rdata)
  );

  // written flags and response
  always @(posedge clk) begin
    if (!rst_n) begin
      next_lane_reg   <= {`CPG_LANE_W{1'b0}};
      rsp_valid_reg   <= {NL{1'b0}};
      rsp_written_reg <= 1'b0;
      written_reg     <= {NUM_CH{1'b0}};
    end else begin
      rsp_valid_reg <= mbox_req_ready;
      if (lookup) begin
        next_lane_reg <= grant_lane + 1'b1;
        rsp_written_reg <= channel_ok && !time_break &&
            ((grant_index <= LAST_INDEX) ? written_reg[grant_index] : 1'b0);
      end
      if (time_break) begin
        written_reg <= {NUM_CH{1'b0}};
      end else if (wr_valid) begin
        written_reg[wr_index] <= 1'b1;
      end
    end
  end

  assign rsp_entry      = rsp_written_reg ? ram_rdata : {`CPG_CMD_W{1'b0}};
  assign mbox_rsp_valid = rsp_valid_reg;
  assign mbox_rsp_data  = {NL{rsp_entry}};

endmodule
