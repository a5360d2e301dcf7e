// Search post-processing: the cell engines of both slots, the result writer,
// the result table and the handover lookups.
//
// When a slot has its result, the writer assembles the 128-byte record into
// the slot's oldest entry of the result table RAM, gives it the next result
// number and streams it from there into the result ring. Maps go out through
// the same DMA client while the slot scans its cells. The handover engine
// reads seeds from the table, and software reads records through a window.
`include "cpg_defs.vh"
`include "cpg_acq_defs.vh"

module cpg_acqpost #(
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

    // from and to cpg_acqmf
    input  [                       1:0] post_start,
    input  [       2*`CPG_APARAM_W-1:0] post_param,
    input  [                       1:0] post_end,
    input  [2*`CPG_SEARCH_STATUS_W-1:0] post_end_status,
    input  [                       1:0] post_seg_late,
    output [                       1:0] post_free,
    output [2*`CPG_SEARCH_STATUS_W-1:0] post_free_status,
    output [                       1:0] ps_free,
    output [                      63:0] cell_sat,
    input  [                      63:0] mf_sat,
    input                               ps_valid,
    input                               ps_slot,
    input  [           `CPG_AHYP_W-1:0] ps_hyp,
    input  [                      31:0] ps_data,

    // handover lookups
    input                    ho_req_valid,
    output                   ho_req_ready,
    input  [           15:0] ho_req_result,
    input  [            2:0] ho_req_peak,
    output                   ho_rsp_valid,
    output                   ho_rsp_ok,
    output [`CPG_SEED_W-1:0] ho_rsp_seed,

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

  localparam SW = `CPG_SEARCH_STATUS_W;
  localparam DW = `CPG_REG_DATA_W;
  localparam PW = `CPG_APARAM_W;

  // ---------------------------------------------------------------------------
  // slot engines
  // ---------------------------------------------------------------------------
  wire [1:0] rec_valid;
  wire [2*SW-1:0] rec_status;
  wire [63:0] rec_floor;
  wire [511:0] rec_power;
  wire [239:0] rec_index;
  reg [1:0] rec_done;
  wire [1:0] map_want;
  reg [1:0] map_grant;
  reg [1:0] map_refuse;
  wire [1:0] map_beat_valid;
  wire [1:0] map_beat_ready;
  wire [255:0] map_beat_data;
  wire [1:0] sat_first;

  genvar s;
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_slot
      cpg_acqpost_slot u_slot (
          .clk           (clk),
          .rst_n         (rst_n),
          .start         (post_start[s]),
          .param         (post_param[s*PW+:PW]),
          .stop          (post_end[s]),
          .stop_status   (post_end_status[s*SW+:SW]),
          .ps_valid      (ps_valid && (ps_slot == s[0])),
          .ps_hyp        (ps_hyp),
          .ps_data       (ps_data),
          .ps_free       (ps_free[s]),
          .rec_valid     (rec_valid[s]),
          .rec_status    (rec_status[s*SW+:SW]),
          .rec_floor     (rec_floor[s*32+:32]),
          .rec_power     (rec_power[s*256+:256]),
          .rec_index     (rec_index[s*120+:120]),
          .rec_done      (rec_done[s]),
          .map_want      (map_want[s]),
          .map_grant     (map_grant[s]),
          .map_refuse    (map_refuse[s]),
          .map_beat_valid(map_beat_valid[s]),
          .map_beat_ready(map_beat_ready[s]),
          .map_beat_data (map_beat_data[s*128+:128]),
          .free          (post_free[s]),
          .free_status   (post_free_status[s*SW+:SW]),
          .sat_count     (cell_sat[s*32+:32]),
          .sat_first     (sat_first[s])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // result table: four entries per slot, eight beats each, in one RAM
  // ---------------------------------------------------------------------------
  reg [15:0] number_reg[0:7];
  reg [SW-1:0] entry_status_reg[0:7];
  reg [7:0] held_reg;
  reg [1:0] oldest_reg[0:1];
  reg [15:0] next_number_reg;
  reg [15:0] last_number_reg[0:1];
  reg [SW-1:0] last_status_reg[0:1];
  reg [1:0] last_written_reg;
  reg [31:0] last_floor_reg[0:1];

  wire table_en;
  wire table_we;
  wire [5:0] table_addr;
  wire [127:0] table_wdata;
  wire [127:0] table_rdata;

  cpg_ram_sp #(
      .WIDTH (128),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_table (
      .clk  (clk),
      .en   (table_en),
      .we   (table_we),
      .addr (table_addr),
      .wdata(table_wdata),
      .rdata(table_rdata)
  );

  // ---------------------------------------------------------------------------
  // writer
  // ---------------------------------------------------------------------------
  localparam [3:0] W_IDLE = 4'd0;
  localparam [3:0] W_MAP_REQ = 4'd1;
  localparam [3:0] W_MAP_DATA = 4'd2;
  localparam [3:0] W_MAP_DONE = 4'd3;
  localparam [3:0] W_BUILD = 4'd4;
  localparam [3:0] W_REC_REQ = 4'd5;
  localparam [3:0] W_REC_READ = 4'd6;
  localparam [3:0] W_REC_HOLD = 4'd7;
  localparam [3:0] W_REC_DATA = 4'd8;
  localparam [3:0] W_REC_DONE = 4'd9;
  localparam [3:0] W_REC_RETRY = 4'd10;

  reg [3:0] w_state_reg;
  reg w_slot_reg;
  reg w_rr_reg;
  reg [13:0] w_count_reg;
  reg [2:0] w_beat_reg;
  reg [127:0] w_data_reg;
  reg [7:0] w_retry_reg;
  reg [2:0] w_entry_reg;
  reg [1:0] map_written_reg;
  reg irq_done_reg;

  // beats into the output slice
  wire beat_valid;
  wire beat_ready;
  wire [127:0] beat_data;

  wire writer_build = (w_state_reg == W_BUILD);
  wire writer_port = (w_state_reg == W_REC_READ);
  // A slot sees its grant or done pulse one cycle late, so it is not taken
  // again in that cycle.
  wire [1:0] w_want = (map_want & ~map_grant & ~map_refuse) | (rec_valid & ~rec_done);
  wire w_pick = w_want[w_rr_reg] ? w_rr_reg : ~w_rr_reg;
  wire w_map = map_want[w_pick];

  // record words of the slot being written
  wire [PW-1:0] head = post_param[w_slot_reg*PW+:PW];
  wire [SW-1:0] status_now = rec_status[w_slot_reg*SW+:SW];
  wire [31:0] sat_mf_now = mf_sat[w_slot_reg*32+:32];
  wire [31:0] sat_cell_now = cell_sat[w_slot_reg*32+:32];
  wire [15:0] sat_mf_word = (sat_mf_now[31:16] != 16'd0) ? 16'hffff : sat_mf_now[15:0];
  wire [15:0] sat_cell_word = (sat_cell_now[31:16] != 16'd0) ? 16'hffff : sat_cell_now[15:0];
  wire [255:0] power_now = rec_power[w_slot_reg*256+:256];
  wire [119:0] index_now = rec_index[w_slot_reg*120+:120];
  wire [31:0] word0 = {
    head[31:24],
    post_seg_late[w_slot_reg],
    map_written_reg[w_slot_reg],
    head[21:20],
    status_now,
    next_number_reg
  };
  wire [1023:0] record = {
    1'b0,
    index_now[119:105],
    1'b0,
    index_now[104:90],
    1'b0,
    index_now[89:75],
    1'b0,
    index_now[74:60],
    1'b0,
    index_now[59:45],
    1'b0,
    index_now[44:30],
    1'b0,
    index_now[29:15],
    1'b0,
    index_now[14:0],
    power_now,
    head[639:224],
    sat_cell_word,
    sat_mf_word,
    head[191:128],
    rec_floor[w_slot_reg*32+:32],
    head[95:32],
    word0
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      w_state_reg        <= W_IDLE;
      w_rr_reg           <= 1'b0;
      map_grant          <= 2'd0;
      map_refuse         <= 2'd0;
      rec_done           <= 2'd0;
      map_written_reg    <= 2'd0;
      irq_done_reg       <= 1'b0;
      next_number_reg    <= 16'd0;
      held_reg           <= 8'd0;
      last_written_reg   <= 2'd0;
      oldest_reg[0]      <= 2'd0;
      oldest_reg[1]      <= 2'd0;
      last_number_reg[0] <= 16'd0;
      last_number_reg[1] <= 16'd0;
      last_status_reg[0] <= `CPG_SEARCH_OK;
      last_status_reg[1] <= `CPG_SEARCH_OK;
      last_floor_reg[0]  <= 32'd0;
      last_floor_reg[1]  <= 32'd0;
    end else begin
      map_grant    <= 2'd0;
      map_refuse   <= 2'd0;
      rec_done     <= 2'd0;
      irq_done_reg <= 1'b0;
      if (post_start[0]) begin
        map_written_reg[0] <= 1'b0;
      end
      if (post_start[1]) begin
        map_written_reg[1] <= 1'b0;
      end

      case (w_state_reg)
        W_IDLE: begin
          if (|w_want) begin
            w_slot_reg  <= w_pick;
            w_rr_reg    <= ~w_pick;
            w_state_reg <= w_map ? W_MAP_REQ : W_BUILD;
            w_beat_reg  <= 3'd0;
            w_entry_reg <= {w_pick, oldest_reg[w_pick]};
          end
        end
        W_MAP_REQ: begin
          if (wr_req_ready) begin
            w_count_reg <= 14'd0;
            if (wr_req_accept) begin
              map_grant[w_slot_reg]       <= 1'b1;
              map_written_reg[w_slot_reg] <= 1'b1;
              w_state_reg                 <= W_MAP_DATA;
            end else begin
              map_refuse[w_slot_reg] <= 1'b1;
              w_state_reg            <= W_IDLE;
            end
          end
        end
        W_MAP_DATA: begin
          if (beat_valid && beat_ready) begin
            w_count_reg <= w_count_reg + 1'b1;
            if (w_count_reg == `CPG_ACQ_MAP_BEATS - 1) begin
              w_state_reg <= W_MAP_DONE;
            end
          end
        end
        W_MAP_DONE: begin
          if (wr_done_valid) begin
            w_state_reg <= W_IDLE;
          end
        end
        W_BUILD: begin
          // eight beats into the slot's oldest entry, then the entry is the newest
          w_beat_reg <= w_beat_reg + 1'b1;
          if (w_beat_reg == 3'd7) begin
            number_reg[w_entry_reg]       <= next_number_reg;
            entry_status_reg[w_entry_reg] <= status_now;
            held_reg[w_entry_reg]         <= 1'b1;
            oldest_reg[w_slot_reg]        <= oldest_reg[w_slot_reg] + 1'b1;
            last_number_reg[w_slot_reg]   <= next_number_reg;
            last_status_reg[w_slot_reg]   <= status_now;
            last_floor_reg[w_slot_reg]    <= rec_floor[w_slot_reg*32+:32];
            last_written_reg[w_slot_reg]  <= 1'b0;
            next_number_reg               <= next_number_reg + 1'b1;
            w_state_reg                   <= W_REC_REQ;
          end
        end
        W_REC_REQ: begin
          if (wr_req_ready) begin
            w_beat_reg  <= 3'd0;
            w_state_reg <= wr_req_accept ? W_REC_READ : W_REC_RETRY;
            w_retry_reg <= 8'd255;
          end
        end
        W_REC_RETRY: begin
          w_retry_reg <= w_retry_reg - 1'b1;
          if (w_retry_reg == 8'd0) begin
            w_state_reg <= W_REC_REQ;
          end
        end
        W_REC_READ: begin
          if (writer_port) begin
            w_state_reg <= W_REC_HOLD;
          end
        end
        W_REC_HOLD: begin
          w_data_reg  <= table_rdata;
          w_state_reg <= W_REC_DATA;
        end
        W_REC_DATA: begin
          if (beat_ready) begin
            w_beat_reg  <= w_beat_reg + 1'b1;
            w_state_reg <= (w_beat_reg == 3'd7) ? W_REC_DONE : W_REC_READ;
          end
        end
        W_REC_DONE: begin
          if (wr_done_valid) begin
            rec_done[w_slot_reg]         <= 1'b1;
            last_written_reg[w_slot_reg] <= !wr_done_error;
            irq_done_reg                 <= !wr_done_error;
            w_state_reg                  <= W_IDLE;
          end
        end
        default: w_state_reg <= W_IDLE;
      endcase
    end
  end

  assign wr_req_valid = (w_state_reg == W_MAP_REQ) || (w_state_reg == W_REC_REQ);
  assign wr_req_ring = (w_state_reg == W_MAP_REQ) ? (`CPG_RING_ACQ_MAP0 + {7'd0, w_slot_reg}) :
      `CPG_RING_ACQ_RESULT;
  assign wr_req_beats = (w_state_reg == W_MAP_REQ) ? `CPG_ACQ_MAP_BEATS : `CPG_ACQ_RESULT_BEATS;
  assign beat_valid = (w_state_reg == W_MAP_DATA) ? map_beat_valid[w_slot_reg] :
      (w_state_reg == W_REC_DATA);
  assign beat_data = (w_state_reg == W_MAP_DATA) ? map_beat_data[w_slot_reg*128+:128] : w_data_reg;
  assign map_beat_ready = {2{(w_state_reg == W_MAP_DATA) && beat_ready}} &
      {w_slot_reg, !w_slot_reg};

  // ---------------------------------------------------------------------------
  // write data slice
  // ---------------------------------------------------------------------------
  // The bus sees the write data straight from registers. A beat that arrives
  // while the output is stalled waits in the skid register, and the writer is
  // held off by that register alone, so wr_data_ready reaches no slot.
  reg slice_valid_reg;
  reg [127:0] slice_data_reg;
  reg skid_valid_reg;
  reg [127:0] skid_data_reg;

  wire slice_open = !slice_valid_reg || wr_data_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      slice_valid_reg <= 1'b0;
      skid_valid_reg  <= 1'b0;
    end else if (slice_open) begin
      slice_valid_reg <= skid_valid_reg || beat_valid;
      skid_valid_reg  <= 1'b0;
    end else if (beat_valid && beat_ready) begin
      skid_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (slice_open) begin
      slice_data_reg <= skid_valid_reg ? skid_data_reg : beat_data;
    end
    if (beat_ready) begin
      skid_data_reg <= beat_data;
    end
  end

  assign beat_ready    = !skid_valid_reg;
  assign wr_data_valid = slice_valid_reg;
  assign wr_data       = slice_data_reg;

  // ---------------------------------------------------------------------------
  // handover lookups
  // ---------------------------------------------------------------------------
  localparam [2:0] H_IDLE = 3'd0;
  localparam [2:0] H_READ = 3'd1;
  localparam [2:0] H_TAKE = 3'd2;
  localparam [2:0] H_ANSWER = 3'd3;

  reg [2:0] h_state_reg;
  reg [15:0] h_result_reg;
  reg [2:0] h_peak_reg;
  reg [2:0] h_entry_reg;
  reg h_found_reg;
  reg [2:0] h_step_reg;
  reg [639:0] h_head_reg;
  reg [31:0] h_power_reg;
  reg [15:0] h_index_reg;
  reg h_rsp_reg;
  reg h_ok_reg;
  reg [2:0] h_found_entry;
  reg h_found;
  integer e;

  always @(*) begin
    h_found       = 1'b0;
    h_found_entry = 3'd0;
    for (e = 0; e < 8; e = e + 1) begin
      if (held_reg[e] && (number_reg[e] == h_result_reg) &&
          (entry_status_reg[e] == `CPG_SEARCH_OK)) begin
        h_found       = 1'b1;
        h_found_entry = e[2:0];
      end
    end
  end

  // beats read for a seed: 0 to 4, the peak's power beat, the index beat
  wire [2:0] h_beat = (h_step_reg < 3'd5) ? h_step_reg :
      ((h_step_reg == 3'd5) ? (3'd5 + {2'd0, h_peak_reg[2]}) : 3'd7);
  wire h_port = (h_state_reg == H_READ) && !writer_build && !writer_port;
  reg h_took_reg;
  reg [2:0] h_took_step_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      h_state_reg <= H_IDLE;
      h_rsp_reg   <= 1'b0;
      h_took_reg  <= 1'b0;
    end else begin
      h_rsp_reg  <= 1'b0;
      h_took_reg <= h_port;
      case (h_state_reg)
        H_IDLE: begin
          if (ho_req_valid) begin
            h_result_reg <= ho_req_result;
            h_peak_reg   <= ho_req_peak;
            h_state_reg  <= H_TAKE;
          end
        end
        H_TAKE: begin
          h_found_reg <= h_found;
          h_entry_reg <= h_found_entry;
          h_step_reg  <= 3'd0;
          h_state_reg <= h_found ? H_READ : H_ANSWER;
        end
        H_READ: begin
          if (h_port) begin
            h_took_step_reg <= h_step_reg;
            h_step_reg      <= h_step_reg + 1'b1;
            if (h_step_reg == 3'd6) begin
              h_state_reg <= H_ANSWER;
            end
          end
        end
        H_ANSWER: begin
          if (!h_took_reg) begin
            h_rsp_reg   <= 1'b1;
            h_ok_reg    <= h_found_reg;
            h_state_reg <= H_IDLE;
          end
        end
        default: h_state_reg <= H_IDLE;
      endcase
      if (h_took_reg) begin
        case (h_took_step_reg)
          3'd0: h_head_reg[127:0] <= table_rdata;
          3'd1: h_head_reg[255:128] <= table_rdata;
          3'd2: h_head_reg[383:256] <= table_rdata;
          3'd3: h_head_reg[511:384] <= table_rdata;
          3'd4: h_head_reg[639:512] <= table_rdata;
          3'd5: h_power_reg <= table_rdata[32*h_peak_reg[1:0]+:32];
          default: h_index_reg <= table_rdata[32*h_peak_reg[2:1]+16*h_peak_reg[0]+:16];
        endcase
      end
    end
  end

  assign ho_req_ready = (h_state_reg == H_IDLE);
  assign ho_rsp_valid = h_rsp_reg;
  assign ho_rsp_ok = h_rsp_reg && h_ok_reg;
  assign ho_rsp_seed  = (h_rsp_reg && h_ok_reg) ? {320'd0, 13'd0, h_peak_reg, h_index_reg,
      h_power_reg, h_head_reg} : {`CPG_SEED_W{1'b0}};

  // ---------------------------------------------------------------------------
  // registers
  // ---------------------------------------------------------------------------
  reg [2:0] view_reg;
  reg rsp_valid_reg;
  reg [DW-1:0] rsp_rdata_reg;
  reg rsp_error_reg;
  reg r_pending_reg;
  reg r_took_reg;
  reg [2:0] r_word_reg;

  wire [7:0] offset = reg_req_addr[7:0];
  wire is_view_word = offset[7];
  wire r_port = r_pending_reg && !writer_build && !writer_port && !h_port && !r_took_reg;

  reg [DW-1:0] plain_word;
  reg plain_ok;

  always @(*) begin
    plain_word = {DW{1'b0}};
    plain_ok   = 1'b1;
    case (offset)
      8'h00: plain_word = {16'd0, next_number_reg};
      8'h04: plain_word = {last_written_reg[0], 11'd0, last_status_reg[0], last_number_reg[0]};
      8'h08: plain_word = {last_written_reg[1], 11'd0, last_status_reg[1], last_number_reg[1]};
      8'h0c: plain_word = last_floor_reg[0];
      8'h10: plain_word = last_floor_reg[1];
      8'h40: plain_word = {29'd0, view_reg};
      default: begin
        if (offset[7:5] == 3'b001) begin
          plain_word = {
            held_reg[offset[4:2]], 11'd0, entry_status_reg[offset[4:2]], number_reg[offset[4:2]]
          };
        end else begin
          plain_ok = 1'b0;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      view_reg      <= 3'd0;
      rsp_valid_reg <= 1'b0;
      rsp_rdata_reg <= {DW{1'b0}};
      rsp_error_reg <= 1'b0;
      r_pending_reg <= 1'b0;
      r_took_reg    <= 1'b0;
    end else begin
      rsp_valid_reg <= 1'b0;
      rsp_error_reg <= 1'b0;
      rsp_rdata_reg <= {DW{1'b0}};
      r_took_reg    <= r_port;
      if (reg_req_valid) begin
        if (reg_req_write) begin
          rsp_valid_reg <= 1'b1;
          if (offset == 8'h40) begin
            view_reg <= reg_req_wdata[2:0];
          end else begin
            rsp_error_reg <= 1'b1;
          end
        end else if (is_view_word) begin
          r_pending_reg <= 1'b1;
          r_word_reg    <= offset[4:2];
        end else begin
          rsp_valid_reg <= 1'b1;
          rsp_rdata_reg <= plain_ok ? plain_word : {DW{1'b0}};
          rsp_error_reg <= !plain_ok;
        end
      end
      if (r_took_reg) begin
        r_pending_reg <= 1'b0;
        rsp_valid_reg <= 1'b1;
        rsp_rdata_reg <= table_rdata[32*r_word_reg[1:0]+:32];
      end
    end
  end

  // table port: the writer first, then lookups, then register reads
  reg  [2:0] view_beat_reg;
  wire [5:0] view_addr = {view_reg, view_beat_reg};

  always @(posedge clk) begin
    if (reg_req_valid && !reg_req_write && is_view_word) begin
      view_beat_reg <= offset[6:4];
    end
  end

  assign table_en = writer_build || writer_port || h_port || r_port;
  assign table_we = writer_build;
  assign table_addr = (writer_build || writer_port) ? {w_entry_reg, w_beat_reg} :
      (h_port ? {h_entry_reg, h_beat} : view_addr);
  assign table_wdata = record[128*w_beat_reg+:128];

  // interrupts
  reg [`CPG_IRQ_W-1:0] irq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_reg <= {`CPG_IRQ_W{1'b0}};
    end else begin
      irq_reg                       <= {`CPG_IRQ_W{1'b0}};
      irq_reg[`CPG_IRQ_SEARCH_DONE] <= irq_done_reg;
      irq_reg[`CPG_IRQ_ACQ_SAT]     <= |sat_first;
    end
  end

  assign reg_rsp_valid = rsp_valid_reg;
  assign reg_rsp_rdata = rsp_rdata_reg;
  assign reg_rsp_error = rsp_error_reg;
  assign irq_event     = irq_reg;

  // The head words of the record come from acqmf; the steps and K inside the
  // parameter bus are only for the cell engines.
  // verilator lint_off UNUSEDSIGNAL
  wire unused_bits = ^{post_param, reg_req_addr[15:8], reg_req_addr[1:0], L5_EN[0], head,
      reg_req_wdata[31:3],
      r_word_reg[2]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
