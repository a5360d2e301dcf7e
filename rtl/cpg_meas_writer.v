// Record writer of the measurement unit.
//
// A complete record buffer is offered to the DMA write port. Once space is
// reserved, the two header beats and the entry beats are prefetched from the
// record RAM into a small FIFO, so the port's backpressure never stalls a RAM
// read in flight. Entries whose channel sent no snapshot go out as zeros with
// only the channel number.
`include "cpg_defs.vh"

module cpg_meas_writer #(
    parameter NUM_CH = 24,
    parameter ADDR_W = $clog2(NUM_CH) + 1
) (
    input clk,
    input rst_n,

    // record to write
    input                     start_valid,
    input                     start_buffer,
    output                    buffer,
    input  [`CPG_EPOCH_W-1:0] epoch,
    input  [      NUM_CH-1:0] entry_mask,
    input  [            31:0] dropped,

    // record RAM read port
    output                   ram_rd_en,
    output [     ADDR_W-1:0] ram_rd_addr,
    input  [`CPG_SNAP_W-1:0] ram_rd_data,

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
    input                        wr_done_error,

    // outcome
    output refused,
    output done,
    output done_error,
    output busy
);

  localparam INDEX_W = $clog2(NUM_CH);
  localparam [31:0] BEATS = `CPG_MEAS_HEADER_BEATS + NUM_CH * `CPG_MEAS_ENTRY_BEATS;
  localparam [31:0] LAST_BEAT_WORD = BEATS - 1;
  localparam [31:0] NUM_CH_WORD = NUM_CH;
  localparam [`CPG_WR_BEATS_W-1:0] BEATS_FIELD = BEATS[`CPG_WR_BEATS_W-1:0];
  localparam [7:0] LAST_BEAT = LAST_BEAT_WORD[7:0];
  localparam [7:0] ENTRY_COUNT = NUM_CH_WORD[7:0];
  localparam [31:0] LAST_CH_WORD = NUM_CH - 1;
  localparam [INDEX_W-1:0] LAST_INDEX = LAST_CH_WORD[INDEX_W-1:0];
  localparam [ADDR_W-1:0] BUFFER1_BASE = NUM_CH_WORD[ADDR_W-1:0];
  localparam FIFO_DEPTH = 4;
  localparam [3:0] FIFO_LEVELS = FIFO_DEPTH;

  localparam [1:0] W_IDLE = 2'd0;
  localparam [1:0] W_REQUEST = 2'd1;
  localparam [1:0] W_STREAM = 2'd2;
  localparam [1:0] W_DONE = 2'd3;

  reg [1:0] state_reg;
  reg buffer_reg;
  reg [31:0] dropped_reg;
  reg [7:0] issue_index_reg;
  reg [`CPG_CH_W-1:0] issue_channel_reg;
  reg [7:0] sent_reg;
  reg stage_valid_reg;
  reg stage_header_reg;
  reg stage_upper_reg;
  reg [`CPG_CH_W-1:0] stage_channel_reg;
  reg refused_reg;
  reg done_reg;
  reg done_error_reg;

  wire [2:0] fifo_count;
  wire fifo_s_ready;
  wire fifo_m_valid;
  wire fifo_pop;
  wire request_taken = (state_reg == W_REQUEST) && wr_req_ready;

  // prefetch: issue a beat while the FIFO has room for it and the one in flight
  wire [3:0] fifo_level = {1'b0, fifo_count} + {3'b000, stage_valid_reg};
  wire issue = (state_reg == W_STREAM) && (issue_index_reg <= LAST_BEAT) &&
      (fifo_level < FIFO_LEVELS);
  wire issue_header = (issue_index_reg < 8'd2);
  wire issue_upper = issue_index_reg[0];

  wire [ADDR_W-1:0] issue_channel_wide = {1'b0, issue_channel_reg[INDEX_W-1:0]};
  assign ram_rd_en   = issue && !issue_header && !issue_upper;
  assign ram_rd_addr = buffer_reg ? BUFFER1_BASE + issue_channel_wide : issue_channel_wide;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= W_IDLE;
      buffer_reg        <= 1'b0;
      dropped_reg       <= 32'd0;
      issue_index_reg   <= 8'd0;
      issue_channel_reg <= {`CPG_CH_W{1'b0}};
      sent_reg          <= 8'd0;
      stage_valid_reg   <= 1'b0;
      stage_header_reg  <= 1'b0;
      stage_upper_reg   <= 1'b0;
      stage_channel_reg <= {`CPG_CH_W{1'b0}};
      refused_reg       <= 1'b0;
      done_reg          <= 1'b0;
      done_error_reg    <= 1'b0;
    end else begin
      refused_reg     <= 1'b0;
      done_reg        <= 1'b0;
      done_error_reg  <= 1'b0;
      stage_valid_reg <= issue;
      if (issue) begin
        stage_header_reg  <= issue_header;
        stage_upper_reg   <= issue_upper;
        stage_channel_reg <= issue_channel_reg;
        issue_index_reg   <= issue_index_reg + 8'd1;
        if (!issue_header && issue_upper) begin
          issue_channel_reg <= issue_channel_reg + 1'b1;
        end
      end
      if (fifo_pop) begin
        sent_reg <= sent_reg + 8'd1;
      end

      case (state_reg)
        W_IDLE: begin
          if (start_valid) begin
            buffer_reg <= start_buffer;
            state_reg  <= W_REQUEST;
          end
        end
        W_REQUEST: begin
          if (request_taken) begin
            if (wr_req_accept) begin
              state_reg         <= W_STREAM;
              dropped_reg       <= dropped;
              issue_index_reg   <= 8'd0;
              issue_channel_reg <= {`CPG_CH_W{1'b0}};
              sent_reg          <= 8'd0;
            end else begin
              state_reg   <= W_IDLE;
              refused_reg <= 1'b1;
            end
          end
        end
        W_STREAM: begin
          if (fifo_pop && sent_reg == LAST_BEAT) begin
            state_reg <= W_DONE;
          end
        end
        default: begin
          if (wr_done_valid) begin
            state_reg      <= W_IDLE;
            done_reg       <= 1'b1;
            done_error_reg <= wr_done_error;
          end
        end
      endcase
    end
  end

  // beat assembly
  wire [`CPG_AXI_DATA_W-1:0] header_beat0 = {
    epoch[`CPG_EPOCH_COUNT],
    8'd0,
    ENTRY_COUNT,
    2'd0,
    epoch[`CPG_EPOCH_MIT],
    epoch[`CPG_EPOCH_FLAGS],
    epoch[`CPG_EPOCH_NUMBER]
  };
  wire [`CPG_AXI_DATA_W-1:0] header_beat1 = {
    dropped_reg, 6'd0, epoch[`CPG_EPOCH_SUB], epoch[`CPG_EPOCH_SEC]
  };
  wire [`CPG_AXI_DATA_W-1:0] empty_upper = {8'd0, {2'b00, stage_channel_reg}, 112'd0};
  reg [`CPG_AXI_DATA_W-1:0] stage_beat;

  wire [INDEX_W-1:0] stage_index = stage_channel_reg[INDEX_W-1:0];
  wire stage_entry = (stage_index <= LAST_INDEX) ? entry_mask[stage_index] : 1'b0;

  always @* begin
    if (stage_header_reg) begin
      stage_beat = stage_upper_reg ? header_beat1 : header_beat0;
    end else if (stage_entry) begin
      stage_beat = stage_upper_reg ? ram_rd_data[255:128] : ram_rd_data[127:0];
    end else begin
      stage_beat = stage_upper_reg ? empty_upper : {`CPG_AXI_DATA_W{1'b0}};
    end
  end

  cpg_fifo_sync #(
      .WIDTH  (`CPG_AXI_DATA_W),
      .DEPTH  (FIFO_DEPTH),
      .COUNT_W(3)
  ) u_beat_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(stage_valid_reg),
      .s_ready(fifo_s_ready),
      .s_data (stage_beat),
      .m_valid(fifo_m_valid),
      .m_ready(wr_data_ready),
      .m_data (wr_data),
      .count  (fifo_count)
  );

  assign fifo_pop = fifo_m_valid && wr_data_ready;

  // verilator lint_off UNUSEDSIGNAL
  // The issue credit keeps the FIFO from overflowing, so its ready output is
  // only checked by assertion.
  wire unused_fifo_ready = fifo_s_ready;
  // verilator lint_on UNUSEDSIGNAL
  assign wr_req_valid  = (state_reg == W_REQUEST);
  assign wr_req_ring   = `CPG_RING_MEAS;
  assign wr_req_beats  = BEATS_FIELD;
  assign wr_data_valid = fifo_m_valid;
  assign buffer        = buffer_reg;
  assign refused       = refused_reg;
  assign done          = done_reg;
  assign done_error    = done_error_reg;
  assign busy          = (state_reg != W_IDLE);

endmodule
