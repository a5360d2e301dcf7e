// Formal harness of the DMA reader cpg_bus_rd. Clients tag bits 1:0 of their
// ring with their number, and a request is named by the slot {client, index}
// that the reader gives it, so table operations can be matched to requests.
// The harness gives each burst its request from the lengths the table
// returned, and one slot chosen at the start is followed beat by beat.
`include "cpg_defs.vh"
`include "cpg_bus_defs.vh"

module cpg_bus_rd_fv #(
    parameter CHECK_BURSTS = 1,
    parameter CHECK_DATA   = 1,
    parameter CHECK_COMMIT = 1,
    parameter CHECK_ADDR   = 1
) (
    input                                           clk,
    input                                           rst_n,
    input [                `CPG_NUM_RD_CLIENTS-1:0] rd_req_valid,
    input [    `CPG_NUM_RD_CLIENTS*`CPG_RING_W-1:0] rd_req_ring,
    input [`CPG_NUM_RD_CLIENTS*`CPG_RD_COUNT_W-1:0] rd_req_count,
    input                                           op_ready,
    input                                           res_valid,
    input [                        `CPG_TRES_W-1:0] res_status,
    input                                           res_error,
    input [                    `CPG_RD_COUNT_W-1:0] res_count,
    input [                   `CPG_BEAT_ADDR_W-1:0] res_addr,
    input [                   `CPG_BEAT_ADDR_W-1:0] res_base,
    input [                                    5:0] res_first_beats,
    input [                                    5:0] res_second_beats,
    input                                           commit_done,
    input                                           ar_ready,
    input                                           r_valid,
    input [                    `CPG_AXI_DATA_W-1:0] r_data,
    input [                                    1:0] r_resp,
    input                                           r_last,
    input [                                    3:0] watch_in
);

  localparam NC = `CPG_NUM_RD_CLIENTS;
  localparam NW = `CPG_RD_COUNT_W;
  localparam RW = `CPG_RING_W;
  localparam AW = `CPG_BEAT_ADDR_W;
  localparam DW = `CPG_AXI_DATA_W;
  localparam NQ = NC * `CPG_RD_DEPTH;
  localparam NT = `CPG_RD_TAKEN_MAX;
  localparam QD = 4;
  localparam RQ = 8;

  wire [   NC-1:0] rd_req_ready;
  wire [   NC-1:0] rd_data_valid;
  wire [   DW-1:0] rd_data_beat;
  wire [   NC-1:0] rd_data_last;
  wire [   NC-1:0] rd_done_valid;
  wire [NC*NW-1:0] rd_done_count;
  wire [   NC-1:0] rd_done_error;
  wire             op_valid;
  wire             op_commit;
  wire [   RW-1:0] op_ring;
  wire [   NW-1:0] op_count;
  wire [      1:0] op_resp;
  wire             ar_valid;
  wire [   AW-1:0] ar_beat_addr;
  wire [      3:0] ar_len;

  cpg_bus_rd u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_req_valid    (rd_req_valid),
      .rd_req_ready    (rd_req_ready),
      .rd_req_ring     (rd_req_ring),
      .rd_req_count    (rd_req_count),
      .rd_data_valid   (rd_data_valid),
      .rd_data_beat    (rd_data_beat),
      .rd_data_last    (rd_data_last),
      .rd_done_valid   (rd_done_valid),
      .rd_done_count   (rd_done_count),
      .rd_done_error   (rd_done_error),
      .op_valid        (op_valid),
      .op_ready        (op_ready),
      .op_commit       (op_commit),
      .op_ring         (op_ring),
      .op_count        (op_count),
      .op_resp         (op_resp),
      .res_valid       (res_valid),
      .res_status      (res_status),
      .res_error       (res_error),
      .res_count       (res_count),
      .res_addr        (res_addr),
      .res_base        (res_base),
      .res_first_beats (res_first_beats),
      .res_second_beats(res_second_beats),
      .commit_done     (commit_done),
      .ar_valid        (ar_valid),
      .ar_ready        (ar_ready),
      .ar_beat_addr    (ar_beat_addr),
      .ar_len          (ar_len),
      .r_valid         (r_valid),
      .r_data          (r_data),
      .r_resp          (r_resp),
      .r_last          (r_last)
  );

  // reset in the first cycle only
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @(*) assume (rst_n == started_reg);

  // the followed slot, fixed from the start
  reg  [3:0] watch_reg;
  wire [1:0] watch_client = watch_reg[3:2];

  always @(posedge clk) watch_reg <= watch_in;

  always @(*) begin
    if (rst_n) assume (watch_in == watch_reg);
  end

  // clients hold a request until it is answered and tag their ring
  reg [NC-1:0] req_wait_reg;
  reg [NC*RW-1:0] req_ring_reg;
  reg [NC*NW-1:0] req_count_reg;
  integer c;

  always @(posedge clk) begin
    if (!rst_n) req_wait_reg <= {NC{1'b0}};
    else req_wait_reg <= rd_req_valid & ~rd_req_ready;
    req_ring_reg  <= rd_req_ring;
    req_count_reg <= rd_req_count;
  end

  always @(*) begin
    for (c = 0; c < NC; c = c + 1) begin
      assume (rd_req_ring[c*RW+:2] == c[1:0]);
      if (req_wait_reg[c]) begin
        assume (rd_req_valid[c]);
        assume (rd_req_ring[c*RW+:RW] == req_ring_reg[c*RW+:RW]);
        assume (rd_req_count[c*NW+:NW] == req_count_reg[c*NW+:NW]);
      end
    end
  end

  // The table answers each taken operation once. A taken read has 1 to 32
  // beats in at most two parts. The slot of an operation is the one the
  // table port holds it for.
  reg        op_open_reg;
  reg        op_lookup_reg;
  reg  [3:0] op_slot_reg;

  wire [3:0] port_slot = u_dut.u_port.client_reg;
  wire       op_take = op_valid && op_ready;
  wire       taken = res_valid && op_lookup_reg && res_status == `CPG_TRES_TAKEN;
  wire [6:0] taken_beats = {1'b0, res_first_beats} + {1'b0, res_second_beats};

  always @(posedge clk) begin
    if (!rst_n) op_open_reg <= 1'b0;
    else if (op_take) op_open_reg <= 1'b1;
    else if (res_valid) op_open_reg <= 1'b0;
    if (op_take) begin
      op_lookup_reg <= !op_commit;
      op_slot_reg   <= port_slot;
    end
  end

  always @(*) begin
    if (!op_open_reg || op_take) assume (!res_valid);
    if (!op_valid) assume (!op_ready);
    if (taken) assume (res_first_beats != 0 && taken_beats <= 7'd32);
  end

  // Taken requests in issue order, with their length, their client and
  // whether they are the followed slot's, so each burst can be given its
  // request.
  reg  [   6:0] req_beats_reg                                    [0:RQ-1];
  reg  [   1:0] req_client_reg                                   [0:RQ-1];
  reg  [RQ-1:0] req_watch_reg;
  reg  [   2:0] req_wr_reg;
  reg  [   2:0] req_rd_reg;
  reg  [   3:0] req_level_reg;
  reg  [   6:0] req_done_reg;

  reg           ar_hold_reg;

  wire          ar_take = ar_valid && ar_ready;
  wire          ar_new = ar_valid && !ar_hold_reg;
  wire [   4:0] ar_beats = {1'b0, ar_len} + 5'd1;
  wire [   6:0] head_beats = req_beats_reg[req_rd_reg];
  wire          head_watch = req_watch_reg[req_rd_reg];
  wire [   1:0] head_client = req_client_reg[req_rd_reg];
  wire [   6:0] head_done_next = req_done_reg + {2'd0, ar_beats};
  wire          head_end = head_done_next == head_beats;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_wr_reg    <= 3'd0;
      req_rd_reg    <= 3'd0;
      req_level_reg <= 4'd0;
      req_done_reg  <= 7'd0;
    end else begin
      if (taken) begin
        req_beats_reg[req_wr_reg] <= taken_beats;
        req_client_reg[req_wr_reg] <= op_slot_reg[3:2];
        req_watch_reg[req_wr_reg] <= op_slot_reg == watch_reg;
        req_wr_reg <= req_wr_reg + 3'd1;
      end
      if (ar_new) begin
        req_done_reg <= head_end ? 7'd0 : head_done_next;
        if (head_end) req_rd_reg <= req_rd_reg + 3'd1;
      end
      req_level_reg <= req_level_reg + taken - (ar_new && head_end);
    end
  end

  // the followed slot's request: next address, beats left in this part,
  // the second part, its entry count and its error
  reg w_open_reg;
  reg [AW-1:0] w_addr_reg;
  reg [5:0] w_part_reg;
  reg [5:0] w_second_reg;
  reg [AW-1:0] w_base_reg;
  reg [NW-1:0] w_count_reg;
  reg w_error_reg;
  reg [1:0] w_resp_reg;
  reg w_finished_reg;

  wire w_burst = ar_new && head_watch;
  wire w_switch = {1'b0, ar_beats} == w_part_reg;
  wire [AW-1:0] w_addr_next = w_switch ? w_base_reg : w_addr_reg + {{(AW - 5) {1'b0}}, ar_beats};
  wire [5:0] w_part_next = w_switch ? w_second_reg : w_part_reg - {1'b0, ar_beats};
  wire [5:0] w_second_next = w_switch ? 6'd0 : w_second_reg;

  // bursts presented on AR, with the request they belong to
  reg [3:0] burst_len_reg[0:QD-1];
  reg [1:0] burst_client_reg[0:QD-1];
  reg [QD-1:0] burst_watch_reg;
  reg [QD-1:0] burst_end_reg;
  reg [1:0] burst_wr_reg;
  reg [1:0] burst_rd_reg;
  reg [2:0] burst_level_reg;
  reg [3:0] beat_reg;

  wire beat_watch = burst_watch_reg[burst_rd_reg];
  wire [1:0] beat_client = burst_client_reg[burst_rd_reg];
  wire beat_end = burst_end_reg[burst_rd_reg] && r_last;
  wire r_end = r_valid && r_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      burst_wr_reg    <= 2'd0;
      burst_rd_reg    <= 2'd0;
      burst_level_reg <= 3'd0;
      beat_reg        <= 4'd0;
      ar_hold_reg     <= 1'b0;
    end else begin
      ar_hold_reg <= ar_valid && !ar_ready;
      if (ar_new) begin
        burst_len_reg[burst_wr_reg] <= ar_len;
        burst_client_reg[burst_wr_reg] <= head_client;
        burst_watch_reg[burst_wr_reg] <= head_watch;
        burst_end_reg[burst_wr_reg] <= head_end;
        burst_wr_reg <= burst_wr_reg + 2'd1;
      end
      if (r_end) burst_rd_reg <= burst_rd_reg + 2'd1;
      burst_level_reg <= burst_level_reg + ar_new - r_end;
      if (r_valid) beat_reg <= r_last ? 4'd0 : beat_reg + 4'd1;
    end
  end

  // memory answers accepted bursts in order, with the right lengths
  always @(*) begin
    if (burst_level_reg == {2'd0, ar_hold_reg}) assume (!r_valid);
    if (r_valid && (CHECK_DATA || CHECK_COMMIT)) begin
      assume (r_last == (beat_reg == burst_len_reg[burst_rd_reg]));
    end
  end

  // completed requests not yet committed, and those ahead of the followed one
  reg  [4:0] uncommitted_reg;
  reg  [4:0] ahead_reg;

  wire       commit_take = op_take && op_commit;
  wire       w_commit = commit_take && port_slot == watch_reg;
  wire       req_end = r_valid && beat_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_open_reg      <= 1'b0;
      w_finished_reg  <= 1'b0;
      uncommitted_reg <= 5'd0;
    end else begin
      if (taken && op_slot_reg == watch_reg) begin
        w_open_reg     <= 1'b1;
        w_finished_reg <= 1'b0;
        w_addr_reg     <= res_addr;
        w_part_reg     <= res_first_beats;
        w_second_reg   <= res_second_beats;
        w_base_reg     <= res_base;
        w_count_reg    <= res_count;
        w_error_reg    <= 1'b0;
      end
      if (w_burst) begin
        w_addr_reg   <= w_addr_next;
        w_part_reg   <= w_part_next;
        w_second_reg <= w_second_next;
      end
      if (r_valid && beat_watch) begin
        if (r_resp[1] && !w_error_reg) begin
          w_error_reg <= 1'b1;
          w_resp_reg  <= r_resp;
        end
      end
      if (req_end && beat_watch) begin
        w_finished_reg <= 1'b1;
        ahead_reg      <= uncommitted_reg - commit_take;
      end else if (commit_take && !w_commit && ahead_reg != 0) begin
        ahead_reg <= ahead_reg - 5'd1;
      end
      if (w_commit) w_open_reg <= 1'b0;
      uncommitted_reg <= uncommitted_reg + req_end - commit_take;
    end
  end

  // slots holding a taken request, from their result to their commit
  reg [NQ-1:0] held_reg;

  always @(posedge clk) begin
    if (!rst_n) held_reg <= {NQ{1'b0}};
    else begin
      if (taken) held_reg[op_slot_reg] <= 1'b1;
      if (commit_take) held_reg[port_slot] <= 1'b0;
    end
  end

  // The harness queues are the DUT's queues in the same order: requests not
  // yet fully presented on AR are a burst just loaded, the address generator
  // and the issue queue, and bursts presented are the tracker less a burst
  // just loaded. These invariants make the data and commit proofs close by
  // induction.
  localparam ISSUE_W = 4 + AW + 6 + 6 + AW;

  wire [2:0] issue_count = u_dut.u_issue.count_reg;
  wire [1:0] issue_rd = u_dut.u_issue.rd_ptr_reg;
  wire [1:0] issue_wr = u_dut.u_issue.wr_ptr_reg;
  wire [2:0] track_count = u_dut.u_track.count_reg;
  wire [1:0] track_rd = u_dut.u_track.rd_ptr_reg;
  wire [1:0] track_wr = u_dut.u_track.wr_ptr_reg;
  wire [3:0] commit_count = u_dut.u_commit.count_reg;
  wire [2:0] commit_rd = u_dut.u_commit.rd_ptr_reg;
  wire [2:0] commit_wr = u_dut.u_commit.wr_ptr_reg;
  wire [4:0] track_newest = u_dut.u_track.mem_reg[track_wr-2'd1];
  wire gen_active = u_dut.gen_active_reg;
  wire [3:0] gen_slot = u_dut.gen_slot_reg;
  wire [6:0] gen_left = {1'b0, u_dut.gen_rem_reg} + {1'b0, u_dut.gen_second_reg};
  wire new_ends = ar_new && track_newest[0];
  wire new_joins = ar_new && !track_newest[0];
  wire [2:0] gen_pos = {2'd0, new_ends};
  wire [2:0] issue_pos = gen_pos + {2'd0, gen_active};
  wire [6:0] head_left = head_beats - req_done_reg;
  wire port_busy = u_dut.u_port.valid_reg || u_dut.u_port.wait_reg;
  wire port_commit = u_dut.u_port.valid_reg && u_dut.u_port.commit_reg;
  integer i;
  integer j;
  reg w_pending;
  reg w_ended;

  // where each slot's request is: issue queue, generator, tracker (its last
  // burst) or waiting for its commit
  wire [ISSUE_W-1:0] issue_slot[0:3];
  wire [3:0] issue_owner[0:3];
  wire [4:0] track_slot[0:3];
  wire [3:0] commit_slot[0:NT-1];
  wire [5*NQ-1:0] place_count;
  wire [6:0] req_beats_at[0:RQ-1];
  wire [1:0] req_client_at[0:RQ-1];
  wire [RQ-1:0] req_watch_at;
  reg [3:0] commit_places[0:NQ-1];
  reg [4:0] held_count;
  reg [2:0] track_ends;

  genvar g, h;

  generate
    // offsets sized to the pointers, so the sums wrap as the pointers do
    for (g = 0; g < 4; g = g + 1) begin : g_slot
      localparam [1:0] OFFSET = g;
      assign issue_slot[g]  = u_dut.u_issue.mem_reg[issue_rd+OFFSET];
      assign issue_owner[g] = issue_slot[g][ISSUE_W-1-:4];
      assign track_slot[g]  = u_dut.u_track.mem_reg[track_rd+OFFSET];
    end
    for (g = 0; g < RQ; g = g + 1) begin : g_req
      localparam [2:0] OFFSET = g;
      assign req_beats_at[g]  = req_beats_reg[req_rd_reg+OFFSET];
      assign req_client_at[g] = req_client_reg[req_rd_reg+OFFSET];
      assign req_watch_at[g]  = req_watch_reg[req_rd_reg+OFFSET];
    end
    for (g = 0; g < NT; g = g + 1) begin : g_commit
      localparam [2:0] OFFSET = g;
      assign commit_slot[g] = u_dut.u_commit.mem_reg[commit_rd+OFFSET];
    end
    for (h = 0; h < NQ; h = h + 1) begin : g_place
      assign place_count[5*h+:5] = (gen_active && gen_slot == h) +
          (port_commit && port_slot == h) +
          (issue_count > 0 && issue_owner[0] == h) + (issue_count > 1 && issue_owner[1] == h) +
          (issue_count > 2 && issue_owner[2] == h) + (issue_count > 3 && issue_owner[3] == h) +
          (track_count > 0 && track_slot[0] == {h[3:0], 1'b1}) +
          (track_count > 1 && track_slot[1] == {h[3:0], 1'b1}) +
          (track_count > 2 && track_slot[2] == {h[3:0], 1'b1}) +
          (track_count > 3 && track_slot[3] == {h[3:0], 1'b1}) + {1'b0, commit_places[h]};
    end
  endgenerate

  always @(*) begin
    track_ends = 3'd0;
    for (i = 0; i < 4; i = i + 1) begin
      if (i < track_count && track_slot[i][0]) track_ends = track_ends + 3'd1;
    end
    held_count = 5'd0;
    for (i = 0; i < NQ; i = i + 1) begin
      commit_places[i] = 4'd0;
      for (j = 0; j < NT; j = j + 1) begin
        if (j < commit_count && commit_slot[j] == i[3:0])
          commit_places[i] = commit_places[i] + 4'd1;
      end
      held_count = held_count + {4'd0, held_reg[i]};
    end
    w_pending = 1'b0;
    for (i = 0; i < 4; i = i + 1) begin
      if (i < burst_level_reg && burst_watch_reg[burst_rd_reg+i[1:0]]) w_pending = 1'b1;
    end
    for (i = 0; i < RQ; i = i + 1) begin
      if (i < req_level_reg && req_watch_at[i]) w_pending = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && (CHECK_DATA || CHECK_COMMIT)) begin
      for (i = 0; i < NQ; i = i + 1) assert (place_count[5*i+:5] == {4'd0, held_reg[i]});
      assert (issue_count <= 3'd4 && issue_wr == issue_rd + issue_count[1:0]);
      assert (track_count <= 3'd4 && track_wr == track_rd + track_count[1:0]);
      assert (commit_count <= NT && commit_wr == commit_rd + commit_count[2:0]);
      assert ({1'b0, u_dut.taken_count_reg} == held_count +
          {4'd0, u_dut.u_port.wait_reg && u_dut.u_port.commit_reg});
      assert (u_dut.taken_count_reg <= NT);

      // The held requests add up to those in each place. This sum keeps the
      // solver from having to count distinct slots to bound the queues.
      assert (held_count == {2'd0, issue_count} + {4'd0, gen_active} + {2'd0, track_ends} +
          {1'd0, commit_count} + {4'd0, port_commit});
      assert (req_level_reg <= 4'd6 && req_wr_reg == req_rd_reg + req_level_reg[2:0]);
      assert (burst_wr_reg == burst_rd_reg + burst_level_reg[1:0]);
      if (ar_hold_reg) assert (ar_valid && burst_level_reg != 0);
      if (ar_hold_reg) assert (burst_len_reg[burst_wr_reg-2'd1] == ar_len);
      if (burst_level_reg == {2'd0, ar_hold_reg}) assert (beat_reg == 0);

      // table port
      assert (op_open_reg == u_dut.u_port.wait_reg);
      assert (!(u_dut.u_port.valid_reg && u_dut.u_port.wait_reg));
      if (u_dut.u_port.wait_reg) begin
        assert (op_lookup_reg == !u_dut.u_port.commit_reg);
        assert (op_slot_reg == port_slot);
      end
      if (port_busy) assert (u_dut.u_port.ring_reg[1:0] == port_slot[3:2]);
      if (port_commit) assert (held_reg[port_slot]);
      if (u_dut.u_port.wait_reg && u_dut.u_port.commit_reg) assert (!held_reg[port_slot]);
      if (port_busy && !u_dut.u_port.commit_reg) begin
        assert (!held_reg[port_slot]);
        assert (u_dut.used_reg[port_slot[3:2]] != 3'd4);
        assert (port_slot[1:0] == u_dut.alloc_reg[port_slot[3:2]]);
        assert (issue_count < 3'd4 && u_dut.taken_count_reg < NT);
      end

      // slots of each client: those in use follow the oldest one, and every
      // held slot is in use and not yet done
      for (i = 0; i < NC; i = i + 1) begin
        assert (u_dut.used_reg[i] <= 3'd4);
        assert (u_dut.alloc_reg[i] == u_dut.oldest_reg[i] + u_dut.used_reg[i][1:0]);
      end
      for (i = 0; i < NQ; i = i + 1) begin
        if (held_reg[i]) begin
          assert (u_dut.slot_ring_reg[i][1:0] == i[3:2] && !u_dut.slot_done_reg[i]);
          assert ({1'b0, i[1:0] - u_dut.oldest_reg[i[3:2]]} < u_dut.used_reg[i[3:2]]);
        end
      end

      // bursts
      assert ({1'b0, track_count} == {1'b0, burst_level_reg} + {3'd0, ar_new});
      for (i = 0; i < 4; i = i + 1) begin
        if (i < burst_level_reg) begin
          assert (track_slot[i][0] == burst_end_reg[burst_rd_reg+i[1:0]]);
          assert ((track_slot[i][4:1] == watch_reg) == burst_watch_reg[burst_rd_reg+i[1:0]]);
          assert (track_slot[i][4:3] == burst_client_reg[burst_rd_reg+i[1:0]]);
          assert (held_reg[track_slot[i][4:1]]);
        end
        if (i < track_count && !track_slot[i][0]) begin
          if (i + 1 < track_count)
            assert (track_slot[(i+1)%4][4:1] == track_slot[i][4:1]);
            else assert (gen_active && gen_slot == track_slot[i][4:1]);
        end
      end
      if (burst_level_reg != 0) assert (beat_reg <= burst_len_reg[burst_rd_reg]);
      w_ended = 1'b0;
      for (i = 0; i < 4; i = i + 1) begin
        if (i < burst_level_reg && burst_watch_reg[burst_rd_reg+i[1:0]]) begin
          assert (!w_ended);
          if (burst_end_reg[burst_rd_reg+i[1:0]]) w_ended = 1'b1;
        end
      end
      for (i = 0; i < RQ; i = i + 1) begin
        if (i < req_level_reg) begin
          assert (req_beats_at[i] != 0 && req_beats_at[i] <= 7'd32);
          if (req_watch_at[i]) assert (!w_ended);
        end
      end
      if (req_level_reg != 0) assert (req_done_reg < head_beats);
      if (ar_new) assert (held_reg[track_newest[4:1]]);

      // requests
      assert ({1'b0, req_level_reg} == {2'd0, gen_pos} + {4'd0, gen_active} + {2'd0, issue_count});
      if (new_joins) assert (gen_active && gen_slot == track_newest[4:1]);
      if (ar_new) begin
        assert ((track_newest[4:1] == watch_reg) == head_watch);
        assert (track_newest[4:3] == head_client);
      end
      if (new_ends) assert (head_left == {2'd0, ar_beats});
      if (new_joins) assert (head_left == {2'd0, ar_beats} + gen_left);
      if (!ar_new && !gen_active) assert (req_done_reg == 0);
      if (gen_active) begin
        assert (held_reg[gen_slot]);
        assert ((gen_slot == watch_reg) == req_watch_at[gen_pos]);
        assert (gen_slot[3:2] == req_client_at[gen_pos]);
        if (!ar_new) assert (head_left == gen_left);
        if (new_ends) assert (req_beats_at[1] == gen_left);
        assert (u_dut.gen_rem_reg != 0);
      end
      for (i = 0; i < 4; i = i + 1) begin
        if (i < issue_count) begin
          assert (held_reg[issue_owner[i]]);
          assert (issue_slot[i][AW+11-:6] != 0);
          assert ((issue_owner[i] == watch_reg) == req_watch_at[issue_pos+i[2:0]]);
          assert (issue_owner[i][3:2] == req_client_at[issue_pos+i[2:0]]);
          assert (req_beats_at[issue_pos+i[2:0]] ==
              {1'b0, issue_slot[i][AW+11-:6]} + {1'b0, issue_slot[i][AW+5-:6]});
          if (issue_pos + i[2:0] == 0) assert (req_done_reg == 0);
          if (issue_owner[i] == watch_reg) begin
            if (CHECK_ADDR) assert (issue_slot[i][ISSUE_W-5-:AW] == w_addr_reg);
            assert (issue_slot[i][AW+11-:6] == w_part_reg);
            assert (issue_slot[i][AW+5-:6] == w_second_reg);
            if (CHECK_ADDR) assert (issue_slot[i][AW-1:0] == w_base_reg);
          end
        end
      end

      // the followed slot's request
      if (gen_active && gen_slot == watch_reg) begin
        if (CHECK_ADDR) assert (u_dut.gen_base_reg == w_base_reg);
        if (new_joins) begin
          if (CHECK_ADDR) assert (u_dut.gen_addr_reg == w_addr_next);
          assert (u_dut.gen_rem_reg == w_part_next && u_dut.gen_second_reg == w_second_next);
        end else begin
          if (CHECK_ADDR) assert (u_dut.gen_addr_reg == w_addr_reg);
          assert (u_dut.gen_rem_reg == w_part_reg && u_dut.gen_second_reg == w_second_reg);
        end
      end
      assert (w_open_reg == held_reg[watch_reg]);
      if (w_open_reg) begin
        assert (u_dut.slot_count_reg[watch_reg] == w_count_reg);
        assert (u_dut.slot_error_reg[watch_reg] == w_error_reg);
        if (w_error_reg) assert (u_dut.slot_resp_reg[watch_reg] == w_resp_reg && w_resp_reg[1]);
        assert (w_finished_reg == !w_pending);
      end
      if (!w_open_reg) assert (!w_pending);

      // finished requests waiting for their commit
      assert (uncommitted_reg == {1'b0, commit_count} + {4'd0, port_commit});
      for (i = 0; i < NT; i = i + 1) begin
        if (i < commit_count) begin
          assert (held_reg[commit_slot[i]]);
          if (w_open_reg && w_finished_reg) begin
            assert ((commit_slot[i] == watch_reg) == (i + port_commit == ahead_reg));
          end else begin
            assert (commit_slot[i] != watch_reg);
          end
        end
      end
      if (port_commit && port_slot == watch_reg && w_open_reg) begin
        assert (u_dut.u_port.size_reg == w_count_reg);
        assert (u_dut.u_port.resp_reg == (w_error_reg ? w_resp_reg : `CPG_AXI_RESP_OKAY));
      end
      if (port_commit) begin
        if (w_open_reg && w_finished_reg) begin
          assert ((port_slot == watch_reg) == (ahead_reg == 0));
        end else begin
          assert (port_slot != watch_reg);
        end
      end
      if (w_open_reg && w_finished_reg) assert (ahead_reg < uncommitted_reg);
    end
  end

  // client outputs one cycle after the beat
  reg          beat_valid_reg;
  reg          beat_watch_reg;
  reg          beat_end_reg;
  reg [   1:0] beat_client_reg;
  reg [DW-1:0] beat_data_reg;

  always @(posedge clk) begin
    if (!rst_n) beat_valid_reg <= 1'b0;
    else beat_valid_reg <= r_valid;
    beat_watch_reg  <= beat_watch;
    beat_end_reg    <= beat_end;
    beat_client_reg <= beat_client;
    beat_data_reg   <= r_data;
  end

  wire [NC-1:0] beat_onehot = {{(NC - 1) {1'b0}}, 1'b1} << beat_client_reg;

  always @(posedge clk) begin
    if (rst_n) begin
      // at most four bursts in flight
      assert (burst_level_reg <= `CPG_AXI_MAX_OUTSTANDING);
    end

    if (rst_n && CHECK_BURSTS) begin
      // none across 4 KB
      if (ar_new) assert ({1'b0, ar_beat_addr[7:0]} + {5'd0, ar_len} <= 9'd255);
    end

    if (rst_n && CHECK_DATA) begin
      // every burst belongs to one request and stays within one of its parts,
      // at the next address of that part
      if (op_take && !op_commit && port_slot == watch_reg) assert (!w_open_reg);
      if (ar_new) assert (req_level_reg != 0);
      if (ar_new) assert (head_done_next <= head_beats);
      if (w_burst) begin
        assert (w_open_reg);
        if (CHECK_ADDR) assert (ar_beat_addr == w_addr_reg);
        assert ({1'b0, ar_beats} <= w_part_reg);
      end

      // each beat goes to its request's client only, with its data, and is
      // marked last at the end of the request
      assert (rd_data_valid == (beat_valid_reg ? beat_onehot : {NC{1'b0}}));
      assert (rd_data_last == (beat_valid_reg && beat_end_reg ? beat_onehot : {NC{1'b0}}));
      if (beat_valid_reg) assert (rd_data_beat == beat_data_reg);
      if (beat_valid_reg && beat_watch_reg) assert (beat_client_reg == watch_client);
      if (r_valid && beat_watch) assert (w_open_reg && !w_finished_reg);
    end

    if (rst_n && CHECK_COMMIT) begin
      // a request is committed once, after its last beat, in the order the
      // requests finished, with its count and its first error
      if (commit_take) assert (uncommitted_reg != 0);
      if (w_commit) begin
        assert (w_open_reg && w_finished_reg);
        assert (ahead_reg == 0);
        assert (op_count == w_count_reg);
        assert (op_resp == (w_error_reg ? w_resp_reg : `CPG_AXI_RESP_OKAY));
      end
      if (commit_take && !w_commit && w_finished_reg && w_open_reg) assert (ahead_reg != 0);
    end
  end

endmodule
