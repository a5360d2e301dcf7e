// Formal harness of the sequence and run numbers of cpg_chan_state. Every
// mailbox entry gets a SEQ other than the one the channel's lane last acted on,
// and every START entry and loop START a run other than 0 and the lane's run,
// as the lane reports them in that cycle. One channel chosen at random is
// followed, and the lane's numbers for it come from a model of the lane below.
// Commits, status words, time breaks and the other channels' lane numbers are
// free.
`include "cpg_defs.vh"
`include "cpg_chan_defs.vh"

module cpg_chan_seq_fv #(
    parameter NUM_CH = 3
) (
    input                          clk,
    input                          rst_n,
    input                          time_break,
    input [                   7:0] fll_count,
    input [                   7:0] pll_count,
    input [                   7:0] unlock_count,
    input                          lstat_valid,
    input [         `CPG_CH_W-1:0] lstat_channel,
    input [      `CPG_LSTAT_W-1:0] lstat_data,
    input                          commit_valid,
    input [         `CPG_CH_W-1:0] commit_channel,
    input [`CPG_CHAN_COMMIT_W-1:0] commit_kind,
    input [       `CPG_MODE_W-1:0] commit_mode,
    input [        `CPG_AID_W-1:0] commit_aiding,
    input [ NUM_CH*`CPG_RUN_W-1:0] other_run,
    input [ NUM_CH*`CPG_SEQ_W-1:0] other_seq,
    input                          lookup,
    input                          act_seq,
    input                          act_run,
    input [         `CPG_CH_W-1:0] pick_channel
);

  localparam CW = `CPG_CH_W;
  localparam RW = `CPG_RUN_W;
  localparam SW = `CPG_SEQ_W;

  // The most entries written for the channel between a lane's lookup and its
  // action on the answer. The lane acts two cycles after its grant, so 2 would
  // do. We allow 83, the most for which runs that move by three per START
  // cannot come round to the lane's.
  localparam LAG_ENTRIES = 83;
  localparam LAG_W = 7;

  wire                 commit_ready;
  wire [       RW-1:0] commit_run_next;
  wire [       SW-1:0] commit_seq_next;
  wire [NUM_CH*RW-1:0] run;
  wire [NUM_CH*SW-1:0] seq;
  wire [NUM_CH*RW-1:0] lane_run;
  wire [NUM_CH*SW-1:0] lane_seq;
  wire                 loop_cmd_valid;
  wire [       CW-1:0] loop_cmd_channel;
  wire [       RW-1:0] loop_cmd_run;
  wire [          1:0] loop_cmd_kind;

  cpg_chan_state #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .time_break      (time_break),
      .fll_count       (fll_count),
      .pll_count       (pll_count),
      .unlock_count    (unlock_count),
      .lstat_valid     (lstat_valid),
      .lstat_channel   (lstat_channel),
      .lstat_data      (lstat_data),
      .commit_ready    (commit_ready),
      .commit_valid    (commit_valid),
      .commit_channel  (commit_channel),
      .commit_kind     (commit_kind),
      .commit_mode     (commit_mode),
      .commit_aiding   (commit_aiding),
      .commit_run_next (commit_run_next),
      .commit_seq_next (commit_seq_next),
      .lane_run        (lane_run),
      .lane_seq        (lane_seq),
      .state           (),
      .reason          (),
      .run             (run),
      .seq             (seq),
      .enable          (),
      .loss_pending    (),
      .loop_cmd_valid  (loop_cmd_valid),
      .loop_cmd_channel(loop_cmd_channel),
      .loop_cmd_run    (loop_cmd_run),
      .loop_cmd_kind   (loop_cmd_kind),
      .loop_cmd_mode   (),
      .loop_cmd_aiding (),
      .state_event     (),
      .losses          (),
      .breaks          ()
  );

  // reset in the first cycle only, the followed channel chosen then
  reg          started_reg = 1'b0;
  reg [CW-1:0] channel_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (!started_reg) channel_reg <= pick_channel;
  end

  // The command engine commits only when the state machines are free and no
  // time break is pending, for a channel that exists, with a kind it knows.
  always @(*) begin
    assume (rst_n == started_reg);
    assume (channel_reg < NUM_CH);
    if (commit_valid) begin
      assume (commit_ready && !time_break);
      assume (commit_channel < NUM_CH);
      assume (commit_kind >= `CPG_CHAN_COMMIT_START && commit_kind <= `CPG_CHAN_COMMIT_DROP);
    end
  end

  // Entries written, as in cpg_chan: a HANDOVER or DROP commit writes none
  wire entry_write = commit_valid && commit_kind != `CPG_CHAN_COMMIT_HANDOVER &&
      commit_kind != `CPG_CHAN_COMMIT_DROP;
  wire entry_start = commit_valid && commit_kind == `CPG_CHAN_COMMIT_START;
  wire followed_write = entry_write && commit_channel == channel_reg;

  wire [RW-1:0] channel_run = run[channel_reg*RW+:RW];
  wire [SW-1:0] channel_seq = seq[channel_reg*SW+:SW];

  // Lane model of the followed channel. A lookup takes the channel's latest
  // entry, and the lane may later set its SEQ, its run or both from it, but
  // only while at most LAG_ENTRIES entries have been written since. Taking the
  // run from a STOP entry and acting on an all-zero entry are allowed too,
  // which only adds behaviour.
  reg pending_reg;
  reg [SW-1:0] sampled_seq_reg;
  reg [RW-1:0] sampled_run_reg;
  reg [LAG_W-1:0] lag_reg;
  reg [SW-1:0] model_seq_reg;
  reg [RW-1:0] model_run_reg;

  wire act = (act_seq || act_run) && pending_reg;

  always @(*) begin
    if (act_seq || act_run) assume (pending_reg && lag_reg <= LAG_ENTRIES);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg   <= 1'b0;
      lag_reg       <= {LAG_W{1'b0}};
      model_seq_reg <= {SW{1'b0}};
      model_run_reg <= {RW{1'b0}};
    end else begin
      if (act_seq && pending_reg) model_seq_reg <= sampled_seq_reg;
      if (act_run && pending_reg) model_run_reg <= sampled_run_reg;

      if (lookup) begin
        pending_reg     <= 1'b1;
        sampled_seq_reg <= channel_seq;
        sampled_run_reg <= channel_run;
        lag_reg         <= {{(LAG_W - 1) {1'b0}}, followed_write};
      end else if (act) begin
        pending_reg <= 1'b0;
      end else if (followed_write && lag_reg <= LAG_ENTRIES) begin
        lag_reg <= lag_reg + 1'b1;
      end
    end
  end

  // lane numbers into the unit
  genvar g;
  generate
    for (g = 0; g < NUM_CH; g = g + 1) begin : g_lane
      assign lane_seq[g*SW+:SW] = (g == channel_reg) ? model_seq_reg : other_seq[g*SW+:SW];
      assign lane_run[g*RW+:RW] = (g == channel_reg) ? model_run_reg : other_run[g*RW+:RW];
    end
  endgenerate

  // the unit's copy of the lane numbers, a cycle old
  reg [SW-1:0] copy_seq_reg;
  reg [RW-1:0] copy_run_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_seq_reg <= {SW{1'b0}};
      copy_run_reg <= {RW{1'b0}};
    end else begin
      copy_seq_reg <= model_seq_reg;
      copy_run_reg <= model_run_reg;
    end
  end

  // distances behind the channel's numbers, modulo 256
  wire [SW-1:0] sampled_seq_behind = channel_seq - sampled_seq_reg;
  wire [RW-1:0] sampled_run_behind = channel_run - sampled_run_reg;
  wire [SW-1:0] model_seq_behind = channel_seq - model_seq_reg;
  wire [RW-1:0] model_run_behind = channel_run - model_run_reg;

  always @(posedge clk) begin
    if (rst_n) begin
      // the rule
      if (followed_write) assert (commit_seq_next != model_seq_reg);
      if (entry_start && commit_channel == channel_reg) begin
        assert (commit_run_next != 0);
        assert (commit_run_next != model_run_reg);
      end
      if (loop_cmd_valid && loop_cmd_kind == `CPG_CMD_START && loop_cmd_channel == channel_reg) begin
        assert (loop_cmd_run != 0);
        assert (loop_cmd_run != model_run_reg);
      end

      // Invariants for the induction. An entry moves SEQ by at most two and a
      // START moves the run by at most three.
      if (pending_reg && lag_reg <= LAG_ENTRIES) begin
        assert ({2'b00, sampled_seq_behind} <= 2 * lag_reg);
        assert ({2'b00, sampled_run_behind} <= 3 * lag_reg);
      end
      if (copy_seq_reg != model_seq_reg) assert (model_seq_behind <= 2 * LAG_ENTRIES + 2);
      if (copy_run_reg != model_run_reg) assert (model_run_behind <= 3 * LAG_ENTRIES + 3);
    end
  end

endmodule
