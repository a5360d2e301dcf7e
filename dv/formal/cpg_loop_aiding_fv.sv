// Formal harness of the aiding words cpg_loop_aiding. One channel chosen at
// random is followed from the ports. After an aid for block b, the first use
// of the channel at or after b gets the aid's word, every later use gets it
// as the word in force, and no use before b gets anything but the word in
// force, until the next command, aid or time break of the channel. Requests
// of the other channels are free and must leave the followed one alone.
`include "cpg_defs.vh"

module cpg_loop_aiding_fv #(
    parameter NUM_CH = 24
) (
    input                    clk,
    input                    rst_n,
    input                    cmd_valid,
    input [   `CPG_CH_W-1:0] cmd_channel,
    input [             1:0] cmd_kind,
    input [  `CPG_AID_W-1:0] cmd_aiding,
    input                    aid_valid,
    input [   `CPG_CH_W-1:0] aid_channel,
    input [  `CPG_AID_W-1:0] aid_word,
    input [`CPG_BLOCK_W-1:0] aid_block,
    input                    time_break,
    input                    use_valid,
    input [   `CPG_CH_W-1:0] use_channel,
    input [`CPG_BLOCK_W-1:0] use_block,
    input [   `CPG_CH_W-1:0] status_channel,
    input [   `CPG_CH_W-1:0] pick_channel
);

  localparam AW = `CPG_AID_W;
  localparam BW = `CPG_BLOCK_W;
  localparam CW = `CPG_CH_W;

  wire [AW-1:0] use_word;
  wire [   8:0] status_data;

  cpg_loop_aiding #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_valid     (cmd_valid),
      .cmd_channel   (cmd_channel),
      .cmd_kind      (cmd_kind),
      .cmd_aiding    (cmd_aiding),
      .aid_valid     (aid_valid),
      .aid_channel   (aid_channel),
      .aid_word      (aid_word),
      .aid_block     (aid_block),
      .time_break    (time_break),
      .use_valid     (use_valid),
      .use_channel   (use_channel),
      .use_block     (use_block),
      .use_word      (use_word),
      .status_channel(status_channel),
      .status_data   (status_data)
  );

  // reset in the first cycle only, the followed channel chosen then
  reg          started_reg = 1'b0;
  reg [CW-1:0] channel_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (!started_reg) channel_reg <= pick_channel;
  end

  always @(*) begin
    assume (rst_n == started_reg);
    assume (channel_reg < NUM_CH);
  end

  // Followed channel: the word in force and the aid not yet applied
  reg [AW-1:0] force_reg;
  reg armed_reg;
  reg [AW-1:0] armed_word_reg;
  reg [BW-1:0] armed_block_reg;
  reg expect_valid_reg;
  reg expect_armed_reg;
  reg expect_due_reg;
  reg [AW-1:0] expect_pending_reg;
  reg [AW-1:0] expect_force_reg;

  wire command_hit = cmd_valid && cmd_channel == channel_reg &&
      (cmd_kind == `CPG_CMD_START || cmd_kind == `CPG_CMD_STOP);
  wire aid_hit = aid_valid && aid_channel == channel_reg;
  wire use_hit = use_valid && use_channel == channel_reg;
  wire [BW-1:0] distance = use_block - armed_block_reg;
  wire due = armed_reg && !distance[BW-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      force_reg        <= {AW{1'b0}};
      armed_reg        <= 1'b0;
      expect_valid_reg <= 1'b0;
    end else begin
      expect_valid_reg <= use_hit;
      expect_armed_reg <= armed_reg;
      expect_due_reg <= due;
      expect_pending_reg <= armed_word_reg;
      expect_force_reg <= force_reg;
      if (time_break) begin
        force_reg <= {AW{1'b0}};
        armed_reg <= 1'b0;
      end else if (command_hit) begin
        force_reg <= (cmd_kind == `CPG_CMD_START) ? cmd_aiding : {AW{1'b0}};
        armed_reg <= 1'b0;
      end else begin
        if (use_hit && due) begin
          force_reg <= armed_word_reg;
          armed_reg <= 1'b0;
        end
        if (aid_hit) begin
          armed_reg       <= 1'b1;
          armed_word_reg  <= aid_word;
          armed_block_reg <= aid_block;
        end
      end
    end
  end

  wire [AW-1:0] dut_force = u_dut.force_reg[channel_reg];
  wire dut_pend = u_dut.pend_valid_reg[channel_reg];
  wire [AW-1:0] dut_pend_word = u_dut.pend_word_reg[channel_reg];
  wire [BW-1:0] dut_pend_block = u_dut.pend_block_reg[channel_reg];

  always @(posedge clk) begin
    if (rst_n) begin
      // the first use at or after the block gets the pending word
      if (expect_valid_reg && expect_due_reg) assert (use_word == expect_pending_reg);

      // a use before the block gets the word in force
      if (expect_valid_reg && expect_armed_reg && !expect_due_reg) begin
        assert (use_word == expect_force_reg);
      end

      // with nothing pending, which includes every use after the one that
      // applied the word, a use gets the word in force
      if (expect_valid_reg && !expect_armed_reg) assert (use_word == expect_force_reg);

      // status register of the followed channel
      if (status_channel == channel_reg) begin
        assert (status_data == {armed_reg, armed_reg ? armed_word_reg : {AW{1'b0}}, force_reg});
      end

      // the unit's state of the channel is the harness's, which lets the
      // proof close by induction
      assert (dut_force == force_reg);
      assert (dut_pend == armed_reg);
      if (armed_reg) assert (dut_pend_word == armed_word_reg && dut_pend_block == armed_block_reg);
    end
  end

endmodule
