// Assistance buffer and fetcher. Each channel keeps up to two consecutive
// 128-bit words of its stream. The intake looks up the word of a symbol, which
// drops older words, and the fetcher refills free slots from the channel's ring,
// one request at a time, taking channels in round-robin order.
`include "cpg_defs.vh"
`include "cpg_loop_defs.vh"

module cpg_loop_assist #(
    parameter NUM_CH = 24
) (
    input clk,
    input rst_n,

    // channel state
    input [   NUM_CH-1:0] active,
    input [   NUM_CH-1:0] assist_en,
    input                 flush_valid,
    input [`CPG_CH_W-1:0] flush_channel,

    // lookups from the intake
    input                        lookup_valid,
    input  [      `CPG_CH_W-1:0] lookup_channel,
    input  [`CPG_LOOP_SYM_W-1:0] lookup_symbol,
    output                       lookup_done,
    output                       lookup_found,
    output                       lookup_bit,
    input                        seen_valid,
    input  [      `CPG_CH_W-1:0] seen_channel,
    output                       fetch_error,

    // DMA read client
    output                       rd_req_valid,
    input                        rd_req_ready,
    output [    `CPG_RING_W-1:0] rd_req_ring,
    output [`CPG_RD_COUNT_W-1:0] rd_req_count,
    input                        rd_data_valid,
    input  [`CPG_AXI_DATA_W-1:0] rd_data,
    // The beat count comes from rd_done_count, so the last-beat flag is not needed
    // verilator lint_off UNUSEDSIGNAL
    input                        rd_data_last,
    // verilator lint_on UNUSEDSIGNAL
    input                        rd_done_valid,
    input  [`CPG_RD_COUNT_W-1:0] rd_done_count,
    input                        rd_done_error
);

  localparam CW = `CPG_CH_W;
  localparam IW = `CPG_LOOP_WORD_IDX_W;
  localparam DW = `CPG_AXI_DATA_W;
  localparam IDX_W = $clog2(NUM_CH);
  localparam [31:0] LAST_CH_WORD = NUM_CH - 1;
  localparam [IDX_W-1:0] LAST_INDEX = LAST_CH_WORD[IDX_W-1:0];

  localparam [1:0] FETCH_IDLE = 2'd0;
  localparam [1:0] FETCH_PICK = 2'd1;
  localparam [1:0] FETCH_REQ = 2'd2;
  localparam [1:0] FETCH_DATA = 2'd3;

  // Per-channel buffer state
  reg [1:0] count_reg[0:NUM_CH-1];
  reg head_reg[0:NUM_CH-1];
  reg [IW-1:0] index_reg[0:NUM_CH-1];
  reg [NUM_CH-1:0] hold_reg;

  // Fetcher state
  reg [1:0] fetch_state_reg;
  reg [CW-1:0] fetch_channel_reg;
  reg [1:0] fetch_count_reg;
  reg fetch_slot_reg;
  reg fetch_beat_reg;
  reg fetch_flushed_reg;
  reg [CW-1:0] pointer_reg;

  // Fetch completion
  wire            commit = (fetch_state_reg == FETCH_DATA) && rd_done_valid && !rd_done_error &&
      !fetch_flushed_reg;
  wire            short = (fetch_state_reg == FETCH_DATA) && rd_done_valid &&
      (rd_done_error || rd_done_count < {3'd0, fetch_count_reg});

  // A lookup is served in the cycle after its request. The request cycle reads
  // the channel's state with that cycle's refill applied, and with the result
  // of a lookup of the same channel being served in that cycle, so back-to-back
  // lookups and a change of channel between them are both safe. A flush in the
  // request cycle arrives late from the register port, so it is only flagged
  // there. The flagged lookup then finds nothing and leaves the emptied state
  // as it is.
  // The new index is the symbol's word when found, the end of the held words
  // when the word is further on, and unchanged when it is behind. It is a
  // choice of three values, so no adder sits behind the compare.
  wire [IDX_W-1:0] look_slot = lookup_channel[IDX_W-1:0];
  wire look_in_range = (look_slot <= LAST_INDEX);
  wire flush_hit = flush_valid && flush_channel == lookup_channel;
  wire commit_hit = commit && fetch_channel_reg == lookup_channel;
  wire [1:0] count_ahead = look_in_range ? count_reg[look_slot] : 2'd0;
  wire head_ahead = look_in_range ? head_reg[look_slot] : 1'b0;
  wire [IW-1:0] index_ahead = look_in_range ? index_reg[look_slot] : {IW{1'b0}};
  wire [1:0] commit_words = commit_hit ? rd_done_count[1:0] : 2'd0;
  reg [NUM_CH-1:0] lookup_select;
  reg look_valid_reg;
  reg [NUM_CH-1:0] look_select_reg;
  reg [IDX_W-1:0] look_slot_reg;
  reg [`CPG_LOOP_SYM_W-1:0] look_symbol_reg;
  reg [1:0] look_count_reg;
  reg look_head_reg;
  reg [IW-1:0] look_index_reg;
  reg look_flush_reg;
  integer s;

  always @(*) begin
    for (s = 0; s < NUM_CH; s = s + 1) begin
      lookup_select[s] = (lookup_channel == s[CW-1:0]);
    end
  end

  // Lookup: drop words older than the symbol's word
  wire [IW-1:0] word = look_symbol_reg[`CPG_LOOP_SYM_W-1:7];
  wire [IW-1:0] ahead = word - look_index_reg;
  wire behind = (word < look_index_reg);
  wire [1:0] drop = behind ? 2'd0 :
      (ahead >= {{(IW - 2) {1'b0}}, look_count_reg}) ? look_count_reg : ahead[1:0];
  wire found = !behind && (ahead < {{(IW - 2) {1'b0}}, look_count_reg});
  wire slot = look_head_reg ^ drop[0];
  wire [IW-1:0] look_end = look_index_reg + {{(IW - 2) {1'b0}}, look_count_reg};
  wire [IW-1:0] look_index_next = behind ? look_index_reg : found ? word : look_end;
  wire look_update = look_valid_reg && !look_flush_reg;
  wire look_same = look_valid_reg && ((look_select_reg & lookup_select) != {NUM_CH{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      look_valid_reg <= 1'b0;
    end else begin
      look_valid_reg <= lookup_valid;
    end
  end

  always @(posedge clk) begin
    look_select_reg <= lookup_select;
    look_slot_reg   <= look_slot;
    look_symbol_reg <= lookup_symbol;
    look_flush_reg  <= flush_hit;
    if (look_same && look_flush_reg) begin
      look_count_reg <= commit_words;
      look_index_reg <= {IW{1'b0}};
    end else if (look_same) begin
      look_count_reg <= look_count_reg - drop + commit_words;
      look_index_reg <= look_index_next;
    end else begin
      look_count_reg <= count_ahead + commit_words;
      look_index_reg <= index_ahead;
    end

    // A flush keeps the head, also over a lookup served in its cycle
    if (look_same) begin
      look_head_reg <= (flush_hit || look_flush_reg) ? look_head_reg : slot;
    end else begin
      look_head_reg <= head_ahead;
    end
  end

  integer c;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < NUM_CH; c = c + 1) begin
        count_reg[c] <= 2'd0;
        head_reg[c]  <= 1'b0;
        index_reg[c] <= {IW{1'b0}};
      end
      hold_reg <= {NUM_CH{1'b0}};
    end else begin
      for (c = 0; c < NUM_CH; c = c + 1) begin
        if (flush_valid && flush_channel == c[CW-1:0]) begin
          count_reg[c] <= 2'd0;
          index_reg[c] <= {IW{1'b0}};
        end else begin
          count_reg[c] <= count_reg[c] - ((look_update && look_select_reg[c]) ? drop : 2'd0) +
              ((commit && fetch_channel_reg == c[CW-1:0]) ? rd_done_count[1:0] : 2'd0);
          if (look_update && look_select_reg[c]) begin
            head_reg[c]  <= slot;
            index_reg[c] <= look_index_next;
          end
        end
        if ((flush_valid && flush_channel == c[CW-1:0]) || (seen_valid && seen_channel == c[CW-1:0])) begin
          hold_reg[c] <= 1'b0;
        end
        if (short && fetch_channel_reg == c[CW-1:0]) begin
          hold_reg[c] <= 1'b1;
        end
      end
    end
  end

  // Round-robin choice among channels that have room
  reg [NUM_CH-1:0] want;
  reg [NUM_CH-1:0] above;
  reg [NUM_CH-1:0] candidates;
  reg [NUM_CH-1:0] pick;
  reg [    CW-1:0] pick_channel;

  always @(*) begin
    for (c = 0; c < NUM_CH; c = c + 1) begin
      want[c]  = active[c] && assist_en[c] && (count_reg[c] != 2'd2) && !hold_reg[c];
      above[c] = want[c] && (c > pointer_reg);
    end
    candidates   = (above != {NUM_CH{1'b0}}) ? above : want;
    pick         = candidates & (~candidates + 1'b1);
    pick_channel = {CW{1'b0}};
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (pick[c]) begin
        pick_channel = pick_channel | c[CW-1:0];
      end
    end
  end

  // Fetcher
  wire [IDX_W-1:0] fetch_index = fetch_channel_reg[IDX_W-1:0];
  wire [1:0] fetch_count = (fetch_index <= LAST_INDEX) ? count_reg[fetch_index] : 2'd0;
  wire fetch_head = (fetch_index <= LAST_INDEX) ? head_reg[fetch_index] : 1'b0;
  wire fetch_want = (fetch_index <= LAST_INDEX) ? want[fetch_index] : 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_state_reg   <= FETCH_IDLE;
      fetch_channel_reg <= {CW{1'b0}};
      fetch_count_reg   <= 2'd0;
      fetch_slot_reg    <= 1'b0;
      fetch_beat_reg    <= 1'b0;
      fetch_flushed_reg <= 1'b0;
      pointer_reg       <= {CW{1'b0}};
    end else begin
      case (fetch_state_reg)
        FETCH_IDLE: begin
          if (want != {NUM_CH{1'b0}}) begin
            fetch_channel_reg <= pick_channel;
            pointer_reg       <= pick_channel;
            fetch_state_reg   <= FETCH_PICK;
          end
        end
        FETCH_PICK: begin
          // The room is read one cycle after the choice, so a lookup in between is seen
          fetch_count_reg   <= 2'd2 - fetch_count;
          fetch_slot_reg    <= fetch_head ^ fetch_count[0];
          fetch_flushed_reg <= 1'b0;
          fetch_beat_reg    <= 1'b0;
          if (fetch_want && !(flush_valid && flush_channel == fetch_channel_reg)) begin
            fetch_state_reg <= FETCH_REQ;
          end else begin
            fetch_state_reg <= FETCH_IDLE;
          end
        end
        FETCH_REQ: begin
          if (rd_req_ready) begin
            fetch_state_reg <= FETCH_DATA;
          end
        end
        default: begin
          if (rd_data_valid) begin
            fetch_beat_reg <= ~fetch_beat_reg;
          end
          if (rd_done_valid) begin
            fetch_state_reg <= FETCH_IDLE;
          end
        end
      endcase
      if (flush_valid && flush_channel == fetch_channel_reg && fetch_state_reg != FETCH_IDLE) begin
        fetch_flushed_reg <= 1'b1;
      end
    end
  end

  assign rd_req_valid = (fetch_state_reg == FETCH_REQ);
  assign rd_req_ring  = `CPG_RING_ASSIST_BASE + {2'd0, fetch_channel_reg};
  assign rd_req_count = {3'd0, fetch_count_reg};
  assign fetch_error  = (fetch_state_reg == FETCH_DATA) && rd_done_valid && rd_done_error;

  // Word buffer, two slots per channel
  wire [DW-1:0] read_word;
  reg  [   6:0] bit_index_reg;
  reg           read_valid_reg;
  reg           read_found_reg;
  reg           done_reg;
  reg           found_reg;
  reg           bit_reg;

  cpg_ram_1r1w #(
      .WIDTH (DW),
      .DEPTH (2 * NUM_CH),
      .ADDR_W(IDX_W + 1)
  ) u_words (
      .clk    (clk),
      .wr_en  (fetch_state_reg == FETCH_DATA && rd_data_valid),
      .wr_addr({fetch_index, fetch_slot_reg ^ fetch_beat_reg}),
      .wr_data(rd_data),
      .rd_en  (look_valid_reg),
      .rd_addr({look_slot_reg, slot}),
      .rd_data(read_word)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
      done_reg       <= 1'b0;
    end else begin
      read_valid_reg <= look_valid_reg;
      done_reg       <= read_valid_reg;
    end
  end

  always @(posedge clk) begin
    bit_index_reg  <= look_symbol_reg[6:0];
    read_found_reg <= found && !look_flush_reg;
    found_reg      <= read_found_reg;
    bit_reg        <= read_word[bit_index_reg];
  end

  assign lookup_done  = done_reg;
  assign lookup_found = found_reg;
  assign lookup_bit   = bit_reg;

endmodule
