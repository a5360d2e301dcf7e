// Segment fetch engine.
//
// We pick enabled targets with room in their queue round-robin and ask the DMA
// reader for as many entries as fit. Up to four requests, each for a different
// target, are in flight at once. The reader answers them in order, so they wait
// in a short list, and beats and dones go to the oldest request still waiting
// for them. Entries are written behind the queue's entries as they arrive and
// join the queue only when the request ends without an error. A request is
// dropped when its target is disabled, or on a time break, or when a flush of
// its target comes before the bus has moved the ring past it. A target whose
// ring came back short rests until the retry tick or a write of the ring's
// TAIL.
`include "cpg_defs.vh"
`include "cpg_pred_defs.vh"

module cpg_pred_fetch #(
    parameter NT = 26
) (
    input clk,
    input rst_n,

    input                               time_break,
    input [                     NT-1:0] target_enable,
    input [   NT*`CPG_PRED_COUNT_W-1:0] queue_count,
    input [NT*`CPG_PRED_QUEUE_LOG2-1:0] queue_head,

    // flush and TAIL wake
    input                     flush_valid,
    input [`CPG_TARGET_W-1:0] flush_target,
    input                     flush_hold,
    input [`CPG_TARGET_W-1:0] flush_hold_target,
    input                     tail_wake_valid,
    input [`CPG_TARGET_W-1:0] tail_wake_target,

    // DMA read client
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

    // segment writes and commits
    output reg                                          ram_wr_en,
    output reg [`CPG_TARGET_W+`CPG_PRED_QUEUE_LOG2-1:0] ram_wr_addr,
    output reg [                        `CPG_SEG_W-1:0] ram_wr_data,
    output reg                                          commit_valid,
    output reg [                     `CPG_TARGET_W-1:0] commit_target,
    output reg [                 `CPG_PRED_COUNT_W-1:0] commit_count,

    // status
    output     [NT-1:0] in_flight,
    output     [NT-1:0] resting,
    output              fetch_pulse,
    output reg          error_pulse
);

  localparam TW = `CPG_TARGET_W;
  localparam QL = `CPG_PRED_QUEUE_LOG2;
  localparam CW = `CPG_PRED_COUNT_W;
  localparam [CW-1:0] DEPTH = `CPG_PRED_QUEUE_DEPTH;
  localparam LIST = `CPG_PRED_INFLIGHT;
  localparam LL = $clog2(LIST);
  localparam LCW = LL + 1;
  localparam [LCW-1:0] LIST_FULL = LIST;

  // one bit of a per-target vector
  function pick_bit;
    input [NT-1:0] bits;
    input [TW-1:0] index;
    integer k;
    begin
      pick_bit = 1'b0;
      for (k = 0; k < NT; k = k + 1) begin
        if (index == k[TW-1:0]) begin
          pick_bit = bits[k];
        end
      end
    end
  endfunction

  // one-hot of a target
  function [NT-1:0] decode;
    input [TW-1:0] index;
    integer k;
    begin
      for (k = 0; k < NT; k = k + 1) begin
        decode[k] = (index == k[TW-1:0]);
      end
    end
  endfunction

  // a request of this target must lose its entries this cycle
  function killed;
    input [TW-1:0] target;
    input [NT-1:0] enable;
    input brk;
    input flush;
    input [TW-1:0] flushed;
    begin
      killed = !pick_bit(enable, target) || brk || (flush && (flushed == target));
    end
  endfunction

  integer t;
  integer k;

  // candidates
  reg [NT-1:0] has_room;

  always @(*) begin
    for (t = 0; t < NT; t = t + 1) begin
      has_room[t] = (queue_count[t*CW+:CW] < DEPTH);
    end
  end

  // The candidates are registered and the choice is offered for one cycle. The
  // offer is taken only if its target is still enabled, not being flushed and
  // no time break is high, so those ports reach no round-robin logic. Its queue
  // can only have gained room since, and the room is read again as it is taken.
  // A target with a request in flight is not a candidate, which also covers the
  // cycle in which its entries are added and not yet counted.
  reg [NT-1:0] eligible_reg;
  reg offer_reg;
  reg [TW-1:0] offer_target_reg;
  reg [NT-1:0] resting_reg;
  reg [NT-1:0] in_flight_reg;
  reg issue_valid_reg;
  reg [LCW-1:0] list_count_reg;

  wire [NT-1:0] held = flush_hold ? decode(flush_hold_target) : {NT{1'b0}};
  wire pick_enable = !offer_reg && !issue_valid_reg && (list_count_reg != LIST_FULL);
  wire [NT-1:0] grant;
  reg [TW-1:0] grant_target;
  reg [CW-1:0] offer_count;

  wire offer_held = flush_hold && (flush_hold_target == offer_target_reg);
  wire take_offer = offer_reg && !offer_held && !killed(
      offer_target_reg, target_enable, time_break, flush_valid, flush_target
  );

  cpg_gen_arbiter #(
      .N(NT)
  ) u_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(eligible_reg),
      .enable (pick_enable),
      .grant  (grant)
  );

  always @(*) begin
    grant_target = {TW{1'b0}};
    offer_count  = {CW{1'b0}};
    for (t = 0; t < NT; t = t + 1) begin
      if (grant[t]) begin
        grant_target = t[TW-1:0];
      end
      if (offer_target_reg == t[TW-1:0]) begin
        offer_count = queue_count[t*CW+:CW];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      eligible_reg     <= {NT{1'b0}};
      offer_reg        <= 1'b0;
      offer_target_reg <= {TW{1'b0}};
    end else begin
      eligible_reg     <= target_enable & has_room & ~resting_reg & ~in_flight_reg & ~held;
      offer_reg        <= |grant;
      offer_target_reg <= grant_target;
    end
  end

  // request waiting for the reader
  reg [TW-1:0] issue_target_reg;
  reg [CW-1:0] issue_room_reg;
  reg issue_dropped_reg;
  reg issue_woken_reg;
  reg [QL-1:0] issue_slot;

  always @(*) begin
    issue_slot = {QL{1'b0}};
    for (t = 0; t < NT; t = t + 1) begin
      if (issue_target_reg == t[TW-1:0]) begin
        issue_slot = queue_head[t*QL+:QL] + queue_count[t*CW+:QL];
      end
    end
  end

  // A flush does not drop the request that waits for the reader. The bus
  // orders the ring move and the request's ready pulse as it served them, so
  // a request taken while the flush still holds its target read the entries
  // the move skips and is dropped, and one taken after the move reads only
  // new entries and is kept. Its entries go behind what the trim kept, so the
  // slot is taken from the queue when the reader takes the request.
  wire issue_taken = issue_valid_reg && rd_req_ready;
  wire issue_killed = killed(issue_target_reg, target_enable, time_break, 1'b0, flush_target);
  wire issue_before_move = (flush_valid && (flush_target == issue_target_reg)) ||
      (flush_hold && (flush_hold_target == issue_target_reg));
  wire          issue_wake = (tail_wake_valid && (tail_wake_target == issue_target_reg)) ||
      (flush_valid && (flush_target == issue_target_reg));

  // Requests taken by the reader, oldest at the head. A flag marks a request
  // dropped, and another one a request whose target was woken or flushed since
  // it was made, as its short answer no longer says the ring is empty.
  reg [LIST*TW-1:0] list_target_reg;
  reg [LIST*CW-1:0] list_room_reg;
  reg [LIST*QL-1:0] list_slot_reg;
  reg [LIST-1:0] list_dropped_reg;
  reg [LIST-1:0] list_woken_reg;
  reg [LL-1:0] list_head_reg;

  wire [LL-1:0] list_tail = list_head_reg + list_count_reg[LL-1:0];
  wire [LL-1:0] list_next = list_head_reg + 1'b1;
  wire [TW-1:0] head_target = list_target_reg[list_head_reg*TW+:TW];
  wire [CW-1:0] head_room = list_room_reg[list_head_reg*CW+:CW];
  reg [LIST-1:0] list_killed;
  reg [LIST-1:0] list_wake;

  always @(*) begin
    for (k = 0; k < LIST; k = k + 1) begin
      list_killed[k] =
          killed(list_target_reg[k*TW+:TW], target_enable, time_break, flush_valid, flush_target);
      list_wake[k] = (tail_wake_valid && (tail_wake_target == list_target_reg[k*TW+:TW])) ||
          (flush_valid && (flush_target == list_target_reg[k*TW+:TW]));
    end
  end

  // done of the oldest request
  wire [`CPG_RD_COUNT_W-1:0] room_wide = {{(`CPG_RD_COUNT_W - CW) {1'b0}}, head_room};
  wire short_fetch = rd_done_error || (rd_done_count < room_wide);
  wire [CW-1:0] done_entries = (rd_done_count > room_wide) ? head_room : rd_done_count[CW-1:0];
  wire head_live = !list_dropped_reg[list_head_reg] && !list_killed[list_head_reg];
  wire head_rests = short_fetch && !list_woken_reg[list_head_reg] && !list_wake[list_head_reg];

  // Beats follow the requests in order, and a request's last beat carries the
  // mark, so the beats move on to the next request at the mark and may do so
  // before the done. A request that reads nothing has no beats, and its done
  // moves them on instead, so its done must come before the next request's
  // first beat, or with it.
  reg odd_beat_reg;
  reg [QL-1:0] pairs_reg;
  reg [LL-1:0] beat_entry_reg;
  reg [`CPG_AXI_DATA_W-1:0] first_beat_reg;
  reg retire_reg;

  wire beat_fresh = !odd_beat_reg && (pairs_reg == {QL{1'b0}});
  wire empty_done = rd_done_valid && (beat_entry_reg == list_head_reg) && beat_fresh &&
      !(rd_data_valid && rd_data_last);
  wire [LL-1:0] beat_entry = empty_done ? list_next : beat_entry_reg;
  wire [TW-1:0] beat_target = list_target_reg[beat_entry*TW+:TW];
  wire [QL-1:0] beat_slot = list_slot_reg[beat_entry*QL+:QL] + pairs_reg;

  // retry tick, wakes and flushes
  reg [`CPG_PRED_RETRY_LOG2-1:0] retry_reg;
  wire retry_tick = (retry_reg == {`CPG_PRED_RETRY_LOG2{1'b1}});
  wire [NT-1:0] wake_bits = tail_wake_valid ? decode(tail_wake_target) : {NT{1'b0}};
  wire [NT-1:0] flush_bits = flush_valid ? decode(flush_target) : {NT{1'b0}};
  wire [NT-1:0] rest_keep = target_enable & {NT{!retry_tick}} & ~wake_bits & ~flush_bits;
  wire [NT-1:0] rest_set = (rd_done_valid && head_rests) ? decode(head_target) : {NT{1'b0}};
  wire [NT-1:0] set_in_flight = take_offer ? decode(offer_target_reg) : {NT{1'b0}};
  wire [NT-1:0] clear_in_flight = retire_reg ? decode(commit_target) : {NT{1'b0}};

  assign fetch_pulse = issue_taken;

  always @(posedge clk) begin
    if (!rst_n) begin
      resting_reg       <= {NT{1'b0}};
      in_flight_reg     <= {NT{1'b0}};
      retry_reg         <= {`CPG_PRED_RETRY_LOG2{1'b0}};
      issue_valid_reg   <= 1'b0;
      issue_target_reg  <= {TW{1'b0}};
      issue_room_reg    <= {CW{1'b0}};
      issue_dropped_reg <= 1'b0;
      issue_woken_reg   <= 1'b0;
      list_target_reg   <= {(LIST * TW) {1'b0}};
      list_room_reg     <= {(LIST * CW) {1'b0}};
      list_slot_reg     <= {(LIST * QL) {1'b0}};
      list_dropped_reg  <= {LIST{1'b0}};
      list_woken_reg    <= {LIST{1'b0}};
      list_head_reg     <= {LL{1'b0}};
      list_count_reg    <= {LCW{1'b0}};
      odd_beat_reg      <= 1'b0;
      beat_entry_reg    <= {LL{1'b0}};
      pairs_reg         <= {QL{1'b0}};
      ram_wr_en         <= 1'b0;
      retire_reg        <= 1'b0;
      commit_valid      <= 1'b0;
      commit_target     <= {TW{1'b0}};
      commit_count      <= {CW{1'b0}};
      error_pulse       <= 1'b0;
    end else begin
      retire_reg   <= 1'b0;
      commit_valid <= 1'b0;
      error_pulse  <= 1'b0;
      retry_reg    <= retry_reg + 1'b1;

      resting_reg   <= (resting_reg & rest_keep) | rest_set;
      in_flight_reg <= (in_flight_reg & ~clear_in_flight) | set_in_flight;

      // new request
      if (take_offer) begin
        issue_valid_reg   <= 1'b1;
        issue_target_reg  <= offer_target_reg;
        issue_room_reg    <= DEPTH - offer_count;
        issue_dropped_reg <= 1'b0;
        issue_woken_reg   <= 1'b0;
      end else begin
        if (issue_taken) begin
          issue_valid_reg <= 1'b0;
        end
        issue_dropped_reg <= issue_dropped_reg || issue_killed;
        issue_woken_reg   <= issue_woken_reg || issue_wake;
      end

      // list of requests in flight
      list_dropped_reg <= list_dropped_reg | list_killed;
      list_woken_reg   <= list_woken_reg | list_wake;
      for (k = 0; k < LIST; k = k + 1) begin
        if (issue_taken && (list_tail == k[LL-1:0])) begin
          list_target_reg[k*TW+:TW] <= issue_target_reg;
          list_room_reg[k*CW+:CW]   <= issue_room_reg;
          list_slot_reg[k*QL+:QL]   <= issue_slot;
          list_dropped_reg[k]       <= issue_dropped_reg || issue_killed || issue_before_move;
          list_woken_reg[k]         <= issue_woken_reg || issue_wake;
        end
      end
      if (rd_done_valid) begin
        list_head_reg <= list_next;
      end
      list_count_reg <= list_count_reg + {{LL{1'b0}}, issue_taken} - {{LL{1'b0}}, rd_done_valid};

      // beats, two to a segment
      if (rd_data_valid && rd_data_last) begin
        beat_entry_reg <= beat_entry + 1'b1;
        odd_beat_reg   <= 1'b0;
        pairs_reg      <= {QL{1'b0}};
      end else if (rd_data_valid) begin
        beat_entry_reg <= beat_entry;
        odd_beat_reg   <= !odd_beat_reg;
        if (odd_beat_reg) begin
          pairs_reg <= pairs_reg + 1'b1;
        end
      end else if (empty_done) begin
        beat_entry_reg <= list_next;
      end
      ram_wr_en <= rd_data_valid && odd_beat_reg;

      // done, and the commit a cycle later
      if (rd_done_valid) begin
        retire_reg    <= 1'b1;
        commit_valid  <= !rd_done_error && head_live;
        commit_target <= head_target;
        commit_count  <= done_entries;
        error_pulse   <= rd_done_error;
      end
    end
  end

  // beat pairing
  always @(posedge clk) begin
    if (rd_data_valid) begin
      if (!odd_beat_reg) begin
        first_beat_reg <= rd_data;
      end
      ram_wr_addr <= {beat_target, beat_slot};
      ram_wr_data <= {rd_data, first_beat_reg};
    end
  end

  assign rd_req_valid = issue_valid_reg;
  assign rd_req_ring  = `CPG_RING_PRED_BASE + {{(`CPG_RING_W - TW) {1'b0}}, issue_target_reg};
  assign rd_req_count = {{(`CPG_RD_COUNT_W - CW) {1'b0}}, issue_room_reg};
  assign in_flight    = in_flight_reg;
  assign resting      = resting_reg;

endmodule
