// Assertions for cpg_loop_aiding
`include "cpg_defs.vh"
module cpg_loop_aiding_chk #(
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
    input [  `CPG_AID_W-1:0] use_word,
    input [   `CPG_CH_W-1:0] status_channel,
    input [             8:0] status_data
);

  localparam AW = `CPG_AID_W;
  localparam BW = `CPG_BLOCK_W;

  // A reset of one cycle is over before the assertions look at it, so they
  // stay off for three cycles after every reset edge.
  logic [2:0] reset_history;

  always @(posedge clk) reset_history <= {reset_history[1:0], !rst_n};

  wire quiet = !rst_n || (reset_history != 3'b000);

  // Shadow of every channel, built from the ports alone: the word in force,
  // and the aid not yet applied with its word and block
  localparam SLOTS = 1 << `CPG_CH_W;

  logic [AW-1:0] force_word[SLOTS];
  logic [SLOTS-1:0] armed;
  logic [AW-1:0] armed_word[SLOTS];
  logic [BW-1:0] armed_block[SLOTS];

  wire use_ok = use_valid && (int'(use_channel) < NUM_CH);
  wire use_armed = use_ok && armed[use_channel];
  wire [BW-1:0] use_distance = use_block - armed_block[use_channel];
  wire use_due = use_armed && !use_distance[BW-1];
  wire [AW-1:0] use_pending = use_armed ? armed_word[use_channel] : '0;
  wire [AW-1:0] use_force = use_ok ? force_word[use_channel] : '0;
  wire command_hit = cmd_valid && (int'(cmd_channel) < NUM_CH) &&
      (cmd_kind == `CPG_CMD_START || cmd_kind == `CPG_CMD_STOP);

  always @(posedge clk) begin
    if (!rst_n) begin
      armed <= '0;
      for (int c = 0; c < SLOTS; c++) force_word[c] <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (time_break) begin
          force_word[c] <= '0;
          armed[c] <= 1'b0;
        end else if (command_hit && int'(cmd_channel) == c) begin
          force_word[c] <= (cmd_kind == `CPG_CMD_START) ? cmd_aiding : '0;
          armed[c] <= 1'b0;
        end else begin
          if (use_due && int'(use_channel) == c) begin
            force_word[c] <= armed_word[c];
            armed[c] <= 1'b0;
          end
          if (aid_valid && int'(aid_channel) == c) begin
            armed[c] <= 1'b1;
            armed_word[c] <= aid_word;
            armed_block[c] <= aid_block;
          end
        end
      end
    end
  end

  // The first use at or after the block gets the pending word
  pending_applied_at_block :
  assert property (@(posedge clk) disable iff (quiet) use_due |=> use_word == $past(use_pending))
  else $error("use at or after the pending block did not get the pending word");

  // A use before the block gets the word in force, never the pending word
  pending_not_before_block :
  assert property (@(posedge clk) disable iff (quiet) use_armed && !use_due |=> use_word == $past(
      use_force
  ))
  else $error("use before the pending block did not get the word in force");

  // Once applied, or with nothing pending, a use gets the word in force
  word_in_force :
  assert property (@(posedge clk) disable iff (quiet) use_valid && !use_armed |=> use_word == $past(
      use_force
  ))
  else $error("use did not get the word in force");

  status_matches :
  assert property (@(posedge clk) disable iff (quiet)
      status_data == ((int'(status_channel) < NUM_CH) ? {armed[status_channel],
      armed[status_channel] ? armed_word[status_channel] : 4'd0, force_word[status_channel]} :
      9'd0))
  else $error("AIDING status of channel %0d disagrees with the shadow", status_channel);

  cover_applied :
  cover property (@(posedge clk) disable iff (quiet) use_due);

  cover_applied_at_edge :
  cover property (@(posedge clk) disable iff (quiet) use_due && use_distance == 32'h7FFF_FFFF);

  cover_replaced :
  cover property (@(posedge clk) disable iff (quiet)
      aid_valid && int'(aid_channel) < NUM_CH && armed[aid_channel]);

  cover_use_meets_aid :
  cover property (@(posedge clk) disable iff (quiet)
      use_due && aid_valid && aid_channel == use_channel);

endmodule

bind cpg_loop_aiding cpg_loop_aiding_chk #(
    .NUM_CH(NUM_CH)
) u_cpg_loop_aiding_chk (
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
