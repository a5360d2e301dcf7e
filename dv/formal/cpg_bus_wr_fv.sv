// Formal harness of the DMA writer cpg_bus_wr. The three clients ask for rings
// whose top two bits are their number and tag bits 1:0 of their data with it,
// so bursts, data beats and responses can be matched to a record at the ports.
`include "cpg_defs.vh"
`include "cpg_bus_defs.vh"

module cpg_bus_wr_fv #(
    parameter MAX_BEATS    = 40,
    parameter CHECK_BURSTS = 1,
    parameter CHECK_DATA   = 1,
    parameter CHECK_COMMIT = 1
) (
    input                                           clk,
    input                                           rst_n,
    input [                `CPG_NUM_WR_CLIENTS-1:0] wr_req_valid,
    input [    `CPG_NUM_WR_CLIENTS*`CPG_RING_W-1:0] wr_req_ring,
    input [`CPG_NUM_WR_CLIENTS*`CPG_WR_BEATS_W-1:0] wr_req_beats,
    input [                `CPG_NUM_WR_CLIENTS-1:0] wr_data_valid,
    input [`CPG_NUM_WR_CLIENTS*`CPG_AXI_DATA_W-1:0] wr_data,
    input                                           op_ready,
    input                                           res_valid,
    input [                        `CPG_TRES_W-1:0] res_status,
    input [                   `CPG_BEAT_ADDR_W-1:0] res_addr,
    input                                           commit_done,
    input                                           aw_ready,
    input                                           w_ready,
    input                                           b_valid,
    input [                                    1:0] b_resp
);

  localparam NC = `CPG_NUM_WR_CLIENTS;
  // harness state for every value of a two-bit client number
  localparam NP = 4;
  localparam RW = `CPG_RING_W;
  localparam BW = `CPG_WR_BEATS_W;
  localparam DW = `CPG_AXI_DATA_W;
  localparam QD = 8;
  localparam ORDER_W = 6;

  wire [              NC-1:0] wr_req_ready;
  wire [              NC-1:0] wr_req_accept;
  wire [              NC-1:0] wr_data_ready;
  wire [              NC-1:0] wr_done_valid;
  wire [              NC-1:0] wr_done_error;
  wire                        op_valid;
  wire                        op_commit;
  wire [              RW-1:0] op_ring;
  wire [              BW-1:0] op_beats;
  wire [                 1:0] op_resp;
  wire                        aw_valid;
  wire [`CPG_BEAT_ADDR_W-1:0] aw_beat_addr;
  wire [                 3:0] aw_len;
  wire                        w_valid;
  wire [              DW-1:0] w_data;
  wire                        w_last;

  cpg_bus_wr u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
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
      .op_valid     (op_valid),
      .op_ready     (op_ready),
      .op_commit    (op_commit),
      .op_ring      (op_ring),
      .op_beats     (op_beats),
      .op_resp      (op_resp),
      .res_valid    (res_valid),
      .res_status   (res_status),
      .res_addr     (res_addr),
      .commit_done  (commit_done),
      .aw_valid     (aw_valid),
      .aw_ready     (aw_ready),
      .aw_beat_addr (aw_beat_addr),
      .aw_len       (aw_len),
      .w_valid      (w_valid),
      .w_ready      (w_ready),
      .w_data       (w_data),
      .w_last       (w_last),
      .b_valid      (b_valid),
      .b_resp       (b_resp)
  );

  // reset in the first cycle only
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @(*) assume (rst_n == started_reg);

  // clients hold a request until it is answered and tag their data
  reg [NP-1:0] req_wait_reg;
  reg [NP*RW-1:0] req_ring_reg;
  reg [NP*BW-1:0] req_beats_reg;
  integer c;

  always @(posedge clk) begin
    if (!rst_n) req_wait_reg <= {NP{1'b0}};
    else req_wait_reg <= {{(NP - NC) {1'b0}}, wr_req_valid & ~wr_req_ready};
    req_ring_reg  <= {{((NP - NC) * RW) {1'b0}}, wr_req_ring};
    req_beats_reg <= {{((NP - NC) * BW) {1'b0}}, wr_req_beats};
  end

  always @(*) begin
    for (c = 0; c < NC; c = c + 1) begin
      assume (wr_req_ring[c*RW+RW-2+:2] == c[1:0]);
      assume (wr_req_beats[c*BW+:BW] != 0 && wr_req_beats[c*BW+:BW] <= MAX_BEATS);
      assume (wr_data[c*DW+:2] == c[1:0]);
      if (req_wait_reg[c]) begin
        assume (wr_req_valid[c]);
        assume (wr_req_ring[c*RW+:RW] == req_ring_reg[c*RW+:RW]);
        assume (wr_req_beats[c*BW+:BW] == req_beats_reg[c*BW+:BW]);
      end
    end
  end

  // the table answers each taken operation once
  reg op_open_reg;

  always @(posedge clk) begin
    if (!rst_n) op_open_reg <= 1'b0;
    else if (op_valid && op_ready) op_open_reg <= 1'b1;
    else if (res_valid) op_open_reg <= 1'b0;
  end

  always @(*) begin
    if (!op_open_reg || (op_valid && op_ready)) assume (!res_valid);
    if (!op_valid) assume (!op_ready);
  end

  // bursts presented on AW, in order, with their lengths
  reg        aw_hold_reg;
  reg  [3:0] len_q_reg                         [0:QD-1];
  reg  [2:0] len_wr_reg;
  reg  [2:0] len_rd_reg;
  reg  [3:0] len_level_reg;
  reg  [3:0] beat_reg;
  reg  [1:0] burst_client_reg;

  wire       aw_new = aw_valid && !aw_hold_reg;
  wire       aw_take = aw_valid && aw_ready;
  wire       w_take = w_valid && w_ready;
  wire [3:0] head_len = len_q_reg[len_rd_reg];
  wire       w_end = w_take && w_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_hold_reg   <= 1'b0;
      len_wr_reg    <= 3'd0;
      len_rd_reg    <= 3'd0;
      len_level_reg <= 4'd0;
      beat_reg      <= 4'd0;
    end else begin
      aw_hold_reg <= aw_valid && !aw_ready;
      if (aw_new) begin
        len_q_reg[len_wr_reg] <= aw_len;
        len_wr_reg <= len_wr_reg + 3'd1;
      end
      if (w_end) len_rd_reg <= len_rd_reg + 3'd1;
      len_level_reg <= len_level_reg + aw_new - w_end;
      if (w_take) beat_reg <= w_last ? 4'd0 : beat_reg + 4'd1;
    end
    if (w_take && beat_reg == 4'd0) burst_client_reg <= w_data[1:0];
  end

  wire [1:0] w_client = (beat_reg == 4'd0) ? w_data[1:0] : burst_client_reg;

  // bursts whose data is complete, waiting for their response
  reg  [5:0] done_q_reg                                                     [0:QD-1];
  reg  [2:0] done_wr_reg;
  reg  [2:0] done_rd_reg;
  reg  [3:0] done_level_reg;
  reg  [3:0] aw_open_reg;

  wire       b_take = b_valid;
  wire [5:0] b_head = done_q_reg[done_rd_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      done_wr_reg    <= 3'd0;
      done_rd_reg    <= 3'd0;
      done_level_reg <= 4'd0;
      aw_open_reg    <= 4'd0;
    end else begin
      if (w_end) begin
        done_q_reg[done_wr_reg] <= {w_client, head_len};
        done_wr_reg <= done_wr_reg + 3'd1;
      end
      if (b_take) done_rd_reg <= done_rd_reg + 3'd1;
      done_level_reg <= done_level_reg + w_end - b_take;
      aw_open_reg <= aw_open_reg + aw_take - b_take;
    end
  end

  // a response only for a burst that was taken and whose data is complete
  always @(*) begin
    if (done_level_reg == 0 || aw_open_reg == 0) assume (!b_valid);
  end

  // records as the clients see them
  reg  [NP-1:0] rec_open_reg;
  reg  [NP-1:0] rec_error_reg;
  reg  [BW-1:0] rec_beats_reg                                   [0:NP-1];
  reg  [BW-1:0] acked_reg                                       [0:NP-1];

  wire          commit_take = op_valid && op_ready && op_commit;
  wire [   1:0] commit_client = op_ring[RW-1-:2];

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_open_reg <= {NP{1'b0}};
    end else begin
      for (c = 0; c < NC; c = c + 1) begin
        if (wr_req_ready[c] && wr_req_accept[c]) begin
          rec_open_reg[c]  <= 1'b1;
          rec_error_reg[c] <= 1'b0;
          rec_beats_reg[c] <= req_beats_reg[c*BW+:BW];
          acked_reg[c]     <= {BW{1'b0}};
        end
      end
      if (b_take) begin
        acked_reg[b_head[5:4]] <= acked_reg[b_head[5:4]] + b_head[3:0] + 1'b1;
        if (b_resp[1]) rec_error_reg[b_head[5:4]] <= 1'b1;
      end
      if (commit_take) rec_open_reg[commit_client] <= 1'b0;
    end
  end

  // The queue of bursts on AW is, in order, the bursts whose last beat waits
  // in the write buffer and then the order queue, less a burst loaded in the
  // previous cycle and not yet seen on AW. These invariants make the data and
  // commit proofs close by induction.
  wire [2:0] order_count = u_dut.u_order.count_reg;
  wire [1:0] order_rd = u_dut.u_order.rd_ptr_reg;
  wire [1:0] order_wr = u_dut.u_order.wr_ptr_reg;
  wire wbuf_out = u_dut.w_valid_reg;
  wire wbuf_skid = u_dut.skid_valid_reg;
  wire [1:0] wbuf_count = {1'b0, wbuf_out} + {1'b0, wbuf_skid};
  wire [DW:0] wbuf_older = {u_dut.w_last_reg, u_dut.w_data_reg};
  wire [DW:0] wbuf_newer = {u_dut.skid_last_reg, u_dut.skid_data_reg};
  wire older_last = wbuf_count != 0 && wbuf_older[DW];
  wire newer_last = wbuf_count == 2 && wbuf_newer[DW];
  wire [2:0] ends_buffered = {2'd0, older_last} + {2'd0, newer_last};
  wire [     1:0] open_buffered = newer_last ? 2'd0 : (wbuf_count == 2 && !older_last) ? 2'd2 :
      (wbuf_count == 2 || (wbuf_count == 1 && !older_last)) ? 2'd1 : 2'd0;
  wire [1:0] newest_client = (wbuf_count == 2) ? wbuf_newer[1:0] : wbuf_older[1:0];
  wire [ORDER_W-1:0] order_head = u_dut.u_order.mem_reg[order_rd];
  wire [2:0] track_count = u_dut.u_track.count_reg;
  wire [1:0] track_rd = u_dut.u_track.rd_ptr_reg;
  wire [1:0] track_wr = u_dut.u_track.wr_ptr_reg;
  wire [2:0] order_seen = order_count - {2'd0, aw_new};
  integer j;

  always @(posedge clk) begin
    if (rst_n && (CHECK_DATA || CHECK_COMMIT)) begin
      assert (order_count <= 3'd4 && order_wr == order_rd + order_count[1:0]);
      if (wbuf_skid) assert (wbuf_out);
      assert (len_wr_reg == len_rd_reg + len_level_reg[2:0]);
      if (aw_hold_reg) assert (aw_valid);
      assert (track_count <= 3'd4 && track_wr == track_rd + track_count[1:0]);
      assert (done_level_reg <= 4'd4 && aw_open_reg <= 4'd4);
      assert ({2'b0, track_count} ==
          {2'b0, order_count} + {2'b0, ends_buffered} + {1'b0, done_level_reg});
      assert ({2'b0, track_count} == {1'b0, aw_open_reg} + {4'd0, aw_valid});
      assert (len_level_reg + {3'd0, aw_new} == {1'd0, ends_buffered} + {1'd0, order_count});
      for (j = 0; j < 4; j = j + 1) begin
        if (j < order_seen) begin
          assert (len_q_reg[len_rd_reg+ends_buffered+j[2:0]] ==
              u_dut.u_order.mem_reg[order_rd+j[1:0]][3:0]);
        end
      end
      if (order_count == 0)
        assert (u_dut.w_count_reg == 0);
        else assert (u_dut.w_count_reg <= order_head[3:0]);
      assert ({1'b0, u_dut.w_count_reg} ==
          (ends_buffered == 0 ? {1'b0, beat_reg} : 5'd0) + {3'd0, open_buffered});
      if (len_level_reg == 0)
        assert (wbuf_count == 0 && beat_reg == 0);
        else assert (beat_reg <= head_len);
      if (older_last) assert (beat_reg == head_len);
      if (wbuf_count == 2 && !older_last && newer_last)
        assert ({1'b0, beat_reg} + 5'd1 == {1'b0, head_len});
      if (older_last && newer_last) assert (len_q_reg[len_rd_reg+3'd1] == 4'd0);

      // the client tag of buffered beats
      if (beat_reg != 0 && wbuf_count != 0) assert (wbuf_older[1:0] == burst_client_reg);
      if (wbuf_count == 2 && !older_last) assert (wbuf_newer[1:0] == wbuf_older[1:0]);
      if (open_buffered != 0) assert (newest_client == order_head[ORDER_W-1-:2]);
      if (beat_reg != 0 && ends_buffered == 0) begin
        assert (burst_client_reg == order_head[ORDER_W-1-:2]);
      end
      if (wbuf_count != 0) assert (wbuf_older[1:0] != 2'd3);
      if (wbuf_count == 2) assert (wbuf_newer[1:0] != 2'd3);
    end
  end

  // Bursts taken and not yet answered, oldest first, as {client, length - 1}:
  // those waiting for their response, those whose last beat is in the write
  // buffer, then the order queue. Per client, their beats, the beats still to
  // be cut into bursts and the beats answered add up to the record.
  localparam SW = 16;

  wire [2:0] commit_count = u_dut.u_commit.count_reg;
  wire [1:0] commit_rd = u_dut.u_commit.rd_ptr_reg;
  wire [1:0] commit_wr = u_dut.u_commit.wr_ptr_reg;
  wire [1:0] commit_slot[0:3];

  genvar g;

  generate
    for (g = 0; g < 4; g = g + 1) begin : g_commit_slot
      assign commit_slot[g] = u_dut.u_commit.mem_reg[commit_rd+g];
    end
  endgenerate

  wire port_lookup = (u_dut.u_port.valid_reg || u_dut.u_port.wait_reg) && !u_dut.u_port.commit_reg;
  wire port_commit_valid = u_dut.u_port.valid_reg && u_dut.u_port.commit_reg;
  wire port_commit_wait = u_dut.u_port.wait_reg && u_dut.u_port.commit_reg;

  reg [5:0] open_burst[0:3];
  reg [2:0] track_slot[0:3];
  reg [2:0] end_index;
  reg [2:0] order_index;
  reg [3:0] youngest;
  reg [NP-1:0] in_commit;
  reg [2:0] burst_count[0:NP-1];
  reg [SW-1:0] open_beats[0:NP-1];
  integer n, m;

  always @(*) begin
    for (n = 0; n < 4; n = n + 1) begin
      end_index = n[2:0] - done_level_reg[2:0];
      order_index = end_index - ends_buffered;
      track_slot[n] = u_dut.u_track.mem_reg[track_rd+n[1:0]];
      if (n < done_level_reg) begin
        open_burst[n] = done_q_reg[done_rd_reg+n[2:0]];
      end else if (end_index < ends_buffered) begin
        open_burst[n] = {
          (end_index == 0 && older_last) ? wbuf_older[1:0] : wbuf_newer[1:0],
          len_q_reg[len_rd_reg+end_index]
        };
      end else begin
        open_burst[n] = u_dut.u_order.mem_reg[order_rd+order_index[1:0]];
      end
    end
    for (n = 0; n < 4; n = n + 1) begin
      youngest[n] = 1'b1;
      for (m = n + 1; m < 4; m = m + 1) begin
        if (m < track_count && open_burst[m][5:4] == open_burst[n][5:4]) youngest[n] = 1'b0;
      end
    end
    for (m = 0; m < NP; m = m + 1) begin
      burst_count[m] = 3'd0;
      open_beats[m]  = {SW{1'b0}};
      for (n = 0; n < 4; n = n + 1) begin
        if (n < track_count && open_burst[n][5:4] == m[1:0]) begin
          burst_count[m] = burst_count[m] + 3'd1;
          open_beats[m]  = open_beats[m] + {{(SW - 4) {1'b0}}, open_burst[n][3:0]} + 1'b1;
        end
      end
      in_commit[m] = 1'b0;
      for (n = 0; n < 4; n = n + 1) begin
        if (n < commit_count && commit_slot[n] == m[1:0]) in_commit[m] = 1'b1;
      end
    end
  end

  wire [NP-1:0] record_taken = {{(NP - NC) {1'b0}}, wr_req_ready & wr_req_accept};

  always @(posedge clk) begin
    if (rst_n && CHECK_COMMIT) begin
      // table port and queues
      assert (op_open_reg == u_dut.u_port.wait_reg);
      assert (!(u_dut.u_port.valid_reg && u_dut.u_port.wait_reg));
      if (u_dut.u_port.valid_reg || u_dut.u_port.wait_reg) assert (u_dut.u_port.client_reg < NC);
      assert (done_wr_reg == done_rd_reg + done_level_reg[2:0]);
      assert (commit_count <= NC && commit_wr == commit_rd + commit_count[1:0]);
      for (j = 0; j < 4; j = j + 1) begin
        if (j < commit_count) begin
          assert (commit_slot[j] < NC);
          for (n = j + 1; n < 4; n = n + 1) begin
            if (n < commit_count) assert (commit_slot[j] != commit_slot[n]);
          end
        end
      end

      // responses arrive in burst order, and a burst ends its record exactly
      // when it is its client's last one and the client cuts no more
      for (j = 0; j < 4; j = j + 1) begin
        if (j < track_count) begin
          assert (track_slot[j][2:1] == open_burst[j][5:4] && open_burst[j][5:4] < NC);
          assert (track_slot[j][0] == (youngest[j] && !u_dut.active_reg[open_burst[j][5:4]]));
        end
      end

      for (c = 0; c < NC; c = c + 1) begin
        // DUT state of a record only while the harness has it open
        if (u_dut.active_reg[c] || burst_count[c] != 0 || in_commit[c] ||
            (port_commit_valid && u_dut.u_port.client_reg == c[1:0])) begin
          assert (rec_open_reg[c] || record_taken[c]);
        end
        if (rec_open_reg[c] || record_taken[c] ||
            (port_commit_wait && u_dut.u_port.client_reg == c[1:0])) begin
          assert (u_dut.client_busy_reg[c]);
        end
        if (u_dut.ctx_error_reg[c]) begin
          assert (rec_open_reg[c] || (port_commit_wait && u_dut.u_port.client_reg == c[1:0]));
          assert (u_dut.ctx_resp_reg[c][1]);
        end
        if (u_dut.active_reg[c]) begin
          assert (u_dut.ctx_rem_reg[c] != 0 && u_dut.ctx_rem_reg[c] <= MAX_BEATS);
        end

        assert (req_ring_reg[c*RW+RW-2+:2] == c[1:0]);

        // a record just taken has nothing cut yet
        if (record_taken[c]) begin
          assert (!rec_open_reg[c] && u_dut.active_reg[c] && burst_count[c] == 0);
          assert (u_dut.ctx_rem_reg[c] == req_beats_reg[c*BW+:BW]);
          assert (!u_dut.ctx_error_reg[c] && !in_commit[c]);
          assert (u_dut.ctx_ring_reg[c][RW-1-:2] == c[1:0]);
        end

        // beats answered, in flight and still to cut make up the record
        if (rec_open_reg[c]) begin
          assert (rec_beats_reg[c] != 0 && rec_beats_reg[c] <= MAX_BEATS);
          assert ({{(SW - BW) {1'b0}}, acked_reg[c]} + open_beats[c] +
              (u_dut.active_reg[c] ? {{(SW - BW) {1'b0}}, u_dut.ctx_rem_reg[c]} : {SW{1'b0}}) ==
              {{(SW - BW) {1'b0}}, rec_beats_reg[c]});
          assert (u_dut.ctx_error_reg[c] == rec_error_reg[c]);
          assert (u_dut.ctx_ring_reg[c][RW-1-:2] == c[1:0]);
        end

        // a record queued for its commit has nothing left in flight
        if (in_commit[c] || (port_commit_valid && u_dut.u_port.client_reg == c[1:0])) begin
          assert (!u_dut.active_reg[c] && burst_count[c] == 0);
        end
      end

      if (port_commit_wait) begin
        assert (!rec_open_reg[u_dut.u_port.client_reg] && !record_taken[u_dut.u_port.client_reg]);
        assert (!u_dut.active_reg[u_dut.u_port.client_reg] && !in_commit[u_dut.u_port.client_reg]);
        assert (burst_count[u_dut.u_port.client_reg] == 0);
      end
      if (port_commit_valid) begin
        assert (!in_commit[u_dut.u_port.client_reg]);
        assert (u_dut.u_port.ring_reg[RW-1-:2] == u_dut.u_port.client_reg);
        assert (u_dut.u_port.resp_reg[1] == u_dut.ctx_error_reg[u_dut.u_port.client_reg]);
      end

      // a lookup in flight is for a client that waits and has no record
      if (port_lookup) begin
        assert (req_wait_reg[u_dut.u_port.client_reg] &&
            u_dut.client_busy_reg[u_dut.u_port.client_reg]);
        assert (u_dut.u_port.size_reg == req_beats_reg[u_dut.u_port.client_reg*BW+:BW]);
        assert (u_dut.u_port.ring_reg == req_ring_reg[u_dut.u_port.client_reg*RW+:RW]);
        assert (!rec_open_reg[u_dut.u_port.client_reg] && !record_taken[u_dut.u_port.client_reg]);
        assert (!u_dut.active_reg[u_dut.u_port.client_reg] && !in_commit[u_dut.u_port.client_reg]);
        assert (burst_count[u_dut.u_port.client_reg] == 0 &&
            !u_dut.ctx_error_reg[u_dut.u_port.client_reg]);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && CHECK_BURSTS) begin
      // at most four bursts open, at most 16 beats, none across 4 KB
      assert (aw_open_reg <= `CPG_AXI_MAX_OUTSTANDING);
      if (aw_new) assert ({1'b0, aw_beat_addr[7:0]} + {5'd0, aw_len} <= 9'd255);
    end

    if (rst_n && CHECK_DATA) begin
      // each data burst has the length of its address burst and one client
      assert (len_level_reg <= `CPG_AXI_MAX_OUTSTANDING);
      if (w_take) assert (len_level_reg != 0);
      if (w_take) assert (w_last == (beat_reg == head_len));
      if (w_take && beat_reg != 0) assert (w_data[1:0] == burst_client_reg);
    end

    if (rst_n && CHECK_COMMIT) begin
      // a record is committed once, after the response to its last beat,
      // with the error of any burst so the table stops the ring
      if (commit_take) begin
        assert (rec_open_reg[commit_client]);
        assert (acked_reg[commit_client] == rec_beats_reg[commit_client]);
        assert (op_resp[1] == rec_error_reg[commit_client]);
      end
      for (c = 0; c < NC; c = c + 1) begin
        if (rec_open_reg[c]) assert (acked_reg[c] <= rec_beats_reg[c]);
      end
    end
  end

endmodule
