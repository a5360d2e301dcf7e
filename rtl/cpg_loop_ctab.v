// Correction table. Each channel has two entries, one for due blocks of each
// parity, so that corrections due in consecutive blocks do not replace each
// other. The integration stage writes the entry of the due block's parity and
// the lanes look entries up through their own ports, served round-robin through
// a single read port. An entry not written since reset or since the channel's
// START reads as zero.
`include "cpg_defs.vh"

module cpg_loop_ctab #(
    parameter NUM_CH = 24
) (
    input clk,
    input rst_n,

    // writes from the integration stage
    input                   write_valid,
    input [  `CPG_CH_W-1:0] write_channel,
    input [`CPG_CORR_W-1:0] write_data,

    // START of a channel
    input                 clear_valid,
    input [`CPG_CH_W-1:0] clear_channel,

    // lane lookups
    input [`CPG_MAX_LANES-1:0] ctab_req_valid,
    output [`CPG_MAX_LANES-1:0] ctab_req_ready,
    input [`CPG_MAX_LANES*`CPG_CH_W-1:0] ctab_req_channel,
    input [`CPG_MAX_LANES-1:0] ctab_req_parity,
    output [`CPG_MAX_LANES-1:0] ctab_rsp_valid,
    output [`CPG_MAX_LANES*`CPG_CORR_W-1:0] ctab_rsp_data
);

  localparam NL = `CPG_MAX_LANES;
  localparam CW = `CPG_CH_W;
  localparam DW = `CPG_CORR_W;
  localparam IDX_W = $clog2(NUM_CH);
  localparam ENTRIES = 2 * NUM_CH;
  localparam ADDR_W = IDX_W + 1;

  reg     [ENTRIES-1:0] written_reg;
  reg     [     NL-1:0] grant;
  reg     [     CW-1:0] read_channel;
  reg                   read_parity;
  reg     [        1:0] pointer_reg;
  reg     [        1:0] index;
  reg     [     NL-1:0] read_lane_reg;
  reg     [     NL-1:0] rsp_lane_reg;
  reg                   read_written_reg;
  integer               k;

  // Entry addresses: channel index, then the due block's parity
  wire    [ ADDR_W-1:0] write_addr = {write_channel[IDX_W-1:0], write_data[`CPG_CORR_BLOCK_LSB]};
  wire    [ ADDR_W-1:0] read_addr = {read_channel[IDX_W-1:0], read_parity};
  wire    [ ADDR_W-1:0] clear_even = {clear_channel[IDX_W-1:0], 1'b0};
  wire    [ ADDR_W-1:0] clear_odd = {clear_channel[IDX_W-1:0], 1'b1};

  // Round-robin grant, starting after the lane served last
  always @(*) begin
    grant        = {NL{1'b0}};
    read_channel = {CW{1'b0}};
    read_parity  = 1'b0;
    for (k = 1; k <= NL; k = k + 1) begin
      index = pointer_reg + k[1:0];
      if (rst_n && ctab_req_valid[index] && grant == {NL{1'b0}}) begin
        grant[index] = 1'b1;
        read_channel = ctab_req_channel[index*CW+:CW];
        read_parity  = ctab_req_parity[index];
      end
    end
  end

  // A START clears after a write of the same channel in its cycle, because that
  // write comes from the run the START ends.
  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg      <= {ENTRIES{1'b0}};
      pointer_reg      <= 2'd0;
      read_lane_reg    <= {NL{1'b0}};
      rsp_lane_reg     <= {NL{1'b0}};
      read_written_reg <= 1'b0;
    end else begin
      if (write_valid && write_channel < NUM_CH) begin
        written_reg[write_addr] <= 1'b1;
      end
      if (clear_valid && clear_channel < NUM_CH) begin
        written_reg[clear_even] <= 1'b0;
        written_reg[clear_odd]  <= 1'b0;
      end
      for (k = 0; k < NL; k = k + 1) begin
        if (grant[k]) begin
          pointer_reg <= k[1:0];
        end
      end
      read_lane_reg    <= grant;
      read_written_reg <= (read_channel < NUM_CH) && written_reg[read_addr];
      rsp_lane_reg     <= read_lane_reg;
    end
  end

  // Table
  wire [DW-1:0] read_data;

  cpg_ram_1r1w #(
      .WIDTH (DW),
      .DEPTH (ENTRIES),
      .ADDR_W(ADDR_W)
  ) u_table (
      .clk    (clk),
      .wr_en  (write_valid),
      .wr_addr(write_addr),
      .wr_data(write_data),
      .rd_en  (grant != {NL{1'b0}}),
      .rd_addr(read_addr),
      .rd_data(read_data)
  );

  // Response register, one cycle after the RAM read
  reg [DW-1:0] rsp_data_reg;

  always @(posedge clk) begin
    rsp_data_reg <= read_written_reg ? read_data : {DW{1'b0}};
  end

  assign ctab_req_ready = grant;
  assign ctab_rsp_valid = rsp_lane_reg;
  assign ctab_rsp_data  = {NL{rsp_data_reg}};

endmodule
