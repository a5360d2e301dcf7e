// Final scan of a slot's non-coherent cells: noise floor, peak list, map beats.
//
// The scan reads the 8,192 words in map order, takes one cell a cycle into the
// sum and the peak list, and offers each word as a map beat when the map is
// being written, holding the next read until the beat is taken.
module cpg_acqpost_scan (
    input clk,
    input start,
    input active,
    input map_on,

    output         read,
    output [ 12:0] read_addr,
    input  [127:0] read_data,

    output         beat_valid,
    input          beat_ready,
    output [127:0] beat_data,

    output         done,
    output [ 46:0] sum,
    output [255:0] power,
    output [119:0] index
);

  integer c;

  reg [12:0] scan_word_reg;
  reg scan_read_reg;
  reg scan_have_reg;
  reg [127:0] scan_data_reg;
  reg [127:0] scan_cells_reg;
  reg [2:0] scan_step_reg;
  reg [12:0] scan_at_reg;
  reg scan_beat_reg;
  reg scan_last_reg;
  reg [31:0] scan_low_reg;
  reg scan_carry_reg;
  reg [14:0] scan_high_reg;
  reg scan_done_reg;
  reg [31:0] peak_power_reg[0:7];
  reg [14:0] peak_index_reg[0:7];
  wire scan_issue = active && !scan_read_reg && !scan_have_reg && !scan_last_reg && !scan_done_reg;
  wire scan_cell_valid = scan_have_reg && !scan_step_reg[2];
  wire scan_word_out = scan_have_reg && scan_step_reg[2] && (!scan_beat_reg || beat_ready);

  always @(posedge clk) begin
    if (!active) begin
      scan_word_reg <= 13'd0;
      scan_read_reg <= 1'b0;
      scan_have_reg <= 1'b0;
      scan_beat_reg <= 1'b0;
      scan_last_reg <= 1'b0;
      scan_done_reg <= 1'b0;
      scan_step_reg <= 3'd0;
    end else begin
      scan_read_reg <= scan_issue;
      if (scan_issue) begin
        scan_word_reg <= scan_word_reg + 1'b1;
        scan_at_reg   <= scan_word_reg;
        scan_last_reg <= (scan_word_reg == 13'h1fff);
      end
      if (scan_read_reg) begin
        scan_have_reg  <= 1'b1;
        scan_data_reg  <= read_data;
        scan_cells_reg <= read_data;
        scan_beat_reg  <= map_on;
        scan_step_reg  <= 3'd0;
      end else begin
        if (scan_cell_valid) begin
          scan_step_reg  <= scan_step_reg + 1'b1;
          scan_cells_reg <= {32'd0, scan_cells_reg[127:32]};
        end
        if (scan_beat_reg && beat_ready) begin
          scan_beat_reg <= 1'b0;
        end
        if (scan_word_out) begin
          scan_have_reg <= 1'b0;
          scan_done_reg <= scan_last_reg;
        end
      end
    end
  end

  // one cell a cycle into the sum and the peak list
  // The cells of a word are shifted down, so the sum starts at a register
  wire [31:0] cell_power = scan_cells_reg[31:0];
  wire [14:0] cell_index = {scan_at_reg, scan_step_reg[1:0]};
  reg  [ 8:0] above;

  always @(*) begin
    above[0] = 1'b1;
    for (c = 0; c < 8; c = c + 1) begin
      above[c+1] = (peak_power_reg[c] >= cell_power);
    end
  end

  // The carry out of the low half reaches the high half one cycle later. The
  // sum is read after the scan is done, at least two cycles after its last cell.
  wire [32:0] scan_low_sum = {1'b0, scan_low_reg} + {1'b0, cell_power};

  always @(posedge clk) begin
    if (start) begin
      scan_carry_reg <= 1'b0;
      scan_high_reg  <= 15'd0;
    end else begin
      scan_carry_reg <= scan_cell_valid && scan_low_sum[32];
      scan_high_reg  <= scan_high_reg + {14'd0, scan_carry_reg};
    end
  end

  // A cell goes below every entry of equal or higher power, so of two equal
  // cells the first one scanned stays ahead.
  always @(posedge clk) begin
    if (start) begin
      scan_low_reg <= 32'd0;
      for (c = 0; c < 8; c = c + 1) begin
        peak_power_reg[c] <= 32'd0;
        peak_index_reg[c] <= 15'd0;
      end
    end else if (scan_cell_valid) begin
      scan_low_reg <= scan_low_sum[31:0];
      for (c = 0; c < 8; c = c + 1) begin
        if (!above[c+1]) begin
          if (above[c]) begin
            peak_power_reg[c] <= cell_power;
            peak_index_reg[c] <= cell_index;
          end else begin
            peak_power_reg[c] <= peak_power_reg[c-1];
            peak_index_reg[c] <= peak_index_reg[c-1];
          end
        end
      end
    end
  end


  genvar p;
  generate
    for (p = 0; p < 8; p = p + 1) begin : g_peak
      assign power[32*p+:32] = peak_power_reg[p];
      assign index[15*p+:15] = peak_index_reg[p];
    end
  endgenerate

  assign read       = scan_issue;
  assign read_addr  = scan_word_reg;
  assign beat_valid = active && scan_have_reg && scan_beat_reg;
  assign beat_data  = scan_data_reg;
  assign done       = scan_done_reg;
  assign sum        = {scan_high_reg, scan_low_reg};

endmodule
