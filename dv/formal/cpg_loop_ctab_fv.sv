// Formal harness of the correction table cpg_loop_ctab. Every lane lookup is
// answered once, on its own lane, with the last value written to the channel and
// parity before the lookup was granted, or zero if none was since reset or the
// channel's last START. One channel and parity chosen at random are followed, and
// one byte of the entry stands for every bit.
`include "cpg_defs.vh"

module cpg_loop_ctab_fv #(
    parameter NUM_CH = 3
) (
    input                                clk,
    input                                rst_n,
    input                                write_valid,
    input [               `CPG_CH_W-1:0] write_channel,
    input [             `CPG_CORR_W-1:0] write_data,
    input [          `CPG_MAX_LANES-1:0] ctab_req_valid,
    input [`CPG_MAX_LANES*`CPG_CH_W-1:0] ctab_req_channel,
    input [          `CPG_MAX_LANES-1:0] ctab_req_parity,
    input                                clear_valid,
    input [               `CPG_CH_W-1:0] clear_channel,
    input [               `CPG_CH_W-1:0] pick_channel,
    input                                pick_parity
);

  localparam NL = `CPG_MAX_LANES;
  localparam CW = `CPG_CH_W;
  localparam DW = `CPG_CORR_W;

  wire [   NL-1:0] ctab_req_ready;
  wire [   NL-1:0] ctab_rsp_valid;
  wire [NL*DW-1:0] ctab_rsp_data;

  cpg_loop_ctab #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .write_valid     (write_valid),
      .write_channel   (write_channel),
      .write_data      (write_data),
      .clear_valid     (clear_valid),
      .clear_channel   (clear_channel),
      .ctab_req_valid  (ctab_req_valid),
      .ctab_req_ready  (ctab_req_ready),
      .ctab_req_channel(ctab_req_channel),
      .ctab_req_parity (ctab_req_parity),
      .ctab_rsp_valid  (ctab_rsp_valid),
      .ctab_rsp_data   (ctab_rsp_data)
  );

  // reset in the first cycle only, the followed channel and parity chosen then
  reg          started_reg = 1'b0;
  reg [CW-1:0] channel_reg;
  reg          parity_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (!started_reg) begin
      channel_reg <= pick_channel;
      parity_reg  <= pick_parity;
    end
  end

  always @(*) begin
    assume (rst_n == started_reg);
    // the integration stage only writes channels that exist
    if (write_valid) assume (write_channel < NUM_CH);
  end

  // the followed entry as the writer and the STARTs left it, a START winning
  // over a write in its cycle
  reg       shadow_written_reg;
  reg [7:0] shadow_data_reg;
  wire      follow_write = write_valid && write_channel == channel_reg &&
      write_data[`CPG_CORR_BLOCK_LSB] == parity_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_written_reg <= 1'b0;
    end else if (clear_valid && clear_channel == channel_reg) begin
      shadow_written_reg <= 1'b0;
    end else if (follow_write) begin
      shadow_written_reg <= 1'b1;
    end
    if (follow_write) shadow_data_reg <= write_data[7:0];
  end

  // lookups in flight: granted one cycle, answered two cycles later
  reg     [NL-1:0] granted_reg;
  reg     [NL-1:0] reading_reg;
  reg     [NL-1:0] followed_reg[0:1];
  reg     [   7:0] expected_reg[0:1];
  integer          lane;

  always @(posedge clk) begin
    if (!rst_n) begin
      granted_reg     <= {NL{1'b0}};
      reading_reg     <= {NL{1'b0}};
      followed_reg[0] <= {NL{1'b0}};
      followed_reg[1] <= {NL{1'b0}};
    end else begin
      granted_reg <= ctab_req_ready;
      reading_reg <= granted_reg;
      for (lane = 0; lane < NL; lane = lane + 1) begin
        followed_reg[0][lane] <= ctab_req_ready[lane] &&
            ctab_req_channel[lane*CW+:CW] == channel_reg && ctab_req_parity[lane] == parity_reg;
      end
      expected_reg[0] <= shadow_written_reg ? shadow_data_reg : 8'd0;
      followed_reg[1] <= followed_reg[0];
      expected_reg[1] <= expected_reg[0];
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // one grant at a time, only to a lane that asks
      assert ($countones(ctab_req_ready) <= 1);
      assert ((ctab_req_ready & ~ctab_req_valid) == 0);

      // exactly one answer per grant, on the granted lane
      assert (ctab_rsp_valid == reading_reg);

      // the answer holds what was written before the grant
      for (lane = 0; lane < NL; lane = lane + 1) begin
        if (ctab_rsp_valid[lane] && followed_reg[1][lane]) begin
          assert (ctab_rsp_data[lane*DW+:8] == expected_reg[1]);
        end
      end
    end
  end

endmodule
