// Formal harness of the correction decision, write-back and bounded response in cpg_corr_prep
`include "cpg_defs.vh"
`include "cpg_corr_defs.vh"

module cpg_corr_apply_fv #(
    parameter NUM_CH   = 3,
    parameter CH_AW    = 2,
    parameter RESPONSE = 0
) (
    input clk,
    input rst_n,
    input halt,

    input                            begin_valid,
    input [`CPG_CORR_BLOCK_ID_W-1:0] begin_block,
    input                            plan_take,
    input                            ctxb_read_grant,

    // lookup handshakes
    input                   mbox_req_ready,
    input                   mbox_rsp_valid,
    input [ `CPG_CMD_W-1:0] mbox_rsp_data,
    input                   ctab_req_ready,
    input                   ctab_rsp_valid,
    input [`CPG_CORR_W-1:0] ctab_rsp_data,
    input                   seg_req_ready,
    input                   seg_rsp_valid,
    input                   seg_rsp_present,
    input [ `CPG_SEG_W-1:0] seg_rsp_data,
    input                   tcfg_req_ready,
    input                   tcfg_rsp_valid,
    input [`CPG_TCFG_W-1:0] tcfg_rsp_data,

    // the loop writing the followed channel's table entry
    input                   table_write,
    input [`CPG_CORR_W-1:0] table_data,

    // followed channel and table value
    input [                          CH_AW-1:0] pick_channel,
    input [`CPG_CORR_BLOCK_LSB+`CPG_BLOCK_W-1:0] pick_entry
);

  localparam BW = `CPG_BLOCK_W;

  // prep states, as the lane numbers them
  localparam [3:0] P_IDLE = 4'd0;
  localparam [3:0] P_DECIDE = 4'd2;
  localparam [3:0] P_LOOKUP = 4'd3;
  localparam [3:0] P_MAC = 4'd4;
  localparam [3:0] P_WRITE = 4'd5;
  localparam [3:0] P_STOP_READ = 4'd6;
  localparam [3:0] P_PLAN = 4'd7;
  localparam [3:0] P_DRAIN = 4'd8;
  // the part of an entry the lane decides on: seq, run and due block
  localparam ENTRY_W = `CPG_CORR_BLOCK_LSB + `CPG_BLOCK_W;
  localparam [CH_AW-1:0] LAST_CH = NUM_CH - 1;

  wire                            mbox_req_valid;
  wire [           `CPG_CH_W-1:0] mbox_req_channel;
  wire                            ctab_req_valid;
  wire [           `CPG_CH_W-1:0] ctab_req_channel;
  wire                            ctab_req_parity;
  wire                            seg_req_valid;
  wire                            tcfg_req_valid;
  wire                            plan_valid;
  wire [                     1:0] plan_kind;
  wire                            plan_start;
  wire [               CH_AW-1:0] plan_channel;
  wire [          `CPG_RUN_W-1:0] plan_run;
  wire [`CPG_CORR_BLOCK_ID_W-1:0] plan_block;
  wire                            plan_late_corr;

  cpg_corr_prep #(
      .L5_BAND(0),
      .NUM_CH (NUM_CH),
      .CH_BASE(0),
      .CH_AW  (CH_AW)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .halt                 (halt),
      .begin_valid          (begin_valid),
      .begin_block          (begin_block),
      .mbox_req_valid       (mbox_req_valid),
      .mbox_req_ready       (mbox_req_ready),
      .mbox_req_channel     (mbox_req_channel),
      .mbox_rsp_valid       (mbox_rsp_valid),
      .mbox_rsp_data        (mbox_rsp_data),
      .ctab_req_valid       (ctab_req_valid),
      .ctab_req_ready       (ctab_req_ready),
      .ctab_req_channel     (ctab_req_channel),
      .ctab_req_parity      (ctab_req_parity),
      .ctab_rsp_valid       (ctab_rsp_valid),
      .ctab_rsp_data        (ctab_rsp_data),
      .seg_req_valid        (seg_req_valid),
      .seg_req_ready        (seg_req_ready),
      .seg_req_target       (),
      .seg_rsp_valid        (seg_rsp_valid),
      .seg_rsp_present      (seg_rsp_present),
      .seg_rsp_data         (seg_rsp_data),
      .seg_pop_valid        (),
      .seg_pop_target       (),
      .tcfg_req_valid       (tcfg_req_valid),
      .tcfg_req_ready       (tcfg_req_ready),
      .tcfg_req_target      (),
      .tcfg_rsp_valid       (tcfg_rsp_valid),
      .tcfg_rsp_data        (tcfg_rsp_data),
      .ctxb_read_req        (),
      .ctxb_read_channel    (),
      .ctxb_read_grant      (ctxb_read_grant),
      .plan_valid           (plan_valid),
      .plan_take            (plan_take),
      .plan_kind            (plan_kind),
      .plan_start           (plan_start),
      .plan_last            (),
      .plan_channel         (plan_channel),
      .plan_global_channel  (),
      .plan_run             (plan_run),
      .plan_block           (plan_block),
      .plan_block_prev      (),
      .plan_block_next      (),
      .plan_freq            (),
      .plan_rate            (),
      .plan_code_rate       (),
      .plan_switch_mid      (),
      .plan_switch_offset   (),
      .plan_switch_freq     (),
      .plan_switch_rate     (),
      .plan_switch_code_rate(),
      .plan_late_corr       (plan_late_corr),
      .plan_seg_late        (),
      .plan_code_len        (),
      .plan_sec_len         (),
      .plan_boc             (),
      .plan_start_ctx       (),
      .running              (),
      .run                  (),
      .cmd_seq              (),
      .start_late           (),
      .late_corr_event      (),
      .seg_late_event       ()
  );

  // reset in the first cycle, the followed channel and table value chosen then
  reg               started_reg = 1'b0;
  reg [  CH_AW-1:0] channel_reg;
  reg [ENTRY_W-1:0] key_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (!started_reg) begin
      channel_reg <= pick_channel;
      key_reg     <= pick_entry;
    end
  end

  // parity of the block the lane prepares, and of the followed value
  wire parity = u_dut.block_reg[0];
  wire key_odd = key_reg[`CPG_CORR_BLOCK_LSB];
  wire key_parity = parity == key_odd;

  // lookups in flight, one of each kind at a time
  reg mbox_wait_reg;
  reg ctab_wait_reg;
  reg seg_wait_reg;
  reg tcfg_wait_reg;
  reg ctab_followed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mbox_wait_reg <= 1'b0;
      ctab_wait_reg <= 1'b0;
      seg_wait_reg  <= 1'b0;
      tcfg_wait_reg <= 1'b0;
    end else begin
      if (mbox_req_valid && mbox_req_ready) mbox_wait_reg <= 1'b1;
      else if (mbox_rsp_valid) mbox_wait_reg <= 1'b0;
      if (ctab_req_valid && ctab_req_ready) ctab_wait_reg <= 1'b1;
      else if (ctab_rsp_valid) ctab_wait_reg <= 1'b0;
      if (seg_req_valid && seg_req_ready) seg_wait_reg <= 1'b1;
      else if (seg_rsp_valid) seg_wait_reg <= 1'b0;
      if (tcfg_req_valid && tcfg_req_ready) tcfg_wait_reg <= 1'b1;
      else if (tcfg_rsp_valid) tcfg_wait_reg <= 1'b0;
    end
  end

  // the followed channel's two entries as the loop left them, the answer as it
  // was at the grant, and the entry of the followed parity
  reg [ENTRY_W-1:0] entries_reg[0:1];
  reg [ENTRY_W-1:0] answer_reg;
  reg answer_parity_reg;
  wire [ENTRY_W-1:0] entry_reg = entries_reg[key_odd];
  wire table_parity = table_data[`CPG_CORR_BLOCK_LSB];
  wire entry_holds = entry_reg == key_reg;
  wire hold_starts = table_write && table_data[ENTRY_W-1:0] == key_reg && !entry_holds;
  wire entry_write = table_write && table_parity == key_odd;

  always @(posedge clk) begin
    if (!rst_n) begin
      entries_reg[0] <= {ENTRY_W{1'b0}};
      entries_reg[1] <= {ENTRY_W{1'b0}};
    end else if (table_write) begin
      entries_reg[table_parity] <= table_data[ENTRY_W-1:0];
    end
    if (ctab_req_valid && ctab_req_ready) begin
      ctab_followed_reg <= ctab_req_channel == {{(`CPG_CH_W - CH_AW) {1'b0}}, channel_reg};
      answer_reg        <= entries_reg[ctab_req_parity];
      answer_parity_reg <= ctab_req_parity;
    end
  end
  wire answer_key = ctab_followed_reg && answer_parity_reg == key_odd;

  always @(*) begin
    assume (rst_n == started_reg);
    assume (channel_reg < NUM_CH);
    if (!rst_n || !mbox_wait_reg) assume (!mbox_rsp_valid);
    if (!rst_n || !ctab_wait_reg) assume (!ctab_rsp_valid);
    if (!rst_n || !seg_wait_reg) assume (!seg_rsp_valid);
    if (!rst_n || !tcfg_wait_reg) assume (!tcfg_rsp_valid);
    if (ctab_rsp_valid && ctab_followed_reg) begin
      assume (ctab_rsp_data[ENTRY_W-1:0] == answer_reg);
    end
  end

  // the decision as the lane makes it
  wire [`CPG_CORR_W-1:0] corr = u_dut.corr_reg;
  wire [ENTRY_W-1:0] corr_entry = corr[ENTRY_W-1:0];
  wire followed = u_dut.channel_reg == channel_reg;
  wire decide = u_dut.mac_go && followed;
  wire start_done = (u_dut.state_reg == P_DECIDE) && u_dut.do_start && !halt && followed;
  wire write_back = u_dut.ctxa_write && followed;
  wire applied = plan_valid && plan_take && !halt && followed && plan_kind == `CPG_PLAN_RUN &&
      u_dut.apply_corr_reg;

  // due rule: b - k zero or negative as a signed number
  wire [BW-1:0] corr_block = corr[`CPG_CORR_BLOCK];
  wire [BW-1:0] lead = corr_block - plan_block[BW-1:0];
  wire due = lead[BW-1] || lead == {BW{1'b0}};

  // the context word of the followed channel as the rules leave it, a SEEN, SEQ
  // and due block for each parity
  reg model_valid_reg;
  reg model_seen_reg[0:1];
  reg [`CPG_SEQ_W-1:0] model_seq_reg[0:1];
  reg [BW-1:0] model_block_reg[0:1];
  reg expect_reg;

  wire expect_apply = !plan_start && corr[`CPG_CORR_RUN] == plan_run && due &&
      (!model_seen_reg[parity] || corr[`CPG_CORR_SEQ] != model_seq_reg[parity] ||
       corr_block != model_block_reg[parity]);

  always @(posedge clk) begin
    if (!rst_n) begin
      model_valid_reg <= 1'b0;
    end else if (write_back) begin
      model_valid_reg         <= model_valid_reg || plan_start;
      model_seen_reg[parity]  <= !plan_start && (expect_reg || model_seen_reg[parity]);
      model_seen_reg[!parity] <= !plan_start && model_seen_reg[!parity];
      if (expect_reg) begin
        model_seq_reg[parity]   <= corr[`CPG_CORR_SEQ];
        model_block_reg[parity] <= corr_block;
      end
    end
    if (decide) expect_reg <= expect_apply;
  end
  wire key_seen = model_seen_reg[key_odd];
  wire [`CPG_SEQ_W-1:0] key_seq = model_seq_reg[key_odd];
  wire [BW-1:0] key_block = model_block_reg[key_odd];

  // the followed channel's turn once its table answer is in
  wire turn_looked_up = followed && !start_done && !u_dut.start_reg &&
      u_dut.kind_reg == `CPG_PLAN_RUN && !u_dut.ctab_req_reg && !u_dut.ctab_owed_reg &&
      (u_dut.state_reg == P_LOOKUP || u_dut.state_reg == P_MAC || u_dut.state_reg == P_WRITE);

  // the followed channel's turn after its context read, and after its decision
  wire own_turn = followed && !u_dut.start_reg && u_dut.kind_reg == `CPG_PLAN_RUN;
  wire turn_read = own_turn && !u_dut.ctxa_read_reg &&
      (u_dut.state_reg == P_LOOKUP || u_dut.state_reg == P_MAC || u_dut.state_reg == P_WRITE);
  wire turn_decided = followed && u_dut.kind_reg == `CPG_PLAN_RUN &&
      (u_dut.state_reg == P_MAC || u_dut.state_reg == P_WRITE || u_dut.state_reg == P_PLAN);
  wire [`CPG_CTXA_W-1:0] stored = u_dut.u_ctxa.g_flops.mem_reg[channel_reg];

  // what the lane decided for the followed channel, to compare at the take
  reg decided_reg;
  reg decided_key_reg;

  always @(posedge clk) begin
    if (decide) begin
      decided_reg     <= u_dut.corr_apply;
      decided_key_reg <= u_dut.corr_apply && corr_entry == key_reg && key_parity;
    end
  end

  // applications of the followed value in this run while the table holds it
  reg [1:0] count_reg;

  wire refused = key_seen && key_seq == key_reg[`CPG_CORR_SEQ] &&
      key_block == key_reg[`CPG_CORR_BLOCK];
  wire stored_seen[0:1];
  wire [`CPG_SEQ_W-1:0] stored_seq[0:1];
  wire [BW-1:0] stored_block[0:1];
  assign stored_seen[0]  = stored[`CPG_CTXA_CORR_SEEN0];
  assign stored_seen[1]  = stored[`CPG_CTXA_CORR_SEEN1];
  assign stored_seq[0]   = stored[`CPG_CTXA_CORR_SEQ0];
  assign stored_seq[1]   = stored[`CPG_CTXA_CORR_SEQ1];
  assign stored_block[0] = stored[`CPG_CTXA_CORR_BLOCK0];
  assign stored_block[1] = stored[`CPG_CTXA_CORR_BLOCK1];

  // the word the lane writes back, by parity
  wire written_seen[0:1];
  wire [`CPG_SEQ_W-1:0] written_seq[0:1];
  wire [BW-1:0] written_block[0:1];
  assign written_seen[0]  = u_dut.seen_even_end;
  assign written_seen[1]  = u_dut.seen_odd_end;
  assign written_seq[0]   = u_dut.seq_even_end;
  assign written_seq[1]   = u_dut.seq_odd_end;
  assign written_block[0] = u_dut.corr_block_even_end;
  assign written_block[1] = u_dut.corr_block_odd_end;

  always @(posedge clk) begin
    if (!rst_n || start_done || hold_starts) begin
      count_reg <= 2'd0;
    end else if (applied && decided_key_reg && count_reg != 2'd3) begin
      count_reg <= count_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (decide && !plan_start && model_valid_reg) begin
        assert (u_dut.corr_apply == expect_apply);
      end
      if (decide && u_dut.corr_apply) begin
        assert (!plan_start);
        assert (corr[`CPG_CORR_RUN] == plan_run);
        assert (due);
        assert (u_dut.corr_late == (lead != {BW{1'b0}}));
      end
      if (applied) begin
        assert (u_dut.apply_corr_reg == decided_reg);
      end
      if (applied && decided_key_reg) begin
        assert (count_reg == 2'd0);
      end

      // once applied and still in the table, the stored state refuses it
      assert (count_reg <= 2'd1);
      if (count_reg != 2'd0) assert (model_valid_reg);
      if (count_reg != 2'd0 && refused && turn_decided) assert (!decided_key_reg);
      if (count_reg != 2'd0 && !refused) begin
        if (ctab_wait_reg && answer_key) assert (answer_reg != key_reg);
        if (turn_looked_up && key_parity) assert (corr_entry != key_reg);
        if (turn_decided) assert (!decided_key_reg);
      end
      if (count_reg != 2'd0 && entry_holds) begin
        assert (model_valid_reg && refused);
        assert (u_dut.run_reg[channel_reg] == key_reg[`CPG_CORR_RUN]);
        if (ctab_wait_reg && answer_key) assert (answer_reg == key_reg);
        if (turn_looked_up && key_parity) assert (corr_entry == key_reg);
      end
      // the turn in flight and the stored word, as the induction needs them
      if (u_dut.running_reg[channel_reg] && !(followed && u_dut.start_reg &&
          (u_dut.state_reg == P_LOOKUP || u_dut.state_reg == P_MAC || u_dut.state_reg == P_WRITE))) begin
        assert (model_valid_reg);
      end
      assert (ctab_wait_reg == u_dut.ctab_owed_reg);
      assert (!(u_dut.ctab_req_reg && u_dut.ctab_owed_reg));
      assert (u_dut.state_reg <= P_DRAIN);
      if (u_dut.state_reg == P_LOOKUP || u_dut.state_reg == P_MAC || u_dut.state_reg == P_WRITE) begin
        assert (u_dut.kind_reg == `CPG_PLAN_RUN);
      end
      if (u_dut.state_reg == P_STOP_READ) assert (u_dut.kind_reg == `CPG_PLAN_STOP);
      if (u_dut.ctab_req_reg || u_dut.ctab_owed_reg) begin
        assert (u_dut.state_reg == P_LOOKUP || u_dut.state_reg == P_DRAIN);
      end
      if (ctab_wait_reg) assert (ctab_followed_reg == followed);
      if (ctab_req_valid) assert (ctab_req_parity == parity);
      if (ctab_wait_reg) assert (answer_parity_reg == parity);
      for (int p = 0; p < 2; p++) begin
        if (entries_reg[p] != {ENTRY_W{1'b0}}) begin
          assert (entries_reg[p][`CPG_CORR_BLOCK_LSB] == p[0]);
        end
      end
      if (model_valid_reg) begin
        for (int p = 0; p < 2; p++) begin
          assert (stored_seen[p] == model_seen_reg[p]);
          if (model_seen_reg[p]) begin
            assert (stored_seq[p] == model_seq_reg[p]);
            assert (stored_block[p] == model_block_reg[p]);
          end
        end
      end
      if (turn_read && model_valid_reg) begin
        assert (u_dut.corr_seen == model_seen_reg[parity]);
        if (model_seen_reg[parity]) begin
          assert (u_dut.corr_last_seq == model_seq_reg[parity]);
          assert (u_dut.corr_last_block == model_block_reg[parity]);
        end
        assert (u_dut.seen_even == model_seen_reg[0]);
        assert (u_dut.seen_odd == model_seen_reg[1]);
        if (model_seen_reg[0]) begin
          assert (u_dut.last_seq_even == model_seq_reg[0]);
          assert (u_dut.last_block_even == model_block_reg[0]);
        end
        if (model_seen_reg[1]) begin
          assert (u_dut.last_seq_odd == model_seq_reg[1]);
          assert (u_dut.last_block_odd == model_block_reg[1]);
        end
      end
      if (turn_decided || (followed && u_dut.state_reg == P_LOOKUP)) begin
        assert (u_dut.running_reg[channel_reg]);
        if (u_dut.start_reg) assert (count_reg == 2'd0);
      end
      if (turn_decided) begin
        if (u_dut.start_reg) assert (count_reg == 2'd0);
        assert (u_dut.apply_corr_reg == decided_reg);
        if (u_dut.start_reg) assert (!decided_reg);
        if (decided_key_reg) assert (decided_reg && corr_entry == key_reg && key_parity);
        if (decided_reg) assert (corr[`CPG_CORR_RUN] == plan_run);
        if (u_dut.state_reg != P_PLAN && model_valid_reg) assert (expect_reg == decided_reg);
        if (u_dut.state_reg == P_PLAN && decided_key_reg && model_valid_reg) assert (refused);
      end

      // write-back: the block's parity by the rules, the other one kept
      if (write_back && model_valid_reg && !plan_start) begin
        for (int p = 0; p < 2; p++) begin
          if (p[0] == parity) begin
            assert (written_seen[p] == (expect_reg || model_seen_reg[p]));
            if (written_seen[p]) begin
              assert (written_seq[p] == (expect_reg ? corr[`CPG_CORR_SEQ] : model_seq_reg[p]));
              assert (written_block[p] == (expect_reg ? corr_block : model_block_reg[p]));
            end
          end else begin
            assert (written_seen[p] == model_seen_reg[p]);
            if (written_seen[p]) begin
              assert (written_seq[p] == model_seq_reg[p]);
              assert (written_block[p] == model_block_reg[p]);
            end
          end
        end
      end
      if (write_back && plan_start) begin
        assert (!written_seen[0] && !written_seen[1]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bounded response
  // ---------------------------------------------------------------------------
  // Here "applied" is the harness's own record of the lane's decisions, never the
  // lane's stored SEQ and block. A decision to apply is carried by the plan to the
  // block's first sample, or dropped by a halt, which stops every channel.
  wire decide_apply = decide && u_dut.corr_apply;
  wire [`CPG_RUN_W-1:0] lane_run = u_dut.run_reg[channel_reg];
  wire lane_running = u_dut.running_reg[channel_reg];

  // last value applied from each parity in the channel's run
  reg applied_valid_reg[0:1];
  reg [ENTRY_W-1:0] applied_reg[0:1];

  always @(posedge clk) begin
    if (!rst_n || start_done) begin
      applied_valid_reg[0] <= 1'b0;
      applied_valid_reg[1] <= 1'b0;
    end else if (decide_apply) begin
      applied_valid_reg[parity] <= 1'b1;
      applied_reg[parity]       <= corr_entry;
    end
  end

  // the same for the parity a write goes to, with a decision of this cycle
  wire last_now = decide_apply && parity == table_parity;
  wire last_valid = last_now || applied_valid_reg[table_parity];
  wire [ENTRY_W-1:0] last_entry = last_now ? corr_entry : applied_reg[table_parity];
  wire write_repeats = table_write && last_valid &&
      table_data[`CPG_CORR_RUN] == last_entry[`CPG_CORR_RUN] &&
      table_data[`CPG_CORR_BLOCK] == last_entry[`CPG_CORR_BLOCK];

  // We count the blocks of the followed parity that end while the table holds the
  // followed value, due, of the channel's run and not applied since it was written,
  // from its last write or the channel's START. One such block may end, when the
  // value was written after the channel's lookup.
  wire block_end = plan_valid && plan_take && !halt && plan_channel == LAST_CH && key_parity;
  wire [BW-1:0] entry_lead = entry_reg[`CPG_CORR_BLOCK] - u_dut.block_reg[BW-1:0];
  wire entry_due = entry_lead[BW-1] || entry_lead == {BW{1'b0}};
  reg key_done_reg;
  wire entry_waiting = entry_holds && lane_running && lane_run == key_reg[`CPG_CORR_RUN] &&
      !key_done_reg && entry_due;
  reg [1:0] late_reg;

  always @(posedge clk) begin
    if (!rst_n || entry_write || start_done) begin
      key_done_reg <= 1'b0;
    end else if (decide_apply && key_parity && corr_entry == key_reg) begin
      key_done_reg <= 1'b1;
    end
    if (!rst_n || entry_write || start_done) begin
      late_reg <= 2'd0;
    end else if (block_end) begin
      late_reg <= !entry_waiting ? 2'd0 : (late_reg == 2'd3) ? 2'd3 : late_reg + 1'b1;
    end
  end

  // The same count with the value the channel's lookup last answered instead of the
  // table, as the unit checker keeps it. It restarts at a START and at a new answer.
  reg [ENTRY_W-1:0] seen_reg;
  reg seen_valid_reg;
  reg seen_done_reg;
  reg [1:0] late_seen_reg;
  wire [BW-1:0] seen_lead = seen_reg[`CPG_CORR_BLOCK] - u_dut.block_reg[BW-1:0];
  wire seen_due = seen_lead[BW-1] || seen_lead == {BW{1'b0}};
  wire seen_waiting = seen_valid_reg && lane_running && lane_run == seen_reg[`CPG_CORR_RUN] &&
      !seen_done_reg && seen_due;
  wire key_answer = decide && !u_dut.start_reg && key_parity;
  wire answer_new = key_answer && (!seen_valid_reg || corr_entry != seen_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_valid_reg <= 1'b0;
      seen_done_reg  <= 1'b0;
      late_seen_reg  <= 2'd0;
    end else if (start_done) begin
      seen_done_reg <= 1'b0;
      late_seen_reg <= 2'd0;
    end else if (answer_new) begin
      seen_reg       <= corr_entry;
      seen_valid_reg <= 1'b1;
      seen_done_reg  <= u_dut.corr_apply;
      late_seen_reg  <= 2'd0;
    end else if (key_answer) begin
      if (u_dut.corr_apply) seen_done_reg <= 1'b1;
    end else if (block_end) begin
      late_seen_reg <= !seen_waiting ? 2'd0 : (late_seen_reg == 2'd3) ? 2'd3 : late_seen_reg + 1'b1;
    end
  end

  // the followed channel's turn of the block being prepared is over
  wire prep_active = u_dut.state_reg != P_IDLE && u_dut.state_reg != P_DRAIN;
  wire turn_over = prep_active &&
      (u_dut.channel_reg > channel_reg || (followed && u_dut.state_reg == P_PLAN));
  wire turn_open = followed && u_dut.kind_reg == `CPG_PLAN_RUN &&
      (u_dut.state_reg == P_LOOKUP || u_dut.state_reg == P_MAC || u_dut.state_reg == P_WRITE ||
       u_dut.state_reg == P_PLAN);
  wire start_turn = followed && u_dut.start_reg &&
      (u_dut.state_reg == P_LOOKUP || u_dut.state_reg == P_MAC || u_dut.state_reg == P_WRITE);
  wire apply_open = followed && u_dut.kind_reg == `CPG_PLAN_RUN && decided_reg &&
      (u_dut.state_reg == P_MAC || u_dut.state_reg == P_WRITE);

  generate
    if (RESPONSE) begin : g_response
      // The loop writes a channel's due blocks once per run (up to the 2^32-block
      // limit of the correlator specification), so no write repeats the run and due
      // block of an entry the lane applied in the run. The lane compares the last one
      // of each parity, so we assume it for that one.
      always @(*) begin
        assume (!write_repeats);
      end

      due_applied_after_write :
      assert property (@(posedge clk) !rst_n || late_reg <= 2'd1);

      due_applied_after_answer :
      assert property (@(posedge clk) !rst_n || late_seen_reg <= 2'd1);

      // what the induction needs about the lane between two block ends
      always @(posedge clk) begin
        if (rst_n) begin
          if (!prep_active) assert (u_dut.running_reg == {NUM_CH{1'b0}});
          if (turn_open && model_valid_reg &&
              (u_dut.state_reg == P_MAC || u_dut.state_reg == P_WRITE)) begin
            assert (expect_reg == expect_apply);
          end
          if (prep_active) assert (u_dut.channel_reg < NUM_CH);
          if (followed && u_dut.kind_reg != `CPG_PLAN_RUN &&
              (u_dut.state_reg == P_STOP_READ || u_dut.state_reg == P_PLAN)) begin
            assert (!lane_running);
          end

          // the record against the stored word, apart from a decision not yet written
          if (turn_open && u_dut.start_reg) begin
            assert (!applied_valid_reg[0] && !applied_valid_reg[1]);
          end
          for (int p = 0; p < 2; p++) begin
            if (applied_valid_reg[p]) assert (applied_reg[p][`CPG_CORR_RUN] == lane_run);
            if (lane_running && !start_turn) begin
              if (apply_open && p[0] == parity) begin
                assert (applied_valid_reg[p] && applied_reg[p] == corr_entry);
              end else begin
                assert (applied_valid_reg[p] == model_seen_reg[p]);
                if (applied_valid_reg[p]) begin
                  assert (model_seq_reg[p] == applied_reg[p][`CPG_CORR_SEQ]);
                  assert (model_block_reg[p] == applied_reg[p][`CPG_CORR_BLOCK]);
                end
              end
            end
          end

          // a value applied is only held again with its record
          if (entry_holds && applied_valid_reg[key_odd] && applied_reg[key_odd] == key_reg) begin
            assert (key_done_reg);
          end
          if (applied_valid_reg[key_odd]) assert (seen_valid_reg);
          if (seen_valid_reg && applied_valid_reg[key_odd] &&
              applied_reg[key_odd] == seen_reg) begin
            assert (seen_done_reg);
          end
          if (applied_valid_reg[key_odd]) begin
            if (ctab_wait_reg && answer_key && answer_reg != applied_reg[key_odd]) begin
              assert (entry_reg != applied_reg[key_odd]);
            end
            if (turn_looked_up && key_parity && corr_entry != applied_reg[key_odd]) begin
              assert (entry_reg != applied_reg[key_odd]);
            end
            if (seen_valid_reg && seen_reg != applied_reg[key_odd]) begin
              assert (entry_reg != applied_reg[key_odd]);
              if (ctab_wait_reg && answer_key) assert (answer_reg != applied_reg[key_odd]);
              if (turn_looked_up && key_parity) assert (corr_entry != applied_reg[key_odd]);
            end
          end

          if (late_reg != 2'd0) begin
            assert (entry_holds);
            if (ctab_wait_reg && answer_key) assert (answer_reg == entry_reg);
            if (turn_looked_up && key_parity) assert (corr_entry == entry_reg);
            if (turn_open) assert (!u_dut.start_reg);
            if (turn_over && key_parity && lane_running &&
                lane_run == key_reg[`CPG_CORR_RUN] && !key_done_reg) begin
              assert (!entry_due);
            end
          end
          if (late_seen_reg != 2'd0) begin
            assert (seen_valid_reg);
            if (turn_open) assert (!u_dut.start_reg);
            if (turn_open && u_dut.state_reg != P_LOOKUP && key_parity) begin
              assert (corr_entry == seen_reg);
            end
            if (turn_over && key_parity && lane_running && lane_run == seen_reg[`CPG_CORR_RUN] &&
                !seen_done_reg) begin
              assert (!seen_due);
            end
          end
        end
      end
    end
  endgenerate

endmodule
