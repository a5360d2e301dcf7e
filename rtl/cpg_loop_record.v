// Discriminator record path of the tracking loops. Records from the integration
// stage enter a FIFO of eight entries and are written one at a time into the
// discriminator ring as write client of the bus. A record that finds the FIFO
// full, that the ring refuses or that ends with an error is counted against
// its channel, and the next record of that channel carries the count in LOST.
//
// The record payload sits in the RAM wrapper without the channel and LOST,
// which stay in flops next to it because both are needed before the first beat
// is read. The channel's count is taken one cycle after the record is written,
// so a record only leaves the FIFO from the second cycle after it came in.
`include "cpg_defs.vh"
`include "cpg_ram_defs.vh"

module cpg_loop_record #(
    parameter NUM_CH = 24
) (
    input clk,
    input rst_n,

    // records from the integration stage
    input                   rec_valid,
    input [`CPG_DREC_W-1:0] rec_data,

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

    // interrupt and counters
    output        irq_record,
    output [31:0] records_count,
    output [31:0] records_lost
);

  localparam CW = `CPG_CH_W;
  localparam LW = `CPG_DREC_LOST_W;
  localparam DW = `CPG_AXI_DATA_W;
  localparam IDX_W = $clog2(NUM_CH);
  localparam [31:0] NUM_CH_WORD = NUM_CH;
  localparam [CW-1:0] CH_LIMIT = NUM_CH_WORD[CW-1:0];
  localparam DEPTH = `CPG_DREC_FIFO_DEPTH;
  localparam PTR_W = $clog2(DEPTH);
  localparam LEVEL_W = PTR_W + 1;
  localparam [31:0] DEPTH_WORD = DEPTH;
  localparam [LEVEL_W-1:0] FULL_LEVEL = DEPTH_WORD[LEVEL_W-1:0];
  localparam [31:0] BEATS_WORD = `CPG_DREC_BEATS;
  localparam [31:0] LAST_BEAT_WORD = `CPG_DREC_BEATS - 1;
  localparam [`CPG_WR_BEATS_W-1:0] BEATS_FIELD = BEATS_WORD[`CPG_WR_BEATS_W-1:0];
  localparam [3:0] BEATS_COUNT = BEATS_WORD[3:0];
  localparam [2:0] LAST_BEAT = LAST_BEAT_WORD[2:0];
  localparam [LW:0] LOST_MAX = {1'b0, {LW{1'b1}}};

  // Stored payload: words 2 to 25, word 1 bits 7:0 and word 0 bits 31:8
  localparam BODY_LSB = 64;
  localparam BODY_MSB = 831;
  localparam STORE_W = (BODY_MSB - BODY_LSB + 1) + 8 + 24;
  localparam IMAGE_PAD = `CPG_DREC_W - (BODY_MSB + 1);
  localparam PARTS = (STORE_W * DEPTH + `CPG_RAM_FLOP_BITS - 1) / `CPG_RAM_FLOP_BITS;
  localparam PART_W = (STORE_W + PARTS - 1) / PARTS;

  // Beat FIFO ahead of the bus
  localparam BEAT_FIFO_DEPTH = 4;
  localparam [3:0] BEAT_FIFO_LEVELS = BEAT_FIFO_DEPTH;

  localparam [1:0] R_IDLE = 2'd0;
  localparam [1:0] R_REQUEST = 2'd1;
  localparam [1:0] R_STREAM = 2'd2;
  localparam [1:0] R_DONE = 2'd3;

  // Record intake
  reg [LEVEL_W-1:0] level_reg;
  reg [PTR_W-1:0] alloc_ptr_reg;
  reg [PTR_W-1:0] head_ptr_reg;

  wire [CW-1:0] rec_channel = rec_data[`CPG_DREC_CHANNEL];
  wire alloc = rec_valid && (level_reg != FULL_LEVEL);
  wire release_head;

  wire [STORE_W-1:0] store_data = {rec_data[BODY_MSB:BODY_LSB], rec_data[39:32], rec_data[31:8]};

  // Count stage, one cycle behind the intake
  reg in_push_reg;
  reg in_drop_reg;
  reg [CW-1:0] in_channel_reg;
  reg [PTR_W-1:0] in_slot_reg;

  wire [LW*NUM_CH-1:0] loss_flat;
  reg [CW-1:0] meta_channel_reg[0:DEPTH-1];
  reg [LW-1:0] meta_lost_reg[0:DEPTH-1];

  reg bus_drop_reg;
  reg [CW-1:0] bus_channel_reg;
  reg [LW:0] bus_amount_reg;

  reg [31:0] records_count_reg;
  reg [31:0] records_lost_reg;
  reg irq_record_reg;
  reg done_ok_reg;

  wire in_channel_ok = (in_channel_reg < CH_LIMIT);
  wire [IDX_W-1:0] in_index = in_channel_reg[IDX_W-1:0];
  wire [LW-1:0] in_loss = in_channel_ok ? loss_flat[in_index*LW+:LW] : {LW{1'b0}};

  // Writer
  reg [1:0] state_reg;
  reg [CW-1:0] head_channel_reg;
  reg [LW-1:0] head_lost_reg;
  reg [3:0] issue_index_reg;
  reg [2:0] sent_reg;
  reg stage_valid_reg;
  reg [2:0] stage_beat_reg;

  wire [2:0] fifo_count;
  wire fifo_s_ready;
  wire fifo_m_valid;
  wire fifo_pop = fifo_m_valid && wr_data_ready;
  wire [3:0] fifo_level = {1'b0, fifo_count} + {3'b000, stage_valid_reg};

  // The entry written in the cycle before gets its LOST in this cycle
  wire [LEVEL_W-1:0] ready_level = level_reg - {{PTR_W{1'b0}}, in_push_reg};
  wire head_ready = (ready_level != {LEVEL_W{1'b0}});

  wire request_taken = (state_reg == R_REQUEST) && wr_req_ready;
  wire refused = request_taken && !wr_req_accept;
  wire answered = (state_reg == R_DONE) && wr_done_valid;
  wire issue = (state_reg == R_STREAM) && (issue_index_reg < BEATS_COUNT) &&
      (fifo_level < BEAT_FIFO_LEVELS);

  assign release_head = refused || answered;

  // Pointers and level
  always @(posedge clk) begin
    if (!rst_n) begin
      level_reg     <= {LEVEL_W{1'b0}};
      alloc_ptr_reg <= {PTR_W{1'b0}};
      head_ptr_reg  <= {PTR_W{1'b0}};
    end else begin
      if (alloc) begin
        alloc_ptr_reg <= alloc_ptr_reg + 1'b1;
      end
      if (release_head) begin
        head_ptr_reg <= head_ptr_reg + 1'b1;
      end
      if (alloc && !release_head) begin
        level_reg <= level_reg + 1'b1;
      end else if (!alloc && release_head) begin
        level_reg <= level_reg - 1'b1;
      end
    end
  end

  // Intake register
  always @(posedge clk) begin
    if (!rst_n) begin
      in_push_reg    <= 1'b0;
      in_drop_reg    <= 1'b0;
      in_channel_reg <= {CW{1'b0}};
      in_slot_reg    <= {PTR_W{1'b0}};
    end else begin
      in_push_reg    <= alloc;
      in_drop_reg    <= rec_valid && !alloc;
      in_channel_reg <= rec_channel;
      in_slot_reg    <= alloc_ptr_reg;
    end
  end

  // Channel and LOST of each entry
  always @(posedge clk) begin
    if (in_push_reg) begin
      meta_channel_reg[in_slot_reg] <= in_channel_reg;
      meta_lost_reg[in_slot_reg]    <= in_loss;
    end
  end

  // Loss counts
  // A push takes the count and clears it, while a drop of the same channel in
  // the same cycle still adds to what is left, so neither is lost.
  genvar g;

  generate
    for (g = 0; g < NUM_CH; g = g + 1) begin : g_loss
      localparam [31:0] CH_WORD = g;
      localparam [CW-1:0] CH = CH_WORD[CW-1:0];

      reg [LW-1:0] loss_reg;

      wire push_hit = in_push_reg && (in_channel_reg == CH);
      wire drop_hit = in_drop_reg && (in_channel_reg == CH);
      wire bus_hit = bus_drop_reg && (bus_channel_reg == CH);
      wire [LW+1:0] base = push_hit ? {(LW + 2) {1'b0}} : {2'b00, loss_reg};
      wire [LW+1:0] bus_add = bus_hit ? {1'b0, bus_amount_reg} : {(LW + 2) {1'b0}};
      wire [LW+1:0] sum = base + bus_add + {{(LW + 1) {1'b0}}, drop_hit};

      always @(posedge clk) begin
        if (!rst_n) begin
          loss_reg <= {LW{1'b0}};
        end else begin
          loss_reg <= (sum > {1'b0, LOST_MAX}) ? LOST_MAX[LW-1:0] : sum[LW-1:0];
        end
      end

      assign loss_flat[g*LW+:LW] = loss_reg;
    end
  endgenerate

  // Counters and interrupt
  always @(posedge clk) begin
    if (!rst_n) begin
      records_count_reg <= 32'd0;
      records_lost_reg  <= 32'd0;
      irq_record_reg    <= 1'b0;
    end else begin
      irq_record_reg <= done_ok_reg;
      if (done_ok_reg) begin
        records_count_reg <= records_count_reg + 32'd1;
      end
      records_lost_reg <= records_lost_reg + {31'd0, in_drop_reg} + {31'd0, bus_drop_reg};
    end
  end

  // Write client
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= R_IDLE;
      head_channel_reg <= {CW{1'b0}};
      head_lost_reg    <= {LW{1'b0}};
      issue_index_reg  <= 4'd0;
      sent_reg         <= 3'd0;
      stage_valid_reg  <= 1'b0;
      stage_beat_reg   <= 3'd0;
      bus_drop_reg     <= 1'b0;
      bus_channel_reg  <= {CW{1'b0}};
      bus_amount_reg   <= {(LW + 1) {1'b0}};
      done_ok_reg      <= 1'b0;
    end else begin
      bus_drop_reg    <= 1'b0;
      done_ok_reg     <= 1'b0;
      stage_valid_reg <= issue;
      if (issue) begin
        stage_beat_reg  <= issue_index_reg[2:0];
        issue_index_reg <= issue_index_reg + 4'd1;
      end
      if (fifo_pop) begin
        sent_reg <= sent_reg + 3'd1;
      end
      if (release_head) begin
        bus_channel_reg <= head_channel_reg;
        bus_amount_reg  <= {1'b0, head_lost_reg} + 1'b1;
      end

      case (state_reg)
        R_IDLE: begin
          if (head_ready) begin
            head_channel_reg <= meta_channel_reg[head_ptr_reg];
            head_lost_reg    <= meta_lost_reg[head_ptr_reg];
            state_reg        <= R_REQUEST;
          end
        end
        R_REQUEST: begin
          if (request_taken) begin
            if (wr_req_accept) begin
              issue_index_reg <= 4'd0;
              sent_reg        <= 3'd0;
              state_reg       <= R_STREAM;
            end else begin
              bus_drop_reg <= 1'b1;
              state_reg    <= R_IDLE;
            end
          end
        end
        R_STREAM: begin
          if (fifo_pop && sent_reg == LAST_BEAT) begin
            state_reg <= R_DONE;
          end
        end
        default: begin
          if (wr_done_valid) begin
            bus_drop_reg <= wr_done_error;
            done_ok_reg  <= !wr_done_error;
            state_reg    <= R_IDLE;
          end
        end
      endcase
    end
  end

  // Payload RAM
  // The payload is split into parts of at most the wrapper's flop limit, so
  // that each part is built from flops. Eight rows would use a small part of
  // every macro row of a tile, and the flops take far less area.
  wire [STORE_W-1:0] store_q;
  wire [PARTS*PART_W-1:0] store_wide = {{(PARTS * PART_W - STORE_W) {1'b0}}, store_data};
  wire [PARTS*PART_W-1:0] store_q_wide;

  genvar p;

  generate
    for (p = 0; p < PARTS; p = p + 1) begin : g_part
      cpg_ram_1r1w #(
          .WIDTH (PART_W),
          .DEPTH (DEPTH),
          .ADDR_W(PTR_W)
      ) u_payload (
          .clk    (clk),
          .wr_en  (alloc),
          .wr_addr(alloc_ptr_reg),
          .wr_data(store_wide[p*PART_W+:PART_W]),
          .rd_en  (issue),
          .rd_addr(head_ptr_reg),
          .rd_data(store_q_wide[p*PART_W+:PART_W])
      );
    end
  endgenerate

  assign store_q = store_q_wide[STORE_W-1:0];

  // Beat assembly
  wire [`CPG_DREC_W-1:0] image = {
    {IMAGE_PAD{1'b0}},
    store_q[STORE_W-1:32],
    head_lost_reg,
    8'd0,
    store_q[31:24],
    store_q[23:0],
    2'b00,
    head_channel_reg
  };
  wire [DW-1:0] stage_beat = image[stage_beat_reg*DW+:DW];

  cpg_fifo_sync #(
      .WIDTH  (DW),
      .DEPTH  (BEAT_FIFO_DEPTH),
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

  // verilator lint_off UNUSEDSIGNAL
  // The issue credit keeps the beat FIFO from overflowing, so its ready output
  // is only checked by assertion. LOST and the padding bits of a record are
  // replaced here.
  wire unused_fifo_ready = fifo_s_ready;
  wire unused_rec_bits = ^{rec_data[`CPG_DREC_W-1:BODY_MSB+1], rec_data[63:40], rec_data[7:6]};
  // verilator lint_on UNUSEDSIGNAL

  assign wr_req_valid  = (state_reg == R_REQUEST);
  assign wr_req_ring   = `CPG_RING_DISC;
  assign wr_req_beats  = BEATS_FIELD;
  assign wr_data_valid = fifo_m_valid;
  assign irq_record    = irq_record_reg;
  assign records_count = records_count_reg;
  assign records_lost  = records_lost_reg;

endmodule
