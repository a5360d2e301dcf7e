// Twiddle table: round(16384 cos(2 pi t / 1024)) and the sine, from a
// quarter-wave table of 257 entries. One lookup per cycle, one cycle latency.
module cpg_acqpost_twiddle (
    input clk,

    input  [ 9:0] index,
    output [15:0] cos_value,
    output [15:0] sin_value
);

  // quarter wave, entry f for angle 2 pi f / 1024
  function [14:0] quarter_value;
    input [8:0] f;
    begin
      case (f)
        9'd0: quarter_value = 15'd16384;
        9'd1: quarter_value = 15'd16384;
        9'd2: quarter_value = 15'd16383;
        9'd3: quarter_value = 15'd16381;
        9'd4: quarter_value = 15'd16379;
        9'd5: quarter_value = 15'd16376;
        9'd6: quarter_value = 15'd16373;
        9'd7: quarter_value = 15'd16369;
        9'd8: quarter_value = 15'd16364;
        9'd9: quarter_value = 15'd16359;
        9'd10: quarter_value = 15'd16353;
        9'd11: quarter_value = 15'd16347;
        9'd12: quarter_value = 15'd16340;
        9'd13: quarter_value = 15'd16332;
        9'd14: quarter_value = 15'd16324;
        9'd15: quarter_value = 15'd16315;
        9'd16: quarter_value = 15'd16305;
        9'd17: quarter_value = 15'd16295;
        9'd18: quarter_value = 15'd16284;
        9'd19: quarter_value = 15'd16273;
        9'd20: quarter_value = 15'd16261;
        9'd21: quarter_value = 15'd16248;
        9'd22: quarter_value = 15'd16235;
        9'd23: quarter_value = 15'd16221;
        9'd24: quarter_value = 15'd16207;
        9'd25: quarter_value = 15'd16192;
        9'd26: quarter_value = 15'd16176;
        9'd27: quarter_value = 15'd16160;
        9'd28: quarter_value = 15'd16143;
        9'd29: quarter_value = 15'd16125;
        9'd30: quarter_value = 15'd16107;
        9'd31: quarter_value = 15'd16088;
        9'd32: quarter_value = 15'd16069;
        9'd33: quarter_value = 15'd16049;
        9'd34: quarter_value = 15'd16029;
        9'd35: quarter_value = 15'd16008;
        9'd36: quarter_value = 15'd15986;
        9'd37: quarter_value = 15'd15964;
        9'd38: quarter_value = 15'd15941;
        9'd39: quarter_value = 15'd15917;
        9'd40: quarter_value = 15'd15893;
        9'd41: quarter_value = 15'd15868;
        9'd42: quarter_value = 15'd15843;
        9'd43: quarter_value = 15'd15817;
        9'd44: quarter_value = 15'd15791;
        9'd45: quarter_value = 15'd15763;
        9'd46: quarter_value = 15'd15736;
        9'd47: quarter_value = 15'd15707;
        9'd48: quarter_value = 15'd15679;
        9'd49: quarter_value = 15'd15649;
        9'd50: quarter_value = 15'd15619;
        9'd51: quarter_value = 15'd15588;
        9'd52: quarter_value = 15'd15557;
        9'd53: quarter_value = 15'd15525;
        9'd54: quarter_value = 15'd15493;
        9'd55: quarter_value = 15'd15460;
        9'd56: quarter_value = 15'd15426;
        9'd57: quarter_value = 15'd15392;
        9'd58: quarter_value = 15'd15357;
        9'd59: quarter_value = 15'd15322;
        9'd60: quarter_value = 15'd15286;
        9'd61: quarter_value = 15'd15250;
        9'd62: quarter_value = 15'd15213;
        9'd63: quarter_value = 15'd15175;
        9'd64: quarter_value = 15'd15137;
        9'd65: quarter_value = 15'd15098;
        9'd66: quarter_value = 15'd15059;
        9'd67: quarter_value = 15'd15019;
        9'd68: quarter_value = 15'd14978;
        9'd69: quarter_value = 15'd14937;
        9'd70: quarter_value = 15'd14896;
        9'd71: quarter_value = 15'd14854;
        9'd72: quarter_value = 15'd14811;
        9'd73: quarter_value = 15'd14768;
        9'd74: quarter_value = 15'd14724;
        9'd75: quarter_value = 15'd14680;
        9'd76: quarter_value = 15'd14635;
        9'd77: quarter_value = 15'd14589;
        9'd78: quarter_value = 15'd14543;
        9'd79: quarter_value = 15'd14497;
        9'd80: quarter_value = 15'd14449;
        9'd81: quarter_value = 15'd14402;
        9'd82: quarter_value = 15'd14354;
        9'd83: quarter_value = 15'd14305;
        9'd84: quarter_value = 15'd14256;
        9'd85: quarter_value = 15'd14206;
        9'd86: quarter_value = 15'd14155;
        9'd87: quarter_value = 15'd14104;
        9'd88: quarter_value = 15'd14053;
        9'd89: quarter_value = 15'd14001;
        9'd90: quarter_value = 15'd13949;
        9'd91: quarter_value = 15'd13896;
        9'd92: quarter_value = 15'd13842;
        9'd93: quarter_value = 15'd13788;
        9'd94: quarter_value = 15'd13733;
        9'd95: quarter_value = 15'd13678;
        9'd96: quarter_value = 15'd13623;
        9'd97: quarter_value = 15'd13567;
        9'd98: quarter_value = 15'd13510;
        9'd99: quarter_value = 15'd13453;
        9'd100: quarter_value = 15'd13395;
        9'd101: quarter_value = 15'd13337;
        9'd102: quarter_value = 15'd13279;
        9'd103: quarter_value = 15'd13219;
        9'd104: quarter_value = 15'd13160;
        9'd105: quarter_value = 15'd13100;
        9'd106: quarter_value = 15'd13039;
        9'd107: quarter_value = 15'd12978;
        9'd108: quarter_value = 15'd12916;
        9'd109: quarter_value = 15'd12854;
        9'd110: quarter_value = 15'd12792;
        9'd111: quarter_value = 15'd12729;
        9'd112: quarter_value = 15'd12665;
        9'd113: quarter_value = 15'd12601;
        9'd114: quarter_value = 15'd12537;
        9'd115: quarter_value = 15'd12472;
        9'd116: quarter_value = 15'd12406;
        9'd117: quarter_value = 15'd12340;
        9'd118: quarter_value = 15'd12274;
        9'd119: quarter_value = 15'd12207;
        9'd120: quarter_value = 15'd12140;
        9'd121: quarter_value = 15'd12072;
        9'd122: quarter_value = 15'd12004;
        9'd123: quarter_value = 15'd11935;
        9'd124: quarter_value = 15'd11866;
        9'd125: quarter_value = 15'd11797;
        9'd126: quarter_value = 15'd11727;
        9'd127: quarter_value = 15'd11656;
        9'd128: quarter_value = 15'd11585;
        9'd129: quarter_value = 15'd11514;
        9'd130: quarter_value = 15'd11442;
        9'd131: quarter_value = 15'd11370;
        9'd132: quarter_value = 15'd11297;
        9'd133: quarter_value = 15'd11224;
        9'd134: quarter_value = 15'd11151;
        9'd135: quarter_value = 15'd11077;
        9'd136: quarter_value = 15'd11003;
        9'd137: quarter_value = 15'd10928;
        9'd138: quarter_value = 15'd10853;
        9'd139: quarter_value = 15'd10778;
        9'd140: quarter_value = 15'd10702;
        9'd141: quarter_value = 15'd10625;
        9'd142: quarter_value = 15'd10549;
        9'd143: quarter_value = 15'd10471;
        9'd144: quarter_value = 15'd10394;
        9'd145: quarter_value = 15'd10316;
        9'd146: quarter_value = 15'd10238;
        9'd147: quarter_value = 15'd10159;
        9'd148: quarter_value = 15'd10080;
        9'd149: quarter_value = 15'd10001;
        9'd150: quarter_value = 15'd9921;
        9'd151: quarter_value = 15'd9841;
        9'd152: quarter_value = 15'd9760;
        9'd153: quarter_value = 15'd9679;
        9'd154: quarter_value = 15'd9598;
        9'd155: quarter_value = 15'd9516;
        9'd156: quarter_value = 15'd9434;
        9'd157: quarter_value = 15'd9352;
        9'd158: quarter_value = 15'd9269;
        9'd159: quarter_value = 15'd9186;
        9'd160: quarter_value = 15'd9102;
        9'd161: quarter_value = 15'd9019;
        9'd162: quarter_value = 15'd8935;
        9'd163: quarter_value = 15'd8850;
        9'd164: quarter_value = 15'd8765;
        9'd165: quarter_value = 15'd8680;
        9'd166: quarter_value = 15'd8595;
        9'd167: quarter_value = 15'd8509;
        9'd168: quarter_value = 15'd8423;
        9'd169: quarter_value = 15'd8337;
        9'd170: quarter_value = 15'd8250;
        9'd171: quarter_value = 15'd8163;
        9'd172: quarter_value = 15'd8076;
        9'd173: quarter_value = 15'd7988;
        9'd174: quarter_value = 15'd7900;
        9'd175: quarter_value = 15'd7812;
        9'd176: quarter_value = 15'd7723;
        9'd177: quarter_value = 15'd7635;
        9'd178: quarter_value = 15'd7545;
        9'd179: quarter_value = 15'd7456;
        9'd180: quarter_value = 15'd7366;
        9'd181: quarter_value = 15'd7276;
        9'd182: quarter_value = 15'd7186;
        9'd183: quarter_value = 15'd7096;
        9'd184: quarter_value = 15'd7005;
        9'd185: quarter_value = 15'd6914;
        9'd186: quarter_value = 15'd6823;
        9'd187: quarter_value = 15'd6731;
        9'd188: quarter_value = 15'd6639;
        9'd189: quarter_value = 15'd6547;
        9'd190: quarter_value = 15'd6455;
        9'd191: quarter_value = 15'd6363;
        9'd192: quarter_value = 15'd6270;
        9'd193: quarter_value = 15'd6177;
        9'd194: quarter_value = 15'd6084;
        9'd195: quarter_value = 15'd5990;
        9'd196: quarter_value = 15'd5897;
        9'd197: quarter_value = 15'd5803;
        9'd198: quarter_value = 15'd5708;
        9'd199: quarter_value = 15'd5614;
        9'd200: quarter_value = 15'd5520;
        9'd201: quarter_value = 15'd5425;
        9'd202: quarter_value = 15'd5330;
        9'd203: quarter_value = 15'd5235;
        9'd204: quarter_value = 15'd5139;
        9'd205: quarter_value = 15'd5044;
        9'd206: quarter_value = 15'd4948;
        9'd207: quarter_value = 15'd4852;
        9'd208: quarter_value = 15'd4756;
        9'd209: quarter_value = 15'd4660;
        9'd210: quarter_value = 15'd4563;
        9'd211: quarter_value = 15'd4467;
        9'd212: quarter_value = 15'd4370;
        9'd213: quarter_value = 15'd4273;
        9'd214: quarter_value = 15'd4176;
        9'd215: quarter_value = 15'd4078;
        9'd216: quarter_value = 15'd3981;
        9'd217: quarter_value = 15'd3883;
        9'd218: quarter_value = 15'd3786;
        9'd219: quarter_value = 15'd3688;
        9'd220: quarter_value = 15'd3590;
        9'd221: quarter_value = 15'd3492;
        9'd222: quarter_value = 15'd3393;
        9'd223: quarter_value = 15'd3295;
        9'd224: quarter_value = 15'd3196;
        9'd225: quarter_value = 15'd3098;
        9'd226: quarter_value = 15'd2999;
        9'd227: quarter_value = 15'd2900;
        9'd228: quarter_value = 15'd2801;
        9'd229: quarter_value = 15'd2702;
        9'd230: quarter_value = 15'd2603;
        9'd231: quarter_value = 15'd2503;
        9'd232: quarter_value = 15'd2404;
        9'd233: quarter_value = 15'd2305;
        9'd234: quarter_value = 15'd2205;
        9'd235: quarter_value = 15'd2105;
        9'd236: quarter_value = 15'd2006;
        9'd237: quarter_value = 15'd1906;
        9'd238: quarter_value = 15'd1806;
        9'd239: quarter_value = 15'd1706;
        9'd240: quarter_value = 15'd1606;
        9'd241: quarter_value = 15'd1506;
        9'd242: quarter_value = 15'd1406;
        9'd243: quarter_value = 15'd1306;
        9'd244: quarter_value = 15'd1205;
        9'd245: quarter_value = 15'd1105;
        9'd246: quarter_value = 15'd1005;
        9'd247: quarter_value = 15'd904;
        9'd248: quarter_value = 15'd804;
        9'd249: quarter_value = 15'd704;
        9'd250: quarter_value = 15'd603;
        9'd251: quarter_value = 15'd503;
        9'd252: quarter_value = 15'd402;
        9'd253: quarter_value = 15'd302;
        9'd254: quarter_value = 15'd201;
        9'd255: quarter_value = 15'd101;
        9'd256: quarter_value = 15'd0;
        default: quarter_value = 15'd0;
      endcase
    end
  endfunction

  wire [ 1:0] quadrant = index[9:8];
  wire [ 8:0] angle = {1'b0, index[7:0]};
  wire [ 8:0] mirror = 9'd256 - angle;
  wire [14:0] near = quarter_value(angle);
  wire [14:0] far = quarter_value(mirror);

  reg  [15:0] cos_reg;
  reg  [15:0] sin_reg;

  always @(posedge clk) begin
    case (quadrant)
      2'd0: begin
        cos_reg <= {1'b0, near};
        sin_reg <= {1'b0, far};
      end
      2'd1: begin
        cos_reg <= -{1'b0, far};
        sin_reg <= {1'b0, near};
      end
      2'd2: begin
        cos_reg <= -{1'b0, near};
        sin_reg <= -{1'b0, far};
      end
      default: begin
        cos_reg <= {1'b0, far};
        sin_reg <= -{1'b0, near};
      end
    endcase
  end

  assign cos_value = cos_reg;
  assign sin_value = sin_reg;

endmodule
