// Measurement records: one record per epoch, written to the measurement ring.
//
// An epoch opens one of two record buffers. Snapshots fill the buffer's
// entries in the record RAM, and the buffer is complete once every lane has
// reported a block at or past the epoch's block and the time base has sent
// the epoch's mitigation flags. Complete buffers are written oldest first.
// Every epoch seen while enabled ends as one written record or one dropped
// record.
`include "cpg_defs.vh"
`include "cpg_fe_mit_defs.vh"

module cpg_meas #(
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

    input time_break,

    // epochs
    input                    epoch_valid,
    input [`CPG_EPOCH_W-1:0] epoch_data,

    // mitigation flags of an epoch, one report per band
    input                          l1_mit_valid,
    input [  `CPG_EPOCH_NUM_W-1:0] l1_mit_number,
    input [`CPG_MIT_SUMMARY_W-1:0] l1_mit_flags,
    input                          l5_mit_valid,
    input [  `CPG_EPOCH_NUM_W-1:0] l5_mit_number,
    input [`CPG_MIT_SUMMARY_W-1:0] l5_mit_flags,

    // lanes
    input  [             `CPG_MAX_LANES-1:0] snap_valid,
    output [             `CPG_MAX_LANES-1:0] snap_ready,
    input  [ `CPG_MAX_LANES*`CPG_SNAP_W-1:0] snap_data,
    input  [             `CPG_MAX_LANES-1:0] lane_done_valid,
    input  [`CPG_MAX_LANES*`CPG_BLOCK_W-1:0] lane_done_block,
    input  [                `CPG_MAX_CH-1:0] chan_running,

    // loop status
    input                    lstat_valid,
    input [   `CPG_CH_W-1:0] lstat_channel,
    input [`CPG_LSTAT_W-1:0] lstat_data,

    // DMA write client
    output                       wr_req_valid,
    input                        wr_req_ready,
    input                        wr_req_accept,
    output [    `CPG_RING_W-1:0] wr_req_ring,
    output [`CPG_WR_BEATS_W-1:0] wr_req_beats,
    output                       wr_data_valid,
    input                        wr_data_ready,
    output [`CPG_AXI_DATA_W-1:0] wr_data,
    input                        wr_done_valid,
    input                        wr_done_error
);

  localparam NUM_CH = L5_EN ? (`CPG_NUM_L1_CH + `CPG_NUM_L5_CH) : `CPG_NUM_L1_CH;
  localparam NUM_LANES = L5_EN ? 4 : 2;
  localparam INDEX_W = $clog2(NUM_CH);
  localparam ADDR_W = INDEX_W + 1;
  localparam [31:0] BEATS = `CPG_MEAS_HEADER_BEATS + NUM_CH * `CPG_MEAS_ENTRY_BEATS;

  // buffer states
  localparam [1:0] B_FREE = 2'd0;
  localparam [1:0] B_OPEN = 2'd1;
  localparam [1:0] B_COMPLETE = 2'd2;
  localparam [1:0] B_WRITING = 2'd3;

  // register words (offset / 4)
  localparam [5:0] R_CTRL = 6'h00;
  localparam [5:0] R_STATUS = 6'h01;
  localparam [5:0] R_RECORDS = 6'h02;
  localparam [5:0] R_DROPPED = 6'h03;
  localparam [5:0] R_DISCARDED = 6'h04;
  localparam [5:0] R_LAST_EPOCH = 6'h05;
  localparam [5:0] R_RECORD_BEATS = 6'h06;

  reg                          enable_reg;
  reg     [               1:0] buffer_state_reg [               0:1];
  reg     [  `CPG_EPOCH_W-1:0] buffer_epoch_reg [               0:1];
  reg     [        NUM_CH-1:0] buffer_mask_reg  [               0:1];
  reg     [               1:0] passed_reg;
  reg                          older_reg;
  reg     [              31:0] records_reg;
  reg     [              31:0] dropped_reg;
  reg     [              31:0] discarded_reg;
  reg     [              31:0] last_epoch_reg;
  reg                          record_event_reg;
  reg                          drop_event_reg;

  // ---------------------------------------------------------------------
  // Lanes passing blocks
  // ---------------------------------------------------------------------
  reg     [`CPG_MAX_LANES-1:0] lane_seen_reg;
  reg     [  `CPG_BLOCK_W-1:0] lane_block_reg   [0:`CPG_MAX_LANES-1];
  integer                      lane;

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_seen_reg <= {`CPG_MAX_LANES{1'b0}};
      for (lane = 0; lane < `CPG_MAX_LANES; lane = lane + 1) begin
        lane_block_reg[lane] <= {`CPG_BLOCK_W{1'b0}};
      end
    end else if (time_break) begin
      lane_seen_reg <= {`CPG_MAX_LANES{1'b0}};
    end else begin
      for (lane = 0; lane < `CPG_MAX_LANES; lane = lane + 1) begin
        if (lane_done_valid[lane]) begin
          lane_seen_reg[lane]  <= 1'b1;
          lane_block_reg[lane] <= lane_done_block[lane*`CPG_BLOCK_W+:`CPG_BLOCK_W];
        end
      end
    end
  end

  // a lane has passed a buffer's block when its last block is not behind it
  reg [1:0] passed_now;
  reg [`CPG_BLOCK_W-1:0] epoch_block;
  // verilator lint_off UNUSEDSIGNAL
  // Only the sign of the difference is needed.
  reg [`CPG_BLOCK_W-1:0] lane_margin;
  // verilator lint_on UNUSEDSIGNAL
  integer buffer_index;

  always @* begin
    passed_now  = 2'b11;
    epoch_block = {`CPG_BLOCK_W{1'b0}};
    lane_margin = {`CPG_BLOCK_W{1'b0}};
    for (buffer_index = 0; buffer_index < 2; buffer_index = buffer_index + 1) begin
      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
        if (lane < 2) begin
          epoch_block = buffer_epoch_reg[buffer_index][32+11+:`CPG_BLOCK_W];
        end else begin
          epoch_block = buffer_epoch_reg[buffer_index][32+10+:`CPG_BLOCK_W];
        end
        lane_margin = lane_block_reg[lane] - epoch_block;
        if (!lane_seen_reg[lane] || lane_margin[`CPG_BLOCK_W-1]) begin
          passed_now[buffer_index] = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Snapshots
  // ---------------------------------------------------------------------
  wire                   entry_valid;
  wire                   entry_buffer;
  wire [    INDEX_W-1:0] entry_index;
  wire [     ADDR_W-1:0] entry_addr;
  wire [`CPG_SNAP_W-1:0] entry_data;
  wire                   discard;
  wire                   snap_busy;
  wire [            1:0] buffer_open;

  assign buffer_open[0] = (buffer_state_reg[0] == B_OPEN);
  assign buffer_open[1] = (buffer_state_reg[1] == B_OPEN);

  cpg_meas_snap #(
      .NUM_CH(NUM_CH),
      .ADDR_W(ADDR_W)
  ) u_snap (
      .clk(clk),
      .rst_n(rst_n),
      .snap_valid(snap_valid),
      .snap_ready(snap_ready),
      .snap_data(snap_data),
      .lstat_valid(lstat_valid),
      .lstat_channel(lstat_channel),
      .lstat_data(lstat_data),
      .status_clear(time_break),
      .buffer_open(buffer_open),
      .buffer_epoch({
        buffer_epoch_reg[1][`CPG_EPOCH_NUMBER], buffer_epoch_reg[0][`CPG_EPOCH_NUMBER]
      }),
      .entry_valid(entry_valid),
      .entry_buffer(entry_buffer),
      .entry_index(entry_index),
      .entry_addr(entry_addr),
      .entry_data(entry_data),
      .discard(discard),
      .busy(snap_busy)
  );

  // record RAM, both buffers
  wire                   ram_rd_en;
  wire [     ADDR_W-1:0] ram_rd_addr;
  wire [`CPG_SNAP_W-1:0] ram_rd_data;

  cpg_ram_1r1w #(
      .WIDTH (`CPG_SNAP_W),
      .DEPTH (2 * NUM_CH),
      .ADDR_W(ADDR_W)
  ) u_record_ram (
      .clk    (clk),
      .wr_en  (entry_valid),
      .wr_addr(entry_addr),
      .wr_data(entry_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // ---------------------------------------------------------------------
  // Writer
  // ---------------------------------------------------------------------
  wire writer_buffer;
  wire writer_refused;
  wire writer_done;
  wire writer_done_error;
  wire writer_busy;

  // oldest buffer in use is offered first
  wire candidate = (buffer_state_reg[older_reg] != B_FREE) ? older_reg : !older_reg;
  wire writer_start = !writer_busy && (buffer_state_reg[candidate] == B_COMPLETE);

  cpg_meas_writer #(
      .NUM_CH(NUM_CH),
      .ADDR_W(ADDR_W)
  ) u_writer (
      .clk          (clk),
      .rst_n        (rst_n),
      .start_valid  (writer_start),
      .start_buffer (candidate),
      .buffer       (writer_buffer),
      .epoch        (buffer_epoch_reg[writer_buffer]),
      .entry_mask   (buffer_mask_reg[writer_buffer]),
      .dropped      (dropped_reg),
      .ram_rd_en    (ram_rd_en),
      .ram_rd_addr  (ram_rd_addr),
      .ram_rd_data  (ram_rd_data),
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
      .refused      (writer_refused),
      .done         (writer_done),
      .done_error   (writer_done_error),
      .busy         (writer_busy)
  );

  // ---------------------------------------------------------------------
  // Buffers
  // ---------------------------------------------------------------------
  wire epoch_take = epoch_valid && enable_reg && !time_break;
  wire [1:0] buffer_free = {buffer_state_reg[1] == B_FREE, buffer_state_reg[0] == B_FREE};
  wire open_any = epoch_take && (buffer_free != 2'b00);
  wire open_buffer = !buffer_free[0];
  wire epoch_drop = epoch_take && (buffer_free == 2'b00);
  wire writer_drop = writer_refused || (writer_done && writer_done_error);
  wire writer_record = writer_done && !writer_done_error;
  wire [1:0] break_drop = time_break ? buffer_open : 2'b00;
  wire [1:0] drops = {1'b0, epoch_drop} + {1'b0, writer_drop} + {1'b0, break_drop[0]} +
      {1'b0, break_drop[1]};

  // A mitigation report joins the open buffer of its epoch number that still
  // lacks the band's flags. Two buffers can match only when the trackers were
  // started again inside the block of a waiting epoch, and the report then
  // belongs to the newer epoch, whose flags come first. The L1 build has no L5
  // reports, so its L5 flags count as received when a buffer opens.
  reg [1:0] l1_seen_reg;
  reg [1:0] l5_seen_reg;
  wire [1:0] l1_match;
  wire [1:0] l5_match;

  assign l1_match[0] = l1_mit_valid && buffer_open[0] && !l1_seen_reg[0] &&
      (buffer_epoch_reg[0][`CPG_EPOCH_NUMBER] == l1_mit_number);
  assign l1_match[1] = l1_mit_valid && buffer_open[1] && !l1_seen_reg[1] &&
      (buffer_epoch_reg[1][`CPG_EPOCH_NUMBER] == l1_mit_number);
  assign l5_match[0] = l5_mit_valid && buffer_open[0] && !l5_seen_reg[0] &&
      (buffer_epoch_reg[0][`CPG_EPOCH_NUMBER] == l5_mit_number);
  assign l5_match[1] = l5_mit_valid && buffer_open[1] && !l5_seen_reg[1] &&
      (buffer_epoch_reg[1][`CPG_EPOCH_NUMBER] == l5_mit_number);

  wire l1_target = (l1_match == 2'b11) ? !older_reg : l1_match[1];
  wire l5_target = (l5_match == 2'b11) ? !older_reg : l5_match[1];
  wire [1:0] mit_done = l1_seen_reg & l5_seen_reg;
  reg [`CPG_EPOCH_W-1:0] epoch_opened;

  always @* begin
    epoch_opened                 = epoch_data;
    epoch_opened[`CPG_EPOCH_MIT] = 8'd0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (buffer_index = 0; buffer_index < 2; buffer_index = buffer_index + 1) begin
        buffer_state_reg[buffer_index] <= B_FREE;
        buffer_mask_reg[buffer_index]  <= {NUM_CH{1'b0}};
      end
      passed_reg  <= 2'b00;
      older_reg   <= 1'b0;
      l1_seen_reg <= 2'b00;
      l5_seen_reg <= 2'b00;
    end else begin
      for (buffer_index = 0; buffer_index < 2; buffer_index = buffer_index + 1) begin
        passed_reg[buffer_index] <= passed_now[buffer_index];

        // entries written by snapshots
        if (entry_valid && entry_buffer == buffer_index[0]) begin
          buffer_mask_reg[buffer_index][entry_index] <= 1'b1;
        end

        // mitigation reports
        if (l1_match != 2'b00 && l1_target == buffer_index[0]) begin
          buffer_epoch_reg[buffer_index][`CPG_EPOCH_MIT_L1] <= l1_mit_flags;
          l1_seen_reg[buffer_index] <= 1'b1;
        end
        if (l5_match != 2'b00 && l5_target == buffer_index[0]) begin
          buffer_epoch_reg[buffer_index][`CPG_EPOCH_MIT_L5] <= l5_mit_flags;
          l5_seen_reg[buffer_index] <= 1'b1;
        end

        case (buffer_state_reg[buffer_index])
          B_OPEN: begin
            if (time_break) begin
              buffer_state_reg[buffer_index] <= B_FREE;
            end else if (passed_reg[buffer_index] && mit_done[buffer_index] && !snap_busy) begin
              buffer_state_reg[buffer_index] <= B_COMPLETE;
            end
          end
          B_COMPLETE: begin
            if (writer_start && candidate == buffer_index[0]) begin
              buffer_state_reg[buffer_index] <= B_WRITING;
            end
          end
          B_WRITING: begin
            if (writer_buffer == buffer_index[0] && (writer_refused || writer_done)) begin
              buffer_state_reg[buffer_index] <= B_FREE;
            end
          end
          default: ;
        endcase
      end

      // open a buffer; its pass flag, entries and mitigation flags restart
      if (open_any) begin
        buffer_state_reg[open_buffer] <= B_OPEN;
        buffer_epoch_reg[open_buffer] <= epoch_opened;
        buffer_mask_reg[open_buffer]  <= {NUM_CH{1'b0}};
        passed_reg[open_buffer]       <= 1'b0;
        l1_seen_reg[open_buffer]      <= 1'b0;
        l5_seen_reg[open_buffer]      <= (L5_EN == 0);
        older_reg                     <= buffer_free[!open_buffer] ? open_buffer : !open_buffer;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Counters and events
  // ---------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      records_reg      <= 32'd0;
      dropped_reg      <= 32'd0;
      discarded_reg    <= 32'd0;
      last_epoch_reg   <= 32'd0;
      record_event_reg <= 1'b0;
      drop_event_reg   <= 1'b0;
    end else begin
      record_event_reg <= writer_record;
      drop_event_reg   <= (drops != 2'd0);
      dropped_reg      <= dropped_reg + {30'd0, drops};
      if (discard) begin
        discarded_reg <= discarded_reg + 32'd1;
      end
      if (writer_record) begin
        records_reg    <= records_reg + 32'd1;
        last_epoch_reg <= buffer_epoch_reg[writer_buffer][`CPG_EPOCH_NUMBER];
      end
    end
  end

  // ---------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------
  reg                        rsp_valid_reg;
  reg  [`CPG_REG_DATA_W-1:0] rsp_rdata_reg;
  reg                        rsp_error_reg;
  wire [                5:0] req_word = reg_req_addr[7:2];
  reg  [`CPG_REG_DATA_W-1:0] read_data;
  reg                        read_mapped;

  always @* begin
    read_mapped = 1'b1;
    case (req_word)
      R_CTRL: read_data = {31'd0, enable_reg};
      R_STATUS: read_data = {27'd0, writer_busy, buffer_state_reg[1], buffer_state_reg[0]};
      R_RECORDS: read_data = records_reg;
      R_DROPPED: read_data = dropped_reg;
      R_DISCARDED: read_data = discarded_reg;
      R_LAST_EPOCH: read_data = last_epoch_reg;
      R_RECORD_BEATS: read_data = BEATS;
      default: begin
        read_data   = 32'd0;
        read_mapped = 1'b0;
      end
    endcase
  end

  wire req_error = !read_mapped || (reg_req_write && req_word != R_CTRL);

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg    <= 1'b0;
      rsp_valid_reg <= 1'b0;
      rsp_rdata_reg <= {`CPG_REG_DATA_W{1'b0}};
      rsp_error_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= reg_req_valid;
      rsp_error_reg <= reg_req_valid && req_error;
      rsp_rdata_reg <= (reg_req_valid && !reg_req_write && !req_error) ? read_data : 32'd0;
      if (reg_req_valid && reg_req_write && !req_error) begin
        enable_reg <= reg_req_wdata[0];
      end
    end
  end

  reg [`CPG_IRQ_W-1:0] irq_event_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_event_reg <= {`CPG_IRQ_W{1'b0}};
    end else begin
      irq_event_reg                       <= {`CPG_IRQ_W{1'b0}};
      irq_event_reg[`CPG_IRQ_MEAS_RECORD] <= record_event_reg;
      irq_event_reg[`CPG_IRQ_MEAS_DROP]   <= drop_event_reg;
    end
  end

  assign reg_rsp_valid = rsp_valid_reg;
  assign reg_rsp_rdata = rsp_rdata_reg;
  assign reg_rsp_error = rsp_error_reg;
  assign irq_event     = irq_event_reg;

  // verilator lint_off UNUSEDSIGNAL
  // Validity comes from the snapshots alone, so the lanes' running flags are
  // not needed. Only the word offset of the address and the enable bit of a
  // write are decoded.
  wire unused_inputs = &{
    1'b0, chan_running, reg_req_addr[15:8], reg_req_addr[1:0], reg_req_wdata[31:1]
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
