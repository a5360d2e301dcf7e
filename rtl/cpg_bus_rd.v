// DMA reader of cpg_bus.
//
// Client requests are taken round-robin through a table lookup, which returns
// the entry count and the address range and marks the ring busy. Each client
// has four slots, and an answered request holds one until its done is sent, so
// dones leave in request order (at most eight taken requests in flight in
// all). Taken requests queue for the address generator, which cuts each one
// into bursts at 16 beats, 4 KB boundaries and the ring's end, and a small FIFO
// of issued bursts routes each returning beat to its slot and queues the
// request's commit after its last beat. A client whose request read nothing is
// not served again until that request's done has left, so none of its later
// beats can come before that done.
`include "cpg_defs.vh"
`include "cpg_bus_defs.vh"

module cpg_bus_rd (
    input clk,
    input rst_n,

    // clients
    input      [                `CPG_NUM_RD_CLIENTS-1:0] rd_req_valid,
    output reg [                `CPG_NUM_RD_CLIENTS-1:0] rd_req_ready,
    input      [    `CPG_NUM_RD_CLIENTS*`CPG_RING_W-1:0] rd_req_ring,
    input      [`CPG_NUM_RD_CLIENTS*`CPG_RD_COUNT_W-1:0] rd_req_count,
    output reg [                `CPG_NUM_RD_CLIENTS-1:0] rd_data_valid,
    output reg [                    `CPG_AXI_DATA_W-1:0] rd_data_beat,
    output reg [                `CPG_NUM_RD_CLIENTS-1:0] rd_data_last,
    output reg [                `CPG_NUM_RD_CLIENTS-1:0] rd_done_valid,
    output     [`CPG_NUM_RD_CLIENTS*`CPG_RD_COUNT_W-1:0] rd_done_count,
    output reg [                `CPG_NUM_RD_CLIENTS-1:0] rd_done_error,
    output     [                `CPG_NUM_RD_CLIENTS-1:0] rd_asking,

    // ring table
    output                        op_valid,
    input                         op_ready,
    output                        op_commit,
    output [     `CPG_RING_W-1:0] op_ring,
    output [ `CPG_RD_COUNT_W-1:0] op_count,
    output [                 1:0] op_resp,
    input                         res_valid,
    input  [     `CPG_TRES_W-1:0] res_status,
    input                         res_error,
    input  [ `CPG_RD_COUNT_W-1:0] res_count,
    input  [`CPG_BEAT_ADDR_W-1:0] res_addr,
    input  [`CPG_BEAT_ADDR_W-1:0] res_base,
    input  [                 5:0] res_first_beats,
    input  [                 5:0] res_second_beats,
    input                         commit_done,

    // read address and data
    output reg                        ar_valid,
    input                             ar_ready,
    output reg [`CPG_BEAT_ADDR_W-1:0] ar_beat_addr,
    output reg [                 3:0] ar_len,
    input                             r_valid,
    input      [ `CPG_AXI_DATA_W-1:0] r_data,
    input      [                 1:0] r_resp,
    input                             r_last
);

  localparam NC = `CPG_NUM_RD_CLIENTS;
  localparam CW = 2;
  localparam SW = `CPG_RD_SLOT_W;
  localparam QW = CW + SW;
  localparam NQ = NC << SW;
  localparam RW = `CPG_RING_W;
  localparam NW = `CPG_RD_COUNT_W;
  localparam AW = `CPG_BEAT_ADDR_W;
  localparam ISSUE_W = QW + AW + 6 + 6 + AW;
  localparam TRACK_W = QW + 1;
  localparam [SW:0] DEPTH = `CPG_RD_DEPTH;
  localparam TW = `CPG_RD_TAKEN_W;
  localparam [TW-1:0] TAKEN_MAX = `CPG_RD_TAKEN_MAX;

  // taken requests not yet committed
  reg  [     TW-1:0] taken_count_reg;

  // per-client state
  reg  [     NC-1:0] asking_reg;
  reg  [     NC-1:0] wait_reg;
  reg  [     NC-1:0] empty_owed_reg;
  reg  [       SW:0] used_reg        [0:NC-1];
  reg  [     SW-1:0] alloc_reg       [0:NC-1];
  reg  [     SW-1:0] oldest_reg      [0:NC-1];
  reg  [     NW-1:0] done_count_reg  [0:NC-1];

  // per-slot state, slot {client, index}
  reg  [     NQ-1:0] slot_done_reg;
  reg  [     NQ-1:0] slot_error_reg;
  reg  [     RW-1:0] slot_ring_reg   [0:NQ-1];
  reg  [     NW-1:0] slot_count_reg  [0:NQ-1];
  reg  [        1:0] slot_resp_reg   [0:NQ-1];

  // table port
  wire               port_free;
  wire [     QW-1:0] port_slot;
  wire [     CW-1:0] port_client;
  wire [        1:0] commit_resp;
  // only the client part of the last slot looked up matters
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     QW-1:0] last_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     CW-1:0] last_client;

  // address generator
  reg                gen_active_reg;
  reg  [     QW-1:0] gen_slot_reg;
  reg  [     AW-1:0] gen_addr_reg;
  reg  [        5:0] gen_rem_reg;
  reg  [        5:0] gen_second_reg;
  reg  [     AW-1:0] gen_base_reg;

  // queues
  wire               issue_push;
  wire               issue_valid;
  wire               issue_pop;
  wire               issue_ready;
  wire [ISSUE_W-1:0] issue_in;
  wire [ISSUE_W-1:0] issue_out;
  wire               track_ready;
  wire               track_push;
  wire [TRACK_W-1:0] track_in;
  wire               track_valid;
  wire               r_take;
  wire [TRACK_W-1:0] track_out;
  wire [     QW-1:0] r_slot;
  wire [     CW-1:0] r_client;
  wire               track_pop;
  wire               commit_push;
  wire               commit_valid;
  wire               commit_pop;
  wire [     QW-1:0] commit_slot;

  // The commit queue holds one entry per taken request at most, so it never
  // fills, and the issue queue is kept from filling by holding lookups back.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        2:0] issue_count;
  wire [        2:0] track_count;
  wire               commit_ready;
  wire [     TW-1:0] commit_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // lookup choice
  reg  [     NC-1:0] eligible;
  reg                pick_valid;
  reg  [     CW-1:0] pick;

  genvar gi;
  integer i;

  assign rd_asking = asking_reg;

  generate
    for (gi = 0; gi < NC; gi = gi + 1) begin : g_done_count
      assign rd_done_count[gi*NW+:NW] = done_count_reg[gi];
    end
  endgenerate

  always @(*) begin
    for (i = 0; i < NC; i = i + 1) begin
      eligible[i] = rd_req_valid[i] & ~asking_reg[i] & ~wait_reg[i] & ~rd_req_ready[i] &
          ~empty_owed_reg[i] & (used_reg[i] != DEPTH);
    end
  end

  // round-robin after the last client served
  reg [CW-1:0] candidate;

  assign last_client = last_slot[QW-1-:CW];

  always @(*) begin
    pick_valid = 1'b0;
    pick       = last_client;
    candidate  = last_client;
    for (i = NC; i >= 1; i = i - 1) begin
      candidate = last_client + i[CW-1:0];
      if (eligible[candidate] && issue_ready && (taken_count_reg != TAKEN_MAX)) begin
        pick_valid = 1'b1;
        pick       = candidate;
      end
    end
  end

  // table port
  assign commit_resp = slot_error_reg[commit_slot] ? slot_resp_reg[commit_slot] :
      `CPG_AXI_RESP_OKAY;
  assign port_client = port_slot[QW-1-:CW];

  cpg_bus_ring_port #(
      .CW(QW),
      .RW(RW),
      .SW(NW)
  ) u_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .pick_valid   (pick_valid),
      .pick         ({pick, alloc_reg[pick]}),
      .pick_ring    (rd_req_ring[pick*RW+:RW]),
      .pick_size    (rd_req_count[pick*NW+:NW]),
      .commit_valid (commit_valid),
      .commit_client(commit_slot),
      .commit_ring  (slot_ring_reg[commit_slot]),
      .commit_size  (slot_count_reg[commit_slot]),
      .commit_resp  (commit_resp),
      .commit_pop   (commit_pop),
      .free         (port_free),
      .last_client  (last_slot),
      .op_valid     (op_valid),
      .op_ready     (op_ready),
      .op_commit    (op_commit),
      .op_client    (port_slot),
      .op_ring      (op_ring),
      .op_size      (op_count),
      .op_resp      (op_resp),
      .res_valid    (res_valid)
  );

  // client handshakes, slots and dones
  wire lookup_res = res_valid & ~op_commit;
  wire answered = lookup_res & (res_status != `CPG_TRES_BUSY);
  wire taken = lookup_res & (res_status == `CPG_TRES_TAKEN);

  assign issue_push = taken;
  assign issue_in   = {port_slot, res_addr, res_first_beats, res_second_beats, res_base};

  reg [NC-1:0] deliver;
  reg [QW-1:0] oldest_slot[0:NC-1];

  always @(*) begin
    for (i = 0; i < NC; i = i + 1) begin
      oldest_slot[i] = {i[CW-1:0], oldest_reg[i]};
      deliver[i]     = (used_reg[i] != {(SW + 1) {1'b0}}) & slot_done_reg[oldest_slot[i]];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      asking_reg      <= {NC{1'b0}};
      wait_reg        <= {NC{1'b0}};
      empty_owed_reg  <= {NC{1'b0}};
      rd_req_ready    <= {NC{1'b0}};
      rd_done_valid   <= {NC{1'b0}};
      slot_done_reg   <= {NQ{1'b0}};
      slot_error_reg  <= {NQ{1'b0}};
      taken_count_reg <= {TW{1'b0}};
      for (i = 0; i < NC; i = i + 1) begin
        used_reg[i]   <= {(SW + 1) {1'b0}};
        alloc_reg[i]  <= {SW{1'b0}};
        oldest_reg[i] <= {SW{1'b0}};
      end
    end else begin
      rd_req_ready  <= {NC{1'b0}};
      rd_done_valid <= deliver;

      if (commit_done) begin
        wait_reg <= {NC{1'b0}};
      end

      if (port_free && !commit_valid && pick_valid) begin
        asking_reg[pick] <= 1'b1;
      end

      if (lookup_res) begin
        asking_reg[port_client] <= 1'b0;
        if (res_status == `CPG_TRES_BUSY) begin
          wait_reg[port_client] <= 1'b1;
        end else begin
          rd_req_ready[port_client] <= 1'b1;
          alloc_reg[port_client]    <= alloc_reg[port_client] + 1'b1;
          slot_done_reg[port_slot]  <= ~taken;
          slot_error_reg[port_slot] <= res_error & ~taken;
        end
      end

      if (res_valid && op_commit) begin
        slot_done_reg[port_slot] <= 1'b1;
      end

      if (taken && !(res_valid && op_commit)) begin
        taken_count_reg <= taken_count_reg + 1'b1;
      end else if (!taken && res_valid && op_commit) begin
        taken_count_reg <= taken_count_reg - 1'b1;
      end

      for (i = 0; i < NC; i = i + 1) begin
        if (deliver[i]) begin
          oldest_reg[i] <= oldest_reg[i] + 1'b1;
          slot_done_reg[oldest_slot[i]] <= 1'b0;
        end

        // The request that read nothing is the client's newest, so it is done
        // when the last slot in use is delivered.
        if (answered && !taken && port_client == i[CW-1:0]) begin
          empty_owed_reg[i] <= 1'b1;
        end else if (deliver[i] && used_reg[i] == {{SW{1'b0}}, 1'b1}) begin
          empty_owed_reg[i] <= 1'b0;
        end

        if (answered && port_client == i[CW-1:0] && !deliver[i]) begin
          used_reg[i] <= used_reg[i] + 1'b1;
        end else if (deliver[i] && !(answered && port_client == i[CW-1:0])) begin
          used_reg[i] <= used_reg[i] - 1'b1;
        end
      end

      // first error response of a request
      if (r_take && r_resp[1]) begin
        slot_error_reg[r_slot] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (answered) begin
      slot_ring_reg[port_slot]  <= op_ring;
      slot_count_reg[port_slot] <= res_count;
    end
    if (r_take && r_resp[1] && !slot_error_reg[r_slot]) begin
      slot_resp_reg[r_slot] <= r_resp;
    end
    for (i = 0; i < NC; i = i + 1) begin
      if (deliver[i]) begin
        done_count_reg[i] <= slot_count_reg[oldest_slot[i]];
        rd_done_error[i]  <= slot_error_reg[oldest_slot[i]];
      end
    end
  end

  cpg_fifo_sync #(
      .WIDTH  (ISSUE_W),
      .DEPTH  (4),
      .COUNT_W(3)
  ) u_issue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(issue_push),
      .s_ready(issue_ready),
      .s_data (issue_in),
      .m_valid(issue_valid),
      .m_ready(issue_pop),
      .m_data (issue_out),
      .count  (issue_count)
  );

  // address generator
  wire [8:0] to_boundary;
  wire [4:0] cap;
  wire [4:0] len;
  wire [3:0] len_minus_one;
  wire       ar_free;
  wire       ar_load;
  wire       part_end;

  assign to_boundary   = 9'd256 - {1'b0, gen_addr_reg[7:0]};
  assign cap           = (gen_rem_reg < 6'd16) ? gen_rem_reg[4:0] : 5'd16;
  assign len           = (to_boundary < {4'd0, cap}) ? to_boundary[4:0] : cap;
  assign len_minus_one = len[3:0] - 4'd1;
  assign ar_free       = ~ar_valid | ar_ready;
  assign ar_load       = gen_active_reg & ar_free & track_ready;
  assign part_end      = ({1'b0, len} == gen_rem_reg);
  assign issue_pop     = ~gen_active_reg & issue_valid;
  assign track_push    = ar_load;
  assign track_in      = {gen_slot_reg, part_end & (gen_second_reg == 6'd0)};

  always @(posedge clk) begin
    if (!rst_n) begin
      gen_active_reg <= 1'b0;
      ar_valid       <= 1'b0;
    end else begin
      if (issue_pop) begin
        gen_active_reg <= 1'b1;
      end else if (ar_load && part_end && (gen_second_reg == 6'd0)) begin
        gen_active_reg <= 1'b0;
      end
      if (ar_load) begin
        ar_valid <= 1'b1;
      end else if (ar_ready) begin
        ar_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (issue_pop) begin
      {gen_slot_reg, gen_addr_reg, gen_rem_reg, gen_second_reg, gen_base_reg} <= issue_out;
    end else if (ar_load) begin
      if (part_end) begin
        gen_addr_reg   <= gen_base_reg;
        gen_rem_reg    <= gen_second_reg;
        gen_second_reg <= 6'd0;
      end else begin
        gen_addr_reg <= gen_addr_reg + {{(AW - 5) {1'b0}}, len};
        gen_rem_reg  <= gen_rem_reg - {1'b0, len};
      end
    end
    if (ar_load) begin
      ar_beat_addr <= gen_addr_reg;
      ar_len       <= len_minus_one;
    end
  end

  // bursts in flight, in issue order
  cpg_fifo_sync #(
      .WIDTH  (TRACK_W),
      .DEPTH  (`CPG_AXI_MAX_OUTSTANDING),
      .COUNT_W(3)
  ) u_track (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(track_push),
      .s_ready(track_ready),
      .s_data (track_in),
      .m_valid(track_valid),
      .m_ready(track_pop),
      .m_data (track_out),
      .count  (track_count)
  );

  assign r_take      = r_valid & track_valid;
  assign r_slot      = track_out[TRACK_W-1:1];
  assign r_client    = r_slot[QW-1-:CW];
  assign track_pop   = r_take & r_last;
  assign commit_push = r_take & r_last & track_out[0];

  // read data to the clients
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_data_valid <= {NC{1'b0}};
      rd_data_last  <= {NC{1'b0}};
    end else begin
      rd_data_valid <= {NC{1'b0}};
      rd_data_last  <= {NC{1'b0}};
      if (r_take) begin
        rd_data_valid[r_client] <= 1'b1;
        rd_data_last[r_client]  <= r_last & track_out[0];
      end
    end
  end

  always @(posedge clk) begin
    if (r_take) begin
      rd_data_beat <= r_data;
    end
  end

  // requests waiting for their table update
  cpg_fifo_sync #(
      .WIDTH  (QW),
      .DEPTH  (`CPG_RD_TAKEN_MAX),
      .COUNT_W(TW)
  ) u_commit (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(commit_push),
      .s_ready(commit_ready),
      .s_data (r_slot),
      .m_valid(commit_valid),
      .m_ready(commit_pop),
      .m_data (commit_slot),
      .count  (commit_count)
  );

endmodule
