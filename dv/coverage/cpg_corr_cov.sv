// Cover points of a correlator lane's datapath
`include "cpg_defs.vh"

module cpg_corr_cov #(
    parameter TW = 11,
    parameter OW = 10,
    parameter FW = 64
) (
    input clk,
    input rst_n,
    input load,
    input switch_mid,
    input [OW-1:0] switch_offset,
    input code_epoch,
    input [TW-1:0] epoch_count,
    input snap_capture,
    input [FW-1:0] freq
);

  // The code epoch comes with the count of the sample before it, and a switch
  // with its own offset. Both are kept for the turn and compared at the
  // measurement epoch, which is the last of the three in the pipeline.
  reg epoch_seen_reg;
  reg [OW-1:0] epoch_sample_reg;

  always @(posedge clk) begin
    if (!rst_n || load) begin
      epoch_seen_reg <= 1'b0;
    end else if (code_epoch) begin
      epoch_seen_reg   <= 1'b1;
      epoch_sample_reg <= epoch_count[OW-1:0] + 1'b1;
    end
  end

  wire [OW-1:0] snap_sample = epoch_count[OW-1:0];

  seg_code_meas_one_sample :
  cover property (@(posedge clk) disable iff (!rst_n)
      snap_capture && switch_mid && switch_offset == snap_sample && epoch_seen_reg &&
      epoch_sample_reg == snap_sample);

  // The frequency output is that of the sample at epoch_count. The code epoch
  // on the last sample comes with the count of the one before it.
  reg last_sign_reg;
  reg [OW-1:0] last_count_reg;
  reg last_epoch_reg;

  always @(posedge clk) begin
    last_sign_reg  <= freq[FW-1];
    last_count_reg <= epoch_count[OW-1:0];
    last_epoch_reg <= code_epoch;
  end

  doppler_zero_code_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      epoch_count[OW-1:0] == {OW{1'b1}} && last_count_reg == {OW{1'b1}} - 1'b1 &&
      last_epoch_reg && freq[FW-1] != last_sign_reg);

endmodule

bind cpg_corr_lane_dp cpg_corr_cov #(
    .TW(TW),
    .OW(OW),
    .FW(`CPG_FREQ_W)
) u_cpg_corr_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .load         (load),
    .switch_mid   (switch_mid),
    .switch_offset(switch_offset),
    .code_epoch   (code_epoch),
    .epoch_count  (epoch_count),
    .snap_capture (snap_capture),
    .freq         (nco_freq)
);
