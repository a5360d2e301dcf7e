// Formal harness of the ring table cpg_bus_ring. The table RAM is replaced by
// a model that keeps one entry, and every write to that entry is checked
// against the operation that made it. The reader and the writer commit only
// a ring they hold a taken transfer of, as their own proofs show. The ring
// move may name any id at any time.
`include "cpg_defs.vh"
`include "cpg_bus_defs.vh"

module cpg_bus_ring_fv (
    input                       clk,
    input                       rst_n,
    input [    `CPG_RING_W-1:0] watch_in,
    input                       reg_op_valid,
    input                       reg_op_write,
    input [    `CPG_RING_W-1:0] reg_op_ring,
    input [    `CPG_RREG_W-1:0] reg_op_offset,
    input [`CPG_REG_DATA_W-1:0] reg_op_wdata,
    input                       rd_op_valid,
    input                       rd_op_commit,
    input [    `CPG_RING_W-1:0] rd_op_ring,
    input [`CPG_RD_COUNT_W-1:0] rd_op_count,
    input [                1:0] rd_op_resp,
    input                       wr_op_valid,
    input                       wr_op_commit,
    input [    `CPG_RING_W-1:0] wr_op_ring,
    input [`CPG_WR_BEATS_W-1:0] wr_op_beats,
    input [                1:0] wr_op_resp,
    input                       skip_op_valid,
    input [    `CPG_RING_W-1:0] skip_op_ring
);

  localparam RW = `CPG_RING_W;
  localparam PW = `CPG_RING_PTR_W;
  localparam WW = `CPG_RWORD_W;
  localparam NT = 26;

  wire                        reg_op_ready;
  wire                        reg_res_valid;
  wire                        reg_res_error;
  wire [ `CPG_REG_DATA_W-1:0] reg_res_rdata;
  wire                        rd_op_ready;
  wire                        rd_res_valid;
  wire [     `CPG_TRES_W-1:0] rd_res_status;
  wire                        rd_res_error;
  wire [ `CPG_RD_COUNT_W-1:0] rd_res_count;
  wire [`CPG_BEAT_ADDR_W-1:0] rd_res_addr;
  wire [`CPG_BEAT_ADDR_W-1:0] rd_res_base;
  wire [                 5:0] rd_res_first_beats;
  wire [                 5:0] rd_res_second_beats;
  wire                        wr_op_ready;
  wire                        wr_res_valid;
  wire [     `CPG_TRES_W-1:0] wr_res_status;
  wire [`CPG_BEAT_ADDR_W-1:0] wr_res_addr;
  wire                        commit_done;
  wire                        ring_stop_valid;
  wire                        ring_clear_valid;
  wire [              RW-1:0] ring_event_id;
  wire                        skip_op_ready;
  wire                        tail_wake_valid;
  wire [                 5:0] tail_wake_target;

  cpg_bus_ring #(
      .L5_EN(0)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .reg_op_valid       (reg_op_valid),
      .reg_op_ready       (reg_op_ready),
      .reg_op_write       (reg_op_write),
      .reg_op_ring        (reg_op_ring),
      .reg_op_offset      (reg_op_offset),
      .reg_op_wdata       (reg_op_wdata),
      .reg_res_valid      (reg_res_valid),
      .reg_res_error      (reg_res_error),
      .reg_res_rdata      (reg_res_rdata),
      .rd_op_valid        (rd_op_valid),
      .rd_op_ready        (rd_op_ready),
      .rd_op_commit       (rd_op_commit),
      .rd_op_ring         (rd_op_ring),
      .rd_op_count        (rd_op_count),
      .rd_op_resp         (rd_op_resp),
      .rd_res_valid       (rd_res_valid),
      .rd_res_status      (rd_res_status),
      .rd_res_error       (rd_res_error),
      .rd_res_count       (rd_res_count),
      .rd_res_addr        (rd_res_addr),
      .rd_res_base        (rd_res_base),
      .rd_res_first_beats (rd_res_first_beats),
      .rd_res_second_beats(rd_res_second_beats),
      .wr_op_valid        (wr_op_valid),
      .wr_op_ready        (wr_op_ready),
      .wr_op_commit       (wr_op_commit),
      .wr_op_ring         (wr_op_ring),
      .wr_op_beats        (wr_op_beats),
      .wr_op_resp         (wr_op_resp),
      .wr_res_valid       (wr_res_valid),
      .wr_res_status      (wr_res_status),
      .wr_res_addr        (wr_res_addr),
      .skip_op_valid      (skip_op_valid),
      .skip_op_ready      (skip_op_ready),
      .skip_op_ring       (skip_op_ring),
      .tail_wake_valid    (tail_wake_valid),
      .tail_wake_target   (tail_wake_target),
      .commit_done        (commit_done),
      .ring_stop_valid    (ring_stop_valid),
      .ring_clear_valid   (ring_clear_valid),
      .ring_event_id      (ring_event_id)
  );

  // reset in the first cycle only
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @(*) assume (rst_n == started_reg);

  // ring ids of the L1 build and their table rows
  function automatic input_id(input [RW-1:0] id);
    input_id = id[7] == 1'b0 && id[5:0] < NT;
  endfunction

  function automatic output_id(input [RW-1:0] id);
    output_id = id >= 8'd128 && id < 8'd128 + `CPG_NUM_OUT_RINGS;
  endfunction

  function automatic [5:0] row(input [RW-1:0] id);
    row = id[7] ? 6'd52 + {3'd0, id[2:0]} : (id[6] ? 6'd26 + id[5:0] : id[5:0]);
  endfunction

  // the followed ring, fixed from the start, and its row in the RAM model
  reg [RW-1:0] watch_reg;

  always @(posedge clk) watch_reg <= watch_in;

  always @(*) begin
    if (rst_n) assume (watch_in == watch_reg);
    assume (input_id(watch_in) || output_id(watch_in));
    assume (u_dut.u_table.watch_reg == row(watch_in));
  end

  // The reader commits an input ring and the writer an output ring, and the
  // followed ring only while they hold a taken transfer of it, with the
  // count they were given.
  reg                       rd_held_reg;
  reg                       wr_held_reg;
  reg [`CPG_RD_COUNT_W-1:0] rd_held_count_reg;

  always @(*) begin
    if (rd_op_valid && rd_op_commit) begin
      assume (input_id(rd_op_ring));
      if (rd_op_ring == watch_reg) assume (rd_held_reg && rd_op_count == rd_held_count_reg);
    end
    if (wr_op_valid && wr_op_commit) begin
      assume (output_id(wr_op_ring));
      if (wr_op_ring == watch_reg) assume (wr_held_reg);
    end
  end

  // the granted operation, kept until its result
  wire reg_take = reg_op_valid && reg_op_ready;
  wire rd_take = rd_op_valid && rd_op_ready;
  wire wr_take = wr_op_valid && wr_op_ready;
  wire skip_take = skip_op_valid && skip_op_ready;
  wire any_take = reg_take || rd_take || wr_take || skip_take;

  reg [5:0] stage_reg;
  reg [1:0] op_src_reg;
  reg [2:0] op_code_reg;
  reg op_watch_reg;
  reg [2:0] op_offset_reg;
  reg [31:0] op_arg_reg;
  reg [1:0] op_resp_reg;
  reg [2:0] res_code_reg;
  reg [2:0] res_offset_reg;
  reg res_watch_reg;
  reg res_wrote_reg;
  reg res_stop_reg;
  reg [1:0] res_src_reg;

  // the followed entry before and after a write
  wire sweep = u_dut.sweep_reg;
  wire          write = u_dut.u_table.en && u_dut.u_table.we && !sweep &&
      u_dut.u_table.addr == u_dut.u_table.watch_reg;
  wire [WW-1:0] old_word = u_dut.u_table.word_reg;
  wire [WW-1:0] new_word = u_dut.u_table.wdata;

  wire [PW-1:0] old_size = old_word[`CPG_RWORD_SIZE];
  wire [PW-1:0] old_head = old_word[`CPG_RWORD_HEAD];
  wire [PW-1:0] old_tail = old_word[`CPG_RWORD_TAIL];
  wire old_enable = old_word[`CPG_RWORD_ENABLE];
  wire old_stopped = old_word[`CPG_RWORD_STOPPED];
  wire old_busy = old_word[`CPG_RWORD_BUSY];
  wire old_moved = old_word[`CPG_RWORD_MOVED];
  wire [PW-1:0] new_head = new_word[`CPG_RWORD_HEAD];
  wire [PW-1:0] new_tail = new_word[`CPG_RWORD_TAIL];

  // pointers moved by a commit, wrapping at the size
  wire [PW:0] tail_sum = {1'b0, old_tail} + 1'b1;
  wire [PW:0] head_sum = {1'b0, old_head} + {12'd0, op_arg_reg[4:0]};
  wire [PW-1:0] tail_step = (tail_sum == {1'b0, old_size}) ? {PW{1'b0}} : tail_sum[PW-1:0];
  wire [PW-1:0] head_step = (head_sum >= {1'b0, old_size}) ? head_sum[PW-1:0] - old_size :
      head_sum[PW-1:0];

  // expected words: a stop, a commit, a reservation
  reg [WW-1:0] stop_word;
  reg [WW-1:0] tail_word;
  reg [WW-1:0] head_word;
  reg [WW-1:0] busy_word;
  reg [WW-1:0] skip_word;

  // A read commit after a ring move leaves HEAD where the move put it.
  always @(*) begin
    stop_word = old_word;
    stop_word[`CPG_RWORD_ENABLE] = 1'b0;
    stop_word[`CPG_RWORD_STOPPED] = 1'b1;
    stop_word[`CPG_RWORD_RESP] = op_resp_reg;
    stop_word[`CPG_RWORD_BUSY] = 1'b0;
    stop_word[`CPG_RWORD_MOVED] = 1'b0;
    tail_word = old_word;
    tail_word[`CPG_RWORD_TAIL] = tail_step;
    tail_word[`CPG_RWORD_BUSY] = 1'b0;
    head_word = old_word;
    head_word[`CPG_RWORD_HEAD] = old_moved ? old_head : head_step;
    head_word[`CPG_RWORD_BUSY] = 1'b0;
    head_word[`CPG_RWORD_MOVED] = 1'b0;
    busy_word = old_word;
    busy_word[`CPG_RWORD_BUSY] = 1'b1;
    skip_word = old_word;
    skip_word[`CPG_RWORD_HEAD] = old_tail;
    skip_word[`CPG_RWORD_MOVED] = old_busy;
  end

  wire commit = op_code_reg == `CPG_TOP_RD_COMMIT || op_code_reg == `CPG_TOP_WR_COMMIT;
  wire lookup = op_code_reg == `CPG_TOP_RD_LOOKUP || op_code_reg == `CPG_TOP_WR_LOOKUP;
  wire input_ring = input_id(watch_reg);

  always @(posedge clk) begin
    if (!rst_n) stage_reg <= 6'd0;
    else stage_reg <= {stage_reg[4:0], any_take};
    if (reg_take) op_src_reg <= 2'd0;
    if (rd_take) op_src_reg <= 2'd1;
    if (wr_take) op_src_reg <= 2'd2;
    if (skip_take) op_src_reg <= 2'd3;
    if (reg_take) begin
      op_code_reg   <= reg_op_write ? `CPG_TOP_REG_WRITE : `CPG_TOP_REG_READ;
      op_watch_reg  <= reg_op_ring == watch_reg;
      op_offset_reg <= reg_op_offset;
      op_arg_reg    <= reg_op_wdata;
    end
    if (rd_take) begin
      op_code_reg  <= rd_op_commit ? `CPG_TOP_RD_COMMIT : `CPG_TOP_RD_LOOKUP;
      op_watch_reg <= rd_op_ring == watch_reg;
      op_arg_reg   <= {27'd0, rd_op_count};
      op_resp_reg  <= rd_op_resp;
    end
    if (wr_take) begin
      op_code_reg  <= wr_op_commit ? `CPG_TOP_WR_COMMIT : `CPG_TOP_WR_LOOKUP;
      op_watch_reg <= wr_op_ring == watch_reg;
      op_arg_reg   <= {18'd0, wr_op_beats};
      op_resp_reg  <= wr_op_resp;
    end
    if (skip_take) begin
      op_code_reg  <= `CPG_TOP_SKIP;
      op_watch_reg <= skip_op_ring == watch_reg;
      op_arg_reg   <= 32'd0;
      op_resp_reg  <= `CPG_AXI_RESP_OKAY;
    end
    if (stage_reg[4]) begin
      res_code_reg <= op_code_reg;
      res_offset_reg <= op_offset_reg;
      res_watch_reg <= op_watch_reg;
      res_wrote_reg <= write;
      res_stop_reg <= op_watch_reg && commit && op_resp_reg[1];
      res_src_reg <= op_src_reg;
    end
  end

  // transfers of the followed ring held by the reader and the writer
  wire res_taken_rd = rd_res_valid && res_watch_reg && res_code_reg == `CPG_TOP_RD_LOOKUP &&
      rd_res_status == `CPG_TRES_TAKEN;
  wire res_taken_wr = wr_res_valid && res_watch_reg && res_code_reg == `CPG_TOP_WR_LOOKUP &&
      wr_res_status == `CPG_TRES_TAKEN;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_held_reg <= 1'b0;
      wr_held_reg <= 1'b0;
    end else begin
      if (res_taken_rd) begin
        rd_held_reg       <= 1'b1;
        rd_held_count_reg <= rd_res_count;
      end
      if (res_taken_wr) wr_held_reg <= 1'b1;
      if (rd_take && rd_op_commit && rd_op_ring == watch_reg) rd_held_reg <= 1'b0;
      if (wr_take && wr_op_commit && wr_op_ring == watch_reg) wr_held_reg <= 1'b0;
    end
  end

  // a commit of the followed ring between its grant and its write, and a
  // taken lookup between its write and its result
  wire commit_flight = (|stage_reg[4:0]) && op_watch_reg && commit;
  wire taken_flight = stage_reg[5] && res_watch_reg && res_wrote_reg &&
      (res_code_reg == `CPG_TOP_RD_LOOKUP || res_code_reg == `CPG_TOP_WR_LOOKUP);

  // The harness copy of the operation is the table's own, the entry read is
  // the model's word, and the arithmetic stage holds its functions of both.
  // These invariants make the proof close by induction.
  wire [WW-1:0] dut_word = u_dut.word_reg;
  wire [PW-1:0] dut_size = dut_word[`CPG_RWORD_SIZE];
  wire [PW-1:0] dut_head = dut_word[`CPG_RWORD_HEAD];
  wire [PW-1:0] dut_tail = dut_word[`CPG_RWORD_TAIL];
  wire [31:0] dut_arg = u_dut.op_arg_reg;
  wire [5:0] watch_row = u_dut.u_table.watch_reg;

  always @(posedge clk) begin
    if (rst_n) begin
      assert (stage_reg[4:0] == u_dut.stage_reg);
      assert ((stage_reg[4:0] & (stage_reg[4:0] - 5'd1)) == 0);
      if (sweep) begin
        assert (stage_reg == 0 && !rd_held_reg && !wr_held_reg);
        if (u_dut.sweep_index_reg > watch_row) assert (old_word == 0);
      end else begin
        assert (u_dut.sweep_index_reg == 6'd57);
      end
      assert (watch_row == row(watch_reg));
      if (stage_reg[5]) begin
        assert (reg_res_valid == (res_src_reg == 2'd0));
        assert (rd_res_valid == (res_src_reg == 2'd1));
        assert (wr_res_valid == (res_src_reg == 2'd2));
      end else begin
        assert (!reg_res_valid && !rd_res_valid && !wr_res_valid && !ring_stop_valid);
      end
      if (|stage_reg[4:0]) begin
        assert (u_dut.op_src_reg == op_src_reg);
        assert (u_dut.op_code_reg == op_code_reg);
        assert ((u_dut.op_ring_reg == watch_reg) == op_watch_reg);
        assert (u_dut.op_ring_ok_reg == (input_id(
            u_dut.op_ring_reg
        ) || output_id(
            u_dut.op_ring_reg
        )));
        if (u_dut.op_ring_ok_reg) begin
          assert (u_dut.op_index_reg == row(u_dut.op_ring_reg));
          assert (u_dut.op_kind_reg == (u_dut.op_ring_reg[7] ? 2'd2 : {1'b0, u_dut.op_ring_reg[6]}));
        end
        assert (dut_arg == op_arg_reg);
        if (op_src_reg == 2'd0)
          assert (u_dut.op_offset_reg == op_offset_reg);
          else assert (u_dut.op_resp_reg == op_resp_reg);
        if (op_src_reg == 2'd0) assert (op_code_reg[2:1] == 2'b00);
        if (op_src_reg == 2'd1) assert (op_code_reg[2:1] == 2'b01);
        if (op_src_reg == 2'd2) assert (op_code_reg[2:1] == 2'b10);
        if (op_src_reg == 2'd3) assert (op_code_reg == `CPG_TOP_SKIP);
        if (commit) assert (u_dut.op_ring_ok_reg);
        if (op_src_reg == 2'd1) assert (op_arg_reg[31:5] == 0);
        if (op_src_reg == 2'd2) assert (op_arg_reg[31:14] == 0);
        if (op_watch_reg && op_code_reg == `CPG_TOP_RD_COMMIT) begin
          assert (op_arg_reg[4:0] == rd_held_count_reg && rd_held_count_reg < old_size);
        end
        if (op_code_reg == `CPG_TOP_RD_COMMIT) assert (input_id(u_dut.op_ring_reg));
        if (op_code_reg == `CPG_TOP_WR_COMMIT) assert (output_id(u_dut.op_ring_reg));
      end
      if (op_watch_reg && stage_reg[1]) assert (u_dut.u_table.rdata_reg == old_word);
      if (op_watch_reg && (stage_reg[2] || stage_reg[3] || stage_reg[4]))
        assert (dut_word == old_word);
      if (op_watch_reg && (stage_reg[3] || stage_reg[4])) begin
        assert (u_dut.diff_reg == {1'b0, dut_tail} - {1'b0, dut_head});
        assert (u_dut.diff_wrap_reg == dut_tail + dut_size - dut_head);
        assert (u_dut.to_end_reg == dut_size - dut_head);
        assert (u_dut.head_sum_reg == dut_head + {11'd0, dut_arg[4:0]});
        assert (u_dut.head_wrap_reg == {1'b0, dut_head} + {12'd0, dut_arg[4:0]} - {1'b0, dut_size});
        assert (u_dut.tail_inc_reg == dut_tail + 1'b1);
        assert (u_dut.tail_last_reg == (dut_tail + 1'b1 == dut_size));
        assert (u_dut.want_reg == ((dut_arg[4:0] > 5'd16) ? 5'd16 : dut_arg[4:0]));
        assert (u_dut.arg_below_size_reg == (dut_arg < {16'd0, dut_size}));
        assert (u_dut.arg_size_ok_reg == ((dut_arg[31:16] == 16'd0) && (dut_arg[15:0] >= 16'd2)));
        assert (u_dut.size_ok_reg == (dut_size >= 16'd2));
      end
      if (op_watch_reg && stage_reg[4] && lookup) begin
        assert ((u_dut.res_status_reg == `CPG_TRES_TAKEN) == u_dut.write_back_reg);
        if (op_code_reg == `CPG_TOP_RD_LOOKUP && u_dut.write_back_reg) begin
          assert ({11'd0, u_dut.res_count_reg} < dut_size);
        end
      end
      if ((old_busy || old_enable) && !sweep) assert (old_size >= 16'd2);
      if (old_moved && !sweep) assert (input_ring && old_busy);
      if (rd_held_reg) assert ({11'd0, rd_held_count_reg} < old_size);
      if (taken_flight && res_code_reg == `CPG_TOP_RD_LOOKUP)
        assert ({11'd0, rd_res_count} < old_size);
      if (stage_reg[4]) assert (u_dut.res_stop_reg == (commit && op_resp_reg[1]));
    end
  end

  always @(posedge clk) begin
    if (rst_n && !sweep) begin
      // the entry stays consistent, and it is busy exactly while a transfer
      // of the ring is held
      if (old_size == 0)
        assert (old_head == 0 && old_tail == 0);
        else assert (old_head < old_size && old_tail < old_size);
      assert (old_busy == (rd_held_reg || wr_held_reg || commit_flight || taken_flight));
      assert ({2'd0, rd_held_reg} + {2'd0, wr_held_reg} + {2'd0, commit_flight} +
          {2'd0, taken_flight} <= 3'd1);
    end

    if (rst_n && write) begin
      // only an operation on the followed ring writes its entry
      assert (op_watch_reg && stage_reg[4]);

      // A commit moves the hardware pointer by its count, wrapping at the
      // size, or on an error stops the ring and leaves both pointers.
      if (commit && op_resp_reg[1]) assert (new_word == stop_word);
      if (op_code_reg == `CPG_TOP_WR_COMMIT && !op_resp_reg[1]) assert (new_word == tail_word);
      if (op_code_reg == `CPG_TOP_RD_COMMIT && !op_resp_reg[1]) assert (new_word == head_word);

      // a lookup reserves an enabled ring that is neither busy nor stopped
      if (lookup) begin
        assert (old_enable && !old_stopped && !old_busy);
        assert (new_word == busy_word);
      end

      // a ring move sets HEAD to TAIL of an input ring, whatever its state
      if (op_code_reg == `CPG_TOP_SKIP) begin
        assert (input_ring);
        assert (new_word == skip_word);
      end

      // register writes keep BUSY, and move the hardware pointer only while
      // the ring is disabled and idle
      if (op_code_reg == `CPG_TOP_REG_WRITE) begin
        assert (new_word[`CPG_RWORD_BUSY] == old_busy);
        assert (new_word[`CPG_RWORD_MOVED] == old_moved);
        if (input_ring && new_head != old_head) begin
          assert (!old_enable && !old_busy);
        end
        if (!input_ring && new_tail != old_tail) begin
          assert (!old_enable && !old_busy);
        end
      end
      assert (op_code_reg != `CPG_TOP_REG_READ);
    end

    // a lookup of the followed ring is taken exactly when it reserved the
    // entry, so a stopped or disabled ring takes nothing more
    if (rst_n && (res_taken_rd || res_taken_wr)) assert (res_wrote_reg);
    if (rst_n && taken_flight) assert (res_taken_rd || res_taken_wr);

    // a ring move of an input ring always writes it
    if (rst_n && stage_reg[5] && res_watch_reg && res_code_reg == `CPG_TOP_SKIP) begin
      assert (res_wrote_reg == input_ring);
    end

    // the TAIL wake follows exactly an applied TAIL write of a prediction ring
    if (rst_n && stage_reg[5] && res_watch_reg) begin
      assert (tail_wake_valid == (res_code_reg == `CPG_TOP_REG_WRITE &&
          res_offset_reg == `CPG_RREG_TAIL && res_wrote_reg && watch_reg[7:6] == 2'd0));
      if (tail_wake_valid) assert (tail_wake_target == watch_reg[5:0]);
    end
    if (rst_n && !stage_reg[5]) assert (!tail_wake_valid);

    // a stop of the followed ring is reported after its error commit
    if (rst_n) begin
      assert ((ring_stop_valid && ring_event_id == watch_reg) == (stage_reg[5] && res_stop_reg));
    end
  end

  // a commit in the table never names an invalid ring
  wire table_commit = (|u_dut.stage_reg) &&
      (u_dut.op_code_reg == `CPG_TOP_RD_COMMIT || u_dut.op_code_reg == `CPG_TOP_WR_COMMIT);

  commit_ring_valid :
  assert property (@(posedge clk) !rst_n || !table_commit || u_dut.op_ring_ok_reg);

endmodule
