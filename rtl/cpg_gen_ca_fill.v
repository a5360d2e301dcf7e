// C/A code fill engine.
//
// On a start pulse we run the G1 and G2 shift registers of IS-GPS-200 from all
// ones and write the 1,023 chips of the PRN into the target's primary slot, 64
// chips per word (chip 1,023 of the last word is 0). GPS PRNs 1 to 32 take G2
// through their two phase-selector taps. SBAS PRNs 120 to 158 take the G2 output
// delayed by the PRN's delay D, which we get by running G2 alone for 1,023 - D
// steps before the first chip.
`include "cpg_defs.vh"
`include "cpg_gen_defs.vh"

module cpg_gen_ca_fill (
    input clk,
    input rst_n,

    // command
    input                      start_valid,
    input  [              7:0] start_prn,
    input  [`CPG_TARGET_W-1:0] start_target,
    output                     prn_known,
    output                     busy,
    output                     finish,

    // word writes into the code memory
    output                             mem_valid,
    input                              mem_ready,
    output [        `CPG_TARGET_W-1:0] mem_target,
    output [`CPG_CODE_WORD_ADDR_W-1:0] mem_word,
    output [     `CPG_CODE_WORD_W-1:0] mem_wdata
);

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_PREROLL = 2'd1;
  localparam [1:0] STATE_CHIPS = 2'd2;
  localparam [1:0] STATE_WRITE = 2'd3;
  localparam [31:0] LAST_CHIP_VALUE = `CPG_CA_LEN - 1;
  localparam [31:0] LAST_WORD_VALUE = `CPG_CA_WORDS - 1;
  localparam [9:0] LAST_CHIP = LAST_CHIP_VALUE[9:0];
  localparam [3:0] LAST_WORD = LAST_WORD_VALUE[3:0];

  // code phase assignments
  reg [7:0] gps_taps;
  reg [9:0] sbas_delay;

  always @(*) begin
    gps_taps = 8'd0;
    case (start_prn)
      8'd1: gps_taps = {4'd2, 4'd6};
      8'd2: gps_taps = {4'd3, 4'd7};
      8'd3: gps_taps = {4'd4, 4'd8};
      8'd4: gps_taps = {4'd5, 4'd9};
      8'd5: gps_taps = {4'd1, 4'd9};
      8'd6: gps_taps = {4'd2, 4'd10};
      8'd7: gps_taps = {4'd1, 4'd8};
      8'd8: gps_taps = {4'd2, 4'd9};
      8'd9: gps_taps = {4'd3, 4'd10};
      8'd10: gps_taps = {4'd2, 4'd3};
      8'd11: gps_taps = {4'd3, 4'd4};
      8'd12: gps_taps = {4'd5, 4'd6};
      8'd13: gps_taps = {4'd6, 4'd7};
      8'd14: gps_taps = {4'd7, 4'd8};
      8'd15: gps_taps = {4'd8, 4'd9};
      8'd16: gps_taps = {4'd9, 4'd10};
      8'd17: gps_taps = {4'd1, 4'd4};
      8'd18: gps_taps = {4'd2, 4'd5};
      8'd19: gps_taps = {4'd3, 4'd6};
      8'd20: gps_taps = {4'd4, 4'd7};
      8'd21: gps_taps = {4'd5, 4'd8};
      8'd22: gps_taps = {4'd6, 4'd9};
      8'd23: gps_taps = {4'd1, 4'd3};
      8'd24: gps_taps = {4'd4, 4'd6};
      8'd25: gps_taps = {4'd5, 4'd7};
      8'd26: gps_taps = {4'd6, 4'd8};
      8'd27: gps_taps = {4'd7, 4'd9};
      8'd28: gps_taps = {4'd8, 4'd10};
      8'd29: gps_taps = {4'd1, 4'd6};
      8'd30: gps_taps = {4'd2, 4'd7};
      8'd31: gps_taps = {4'd3, 4'd8};
      8'd32: gps_taps = {4'd4, 4'd9};
      default: gps_taps = 8'd0;
    endcase
  end

  always @(*) begin
    sbas_delay = 10'd0;
    case (start_prn)
      8'd120:  sbas_delay = 10'd145;
      8'd121:  sbas_delay = 10'd175;
      8'd122:  sbas_delay = 10'd52;
      8'd123:  sbas_delay = 10'd21;
      8'd124:  sbas_delay = 10'd237;
      8'd125:  sbas_delay = 10'd235;
      8'd126:  sbas_delay = 10'd886;
      8'd127:  sbas_delay = 10'd657;
      8'd128:  sbas_delay = 10'd634;
      8'd129:  sbas_delay = 10'd762;
      8'd130:  sbas_delay = 10'd355;
      8'd131:  sbas_delay = 10'd1012;
      8'd132:  sbas_delay = 10'd176;
      8'd133:  sbas_delay = 10'd603;
      8'd134:  sbas_delay = 10'd130;
      8'd135:  sbas_delay = 10'd359;
      8'd136:  sbas_delay = 10'd595;
      8'd137:  sbas_delay = 10'd68;
      8'd138:  sbas_delay = 10'd386;
      8'd139:  sbas_delay = 10'd797;
      8'd140:  sbas_delay = 10'd456;
      8'd141:  sbas_delay = 10'd499;
      8'd142:  sbas_delay = 10'd883;
      8'd143:  sbas_delay = 10'd307;
      8'd144:  sbas_delay = 10'd127;
      8'd145:  sbas_delay = 10'd211;
      8'd146:  sbas_delay = 10'd121;
      8'd147:  sbas_delay = 10'd118;
      8'd148:  sbas_delay = 10'd163;
      8'd149:  sbas_delay = 10'd628;
      8'd150:  sbas_delay = 10'd853;
      8'd151:  sbas_delay = 10'd484;
      8'd152:  sbas_delay = 10'd289;
      8'd153:  sbas_delay = 10'd811;
      8'd154:  sbas_delay = 10'd202;
      8'd155:  sbas_delay = 10'd1021;
      8'd156:  sbas_delay = 10'd463;
      8'd157:  sbas_delay = 10'd568;
      8'd158:  sbas_delay = 10'd904;
      default: sbas_delay = 10'd0;
    endcase
  end

  wire is_gps = (gps_taps != 8'd0);
  wire is_sbas = (sbas_delay != 10'd0);

  assign prn_known = is_gps || is_sbas;

  // G2 stage 1 to 10 as a phase-selector tap
  function g2_stage;
    input [9:0] register;
    input [3:0] stage;
    integer k;
    begin
      g2_stage = 1'b0;
      for (k = 1; k <= 10; k = k + 1) begin
        if (stage == k[3:0]) begin
          g2_stage = register[k-1];
        end
      end
    end
  endfunction

  // engine state
  reg [1:0] state_reg;
  reg [9:0] g1_reg;
  reg [9:0] g2_reg;
  reg use_taps_reg;
  reg [3:0] tap_a_reg;
  reg [3:0] tap_b_reg;
  reg [9:0] steps_reg;
  reg [9:0] chip_reg;
  reg [5:0] bit_reg;
  reg [3:0] word_reg;
  reg [`CPG_TARGET_W-1:0] target_reg;
  reg [`CPG_CODE_WORD_W-1:0] data_reg;

  wire start = start_valid && (state_reg == STATE_IDLE) && prn_known;
  wire g1_feedback = g1_reg[2] ^ g1_reg[9];
  wire g2_feedback = g2_reg[1] ^ g2_reg[2] ^ g2_reg[5] ^ g2_reg[7] ^ g2_reg[8] ^ g2_reg[9];
  wire g2_tapped = g2_stage(g2_reg, tap_a_reg) ^ g2_stage(g2_reg, tap_b_reg);
  wire chip = g1_reg[9] ^ (use_taps_reg ? g2_tapped : g2_reg[9]);
  wire word_full = (bit_reg == 6'd63) || (chip_reg == LAST_CHIP);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (start) begin
            state_reg <= is_sbas ? STATE_PREROLL : STATE_CHIPS;
          end
        end
        STATE_PREROLL: begin
          if (steps_reg == 10'd1) begin
            state_reg <= STATE_CHIPS;
          end
        end
        STATE_CHIPS: begin
          if (word_full) begin
            state_reg <= STATE_WRITE;
          end
        end
        default: begin
          if (mem_ready) begin
            state_reg <= (word_reg == LAST_WORD) ? STATE_IDLE : STATE_CHIPS;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    case (state_reg)
      STATE_IDLE: begin
        g1_reg       <= 10'h3ff;
        g2_reg       <= 10'h3ff;
        use_taps_reg <= is_gps;
        tap_a_reg    <= gps_taps[7:4];
        tap_b_reg    <= gps_taps[3:0];
        steps_reg    <= LAST_CHIP + 1'b1 - sbas_delay;
        chip_reg     <= 10'd0;
        bit_reg      <= 6'd0;
        word_reg     <= 4'd0;
        target_reg   <= start_target;
        data_reg     <= {`CPG_CODE_WORD_W{1'b0}};
      end
      STATE_PREROLL: begin
        g2_reg    <= {g2_reg[8:0], g2_feedback};
        steps_reg <= steps_reg - 1'b1;
      end
      STATE_CHIPS: begin
        g1_reg            <= {g1_reg[8:0], g1_feedback};
        g2_reg            <= {g2_reg[8:0], g2_feedback};
        data_reg[bit_reg] <= chip;
        bit_reg           <= bit_reg + 1'b1;
        chip_reg          <= chip_reg + 1'b1;
      end
      default: begin
        if (mem_ready) begin
          word_reg <= word_reg + 1'b1;
          data_reg <= {`CPG_CODE_WORD_W{1'b0}};
        end
      end
    endcase
  end

  assign busy       = (state_reg != STATE_IDLE);
  assign finish     = mem_valid && mem_ready && (word_reg == LAST_WORD);
  assign mem_valid  = (state_reg == STATE_WRITE);
  assign mem_target = target_reg;
  assign mem_word   = {4'd0, word_reg};
  assign mem_wdata  = data_reg;

endmodule
