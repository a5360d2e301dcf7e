// Formal harness of the command mailbox cpg_chan_mbox. A write takes the port
// ahead of every lookup, and every lookup is answered once, on its own lane,
// with the entry last written before it, or zero if none was written since
// reset or the last time break. One channel chosen at random is followed, and
// one byte of the entry stands for every bit.
`include "cpg_defs.vh"

module cpg_chan_mbox_fv #(
    parameter NUM_CH = 3
) (
    input                                clk,
    input                                rst_n,
    input                                time_break,
    input                                wr_valid,
    input [          $clog2(NUM_CH)-1:0] wr_index,
    input [              `CPG_CMD_W-1:0] wr_data,
    input [          `CPG_MAX_LANES-1:0] mbox_req_valid,
    input [`CPG_MAX_LANES*`CPG_CH_W-1:0] mbox_req_channel,
    input [               `CPG_CH_W-1:0] pick_channel
);

  localparam NL = `CPG_MAX_LANES;
  localparam CW = `CPG_CH_W;
  localparam DW = `CPG_CMD_W;

  wire [   NL-1:0] mbox_req_ready;
  wire [   NL-1:0] mbox_rsp_valid;
  wire [NL*DW-1:0] mbox_rsp_data;

  cpg_chan_mbox #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .time_break      (time_break),
      .wr_valid        (wr_valid),
      .wr_index        (wr_index),
      .wr_data         (wr_data),
      .mbox_req_valid  (mbox_req_valid),
      .mbox_req_ready  (mbox_req_ready),
      .mbox_req_channel(mbox_req_channel),
      .mbox_rsp_valid  (mbox_rsp_valid),
      .mbox_rsp_data   (mbox_rsp_data)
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
    // the command engine only writes channels that exist
    if (wr_valid) assume (wr_index < NUM_CH);
  end

  // the followed channel as the command engine left it
  reg       shadow_written_reg;
  reg [7:0] shadow_data_reg;

  always @(posedge clk) begin
    if (!rst_n || time_break) begin
      shadow_written_reg <= 1'b0;
    end else if (wr_valid && wr_index == channel_reg) begin
      shadow_written_reg <= 1'b1;
    end
    if (wr_valid && wr_index == channel_reg) shadow_data_reg <= wr_data[7:0];
  end

  // lookups answered in the next cycle
  reg     [NL-1:0] granted_reg;
  reg     [NL-1:0] followed_reg;
  reg     [   7:0] expected_reg;
  integer          lane;

  always @(posedge clk) begin
    if (!rst_n) begin
      granted_reg  <= {NL{1'b0}};
      followed_reg <= {NL{1'b0}};
    end else begin
      granted_reg <= mbox_req_ready;
      for (lane = 0; lane < NL; lane = lane + 1) begin
        followed_reg[lane] <= mbox_req_ready[lane] && mbox_req_channel[lane*CW+:CW] == channel_reg;
      end
      expected_reg <= (shadow_written_reg && !time_break) ? shadow_data_reg : 8'd0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // a write has the port, else one grant to a lane that asks
      if (wr_valid) assert (mbox_req_ready == 0);
      assert ($countones(mbox_req_ready) <= 1);
      assert ((mbox_req_ready & ~mbox_req_valid) == 0);
      if (!wr_valid && mbox_req_valid != 0) assert (mbox_req_ready != 0);

      // exactly one answer per grant, on the granted lane
      assert (mbox_rsp_valid == granted_reg);

      // the answer holds what was written before the lookup
      for (lane = 0; lane < NL; lane = lane + 1) begin
        if (mbox_rsp_valid[lane] && followed_reg[lane]) begin
          assert (mbox_rsp_data[lane*DW+:8] == expected_reg);
        end
      end
    end
  end

endmodule
