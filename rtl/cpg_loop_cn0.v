// C/N0 of one integration: averaged prompt and noise powers, their logs and the
// estimate, over ten steps of the integration schedule from FIRST_STEP on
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
  localparam [5:0] STEP_AVERAGES = FIRST_STEP + 6'd1;
  localparam [5:0] STEP_SIGNAL = FIRST_STEP + 6'd2;
  localparam [5:0] STEP_LOG = FIRST_STEP + 6'd3;
  localparam [5:0] STEP_ESTIMATE = FIRST_STEP + 6'd9;

  // A step towards the input never leaves the range of the average
  wire [PW:0] diff_p = {1'b0, power_p} - {1'b0, avg_p_old};
  wire [PW:0] diff_n = {1'b0, power_n} - {1'b0, avg_n_old};
  // verilator lint_off UNUSEDSIGNAL
  wire [PW:0] step_p = $signed(diff_p) >>> cn0_avg;
  wire [PW:0] step_n = $signed(diff_n) >>> cn0_avg;
  // verilator lint_on UNUSEDSIGNAL

  reg [PW-1:0] step_p_reg;
  reg [PW-1:0] step_n_reg;
  reg [PW-1:0] avg_p_reg;
  reg [PW-1:0] avg_n_reg;
  reg [PW-1:0] signal_reg;
  reg signal_ok_reg;
  reg signal_borrow_reg;
  reg signal_negative_reg;

  // The signal power is formed in two halves, the low one in STEP_SIGNAL and
  // the high one in STEP_LOG, so the logs take the noise power first.
  wire [32:0] signal_low = {1'b0, avg_p_reg[31:0]} - {1'b0, avg_n_reg[31:0]};
  wire [PW-32:0] signal_high = {1'b0, avg_p_reg[PW-1:32]} - {1'b0, avg_n_reg[PW-1:32]} -
      {{(PW - 32) {1'b0}}, signal_borrow_reg};

  // Difference and shift, then the add, then the signal power
  always @(posedge clk) begin
    if (busy && step == FIRST_STEP) begin
      step_p_reg <= step_p[PW-1:0];
      step_n_reg <= step_n[PW-1:0];
    end
    if (busy && step == STEP_AVERAGES) begin
      avg_p_reg <= first ? power_p : avg_p_old + step_p_reg;
      avg_n_reg <= first ? power_n : avg_n_old + step_n_reg;
    end
    if (busy && step == STEP_SIGNAL) begin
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
