// Code chips for one lane: word prefetch from code memory and a three-chip window.
//
// On `start` we fetch the secondary word of the running period, then the primary words
// from the chip before the code NCO's chip index onwards, wrapping at the code length.
// Three chips are shifted in to prime the window, after which every `chip_step` shifts
// in one more. Up to four words are held or owed, and a turn starts with all four
// in. A request is held until accepted even across a flush, and responses owed to an
// earlier turn are dropped in order.
`include "cpg_defs.vh"

module cpg_corr_code (
    input clk,
    input rst_n,

    input                         start,
    input                         flush,
    input  [   `CPG_TARGET_W-1:0] target,
    input  [     `CPG_CHIP_W-1:0] code_len,
    input  [     `CPG_CHIP_W-1:0] chip,
    input  [`CPG_SEC_INDEX_W-7:0] sec_word_index,
    input                         sec_enable,
    output                        ready,

    input  chip_step,
    output chip_prev,
    output chip_cur,
    output chip_next,
    output underflow,

    output [`CPG_CODE_WORD_W-1:0] sec_word,

    output                             code_req_valid,
    input                              code_req_ready,
    output [        `CPG_TARGET_W-1:0] code_req_target,
    output                             code_req_secondary,
    output [`CPG_CODE_WORD_ADDR_W-1:0] code_req_word,
    input                              code_rsp_valid,
    input  [     `CPG_CODE_WORD_W-1:0] code_rsp_data
);

  localparam CW = `CPG_CHIP_W;
  localparam WW = `CPG_CODE_WORD_W;
  localparam AW = `CPG_CODE_WORD_ADDR_W;
  localparam DEPTH = 4;

  // Turn setup
  reg active_reg;
  reg [AW-1:0] last_word_reg;
  reg [6:0] last_bits_reg;
  reg [`CPG_TARGET_W-1:0] target_reg;
  reg sec_todo_reg;
  reg sec_owed_reg;
  reg [AW-1:0] sec_addr_reg;
  reg [WW-1:0] sec_word_reg;
  reg [AW-1:0] next_word_reg;
  reg [AW-1:0] rsp_word_reg;
  reg [1:0] prime_reg;

  // Request held until accepted
  reg req_valid_reg;
  reg req_secondary_reg;
  reg req_stale_reg;
  reg [AW-1:0] req_word_reg;
  reg [`CPG_TARGET_W-1:0] req_target_reg;

  // Primary words owed to this turn, and responses to drop
  reg [2:0] owed_reg;
  reg [2:0] drop_reg;

  // Word queue
  reg [WW-1:0] word_reg[0:DEPTH-1];
  reg [6:0] bits_reg[0:DEPTH-1];
  reg [1:0] head_reg;
  reg [1:0] tail_reg;
  reg [2:0] count_reg;
  reg [5:0] pos_reg;

  // Window
  reg prev_reg;
  reg cur_reg;
  reg next_reg;

  wire [CW-1:0] last_chip = code_len - 1'b1;
  wire [CW-1:0] start_chip = (chip == {CW{1'b0}}) ? last_chip : chip - 1'b1;
  wire [6:0] last_bits_start = {1'b0, last_chip[5:0]} + 7'd1;

  wire req_fire = req_valid_reg && code_req_ready;
  wire fire_fresh = req_fire && !req_stale_reg;
  wire req_free = !req_valid_reg || req_fire;
  wire [2:0] primary_held = count_reg + owed_reg +
      ((req_valid_reg && !req_secondary_reg && !req_stale_reg) ? 3'd1 : 3'd0);
  wire issue_sec = active_reg && !flush && !start && sec_todo_reg && req_free;
  wire issue_primary = active_reg && !flush && !start && !sec_todo_reg && req_free &&
      (primary_held < DEPTH);
  wire rsp_drop = code_rsp_valid && (drop_reg != 3'd0);
  wire rsp_keep = code_rsp_valid && (drop_reg == 3'd0);
  wire rsp_sec = rsp_keep && sec_owed_reg;
  wire rsp_primary = rsp_keep && !sec_owed_reg;
  wire have_bit = (count_reg != 3'd0);
  wire prime_step = active_reg && (prime_reg != 2'd0) && have_bit;
  wire pop = have_bit && (prime_step || chip_step);
  wire head_done = pop && ({1'b0, pos_reg} + 7'd1 == bits_reg[head_reg]);
  wire head_bit = word_reg[head_reg][pos_reg];
  wire [2:0] all_owed = owed_reg + (sec_owed_reg ? 3'd1 : 3'd0);

  // Request register
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
      req_stale_reg <= 1'b0;
    end else begin
      if (issue_sec || issue_primary) begin
        req_valid_reg <= 1'b1;
        req_stale_reg <= 1'b0;
      end else if (req_fire) begin
        req_valid_reg <= 1'b0;
        req_stale_reg <= 1'b0;
      end else if (flush && req_valid_reg) begin
        req_stale_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (issue_sec || issue_primary) begin
      req_secondary_reg <= issue_sec;
      req_word_reg      <= issue_sec ? sec_addr_reg : next_word_reg;
      req_target_reg    <= target_reg;
    end
  end

  // Turn control and accounting
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg   <= 1'b0;
      sec_todo_reg <= 1'b0;
      sec_owed_reg <= 1'b0;
      prime_reg    <= 2'd0;
      owed_reg     <= 3'd0;
      drop_reg     <= 3'd0;
    end else if (flush) begin
      active_reg <= 1'b0;
      sec_todo_reg <= 1'b0;
      sec_owed_reg <= 1'b0;
      prime_reg <= 2'd0;
      owed_reg <= 3'd0;
      drop_reg <= drop_reg + all_owed + (req_fire ? 3'd1 : 3'd0) - (code_rsp_valid ? 3'd1 : 3'd0);
    end else begin
      if (start) begin
        active_reg   <= 1'b1;
        sec_todo_reg <= sec_enable;
        prime_reg    <= 2'd3;
      end else begin
        if (issue_sec) begin
          sec_todo_reg <= 1'b0;
        end
        if (prime_step) begin
          prime_reg <= prime_reg - 1'b1;
        end
      end
      if (fire_fresh && req_secondary_reg) begin
        sec_owed_reg <= 1'b1;
      end else if (rsp_sec) begin
        sec_owed_reg <= 1'b0;
      end
      owed_reg <= owed_reg + ((fire_fresh && !req_secondary_reg) ? 3'd1 : 3'd0) -
          (rsp_primary ? 3'd1 : 3'd0);
      drop_reg <= drop_reg + ((req_fire && req_stale_reg) ? 3'd1 : 3'd0) - (rsp_drop ? 3'd1 : 3'd0);
    end
  end

  always @(posedge clk) begin
    if (start) begin
      last_word_reg <= last_chip[CW-1:6];
      last_bits_reg <= last_bits_start;
      target_reg    <= target;
      sec_addr_reg  <= {{(AW - `CPG_SEC_INDEX_W + 6) {1'b0}}, sec_word_index};
      next_word_reg <= start_chip[CW-1:6];
      rsp_word_reg  <= start_chip[CW-1:6];
    end else begin
      if (issue_primary) begin
        next_word_reg <= (next_word_reg == last_word_reg) ? {AW{1'b0}} : next_word_reg + 1'b1;
      end
      if (rsp_primary) begin
        rsp_word_reg <= (rsp_word_reg == last_word_reg) ? {AW{1'b0}} : rsp_word_reg + 1'b1;
      end
    end
    if (rsp_sec) begin
      sec_word_reg <= code_rsp_data;
    end
  end

  // Word queue
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= 2'd0;
      tail_reg  <= 2'd0;
      count_reg <= 3'd0;
    end else if (start || flush) begin
      head_reg  <= 2'd0;
      tail_reg  <= 2'd0;
      count_reg <= 3'd0;
    end else begin
      if (rsp_primary) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (head_done) begin
        head_reg <= head_reg + 1'b1;
      end
      count_reg <= count_reg + (rsp_primary ? 3'd1 : 3'd0) - (head_done ? 3'd1 : 3'd0);
    end
  end

  always @(posedge clk) begin
    if (rsp_primary) begin
      word_reg[tail_reg] <= code_rsp_data;
      bits_reg[tail_reg] <= (rsp_word_reg == last_word_reg) ? last_bits_reg : 7'd64;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      pos_reg <= start_chip[5:0];
    end else if (pop) begin
      pos_reg <= head_done ? 6'd0 : pos_reg + 1'b1;
    end
  end

  // Window
  always @(posedge clk) begin
    if (pop) begin
      prev_reg <= cur_reg;
      cur_reg  <= next_reg;
      next_reg <= head_bit;
    end
  end

  // A full queue holds at least 129 chips past the window, far more than a fetch takes
  assign ready              = active_reg && (prime_reg == 2'd0) && !sec_todo_reg && !sec_owed_reg &&
      (count_reg == DEPTH);
  assign chip_prev = prev_reg;
  assign chip_cur = cur_reg;
  assign chip_next = next_reg;
  assign underflow = chip_step && !have_bit;
  assign sec_word = sec_word_reg;
  assign code_req_valid = req_valid_reg;
  assign code_req_target = req_target_reg;
  assign code_req_secondary = req_secondary_reg;
  assign code_req_word = req_word_reg;

endmodule
