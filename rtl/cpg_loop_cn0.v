// C/N0 of one integration: averaged prompt and noise powers, their logs and the
// estimate, over eleven steps of the integration schedule from FIRST_STEP on
`include "cpg_loop_defs.vh"

module cpg_loop_cn0 #(
    parameter [5:0] FIRST_STEP = 6'd9
) (
    input clk,
    input busy,
    input [5:0] step,

    input                        first,
    input  [`CPG_LOOP_POW_W-1:0] power_p,
    input  [`CPG_LOOP_POW_W-1:0] power_n,
    input  [`CPG_LOOP_POW_W-1:0] avg_p_old,
    input  [`CPG_LOOP_POW_W-1:0] avg_n_old,
    input  [`CPG_LOOP_LEN_W-1:0] length,
    input  [               15:0] cn0_offset,
    input  [                3:0] cn0_avg,
    output [`CPG_LOOP_POW_W-1:0] avg_p_new,
    output [`CPG_LOOP_POW_W-1:0] avg_n_new,
    output [`CPG_LOOP_CN0_W-1:0] cn0
);

  localparam PW = `CPG_LOOP_POW_W;
  localparam [5:0] STEP_SHIFT = FIRST_STEP + 6'd1;
  localparam [5:0] STEP_AVERAGES = FIRST_STEP + 6'd2;
  localparam [5:0] STEP_SIGNAL = FIRST_STEP + 6'd3;
  localparam [5:0] STEP_LOG = FIRST_STEP + 6'd4;
  localparam [5:0] STEP_ESTIMATE = FIRST_STEP + 6'd10;

  // The differences and the averages are formed in 32-bit halves, the upper
  // half one step after the lower, with the carry between them registered.
  // Each difference is {0, power} - {0, average}, 65 bits with its sign on top.
  reg [31:0] diff_p_low_reg;
  reg [31:0] diff_n_low_reg;
  reg diff_p_carry_reg;
  reg diff_n_carry_reg;
  wire [32:0] diff_p_low = {1'b0, power_p[31:0]} + {1'b0, ~avg_p_old[31:0]} + 33'd1;
  wire [32:0] diff_n_low = {1'b0, power_n[31:0]} + {1'b0, ~avg_n_old[31:0]} + 33'd1;
  wire [32:0] diff_p_high = {1'b0, power_p[PW-1:32]} + {1'b1, ~avg_p_old[PW-1:32]} +
      {32'd0, diff_p_carry_reg};
  wire [32:0] diff_n_high = {1'b0, power_n[PW-1:32]} + {1'b1, ~avg_n_old[PW-1:32]} +
      {32'd0, diff_n_carry_reg};
  wire [PW:0] diff_p = {diff_p_high, diff_p_low_reg};
  wire [PW:0] diff_n = {diff_n_high, diff_n_low_reg};

  // A step towards the input never leaves the range of the average
  // verilator lint_off UNUSEDSIGNAL
  wire [PW:0] step_p = $signed(diff_p) >>> cn0_avg;
  wire [PW:0] step_n = $signed(diff_n) >>> cn0_avg;
  // verilator lint_on UNUSEDSIGNAL

  reg [PW-1:0] step_p_reg;
  reg [PW-1:0] step_n_reg;
  reg [PW-1:0] avg_p_reg;
  reg [PW-1:0] avg_n_reg;
  reg avg_p_carry_reg;
  reg avg_n_carry_reg;
  reg [PW-1:0] signal_reg;
  reg signal_ok_reg;
  reg signal_borrow_reg;
  reg signal_negative_reg;
  wire [32:0] avg_p_low = {1'b0, avg_p_old[31:0]} + {1'b0, step_p_reg[31:0]};
  wire [32:0] avg_n_low = {1'b0, avg_n_old[31:0]} + {1'b0, step_n_reg[31:0]};

  // The signal power is formed in two halves, the low one in STEP_SIGNAL and
  // the high one in STEP_LOG, so the logs take the noise power first.
  wire [32:0] signal_low = {1'b0, avg_p_reg[31:0]} - {1'b0, avg_n_reg[31:0]};
  wire [PW-32:0] signal_high = {1'b0, avg_p_reg[PW-1:32]} - {1'b0, avg_n_reg[PW-1:32]} -
      {{(PW - 32) {1'b0}}, signal_borrow_reg};

  // Differences, shift, the averages, then the signal power
  always @(posedge clk) begin
    if (busy && step == FIRST_STEP) begin
      diff_p_low_reg   <= diff_p_low[31:0];
      diff_n_low_reg   <= diff_n_low[31:0];
      diff_p_carry_reg <= diff_p_low[32];
      diff_n_carry_reg <= diff_n_low[32];
    end
    if (busy && step == STEP_SHIFT) begin
      step_p_reg <= step_p[PW-1:0];
      step_n_reg <= step_n[PW-1:0];
    end
    if (busy && step == STEP_AVERAGES) begin
      if (first) begin
        avg_p_reg       <= power_p;
        avg_n_reg       <= power_n;
        avg_p_carry_reg <= 1'b0;
        avg_n_carry_reg <= 1'b0;
      end else begin
        avg_p_reg[31:0] <= avg_p_low[31:0];
        avg_n_reg[31:0] <= avg_n_low[31:0];
        avg_p_carry_reg <= avg_p_low[32];
        avg_n_carry_reg <= avg_n_low[32];
      end
    end
    if (busy && step == STEP_SIGNAL) begin
      if (!first) begin
        avg_p_reg[PW-1:32] <= avg_p_old[PW-1:32] + step_p_reg[PW-1:32] + {31'd0, avg_p_carry_reg};
        avg_n_reg[PW-1:32] <= avg_n_old[PW-1:32] + step_n_reg[PW-1:32] + {31'd0, avg_n_carry_reg};
      end
      signal_reg[31:0]  <= signal_low[31:0];
      signal_borrow_reg <= signal_low[32];
    end
    if (busy && step == STEP_LOG) begin
      signal_reg[PW-1:32] <= signal_high[PW-33:0];
      signal_negative_reg <= signal_high[PW-32];
    end
    if (busy && step == STEP_LOG + 6'd1) begin
      signal_ok_reg <= !signal_negative_reg && (signal_reg != {PW{1'b0}}) &&
          (avg_n_reg != {PW{1'b0}});
    end
  end

  // Logs of signal power, noise power and length, three steps each
  reg  [PW-1:0] log_input;
  wire [  15:0] log_out;
  reg  [  15:0] log_signal_reg;
  reg  [  15:0] log_noise_reg;
  reg  [  15:0] log_length_reg;

  always @(*) begin
    case (step)
      STEP_LOG: log_input = avg_n_reg;
      STEP_LOG + 6'd1: log_input = signal_reg;
      default: log_input = {{(PW - `CPG_LOOP_LEN_W) {1'b0}}, length};
    endcase
  end

  cpg_loop_log u_log (
      .clk   (clk),
      .value (log_input),
      .log_db(log_out)
  );

  // Estimate, limited to 16 bits
  wire signed [18:0] estimate = $signed(
      {3'd0, log_signal_reg}
  ) - $signed(
      {3'd0, log_noise_reg}
  ) - $signed(
      {3'd0, log_length_reg}
  ) + $signed(
      {{3{cn0_offset[15]}}, cn0_offset}
  );
  reg [15:0] cn0_reg;

  always @(posedge clk) begin
    if (busy) begin
      if (step == STEP_LOG + 6'd3) begin
        log_noise_reg <= log_out;
      end
      if (step == STEP_LOG + 6'd4) begin
        log_signal_reg <= log_out;
      end
      if (step == STEP_LOG + 6'd5) begin
        log_length_reg <= log_out;
      end
      if (step == STEP_ESTIMATE) begin
        if (!signal_ok_reg || estimate < 0) begin
          cn0_reg <= 16'd0;
        end else if (estimate > 19'sd65535) begin
          cn0_reg <= 16'hffff;
        end else begin
          cn0_reg <= estimate[15:0];
        end
      end
    end
  end

  assign avg_p_new = avg_p_reg;
  assign avg_n_new = avg_n_reg;
  assign cn0 = cn0_reg;

endmodule
