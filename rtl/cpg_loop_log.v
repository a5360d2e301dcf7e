// 10 log10(x) in 2^-8 dB from the leading one and a 64-entry table, three stages
`include "cpg_loop_defs.vh"

module cpg_loop_log (
    input                        clk,
    input  [`CPG_LOOP_POW_W-1:0] value,
    output [`CPG_LOOP_CN0_W-1:0] log_db
);

  localparam W = `CPG_LOOP_POW_W;

  // round(256 * 10 log10(1 + f / 64))
  function [9:0] mantissa_db;
    input [5:0] f;
    begin
      case (f)
        6'd0: mantissa_db = 10'd0;
        6'd1: mantissa_db = 10'd17;
        6'd2: mantissa_db = 10'd34;
        6'd3: mantissa_db = 10'd51;
        6'd4: mantissa_db = 10'd67;
        6'd5: mantissa_db = 10'd84;
        6'd6: mantissa_db = 10'd100;
        6'd7: mantissa_db = 10'd115;
        6'd8: mantissa_db = 10'd131;
        6'd9: mantissa_db = 10'd146;
        6'd10: mantissa_db = 10'd161;
        6'd11: mantissa_db = 10'd176;
        6'd12: mantissa_db = 10'd191;
        6'd13: mantissa_db = 10'd206;
        6'd14: mantissa_db = 10'd220;
        6'd15: mantissa_db = 10'd234;
        6'd16: mantissa_db = 10'd248;
        6'd17: mantissa_db = 10'd262;
        6'd18: mantissa_db = 10'd276;
        6'd19: mantissa_db = 10'd289;
        6'd20: mantissa_db = 10'd302;
        6'd21: mantissa_db = 10'd315;
        6'd22: mantissa_db = 10'd328;
        6'd23: mantissa_db = 10'd341;
        6'd24: mantissa_db = 10'd354;
        6'd25: mantissa_db = 10'd367;
        6'd26: mantissa_db = 10'd379;
        6'd27: mantissa_db = 10'd391;
        6'd28: mantissa_db = 10'd403;
        6'd29: mantissa_db = 10'd415;
        6'd30: mantissa_db = 10'd427;
        6'd31: mantissa_db = 10'd439;
        6'd32: mantissa_db = 10'd451;
        6'd33: mantissa_db = 10'd462;
        6'd34: mantissa_db = 10'd474;
        6'd35: mantissa_db = 10'd485;
        6'd36: mantissa_db = 10'd496;
        6'd37: mantissa_db = 10'd507;
        6'd38: mantissa_db = 10'd518;
        6'd39: mantissa_db = 10'd529;
        6'd40: mantissa_db = 10'd540;
        6'd41: mantissa_db = 10'd550;
        6'd42: mantissa_db = 10'd561;
        6'd43: mantissa_db = 10'd571;
        6'd44: mantissa_db = 10'd582;
        6'd45: mantissa_db = 10'd592;
        6'd46: mantissa_db = 10'd602;
        6'd47: mantissa_db = 10'd612;
        6'd48: mantissa_db = 10'd622;
        6'd49: mantissa_db = 10'd632;
        6'd50: mantissa_db = 10'd642;
        6'd51: mantissa_db = 10'd652;
        6'd52: mantissa_db = 10'd661;
        6'd53: mantissa_db = 10'd671;
        6'd54: mantissa_db = 10'd680;
        6'd55: mantissa_db = 10'd690;
        6'd56: mantissa_db = 10'd699;
        6'd57: mantissa_db = 10'd708;
        6'd58: mantissa_db = 10'd717;
        6'd59: mantissa_db = 10'd726;
        6'd60: mantissa_db = 10'd735;
        6'd61: mantissa_db = 10'd744;
        6'd62: mantissa_db = 10'd753;
        default: mantissa_db = 10'd762;
      endcase
    end
  endfunction

  // Stage 1: leading one
  reg [5:0] top;
  integer k;

  always @(*) begin
    top = 6'd0;
    for (k = 0; k < W; k = k + 1) begin
      if (value[k]) begin
        top = k[5:0];
      end
    end
  end

  reg [W-1:0] value_reg;
  reg [  5:0] top_reg;

  always @(posedge clk) begin
    value_reg <= value;
    top_reg   <= top;
  end

  // Stage 2: six bits below the leading one
  // Only the six bits below the leading one are kept
  // verilator lint_off UNUSEDSIGNAL
  wire [W-1:0] aligned = value_reg << (6'd63 - top_reg);
  // verilator lint_on UNUSEDSIGNAL
  reg  [  5:0] fraction_reg;
  reg  [  5:0] top_2_reg;

  always @(posedge clk) begin
    fraction_reg <= aligned[62:57];
    top_2_reg    <= top_reg;
  end

  // Stage 3: octaves at 197283 / 256 per octave, plus the mantissa
  // The product carries eight fraction bits, which the format drops
  // verilator lint_off UNUSEDSIGNAL
  wire [23:0] octaves = top_2_reg * 18'd197283;
  // verilator lint_on UNUSEDSIGNAL
  reg [`CPG_LOOP_CN0_W-1:0] log_reg;

  always @(posedge clk) begin
    log_reg <= octaves[23:8] + {6'd0, mantissa_db(fraction_reg)};
  end

  assign log_db = log_reg;

endmodule
