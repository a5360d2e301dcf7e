// Sample ring of one band: four 1024-sample blocks in a single-port RAM.
//
// The writer packs eight tracking samples into a word and keeps for the last eight
// blocks the block number, whether every sample was ok, and the measurement epoch if
// one fell in it, so a lane that has fallen behind still finds its epochs. The RAM
// port runs a fixed four-cycle schedule: lane A reads in cycle 0, lane B in cycle 2
// and the writer may write in cycles 1 and 3, four times what the stream needs. The
// ring starts at the first block boundary after reset, a time break or a break in the
// stream index, and reports each block once written.
`include "cpg_defs.vh"
`include "cpg_corr_defs.vh"

module cpg_corr_ring #(
    parameter SAMPLE_W = 6
) (
    input clk,
    input rst_n,
    input time_break,

    input                        stream_valid,
    input [    `CPG_INDEX_W-1:0] stream_index,
    input [        SAMPLE_W-1:0] stream_i,
    input [        SAMPLE_W-1:0] stream_q,
    input                        stream_ok,
    input                        epoch_enable,
    input [    `CPG_INDEX_W-1:0] epoch_index,
    input [`CPG_EPOCH_NUM_W-1:0] epoch_number,

    // lane reads
    input  [                        1:0] rd_want,
    input  [2*`CPG_CORR_RING_ADDR_W-1:0] rd_addr,
    output [                        1:0] rd_accept,
    output [                        1:0] rd_data_valid,
    output [            16*SAMPLE_W-1:0] rd_data,

    // block status
    output                                           restart,
    output                                           complete_valid,
    output [                       `CPG_BLOCK_W-1:0] complete_block,
    output [               `CPG_CORR_BLOCK_ID_W-1:0] first_block,
    output [`CPG_CORR_META*`CPG_CORR_BLOCK_ID_W-1:0] meta_block,
    output [                     `CPG_CORR_META-1:0] meta_valid,
    output [                     `CPG_CORR_META-1:0] meta_epoch,
    output [     `CPG_CORR_META*`CPG_BLOCK_LOG2-1:0] meta_offset,
    output [    `CPG_CORR_META*`CPG_EPOCH_NUM_W-1:0] meta_number
);

  localparam AW = `CPG_CORR_RING_ADDR_W;
  localparam BW = `CPG_CORR_BLOCK_ID_W;
  localparam OW = `CPG_BLOCK_LOG2;
  localparam NW = `CPG_EPOCH_NUM_W;
  localparam SW = 2 * SAMPLE_W;
  localparam WORD_W = 8 * SW;

  // Schedule
  reg [1:0] phase_reg;
  wire lane_a_slot = (phase_reg == 2'd0);
  wire lane_b_slot = (phase_reg == 2'd2);
  wire write_slot = phase_reg[0];

  // Input stage
  reg in_valid_reg;
  reg [`CPG_INDEX_W-1:0] in_index_reg;
  reg [SW-1:0] in_pair_reg;
  reg in_ok_reg;
  reg in_epoch_reg;
  reg [NW-1:0] in_number_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= stream_valid;
    end
  end

  always @(posedge clk) begin
    in_index_reg  <= stream_index;
    in_pair_reg   <= {stream_i, stream_q};
    in_ok_reg     <= stream_ok;
    in_epoch_reg  <= epoch_enable && (stream_index == epoch_index);
    in_number_reg <= epoch_number;
  end

  // Writer
  reg synced_reg;
  reg [BW-1:0] block_reg;
  reg [BW-1:0] block_next_reg;
  reg [OW-1:0] next_offset_reg;
  reg [WORD_W-SW-1:0] pack_reg;
  reg pend_reg;
  reg [WORD_W-1:0] pend_word_reg;
  reg [AW-1:0] pend_addr_reg;
  reg [`CPG_BLOCK_W-1:0] pend_block_reg;
  reg complete_valid_reg;
  reg [`CPG_BLOCK_W-1:0] complete_block_reg;
  reg [BW-1:0] first_block_reg;
  reg restart_reg;

  // Metadata
  reg [BW-1:0] meta_block_reg[0:`CPG_CORR_META-1];
  reg meta_valid_reg[0:`CPG_CORR_META-1];
  reg meta_epoch_reg[0:`CPG_CORR_META-1];
  reg [OW-1:0] meta_offset_reg[0:`CPG_CORR_META-1];
  reg [NW-1:0] meta_number_reg[0:`CPG_CORR_META-1];

  // The next sample must follow the last one, so no wide add is needed to check it
  wire [BW-1:0] sample_block = in_index_reg[`CPG_INDEX_W-1:OW];
  wire [OW-1:0] sample_offset = in_index_reg[OW-1:0];
  wire [2:0] sample_slot = sample_block[2:0];
  wire block_first = (sample_offset == {OW{1'b0}});
  wire follows = (sample_offset == next_offset_reg) &&
      (sample_block == (block_first ? block_next_reg : block_reg));
  wire jump = synced_reg && !follows;
  wire take = in_valid_reg && !time_break && !jump && (synced_reg || block_first);
  wire word_done = take && (sample_offset[2:0] == 3'd7);
  wire is_epoch = in_epoch_reg;
  wire write_now = pend_reg && write_slot;
  wire [SW-1:0] sample_pair = in_pair_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= 2'd0;
    end else begin
      phase_reg <= phase_reg + 1'b1;
    end
  end

  // Sync, pending word and block completion
  always @(posedge clk) begin
    if (!rst_n) begin
      synced_reg         <= 1'b0;
      pend_reg           <= 1'b0;
      complete_valid_reg <= 1'b0;
      restart_reg        <= 1'b0;
    end else begin
      restart_reg <= in_valid_reg && jump && !time_break;
      if (time_break || (in_valid_reg && jump)) begin
        synced_reg         <= 1'b0;
        pend_reg           <= 1'b0;
        complete_valid_reg <= 1'b0;
      end else begin
        if (take) begin
          synced_reg <= 1'b1;
        end
        if (word_done) begin
          pend_reg <= 1'b1;
        end else if (write_now) begin
          pend_reg <= 1'b0;
        end
        if (write_now && pend_addr_reg[6:0] == 7'd127) begin
          complete_valid_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      next_offset_reg <= sample_offset + 1'b1;
      if (block_first) begin
        block_reg      <= sample_block;
        block_next_reg <= sample_block + 1'b1;
      end
      if (sample_offset[2:0] != 3'd7) begin
        pack_reg[sample_offset[2:0]*SW+:SW] <= sample_pair;
      end
      if (!synced_reg) begin
        first_block_reg <= sample_block;
      end
    end
    if (word_done) begin
      pend_word_reg  <= {sample_pair, pack_reg};
      pend_addr_reg  <= in_index_reg[OW+1:3];
      pend_block_reg <= sample_block[`CPG_BLOCK_W-1:0];
    end
    if (write_now && pend_addr_reg[6:0] == 7'd127) begin
      complete_block_reg <= pend_block_reg;
    end
  end

  // Block metadata
  always @(posedge clk) begin
    if (take) begin
      if (block_first) begin
        meta_block_reg[sample_slot]  <= sample_block;
        meta_valid_reg[sample_slot]  <= in_ok_reg;
        meta_epoch_reg[sample_slot]  <= is_epoch;
        meta_offset_reg[sample_slot] <= sample_offset;
        meta_number_reg[sample_slot] <= in_number_reg;
      end else begin
        if (!in_ok_reg) begin
          meta_valid_reg[sample_slot] <= 1'b0;
        end
        if (is_epoch) begin
          meta_epoch_reg[sample_slot]  <= 1'b1;
          meta_offset_reg[sample_slot] <= sample_offset;
          meta_number_reg[sample_slot] <= in_number_reg;
        end
      end
    end
  end

  // RAM port
  wire              lane_a_read = lane_a_slot && rd_want[0];
  wire              lane_b_read = lane_b_slot && rd_want[1];
  wire [    AW-1:0] read_addr = lane_a_slot ? rd_addr[AW-1:0] : rd_addr[2*AW-1:AW];
  wire              ram_en = lane_a_read || lane_b_read || write_now;
  wire [    AW-1:0] ram_addr = write_now ? pend_addr_reg : read_addr;
  wire [WORD_W-1:0] ram_rdata;
  reg  [       1:0] rd_data_valid_reg;

  cpg_ram_sp #(
      .WIDTH (WORD_W),
      .DEPTH (`CPG_CORR_RING_WORDS),
      .ADDR_W(AW)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (write_now),
      .addr (ram_addr),
      .wdata(pend_word_reg),
      .rdata(ram_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_data_valid_reg <= 2'b00;
    end else begin
      rd_data_valid_reg <= {lane_b_read, lane_a_read};
    end
  end

  // Outputs
  genvar slot;
  generate
    for (slot = 0; slot < `CPG_CORR_META; slot = slot + 1) begin : g_meta
      assign meta_block[slot*BW+:BW]  = meta_block_reg[slot];
      assign meta_valid[slot]         = meta_valid_reg[slot];
      assign meta_epoch[slot]         = meta_epoch_reg[slot];
      assign meta_offset[slot*OW+:OW] = meta_offset_reg[slot];
      assign meta_number[slot*NW+:NW] = meta_number_reg[slot];
    end
  endgenerate

  assign rd_accept      = {lane_b_read, lane_a_read};
  assign rd_data_valid  = rd_data_valid_reg;
  assign rd_data        = ram_rdata;
  assign restart        = restart_reg;
  assign complete_valid = complete_valid_reg;
  assign complete_block = complete_block_reg;
  assign first_block    = first_block_reg;

endmodule
