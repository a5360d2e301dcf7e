// Carrier wipe-off with the 64-entry sin/cos table, two register stages.
`include "cpg_defs.vh"

module cpg_corr_wipe #(
    parameter SAMPLE_W = 6
) (
    input clk,

    input [         5:0] index,
    input [SAMPLE_W-1:0] sample_i,
    input [SAMPLE_W-1:0] sample_q,

    output [`CPG_WIPE_W-1:0] wiped_i,
    output [`CPG_WIPE_W-1:0] wiped_q
);

  localparam PW = 12;

  reg signed [5:0] cos_val;
  reg signed [5:0] sin_val;

  // round(31 cos(2 pi (k + 0.5) / 64)) and the same for sin
  always @(*) begin
    case (index)
      6'd0: begin
        cos_val = 6'sd31;
        sin_val = 6'sd2;
      end
      6'd1: begin
        cos_val = 6'sd31;
        sin_val = 6'sd5;
      end
      6'd2: begin
        cos_val = 6'sd30;
        sin_val = 6'sd8;
      end
      6'd3: begin
        cos_val = 6'sd29;
        sin_val = 6'sd10;
      end
      6'd4: begin
        cos_val = 6'sd28;
        sin_val = 6'sd13;
      end
      6'd5: begin
        cos_val = 6'sd27;
        sin_val = 6'sd16;
      end
      6'd6: begin
        cos_val = 6'sd25;
        sin_val = 6'sd18;
      end
      6'd7: begin
        cos_val = 6'sd23;
        sin_val = 6'sd21;
      end
      6'd8: begin
        cos_val = 6'sd21;
        sin_val = 6'sd23;
      end
      6'd9: begin
        cos_val = 6'sd18;
        sin_val = 6'sd25;
      end
      6'd10: begin
        cos_val = 6'sd16;
        sin_val = 6'sd27;
      end
      6'd11: begin
        cos_val = 6'sd13;
        sin_val = 6'sd28;
      end
      6'd12: begin
        cos_val = 6'sd10;
        sin_val = 6'sd29;
      end
      6'd13: begin
        cos_val = 6'sd8;
        sin_val = 6'sd30;
      end
      6'd14: begin
        cos_val = 6'sd5;
        sin_val = 6'sd31;
      end
      6'd15: begin
        cos_val = 6'sd2;
        sin_val = 6'sd31;
      end
      6'd16: begin
        cos_val = -6'sd2;
        sin_val = 6'sd31;
      end
      6'd17: begin
        cos_val = -6'sd5;
        sin_val = 6'sd31;
      end
      6'd18: begin
        cos_val = -6'sd8;
        sin_val = 6'sd30;
      end
      6'd19: begin
        cos_val = -6'sd10;
        sin_val = 6'sd29;
      end
      6'd20: begin
        cos_val = -6'sd13;
        sin_val = 6'sd28;
      end
      6'd21: begin
        cos_val = -6'sd16;
        sin_val = 6'sd27;
      end
      6'd22: begin
        cos_val = -6'sd18;
        sin_val = 6'sd25;
      end
      6'd23: begin
        cos_val = -6'sd21;
        sin_val = 6'sd23;
      end
      6'd24: begin
        cos_val = -6'sd23;
        sin_val = 6'sd21;
      end
      6'd25: begin
        cos_val = -6'sd25;
        sin_val = 6'sd18;
      end
      6'd26: begin
        cos_val = -6'sd27;
        sin_val = 6'sd16;
      end
      6'd27: begin
        cos_val = -6'sd28;
        sin_val = 6'sd13;
      end
      6'd28: begin
        cos_val = -6'sd29;
        sin_val = 6'sd10;
      end
      6'd29: begin
        cos_val = -6'sd30;
        sin_val = 6'sd8;
      end
      6'd30: begin
        cos_val = -6'sd31;
        sin_val = 6'sd5;
      end
      6'd31: begin
        cos_val = -6'sd31;
        sin_val = 6'sd2;
      end
      6'd32: begin
        cos_val = -6'sd31;
        sin_val = -6'sd2;
      end
      6'd33: begin
        cos_val = -6'sd31;
        sin_val = -6'sd5;
      end
      6'd34: begin
        cos_val = -6'sd30;
        sin_val = -6'sd8;
      end
      6'd35: begin
        cos_val = -6'sd29;
        sin_val = -6'sd10;
      end
      6'd36: begin
        cos_val = -6'sd28;
        sin_val = -6'sd13;
      end
      6'd37: begin
        cos_val = -6'sd27;
        sin_val = -6'sd16;
      end
      6'd38: begin
        cos_val = -6'sd25;
        sin_val = -6'sd18;
      end
      6'd39: begin
        cos_val = -6'sd23;
        sin_val = -6'sd21;
      end
      6'd40: begin
        cos_val = -6'sd21;
        sin_val = -6'sd23;
      end
      6'd41: begin
        cos_val = -6'sd18;
        sin_val = -6'sd25;
      end
      6'd42: begin
        cos_val = -6'sd16;
        sin_val = -6'sd27;
      end
      6'd43: begin
        cos_val = -6'sd13;
        sin_val = -6'sd28;
      end
      6'd44: begin
        cos_val = -6'sd10;
        sin_val = -6'sd29;
      end
      6'd45: begin
        cos_val = -6'sd8;
        sin_val = -6'sd30;
      end
      6'd46: begin
        cos_val = -6'sd5;
        sin_val = -6'sd31;
      end
      6'd47: begin
        cos_val = -6'sd2;
        sin_val = -6'sd31;
      end
      6'd48: begin
        cos_val = 6'sd2;
        sin_val = -6'sd31;
      end
      6'd49: begin
        cos_val = 6'sd5;
        sin_val = -6'sd31;
      end
      6'd50: begin
        cos_val = 6'sd8;
        sin_val = -6'sd30;
      end
      6'd51: begin
        cos_val = 6'sd10;
        sin_val = -6'sd29;
      end
      6'd52: begin
        cos_val = 6'sd13;
        sin_val = -6'sd28;
      end
      6'd53: begin
        cos_val = 6'sd16;
        sin_val = -6'sd27;
      end
      6'd54: begin
        cos_val = 6'sd18;
        sin_val = -6'sd25;
      end
      6'd55: begin
        cos_val = 6'sd21;
        sin_val = -6'sd23;
      end
      6'd56: begin
        cos_val = 6'sd23;
        sin_val = -6'sd21;
      end
      6'd57: begin
        cos_val = 6'sd25;
        sin_val = -6'sd18;
      end
      6'd58: begin
        cos_val = 6'sd27;
        sin_val = -6'sd16;
      end
      6'd59: begin
        cos_val = 6'sd28;
        sin_val = -6'sd13;
      end
      6'd60: begin
        cos_val = 6'sd29;
        sin_val = -6'sd10;
      end
      6'd61: begin
        cos_val = 6'sd30;
        sin_val = -6'sd8;
      end
      6'd62: begin
        cos_val = 6'sd31;
        sin_val = -6'sd5;
      end
      6'd63: begin
        cos_val = 6'sd31;
        sin_val = -6'sd2;
      end
      default: begin
        cos_val = 6'sd0;
        sin_val = 6'sd0;
      end
    endcase
  end

  wire signed [5:0] in_i;
  wire signed [5:0] in_q;

  generate
    if (SAMPLE_W == 6) begin : g_wide
      assign in_i = sample_i;
      assign in_q = sample_q;
    end else begin : g_narrow
      assign in_i = {sample_i[SAMPLE_W-1], sample_i};
      assign in_q = {sample_q[SAMPLE_W-1], sample_q};
    end
  endgenerate

  reg signed [PW-1:0] i_cos_reg;
  reg signed [PW-1:0] q_sin_reg;
  reg signed [PW-1:0] q_cos_reg;
  reg signed [PW-1:0] i_sin_reg;
  reg signed [`CPG_WIPE_W-1:0] wiped_i_reg;
  reg signed [`CPG_WIPE_W-1:0] wiped_q_reg;

  always @(posedge clk) begin
    i_cos_reg   <= in_i * cos_val;
    q_sin_reg   <= in_q * sin_val;
    q_cos_reg   <= in_q * cos_val;
    i_sin_reg   <= in_i * sin_val;
    wiped_i_reg <= {i_cos_reg[PW-1], i_cos_reg} + {q_sin_reg[PW-1], q_sin_reg};
    wiped_q_reg <= {q_cos_reg[PW-1], q_cos_reg} - {i_sin_reg[PW-1], i_sin_reg};
  end

  assign wiped_i = wiped_i_reg;
  assign wiped_q = wiped_q_reg;

endmodule
