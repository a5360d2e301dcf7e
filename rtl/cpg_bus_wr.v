// DMA writer of cpg_bus.
//
// A client's record is taken through a table lookup that checks for space and
// reserves the entry at the tail. Taken records are cut into bursts, and the
// address scheduler picks a record round-robin for every burst, so the
// clients' records interleave and a short one never waits behind a whole map. Each burst queues its client and length for the data
// path and for the response tracker, and the last response of a record queues
// its commit to the table, which advances the tail or stops the ring.
`include "cpg_defs.vh"
`include "cpg_bus_defs.vh"

module cpg_bus_wr (
    input clk,
    input rst_n,

    // clients
    input      [                `CPG_NUM_WR_CLIENTS-1:0] wr_req_valid,
    output reg [                `CPG_NUM_WR_CLIENTS-1:0] wr_req_ready,
    output reg [                `CPG_NUM_WR_CLIENTS-1:0] wr_req_accept,
    input      [    `CPG_NUM_WR_CLIENTS*`CPG_RING_W-1:0] wr_req_ring,
    input      [`CPG_NUM_WR_CLIENTS*`CPG_WR_BEATS_W-1:0] wr_req_beats,
    input      [                `CPG_NUM_WR_CLIENTS-1:0] wr_data_valid,
    output     [                `CPG_NUM_WR_CLIENTS-1:0] wr_data_ready,
    input      [`CPG_NUM_WR_CLIENTS*`CPG_AXI_DATA_W-1:0] wr_data,
    output reg [                `CPG_NUM_WR_CLIENTS-1:0] wr_done_valid,
    output reg [                `CPG_NUM_WR_CLIENTS-1:0] wr_done_error,

    // ring table
    output                        op_valid,
    input                         op_ready,
    output                        op_commit,
    output [     `CPG_RING_W-1:0] op_ring,
    output [ `CPG_WR_BEATS_W-1:0] op_beats,
    output [                 1:0] op_resp,
    input                         res_valid,
    input  [     `CPG_TRES_W-1:0] res_status,
    input  [`CPG_BEAT_ADDR_W-1:0] res_addr,
    input                         commit_done,

    // write address, data and response
    output reg                        aw_valid,
    input                             aw_ready,
    output reg [`CPG_BEAT_ADDR_W-1:0] aw_beat_addr,
    output reg [                 3:0] aw_len,
    output                            w_valid,
    input                             w_ready,
    output     [ `CPG_AXI_DATA_W-1:0] w_data,
    output                            w_last,
    input                             b_valid,
    input      [                 1:0] b_resp
);

  localparam NC = `CPG_NUM_WR_CLIENTS;
  localparam CW = 2;
  localparam RW = `CPG_RING_W;
  localparam BW = `CPG_WR_BEATS_W;
  localparam AW = `CPG_BEAT_ADDR_W;
  localparam DW = `CPG_AXI_DATA_W;
  localparam ORDER_W = CW + 4;
  localparam [CW-1:0] LAST_CLIENT = NC - 1;

  // Client state is kept for every value of a client number, so a number
  // that names no client still selects something defined.
  localparam NP = 1 << CW;
  localparam TRACK_W = CW + 1;

  // per-client state
  reg  [     NP-1:0] client_busy_reg;
  reg  [     NP-1:0] wait_reg;
  reg  [     NP-1:0] active_reg;
  reg  [     AW-1:0] ctx_addr_reg                                            [0:NP-1];
  reg  [     AW-9:0] ctx_page_next_reg                                       [0:NP-1];
  reg  [     NP-1:0] ctx_page_bump_reg;
  reg  [     BW-1:0] ctx_rem_reg                                             [0:NP-1];
  reg  [     RW-1:0] ctx_ring_reg                                            [0:NP-1];
  reg  [     NP-1:0] ctx_error_reg;
  reg  [        1:0] ctx_resp_reg                                            [0:NP-1];

  // table port
  wire               port_free;
  wire [     CW-1:0] port_client;
  wire [        1:0] commit_resp;
  wire [     CW-1:0] last_client;

  // burst scheduler and data path
  reg  [     CW-1:0] last_burst_reg;
  reg  [        3:0] w_count_reg;

  wire [     NP-1:0] eligible;
  reg                pick_valid;
  reg  [     CW-1:0] pick;

  wire               commit_push;
  wire               commit_valid;
  wire               commit_pop;
  wire [     CW-1:0] commit_client;

  wire               order_ready;
  wire               order_push;
  wire [ORDER_W-1:0] order_in;
  wire               order_valid;
  wire               order_pop;
  wire [ORDER_W-1:0] order_out;
  wire               track_ready;
  wire               track_push;
  wire [TRACK_W-1:0] track_in;
  wire               track_valid;
  wire [TRACK_W-1:0] track_out;
  wire               b_take;

  // The commit queue holds one entry per client at most, so it never fills.
  // Its depth is rounded up to four.
  // The other queues are flow-controlled by their ready outputs alone.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        2:0] order_count;
  wire [        2:0] track_count;
  wire               commit_ready;
  wire [        2:0] commit_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // client ports padded to every client number
  wire [     NP-1:0] req_valid_pad = {{(NP - NC) {1'b0}}, wr_req_valid};
  wire [     NP-1:0] req_ready_pad = {{(NP - NC) {1'b0}}, wr_req_ready};
  wire [  NP*RW-1:0] req_ring_pad = {{((NP - NC) * RW) {1'b0}}, wr_req_ring};
  wire [     NP-1:0] data_valid_pad = {{(NP - NC) {1'b0}}, wr_data_valid};
  wire [  NP*DW-1:0] data_pad = {{((NP - NC) * DW) {1'b0}}, wr_data};

  assign eligible = req_valid_pad & ~client_busy_reg & ~wait_reg & ~req_ready_pad;

  // round-robin after the last client served
  reg [CW-1:0] pick_candidate;
  integer k;

  always @(*) begin
    pick_valid     = 1'b0;
    pick           = last_client;
    pick_candidate = last_client;
    for (k = 0; k < NC; k = k + 1) begin
      pick_candidate = (pick_candidate == LAST_CLIENT) ? {CW{1'b0}} : pick_candidate + 1'b1;
      if (!pick_valid && eligible[pick_candidate]) begin
        pick_valid = 1'b1;
        pick       = pick_candidate;
      end
    end
  end

  // A multiplexer rather than a part-select by pick * BW, because BW is not a
  // power of two and the select would reach past the port for unused codes.
  reg [BW-1:0] pick_beats;

  always @(*) begin
    pick_beats = wr_req_beats[0+:BW];
    for (k = 1; k < NC; k = k + 1) begin
      if (pick == k[CW-1:0]) pick_beats = wr_req_beats[k*BW+:BW];
    end
  end

  // table port
  assign commit_resp = ctx_error_reg[commit_client] ? ctx_resp_reg[commit_client] :
      `CPG_AXI_RESP_OKAY;

  cpg_bus_ring_port #(
      .CW(CW),
      .RW(RW),
      .SW(BW)
  ) u_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .pick_valid   (pick_valid),
      .pick         (pick),
      .pick_ring    (req_ring_pad[pick*RW+:RW]),
      .pick_size    (pick_beats),
      .commit_valid (commit_valid),
      .commit_client(commit_client),
      .commit_ring  (ctx_ring_reg[commit_client]),
      .commit_size  ({BW{1'b0}}),
      .commit_resp  (commit_resp),
      .commit_pop   (commit_pop),
      .free         (port_free),
      .last_client  (last_client),
      .op_valid     (op_valid),
      .op_ready     (op_ready),
      .op_commit    (op_commit),
      .op_client    (port_client),
      .op_ring      (op_ring),
      .op_size      (op_beats),
      .op_resp      (op_resp),
      .res_valid    (res_valid)
  );

  // burst choice
  reg           burst_valid;
  reg  [CW-1:0] burst_client;
  wire [AW-1:0] burst_addr;
  wire [BW-1:0] burst_rem;
  wire [   8:0] to_boundary;
  wire [   4:0] cap;
  wire [   4:0] len;
  wire [   3:0] len_minus_one;
  wire          aw_free;
  wire          aw_load;
  wire          record_end;

  reg  [CW-1:0] burst_candidate;

  always @(*) begin
    burst_valid     = 1'b0;
    burst_client    = last_burst_reg;
    burst_candidate = last_burst_reg;
    for (k = 0; k < NC; k = k + 1) begin
      burst_candidate = (burst_candidate == LAST_CLIENT) ? {CW{1'b0}} : burst_candidate + 1'b1;
      if (!burst_valid && active_reg[burst_candidate]) begin
        burst_valid  = 1'b1;
        burst_client = burst_candidate;
      end
    end
  end

  assign burst_addr    = ctx_addr_reg[burst_client];
  assign burst_rem     = ctx_rem_reg[burst_client];
  assign to_boundary   = 9'd256 - {1'b0, burst_addr[7:0]};
  assign cap           = (burst_rem < 14'd16) ? burst_rem[4:0] : 5'd16;
  assign len           = (to_boundary < {4'd0, cap}) ? to_boundary[4:0] : cap;
  assign len_minus_one = len[3:0] - 4'd1;
  assign aw_free       = ~aw_valid | aw_ready;
  assign aw_load       = burst_valid & aw_free & track_ready & order_ready;
  assign record_end    = ({9'd0, len} == burst_rem);

  // A burst never crosses a 256-beat boundary, so only the low byte is summed
  // and the page above it takes its carry from a register that holds it plus
  // one. That register steps one cycle after the carry, well before the next
  // carry of its context, which is at least 16 bursts away.
  wire [   8:0] burst_low_sum = {1'b0, burst_addr[7:0]} + {4'd0, len};
  wire [AW-9:0] burst_page_next = ctx_page_next_reg[burst_client];
  wire [AW-9:0] burst_page = burst_low_sum[8] ? burst_page_next : burst_addr[AW-1:8];
  assign order_push = aw_load;
  assign order_in   = {burst_client, len_minus_one};
  assign track_push = aw_load;
  assign track_in   = {burst_client, record_end};

  // client handshakes, bursts and completions
  always @(posedge clk) begin
    if (!rst_n) begin
      client_busy_reg <= {NP{1'b0}};
      wait_reg        <= {NP{1'b0}};
      active_reg      <= {NP{1'b0}};
      wr_req_ready    <= {NC{1'b0}};
      wr_done_valid   <= {NC{1'b0}};
      ctx_error_reg   <= {NP{1'b0}};
      last_burst_reg  <= {CW{1'b0}};
      aw_valid        <= 1'b0;
    end else begin
      wr_req_ready  <= {NC{1'b0}};
      wr_done_valid <= {NC{1'b0}};

      if (commit_done) begin
        wait_reg <= {NP{1'b0}};
      end

      if (port_free && !commit_valid && pick_valid) begin
        client_busy_reg[pick] <= 1'b1;
      end

      if (res_valid && !op_commit) begin
        case (res_status)
          `CPG_TRES_BUSY: begin
            client_busy_reg[port_client] <= 1'b0;
            wait_reg[port_client]        <= 1'b1;
          end
          `CPG_TRES_TAKEN: begin
            wr_req_ready[port_client] <= 1'b1;
            active_reg[port_client]   <= 1'b1;
          end
          default: begin
            wr_req_ready[port_client]    <= 1'b1;
            client_busy_reg[port_client] <= 1'b0;
          end
        endcase
      end

      if (res_valid && op_commit) begin
        wr_done_valid[port_client]   <= 1'b1;
        client_busy_reg[port_client] <= 1'b0;
        ctx_error_reg[port_client]   <= 1'b0;
      end

      if (aw_load) begin
        last_burst_reg <= burst_client;
        if (record_end) begin
          active_reg[burst_client] <= 1'b0;
        end
      end

      if (aw_load) begin
        aw_valid <= 1'b1;
      end else if (aw_ready) begin
        aw_valid <= 1'b0;
      end

      if (b_take && b_resp[1]) begin
        ctx_error_reg[track_out[TRACK_W-1:1]] <= 1'b1;
      end
    end
  end

  integer c;

  always @(posedge clk) begin
    for (c = 0; c < NP; c = c + 1) begin
      ctx_page_bump_reg[c] <= aw_load && burst_low_sum[8] && (burst_client == c[CW-1:0]);
      if (ctx_page_bump_reg[c]) begin
        ctx_page_next_reg[c] <= ctx_page_next_reg[c] + 1'b1;
      end
    end
    if (res_valid && !op_commit) begin
      wr_req_accept[port_client] <= (res_status == `CPG_TRES_TAKEN);
      ctx_addr_reg[port_client] <= res_addr;
      ctx_page_next_reg[port_client] <= res_addr[AW-1:8] + 1'b1;
      ctx_rem_reg[port_client] <= op_beats;
      ctx_ring_reg[port_client] <= op_ring;
    end
    if (res_valid && op_commit) begin
      wr_done_error[port_client] <= ctx_error_reg[port_client];
    end
    if (aw_load) begin
      aw_beat_addr <= burst_addr;
      aw_len <= len_minus_one;
      ctx_addr_reg[burst_client] <= {burst_page, burst_low_sum[7:0]};
      ctx_rem_reg[burst_client] <= burst_rem - {{(BW - 5) {1'b0}}, len};
    end
    if (b_take && b_resp[1] && !ctx_error_reg[track_out[TRACK_W-1:1]]) begin
      ctx_resp_reg[track_out[TRACK_W-1:1]] <= b_resp;
    end
  end

  // burst order for the data path
  cpg_fifo_sync #(
      .WIDTH  (ORDER_W),
      .DEPTH  (`CPG_AXI_MAX_OUTSTANDING),
      .COUNT_W(3)
  ) u_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(order_push),
      .s_ready(order_ready),
      .s_data (order_in),
      .m_valid(order_valid),
      .m_ready(order_pop),
      .m_data (order_out),
      .count  (order_count)
  );

  // write data
  wire [CW-1:0] w_client;
  wire [   3:0] w_len;
  wire          w_buffer_ready;
  wire          w_push;
  wire          w_end;
  wire [DW-1:0] w_beat;

  assign w_client = order_out[ORDER_W-1-:CW];
  assign w_len    = order_out[3:0];
  assign w_end    = (w_count_reg == w_len);
  assign w_beat   = data_pad[w_client*DW+:DW];
  assign w_push   = order_valid & w_buffer_ready & data_valid_pad[w_client];
  assign order_pop = w_push & w_end;

  generate
    genvar gi;
    for (gi = 0; gi < NC; gi = gi + 1) begin : g_data_ready
      assign wr_data_ready[gi] = order_valid & w_buffer_ready & (w_client == gi);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      w_count_reg <= 4'd0;
    end else if (w_push) begin
      w_count_reg <= w_end ? 4'd0 : w_count_reg + 4'd1;
    end
  end

  // W output register and skid register
  // The AXI outputs come straight from flops, and the ready to the clients
  // depends only on the skid register, never on w_ready. The pair holds two
  // beats and passes them on with the timing of a two-entry FIFO.
  reg           w_valid_reg;
  reg           w_last_reg;
  reg  [DW-1:0] w_data_reg;
  reg           skid_valid_reg;
  reg           skid_last_reg;
  reg  [DW-1:0] skid_data_reg;

  wire          w_free = ~w_valid_reg | w_ready;

  assign w_buffer_ready = ~skid_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_valid_reg    <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else if (w_free) begin
      w_valid_reg    <= skid_valid_reg | w_push;
      skid_valid_reg <= 1'b0;
    end else if (w_push) begin
      skid_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (w_free && skid_valid_reg) begin
      w_last_reg <= skid_last_reg;
      w_data_reg <= skid_data_reg;
    end else if (w_free && w_push) begin
      w_last_reg <= w_end;
      w_data_reg <= w_beat;
    end else if (w_push) begin
      skid_last_reg <= w_end;
      skid_data_reg <= w_beat;
    end
  end

  assign w_valid = w_valid_reg;
  assign w_last  = w_last_reg;
  assign w_data  = w_data_reg;

  // responses in burst order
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
      .m_ready(b_take),
      .m_data (track_out),
      .count  (track_count)
  );

  assign b_take      = b_valid & track_valid;
  assign commit_push = b_take & track_out[0];

  cpg_fifo_sync #(
      .WIDTH  (CW),
      .DEPTH  (4),
      .COUNT_W(3)
  ) u_commit (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(commit_push),
      .s_ready(commit_ready),
      .s_data (track_out[TRACK_W-1:1]),
      .m_valid(commit_valid),
      .m_ready(commit_pop),
      .m_data (commit_client),
      .count  (commit_count)
  );

endmodule
