// Mitigation flags of the epoch reports for one band.
//
// We OR the block summaries into an accumulator until the summary of the
// block that holds a reported epoch arrives. That summary closes the epoch,
// and its flags go out tagged with the epoch number. An epoch near the end of
// its block can be reported after its block's summary, and it is then closed
// at once. Summaries that arrive while the trackers are stopped and no epoch
// waits are dropped, and so is everything before a time break.
`include "cpg_defs.vh"
`include "cpg_fe_mit_defs.vh"

module cpg_time_mit (
    input clk,
    input rst_n,

    input enable,
    input clear,

    input                          summary_valid,
    input [`CPG_MIT_SUMMARY_W-1:0] summary,
    input [      `CPG_BLOCK_W-1:0] summary_block,

    input                        epoch_valid,
    input [    `CPG_BLOCK_W-1:0] epoch_block,
    input [`CPG_EPOCH_NUM_W-1:0] epoch_number,

    output                          mit_valid,
    output [  `CPG_EPOCH_NUM_W-1:0] mit_number,
    output [`CPG_MIT_SUMMARY_W-1:0] mit_flags
);

  localparam FW = `CPG_MIT_SUMMARY_W;
  localparam BW = `CPG_BLOCK_W;
  localparam NW = `CPG_EPOCH_NUM_W;

  // summary input stage, with the enable of its cycle
  reg          summary_valid_reg;
  reg [FW-1:0] summary_reg;
  reg [BW-1:0] summary_block_reg;
  reg          enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      summary_valid_reg <= 1'b0;
      enable_reg        <= 1'b0;
    end else begin
      summary_valid_reg <= summary_valid;
      enable_reg        <= enable;
    end
  end

  always @(posedge clk) begin
    if (summary_valid) begin
      summary_reg       <= summary;
      summary_block_reg <= summary_block;
    end
  end

  // gathering state
  reg [FW-1:0] acc_reg;
  reg wait_reg;
  reg [BW-1:0] wait_block_reg;
  reg [NW-1:0] wait_number_reg;
  reg last_valid_reg;
  reg [BW-1:0] last_block_reg;
  reg out_valid_reg;
  reg [NW-1:0] out_number_reg;
  reg [FW-1:0] out_flags_reg;

  wire [FW-1:0] arrived = summary_valid_reg ? summary_reg : {FW{1'b0}};
  wire [FW-1:0] gathered = acc_reg | arrived;
  wire [BW-1:0] wait_margin = summary_block_reg - wait_block_reg;

  // The waiting epoch closes with its own block's summary. A later block
  // closes it too, so a lost summary can't leave it waiting.
  wire closes = wait_reg && summary_valid_reg && !wait_margin[BW-1];

  // An epoch reported while another still waits lies in the same block,
  // which only happens when EPOCH_EN is set again inside it. That block goes
  // to the earlier epoch, so the new one has nothing to gather.
  wire shared = epoch_valid && wait_reg;
  wire ended = (last_valid_reg && last_block_reg == epoch_block) ||
      (summary_valid_reg && summary_block_reg == epoch_block);
  wire at_once = epoch_valid && !wait_reg && ended;
  wire waits = epoch_valid && !wait_reg && !ended;

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_reg        <= {FW{1'b0}};
      wait_reg       <= 1'b0;
      last_valid_reg <= 1'b0;
      out_valid_reg  <= 1'b0;
    end else if (clear) begin
      acc_reg        <= enable_reg ? arrived : {FW{1'b0}};
      wait_reg       <= 1'b0;
      last_valid_reg <= summary_valid_reg;
      out_valid_reg  <= 1'b0;
    end else begin
      if (closes || at_once || (!enable_reg && !wait_reg && !waits)) begin
        acc_reg <= {FW{1'b0}};
      end else begin
        acc_reg <= gathered;
      end

      if (waits) begin
        wait_reg <= 1'b1;
      end else if (closes) begin
        wait_reg <= 1'b0;
      end

      if (summary_valid_reg) begin
        last_valid_reg <= 1'b1;
      end

      out_valid_reg <= closes || at_once || shared;
    end
  end

  always @(posedge clk) begin
    if (waits) begin
      wait_block_reg  <= epoch_block;
      wait_number_reg <= epoch_number;
    end
    if (summary_valid_reg) begin
      last_block_reg <= summary_block_reg;
    end
  end

  // Reports. An epoch reaches us at least two cycles after the count of its
  // sample and a summary one cycle after its count, so a close never meets a
  // shared epoch in one cycle.
  always @(posedge clk) begin
    if (closes) begin
      out_number_reg <= wait_number_reg;
      out_flags_reg  <= gathered;
    end else if (at_once) begin
      out_number_reg <= epoch_number;
      out_flags_reg  <= gathered;
    end else if (shared) begin
      out_number_reg <= epoch_number;
      out_flags_reg  <= {FW{1'b0}};
    end
  end

  assign mit_valid  = out_valid_reg;
  assign mit_number = out_number_reg;
  assign mit_flags  = out_flags_reg;

endmodule
