// Ring table of cpg_bus.
//
// One entry per ring sits in a single-port RAM and every access is an atomic
// read-modify-write: the register slave, the DMA reader, the DMA writer and
// the ring move of cpg_pred ask for operations, and we grant them round-robin,
// one at a time. An operation
// reads the entry, spends two cycles on pointer arithmetic and checks, then
// writes the entry back and returns its result to the port that asked. After
// reset a sweep writes every entry to zero before the first grant.
`include "cpg_defs.vh"
`include "cpg_bus_defs.vh"

module cpg_bus_ring #(
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,

    // register slave
    input                            reg_op_valid,
    output                           reg_op_ready,
    input                            reg_op_write,
    input      [    `CPG_RING_W-1:0] reg_op_ring,
    input      [    `CPG_RREG_W-1:0] reg_op_offset,
    input      [`CPG_REG_DATA_W-1:0] reg_op_wdata,
    output reg                       reg_res_valid,
    output reg                       reg_res_error,
    output reg [`CPG_REG_DATA_W-1:0] reg_res_rdata,

    // DMA reader
    input                             rd_op_valid,
    output                            rd_op_ready,
    input                             rd_op_commit,
    input      [     `CPG_RING_W-1:0] rd_op_ring,
    input      [ `CPG_RD_COUNT_W-1:0] rd_op_count,
    input      [                 1:0] rd_op_resp,
    output reg                        rd_res_valid,
    output reg [     `CPG_TRES_W-1:0] rd_res_status,
    output reg                        rd_res_error,
    output reg [ `CPG_RD_COUNT_W-1:0] rd_res_count,
    output reg [`CPG_BEAT_ADDR_W-1:0] rd_res_addr,
    output reg [`CPG_BEAT_ADDR_W-1:0] rd_res_base,
    output reg [                 5:0] rd_res_first_beats,
    output reg [                 5:0] rd_res_second_beats,

    // DMA writer
    input                             wr_op_valid,
    output                            wr_op_ready,
    input                             wr_op_commit,
    input      [     `CPG_RING_W-1:0] wr_op_ring,
    input      [ `CPG_WR_BEATS_W-1:0] wr_op_beats,
    input      [                 1:0] wr_op_resp,
    output reg                        wr_res_valid,
    output reg [     `CPG_TRES_W-1:0] wr_res_status,
    output reg [`CPG_BEAT_ADDR_W-1:0] wr_res_addr,

    // ring move
    input                    skip_op_valid,
    output                   skip_op_ready,
    input  [`CPG_RING_W-1:0] skip_op_ring,

    // TAIL written on a prediction ring
    output reg                     tail_wake_valid,
    output reg [`CPG_TARGET_W-1:0] tail_wake_target,

    // table events
    output reg                   commit_done,
    output reg                   ring_stop_valid,
    output reg                   ring_clear_valid,
    output reg [`CPG_RING_W-1:0] ring_event_id
);

  localparam NT = L5_EN ? 38 : 26;
  localparam NUM_CH = L5_EN ? 36 : 24;
  localparam NUM_OUT = `CPG_NUM_OUT_RINGS;
  localparam NUM_RINGS = 2 * NT + NUM_OUT;
  localparam INDEX_W = L5_EN ? 7 : 6;
  localparam TABLE_DEPTH = 1 << INDEX_W;
  localparam MEAS_BEATS = `CPG_MEAS_HEADER_BEATS + `CPG_MEAS_ENTRY_BEATS * NUM_CH;
  localparam WORD_W = `CPG_RWORD_W;
  localparam PTR_W = `CPG_RING_PTR_W;
  localparam ADDR_W = `CPG_BEAT_ADDR_W;
  localparam OFFSET_W = 29;
  localparam BEATS_W = `CPG_WR_BEATS_W;

  localparam [INDEX_W-1:0] NT_INDEX = NT;
  localparam [INDEX_W-1:0] OUT_INDEX = 2 * NT;
  localparam [INDEX_W-1:0] LAST_INDEX = NUM_RINGS - 1;
  localparam [5:0] NT_ID = NT;
  localparam [BEATS_W-1:0] MEAS_BEATS_W = MEAS_BEATS;
  localparam [BEATS_W-1:0] RESULT_BEATS_W = `CPG_ACQ_RESULT_BEATS;
  localparam [BEATS_W-1:0] MAP_BEATS_W = `CPG_ACQ_MAP_BEATS;
  localparam [BEATS_W-1:0] DREC_BEATS_W = `CPG_DREC_BEATS;
  localparam [5:0] NUM_OUT_ID = NUM_OUT;
  localparam [OFFSET_W-1:0] MEAS_BEATS_O = MEAS_BEATS;

  localparam KIND_PRED = 2'd0;
  localparam KIND_ASSIST = 2'd1;
  localparam KIND_OUT = 2'd2;

  localparam NUM_SRC = 4;
  localparam SRC_REG = 2'd0;
  localparam SRC_RD = 2'd1;
  localparam SRC_WR = 2'd2;
  localparam SRC_SKIP = 2'd3;

  // output ring numbers (ring id - 128)
  localparam OUT_MEAS = 3'd0;
  localparam OUT_RESULT = 3'd1;
  localparam OUT_DISC = 3'd4;

  // stage flags: RAM read, RAM data, arithmetic, decision, write-back
  localparam ST_READ = 0;
  localparam ST_DATA = 1;
  localparam ST_ARITH = 2;
  localparam ST_DECIDE = 3;
  localparam ST_WRITE = 4;

  reg  [                4:0] stage_reg;
  reg                        sweep_reg;
  reg  [        INDEX_W-1:0] sweep_index_reg;
  reg  [                1:0] last_src_reg;

  // operation held for its whole sequence
  reg  [                1:0] op_src_reg;
  reg  [     `CPG_TOP_W-1:0] op_code_reg;
  reg  [    `CPG_RING_W-1:0] op_ring_reg;
  reg  [    `CPG_RREG_W-1:0] op_offset_reg;
  reg  [`CPG_REG_DATA_W-1:0] op_arg_reg;
  reg  [                1:0] op_resp_reg;
  reg                        op_ring_ok_reg;
  reg  [                1:0] op_kind_reg;
  reg  [                2:0] op_out_reg;
  reg  [        INDEX_W-1:0] op_index_reg;

  reg  [         WORD_W-1:0] word_reg;

  // arithmetic stage
  reg  [            PTR_W:0] diff_reg;
  reg  [          PTR_W-1:0] diff_wrap_reg;
  reg  [          PTR_W-1:0] to_end_reg;
  reg  [          PTR_W-1:0] head_sum_reg;
  reg  [            PTR_W:0] head_wrap_reg;
  reg  [          PTR_W-1:0] tail_inc_reg;
  reg                        tail_last_reg;
  reg  [       OFFSET_W-1:0] offset_reg;
  reg  [                4:0] want_reg;
  reg                        arg_below_size_reg;
  reg                        arg_size_ok_reg;
  reg                        size_ok_reg;
  reg                        beats_ok_reg;

  // decision stage
  reg  [         WORD_W-1:0] new_word_reg;
  reg                        write_back_reg;
  reg                        res_error_reg;
  reg  [`CPG_REG_DATA_W-1:0] res_rdata_reg;
  reg  [    `CPG_TRES_W-1:0] res_status_reg;
  reg  [`CPG_RD_COUNT_W-1:0] res_count_reg;
  reg  [         ADDR_W-1:0] res_addr_reg;
  reg  [                5:0] res_first_reg;
  reg  [                5:0] res_second_reg;
  reg                        res_stop_reg;
  reg                        res_clear_reg;
  reg                        tail_write_reg;

  wire                       idle;
  wire [        NUM_SRC-1:0] request;
  reg  [        NUM_SRC-1:0] grant;
  reg  [                1:0] grant_src;

  // granted operation, before decode
  reg  [     `CPG_TOP_W-1:0] in_code;
  reg  [    `CPG_RING_W-1:0] in_ring;
  reg  [    `CPG_RREG_W-1:0] in_offset;
  reg  [`CPG_REG_DATA_W-1:0] in_arg;
  reg  [                1:0] in_resp;
  reg                        in_ring_ok;
  reg  [                1:0] in_kind;
  reg  [        INDEX_W-1:0] in_index;

  // RAM port
  wire                       ram_en;
  wire                       ram_we;
  wire [        INDEX_W-1:0] ram_addr;
  wire [         WORD_W-1:0] ram_wdata;
  wire [         WORD_W-1:0] ram_rdata;

  // entry fields
  wire [         ADDR_W-1:0] word_base;
  wire [          PTR_W-1:0] word_size;
  wire [          PTR_W-1:0] word_head;
  wire [          PTR_W-1:0] word_tail;
  wire                       word_enable;
  wire                       word_stopped;
  wire [                1:0] word_resp;
  wire                       word_busy;

  assign word_base    = word_reg[`CPG_RWORD_BASE];
  assign word_size    = word_reg[`CPG_RWORD_SIZE];
  assign word_head    = word_reg[`CPG_RWORD_HEAD];
  assign word_tail    = word_reg[`CPG_RWORD_TAIL];
  assign word_enable  = word_reg[`CPG_RWORD_ENABLE];
  assign word_stopped = word_reg[`CPG_RWORD_STOPPED];
  assign word_resp    = word_reg[`CPG_RWORD_RESP];
  assign word_busy    = word_reg[`CPG_RWORD_BUSY];

  // arbitration
  assign idle         = ~sweep_reg & ~(|stage_reg[ST_DECIDE:ST_READ]);
  assign request      = {skip_op_valid, wr_op_valid, rd_op_valid, reg_op_valid};

  // round-robin after the last source granted
  reg [1:0] candidate;
  integer k;

  always @(*) begin
    grant     = {NUM_SRC{1'b0}};
    grant_src = SRC_REG;
    candidate = last_src_reg;
    for (k = NUM_SRC; k >= 1; k = k - 1) begin
      candidate = last_src_reg + k[1:0];
      if (idle && request[candidate]) begin
        grant            = {NUM_SRC{1'b0}};
        grant[candidate] = 1'b1;
        grant_src        = candidate;
      end
    end
  end

  assign reg_op_ready  = grant[SRC_REG];
  assign rd_op_ready   = grant[SRC_RD];
  assign wr_op_ready   = grant[SRC_WR];
  assign skip_op_ready = grant[SRC_SKIP];

  // operation mux
  always @(*) begin
    in_code   = `CPG_TOP_REG_READ;
    in_ring   = reg_op_ring;
    in_offset = reg_op_offset;
    in_arg    = reg_op_wdata;
    in_resp   = `CPG_AXI_RESP_OKAY;
    case (grant_src)
      SRC_RD: begin
        in_code   = rd_op_commit ? `CPG_TOP_RD_COMMIT : `CPG_TOP_RD_LOOKUP;
        in_ring   = rd_op_ring;
        in_offset = {`CPG_RREG_W{1'b0}};
        in_arg    = {{(`CPG_REG_DATA_W - `CPG_RD_COUNT_W) {1'b0}}, rd_op_count};
        in_resp   = rd_op_resp;
      end
      SRC_WR: begin
        in_code   = wr_op_commit ? `CPG_TOP_WR_COMMIT : `CPG_TOP_WR_LOOKUP;
        in_ring   = wr_op_ring;
        in_offset = {`CPG_RREG_W{1'b0}};
        in_arg    = {{(`CPG_REG_DATA_W - BEATS_W) {1'b0}}, wr_op_beats};
        in_resp   = wr_op_resp;
      end
      SRC_SKIP: begin
        in_code   = `CPG_TOP_SKIP;
        in_ring   = skip_op_ring;
        in_offset = {`CPG_RREG_W{1'b0}};
        in_arg    = {`CPG_REG_DATA_W{1'b0}};
      end
      default: begin
        in_code = reg_op_write ? `CPG_TOP_REG_WRITE : `CPG_TOP_REG_READ;
      end
    endcase
  end

  // ring id decode
  wire [INDEX_W-1:0] ring_low;

  generate
    if (INDEX_W > 6) begin : g_wide_index
      assign ring_low = {{(INDEX_W - 6) {1'b0}}, in_ring[5:0]};
    end else begin : g_narrow_index
      assign ring_low = in_ring[5:0];
    end
  endgenerate

  always @(*) begin
    in_ring_ok = 1'b0;
    in_kind    = KIND_PRED;
    in_index   = {INDEX_W{1'b0}};
    case (in_ring[7:6])
      2'd0: begin
        in_ring_ok = (in_ring[5:0] < NT_ID);
        in_kind    = KIND_PRED;
        in_index   = ring_low;
      end
      2'd1: begin
        in_ring_ok = (in_ring[5:0] < NT_ID);
        in_kind    = KIND_ASSIST;
        in_index   = NT_INDEX + ring_low;
      end
      2'd2: begin
        in_ring_ok = (in_ring[5:0] < NUM_OUT_ID);
        in_kind    = KIND_OUT;
        in_index   = OUT_INDEX + {{(INDEX_W - 3) {1'b0}}, in_ring[2:0]};
      end
      default: begin
        in_ring_ok = 1'b0;
      end
    endcase
  end

  // sequence and sweep
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_reg       <= 5'd0;
      sweep_reg       <= 1'b1;
      sweep_index_reg <= {INDEX_W{1'b0}};
      last_src_reg    <= SRC_SKIP;
    end else begin
      stage_reg <= {stage_reg[ST_DECIDE:ST_READ], |grant};
      if (|grant) begin
        last_src_reg <= grant_src;
      end
      if (sweep_reg) begin
        sweep_index_reg <= sweep_index_reg + 1'b1;
        if (sweep_index_reg == LAST_INDEX) begin
          sweep_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (|grant) begin
      op_src_reg     <= grant_src;
      op_code_reg    <= in_code;
      op_ring_reg    <= in_ring;
      op_offset_reg  <= in_offset;
      op_arg_reg     <= in_arg;
      op_resp_reg    <= in_resp;
      op_ring_ok_reg <= in_ring_ok;
      op_kind_reg    <= in_kind;
      op_out_reg     <= in_ring[2:0];
      op_index_reg   <= in_index;
    end
  end

  // table RAM, its depth rounded up to a power of two as the macros are
  assign ram_en    = sweep_reg | stage_reg[ST_READ] | (stage_reg[ST_WRITE] & write_back_reg);
  assign ram_we    = sweep_reg | stage_reg[ST_WRITE];
  assign ram_addr  = sweep_reg ? sweep_index_reg : op_index_reg;
  assign ram_wdata = sweep_reg ? {WORD_W{1'b0}} : new_word_reg;

  cpg_ram_sp #(
      .WIDTH (WORD_W),
      .DEPTH (TABLE_DEPTH),
      .ADDR_W(INDEX_W)
  ) u_table (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  always @(posedge clk) begin
    if (stage_reg[ST_DATA]) begin
      word_reg <= ram_rdata;
    end
  end

  // arithmetic stage
  reg [PTR_W-1:0] entry_index;
  reg [OFFSET_W-1:0] entry_offset;
  reg [BEATS_W-1:0] entry_beats;

  always @(*) begin
    entry_index = (op_code_reg == `CPG_TOP_RD_LOOKUP) ? word_head : word_tail;
    case (op_kind_reg)
      KIND_PRED:   entry_offset = {{(OFFSET_W - PTR_W - 1) {1'b0}}, entry_index, 1'b0};
      KIND_ASSIST: entry_offset = {{(OFFSET_W - PTR_W) {1'b0}}, entry_index};
      default: begin
        case (op_out_reg)
          OUT_MEAS: entry_offset = {{(OFFSET_W - PTR_W) {1'b0}}, entry_index} * MEAS_BEATS_O;
          OUT_RESULT, OUT_DISC: entry_offset = {{(OFFSET_W - PTR_W - 3) {1'b0}}, entry_index, 3'd0};
          default: entry_offset = {entry_index, 13'd0};
        endcase
      end
    endcase
    case (op_out_reg)
      OUT_MEAS: entry_beats = MEAS_BEATS_W;
      OUT_RESULT: entry_beats = RESULT_BEATS_W;
      OUT_DISC: entry_beats = DREC_BEATS_W;
      default: entry_beats = MAP_BEATS_W;
    endcase
  end

  always @(posedge clk) begin
    if (stage_reg[ST_ARITH]) begin
      diff_reg <= {1'b0, word_tail} - {1'b0, word_head};
      diff_wrap_reg <= word_tail + word_size - word_head;
      to_end_reg <= word_size - word_head;
      head_sum_reg <= word_head + {{(PTR_W - 5) {1'b0}}, op_arg_reg[4:0]};
      head_wrap_reg <= {1'b0, word_head} + {{(PTR_W - 4) {1'b0}}, op_arg_reg[4:0]} -
          {1'b0, word_size};
      tail_inc_reg <= word_tail + 1'b1;
      tail_last_reg <= (word_tail + 1'b1 == word_size);
      offset_reg <= entry_offset;
      want_reg <= (op_arg_reg[4:0] > 5'd16) ? 5'd16 : op_arg_reg[4:0];
      arg_below_size_reg <= (op_arg_reg < {16'd0, word_size});
      arg_size_ok_reg <= (op_arg_reg[31:16] == 16'd0) && (op_arg_reg[15:0] >= 16'd2);
      size_ok_reg <= (word_size >= 16'd2);
      beats_ok_reg <= (op_arg_reg[BEATS_W-1:0] != {BEATS_W{1'b0}}) &&
          (op_arg_reg[BEATS_W-1:0] <= entry_beats) &&
          (op_arg_reg[31:BEATS_W] == {(32 - BEATS_W) {1'b0}});
    end
  end

  // decision stage
  reg [PTR_W-1:0] avail;
  reg [4:0] take;
  reg [4:0] first;
  reg [4:0] second;
  reg [PTR_W-1:0] head_next;
  reg [PTR_W-1:0] tail_next;
  reg full;
  reg input_ring;
  reg output_ring;
  reg locked;
  reg [WORD_W-1:0] word_next;
  reg write_next;
  reg error_next;
  reg [`CPG_REG_DATA_W-1:0] rdata_next;
  reg [`CPG_TRES_W-1:0] status_next;
  reg stop_next;
  reg clear_next;

  always @(*) begin
    avail       = diff_reg[PTR_W] ? diff_wrap_reg : diff_reg[PTR_W-1:0];
    take        = ({11'd0, want_reg} <= avail) ? want_reg : avail[4:0];
    first       = ({11'd0, take} <= to_end_reg) ? take : to_end_reg[4:0];
    second      = take - first;
    head_next   = head_wrap_reg[PTR_W] ? head_sum_reg : head_wrap_reg[PTR_W-1:0];
    tail_next   = tail_last_reg ? {PTR_W{1'b0}} : tail_inc_reg;
    full        = (tail_next == word_head);
    input_ring  = op_ring_ok_reg & (op_kind_reg != KIND_OUT);
    output_ring = op_ring_ok_reg & (op_kind_reg == KIND_OUT);
    locked      = word_enable | word_busy;

    word_next   = word_reg;
    write_next  = 1'b0;
    error_next  = 1'b0;
    rdata_next  = {`CPG_REG_DATA_W{1'b0}};
    status_next = `CPG_TRES_REFUSED;
    stop_next   = 1'b0;
    clear_next  = 1'b0;

    case (op_code_reg)
      `CPG_TOP_REG_READ: begin
        error_next = ~op_ring_ok_reg;
        case (op_offset_reg)
          `CPG_RREG_BASE_LO: rdata_next = {word_base[27:0], 4'd0};
          `CPG_RREG_BASE_HI: rdata_next = {24'd0, word_base[35:28]};
          `CPG_RREG_SIZE: rdata_next = {16'd0, word_size};
          `CPG_RREG_HEAD: rdata_next = {16'd0, word_head};
          `CPG_RREG_TAIL: rdata_next = {16'd0, word_tail};
          `CPG_RREG_CTRL: rdata_next = {31'd0, word_enable};
          `CPG_RREG_STATUS: rdata_next = {28'd0, word_busy, word_resp, word_stopped};
          default: error_next = 1'b1;
        endcase
        if (error_next) begin
          rdata_next = {`CPG_REG_DATA_W{1'b0}};
        end
      end

      `CPG_TOP_REG_WRITE: begin
        error_next = 1'b1;
        if (op_ring_ok_reg) begin
          case (op_offset_reg)
            `CPG_RREG_BASE_LO: begin
              if (!locked) begin
                word_next[27:0] = op_arg_reg[31:4];
                error_next = 1'b0;
              end
            end
            `CPG_RREG_BASE_HI: begin
              if (!locked) begin
                word_next[35:28] = op_arg_reg[7:0];
                error_next = 1'b0;
              end
            end
            `CPG_RREG_SIZE: begin
              if (!locked && arg_size_ok_reg) begin
                word_next[`CPG_RWORD_SIZE] = op_arg_reg[PTR_W-1:0];
                word_next[`CPG_RWORD_HEAD] = {PTR_W{1'b0}};
                word_next[`CPG_RWORD_TAIL] = {PTR_W{1'b0}};
                error_next = 1'b0;
              end
            end
            `CPG_RREG_HEAD: begin
              if (arg_below_size_reg && (output_ring || !locked)) begin
                word_next[`CPG_RWORD_HEAD] = op_arg_reg[PTR_W-1:0];
                error_next = 1'b0;
              end
            end
            `CPG_RREG_TAIL: begin
              if (arg_below_size_reg && (input_ring || !locked)) begin
                word_next[`CPG_RWORD_TAIL] = op_arg_reg[PTR_W-1:0];
                error_next = 1'b0;
              end
            end
            `CPG_RREG_CTRL: begin
              if (!op_arg_reg[0]) begin
                word_next[`CPG_RWORD_ENABLE] = 1'b0;
                error_next = 1'b0;
              end else if (size_ok_reg) begin
                word_next[`CPG_RWORD_ENABLE] = 1'b1;
                word_next[`CPG_RWORD_STOPPED] = 1'b0;
                clear_next = word_stopped;
                error_next = 1'b0;
              end
            end
            default: error_next = 1'b1;
          endcase
        end
        write_next = ~error_next;
      end

      `CPG_TOP_RD_LOOKUP: begin
        if (!input_ring || word_stopped) begin
          error_next = 1'b1;
        end else if (word_enable && word_busy) begin
          status_next = `CPG_TRES_BUSY;
        end else if (word_enable && (take != 5'd0)) begin
          status_next = `CPG_TRES_TAKEN;
          word_next[`CPG_RWORD_BUSY] = 1'b1;
          word_next[`CPG_RWORD_MOVED] = 1'b0;
          write_next = 1'b1;
        end
      end

      `CPG_TOP_SKIP: begin
        if (input_ring) begin
          word_next[`CPG_RWORD_HEAD] = word_tail;
          word_next[`CPG_RWORD_MOVED] = word_busy;
          write_next = 1'b1;
        end
      end

      `CPG_TOP_WR_LOOKUP: begin
        if (!output_ring || word_stopped || !word_enable || !beats_ok_reg) begin
          status_next = `CPG_TRES_REFUSED;
        end else if (word_busy) begin
          status_next = `CPG_TRES_BUSY;
        end else if (!full) begin
          status_next = `CPG_TRES_TAKEN;
          word_next[`CPG_RWORD_BUSY] = 1'b1;
          write_next = 1'b1;
        end
      end

      default: begin
        // Commits from the reader and the writer. One that names an invalid
        // ring leaves the table alone, because its index can fall on the row
        // of another ring.
        word_next[`CPG_RWORD_BUSY] = 1'b0;
        word_next[`CPG_RWORD_MOVED] = 1'b0;
        write_next = 1'b1;
        if (!op_ring_ok_reg) begin
          write_next = 1'b0;
        end else if (op_resp_reg[1]) begin
          word_next[`CPG_RWORD_ENABLE] = 1'b0;
          word_next[`CPG_RWORD_STOPPED] = 1'b1;
          word_next[`CPG_RWORD_RESP] = op_resp_reg;
          stop_next = 1'b1;
        end else if (op_code_reg == `CPG_TOP_RD_COMMIT) begin
          if (!word_reg[`CPG_RWORD_MOVED]) begin
            word_next[`CPG_RWORD_HEAD] = head_next;
          end
        end else begin
          word_next[`CPG_RWORD_TAIL] = tail_next;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (stage_reg[ST_DECIDE]) begin
      new_word_reg <= word_next;
      write_back_reg <= write_next;
      res_error_reg <= error_next;
      res_rdata_reg <= rdata_next;
      res_status_reg <= status_next;
      res_count_reg <= (status_next == `CPG_TRES_TAKEN) ? take : 5'd0;
      res_addr_reg <= word_base + {{(ADDR_W - OFFSET_W) {1'b0}}, offset_reg};
      res_first_reg <= (op_kind_reg == KIND_PRED) ? {first, 1'b0} : {1'b0, first};
      res_second_reg <= (op_kind_reg == KIND_PRED) ? {second, 1'b0} : {1'b0, second};
      res_stop_reg <= stop_next;
      res_clear_reg <= clear_next;
      tail_write_reg <= (op_code_reg == `CPG_TOP_REG_WRITE) && (op_offset_reg == `CPG_RREG_TAIL) &&
          op_ring_ok_reg && (op_kind_reg == KIND_PRED);
    end
  end

  // results and events
  always @(posedge clk) begin
    if (!rst_n) begin
      reg_res_valid    <= 1'b0;
      rd_res_valid     <= 1'b0;
      wr_res_valid     <= 1'b0;
      commit_done      <= 1'b0;
      ring_stop_valid  <= 1'b0;
      ring_clear_valid <= 1'b0;
      tail_wake_valid  <= 1'b0;
    end else begin
      reg_res_valid <= stage_reg[ST_WRITE] & (op_src_reg == SRC_REG);
      rd_res_valid <= stage_reg[ST_WRITE] & (op_src_reg == SRC_RD);
      wr_res_valid <= stage_reg[ST_WRITE] & (op_src_reg == SRC_WR);
      commit_done      <= stage_reg[ST_WRITE] &
          ((op_code_reg == `CPG_TOP_RD_COMMIT) | (op_code_reg == `CPG_TOP_WR_COMMIT));
      ring_stop_valid <= stage_reg[ST_WRITE] & res_stop_reg;
      ring_clear_valid <= stage_reg[ST_WRITE] & res_clear_reg;
      tail_wake_valid <= stage_reg[ST_WRITE] & write_back_reg & tail_write_reg;
    end
  end

  always @(posedge clk) begin
    if (stage_reg[ST_WRITE]) begin
      ring_event_id       <= op_ring_reg;
      tail_wake_target    <= op_ring_reg[`CPG_TARGET_W-1:0];
      reg_res_error       <= res_error_reg;
      reg_res_rdata       <= res_rdata_reg;
      rd_res_status       <= res_status_reg;
      rd_res_error        <= res_error_reg;
      rd_res_count        <= res_count_reg;
      rd_res_addr         <= res_addr_reg;
      rd_res_base         <= word_base;
      rd_res_first_beats  <= res_first_reg;
      rd_res_second_beats <= res_second_reg;
      wr_res_status       <= res_status_reg;
      wr_res_addr         <= res_addr_reg;
    end
  end

endmodule
