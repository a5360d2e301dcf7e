// Epoch tracker for one band.
//
// We hold the count N_e and number e of the next epoch and step both by one
// period when the band's stream reaches the epoch's index (a hit) or has
// already gone past it (catch-up, one period per cycle). Only hits are
// reported. SHIFT turns counts into the band's tracking index.
`include "cpg_defs.vh"
`include "cpg_time_defs.vh"

module cpg_time_epoch #(
    parameter SHIFT = 1
) (
    input clk,
    input rst_n,

    input                    enable,
    input                    restart,
    input [`CPG_COUNT_W-1:0] start,
    input [            31:0] period,

    input                    stream_valid,
    input [`CPG_INDEX_W-1:0] stream_index,

    output                        active,
    output [    `CPG_COUNT_W-1:0] epoch_count,
    output [    `CPG_INDEX_W-1:0] epoch_index,
    output [`CPG_EPOCH_NUM_W-1:0] epoch_number,

    output                        hit,
    output [    `CPG_COUNT_W-1:0] hit_count,
    output [`CPG_EPOCH_NUM_W-1:0] hit_number,
    output                        hit_first,
    output                        hit_skipped
);

  reg                         active_reg;
  reg  [    `CPG_COUNT_W-1:0] count_reg;
  reg  [                31:0] high_next_reg;
  reg  [`CPG_EPOCH_NUM_W-1:0] number_reg;
  reg                         seen_reg;
  reg  [    `CPG_INDEX_W-1:0] last_index_reg;
  reg                         first_reg;
  reg                         skipped_reg;

  reg                         hit_reg;
  reg  [    `CPG_COUNT_W-1:0] hit_count_reg;
  reg  [`CPG_EPOCH_NUM_W-1:0] hit_number_reg;
  reg                         hit_first_reg;
  reg                         hit_skipped_reg;

  wire [    `CPG_INDEX_W-1:0] index;
  wire                        reached;
  wire                        behind;
  wire                        step;

  assign index   = count_reg >> SHIFT;
  assign reached = active_reg & !restart & stream_valid & (stream_index == index);
  assign behind  = active_reg & !restart & seen_reg & (last_index_reg >= index);
  assign step    = reached | behind;

  // The period only reaches the low half of the count. The high half takes a
  // carry from a register that holds it plus one, so the step is a 32-bit add.
  wire [32:0] low_sum = {1'b0, count_reg[31:0]} + {1'b0, period};

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      count_reg <= {`CPG_COUNT_W{1'b0}};
      high_next_reg <= 32'd1;
      number_reg <= {`CPG_EPOCH_NUM_W{1'b0}};
      first_reg <= 1'b0;
      skipped_reg <= 1'b0;
    end else if (!enable) begin
      active_reg <= 1'b0;
    end else if (!active_reg | restart) begin
      active_reg <= 1'b1;
      count_reg <= start;
      high_next_reg <= start[`CPG_COUNT_W-1:32] + 32'd1;
      number_reg <= {`CPG_EPOCH_NUM_W{1'b0}};
      first_reg <= 1'b1;
      skipped_reg <= 1'b0;
    end else if (step) begin
      count_reg <= {low_sum[32] ? high_next_reg : count_reg[`CPG_COUNT_W-1:32], low_sum[31:0]};
      if (low_sum[32]) begin
        high_next_reg <= high_next_reg + 32'd1;
      end
      number_reg <= number_reg + 1'b1;
      if (reached) begin
        first_reg   <= 1'b0;
        skipped_reg <= 1'b0;
      end else begin
        skipped_reg <= 1'b1;
      end
    end
  end

  // latest stream index, forgotten at a restart
  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reg <= 1'b0;
    end else if (stream_valid) begin
      seen_reg <= 1'b1;
    end else if (restart) begin
      seen_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (stream_valid) begin
      last_index_reg <= stream_index;
    end
  end

  // hit report
  always @(posedge clk) begin
    if (!rst_n) begin
      hit_reg <= 1'b0;
    end else begin
      hit_reg <= reached;
    end
  end

  always @(posedge clk) begin
    if (reached) begin
      hit_count_reg   <= count_reg;
      hit_number_reg  <= number_reg;
      hit_first_reg   <= first_reg;
      hit_skipped_reg <= skipped_reg;
    end
  end

  assign active       = active_reg;
  assign epoch_count  = count_reg;
  assign epoch_index  = index;
  assign epoch_number = number_reg;
  assign hit          = hit_reg;
  assign hit_count    = hit_count_reg;
  assign hit_number   = hit_number_reg;
  assign hit_first    = hit_first_reg;
  assign hit_skipped  = hit_skipped_reg;

endmodule
