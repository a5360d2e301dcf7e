// Mitigation chain widths, fields, modes and register offsets
`ifndef CPG_FE_MIT_DEFS_VH
`define CPG_FE_MIT_DEFS_VH

// pacing and delay
`define CPG_MIT_PACE 6
`define CPG_MIT_DELAY 15
`define CPG_MIT_DELAY_W 4

// number formats
`define CPG_MIT_CODE_W 4
`define CPG_MIT_LEVEL_W 5
`define CPG_MIT_MAG_W 9
`define CPG_MIT_X_W 16
`define CPG_MIT_X_FRAC 8
`define CPG_MIT_D_W 24
`define CPG_MIT_Z_W 24
`define CPG_MIT_Z_FRAC 22
`define CPG_MIT_P_W 25
`define CPG_MIT_ZP_W 16
`define CPG_MIT_ZP_SHIFT 8
`define CPG_MIT_ZMAG_W 46
`define CPG_MIT_ZMAG_ONE 46'h1000_0000_0000
`define CPG_MIT_GAIN_W 12
`define CPG_MIT_GAIN_ONE 12'd256
`define CPG_MIT_GAIN_MAX 12'd4095
`define CPG_MIT_GAIN_STEP_SHIFT 5
`define CPG_MIT_REQ_SHIFT 17
`define CPG_MIT_CODE_MIN -8
`define CPG_MIT_CODE_MAX 7

// configuration fields
`define CPG_MIT_PRE_W 4
`define CPG_MIT_POST_W 10
`define CPG_MIT_THRESHOLD_W 9
`define CPG_MIT_RUN_W 16
`define CPG_MIT_MODE_W 2
`define CPG_MIT_K_W 4
`define CPG_MIT_M_W 6
`define CPG_MIT_DETECT_W 16
`define CPG_MIT_TARGET_W 8
`define CPG_MIT_MIN_W 12
`define CPG_MIT_BLOCK_W 32

`define CPG_MIT_K_MIN 4'd2
`define CPG_MIT_K_MAX 4'd8
`define CPG_MIT_M_MIN 6'd6
`define CPG_MIT_M_MAX 6'd40
`define CPG_MIT_THRESHOLD_MIN 9'd2
`define CPG_MIT_THRESHOLD_MAX 9'd450
`define CPG_MIT_MIN_MAX 12'd2048
`define CPG_MIT_DETECT_SHIFT 28

// notch modes
`define CPG_MIT_MODE_OFF 2'd0
`define CPG_MIT_MODE_ADAPT 2'd1
`define CPG_MIT_MODE_FIXED 2'd2

// block sizes in counts, as log2
`define CPG_MIT_L1_BLOCK_LOG2 11
`define CPG_MIT_L5_BLOCK_LOG2 10

// block summary bits
`define CPG_MIT_SUMMARY_W 4
`define CPG_MIT_SUM_BLANKED 0
`define CPG_MIT_SUM_NOTCH0 1
`define CPG_MIT_SUM_NOTCH1 2
`define CPG_MIT_SUM_OVERLOAD 3

// register region: L1 at 0x8000, L5 at 0x8100, the band in address bit 8
`define CPG_MIT_REGION_BIT 15
`define CPG_MIT_BAND_BIT 8
`define CPG_MIT_OFFSET_W 8

// staged configuration; the configuration in force reads at offset + 0x40
`define CPG_MIT_R_BLANK_CTRL 8'h00
`define CPG_MIT_R_BLANK_THRESHOLD 8'h04
`define CPG_MIT_R_BLANK_RUN 8'h08
`define CPG_MIT_R_NOTCH0_CTRL 8'h10
`define CPG_MIT_R_NOTCH0_Z 8'h14
`define CPG_MIT_R_NOTCH0_DETECT 8'h18
`define CPG_MIT_R_NOTCH1_CTRL 8'h20
`define CPG_MIT_R_NOTCH1_Z 8'h24
`define CPG_MIT_R_NOTCH1_DETECT 8'h28
`define CPG_MIT_R_REQUANT_CTRL 8'h30
`define CPG_MIT_R_REQUANT_AUTO 8'h34
`define CPG_MIT_R_APPLY 8'h38
`define CPG_MIT_R_APPLY_STATUS 8'h3c
`define CPG_MIT_R_FORCE_OFFSET 8'h40
`define CPG_MIT_R_FORCE_BLOCK 8'h78

// status
`define CPG_MIT_R_BLANKED 8'h80
`define CPG_MIT_R_PULSES 8'h84
`define CPG_MIT_R_OVERLOADS 8'h88
`define CPG_MIT_R_STATUS 8'h8c
`define CPG_MIT_R_NOTCH0_STATE_Z 8'h90
`define CPG_MIT_R_NOTCH0_ZMAG 8'h94
`define CPG_MIT_R_NOTCH0_REFUSED 8'h98
`define CPG_MIT_R_NOTCH0_SAT 8'h9c
`define CPG_MIT_R_NOTCH1_STATE_Z 8'ha0
`define CPG_MIT_R_NOTCH1_ZMAG 8'ha4
`define CPG_MIT_R_NOTCH1_REFUSED 8'ha8
`define CPG_MIT_R_NOTCH1_SAT 8'hac
`define CPG_MIT_R_GAIN 8'hb0
`define CPG_MIT_R_REQUANT_SAT 8'hb4

// register fields
`define CPG_MIT_F_BLANK_EN 0
`define CPG_MIT_F_PRE 11:8
`define CPG_MIT_F_POST 25:16
`define CPG_MIT_F_THRESHOLD 8:0
`define CPG_MIT_F_MAX_RUN 15:0
`define CPG_MIT_F_RELEASE 31:16
`define CPG_MIT_F_MODE 1:0
`define CPG_MIT_F_K 7:4
`define CPG_MIT_F_M 13:8
`define CPG_MIT_F_ZP_RE 15:0
`define CPG_MIT_F_ZP_IM 31:16
`define CPG_MIT_F_DETECT_ON 15:0
`define CPG_MIT_F_DETECT_OFF 31:16
`define CPG_MIT_F_AUTO 0
`define CPG_MIT_F_GAIN 15:4
`define CPG_MIT_F_TARGET 7:0
`define CPG_MIT_F_MIN 27:16
`define CPG_MIT_S_PENDING 0
`define CPG_MIT_S_REFUSED 1
`define CPG_MIT_S_CANCELLED 2
`define CPG_MIT_S_FORCED 3
`define CPG_MIT_S_APPLIED0 0
`define CPG_MIT_S_APPLIED1 1
`define CPG_MIT_S_OPEN 2
`define CPG_MIT_S_HOLD 3

// reset values
`define CPG_MIT_RESET_BLANK_CTRL 32'h0000_0000
`define CPG_MIT_RESET_THRESHOLD 9'd200
`define CPG_MIT_RESET_BLANK_RUN 32'h0100_1000
`define CPG_MIT_RESET_NOTCH_CTRL 32'h0000_1660
`define CPG_MIT_RESET_NOTCH_Z 32'h0000_0000
`define CPG_MIT_RESET_DETECT 32'h4000_8000
`define CPG_MIT_RESET_REQUANT_CTRL 32'h0000_1000
`define CPG_MIT_RESET_REQUANT_AUTO 32'h0200_0040

// stream statistics source bits in FE_STATS_CTRL
`define CPG_FE_STATS_SOURCE_L1 16
`define CPG_FE_STATS_SOURCE_L5 17

// pulse blanker latency and window states
`define CPG_MIT_BLANK_LATENCY 2
`define CPG_MIT_BLANK_STATE_W 2
`define CPG_MIT_BLANK_CLOSED 2'd0
`define CPG_MIT_BLANK_OPEN 2'd1
`define CPG_MIT_BLANK_HOLD 2'd2

// register block: word index of the staged set, write masks of its fields
`define CPG_MIT_WORD_W 4
`define CPG_MIT_WORDS 14
`define CPG_MIT_MASK_BLANK_CTRL 32'h03ff_0f01
`define CPG_MIT_MASK_THRESHOLD 32'h0000_01ff
`define CPG_MIT_MASK_NOTCH_CTRL 32'h0000_3ff3
`define CPG_MIT_MASK_REQUANT_CTRL 32'h0000_fff1
`define CPG_MIT_MASK_REQUANT_AUTO 32'h0fff_00ff
`define CPG_MIT_MODE_REFUSED 2'd3
`define CPG_MIT_ZP_LIMIT 32'h1000_0000
`define CPG_MIT_STATE_Z_W 16
`define CPG_MIT_ZMAG_SHIFT 14
`define CPG_MIT_PACE_W 3

// requantizer latency and block sums (8 S - TARGET n over one L1 block)
`define CPG_MIT_REQUANT_LATENCY 3
`define CPG_MIT_REQ_COUNT_W 12
`define CPG_MIT_REQ_DIFF_W 20
`define CPG_MIT_REQ_SAT_W 2

// chain latency from the count that pushes an entry out of the delay line
`define CPG_MIT_CHAIN_LATENCY (`CPG_MIT_BLANK_LATENCY + 2 * `CPG_MIT_NOTCH_LATENCY + `CPG_MIT_REQUANT_LATENCY + 1)

// chain sideband: the count's flags, then its raw codes, overload mark and
// stage applied states after the blanker, with the caller's bits on top
`define CPG_MIT_SB_RESTART 0
`define CPG_MIT_SB_SWITCH 1
`define CPG_MIT_SB_BLOCK_START 2
`define CPG_MIT_SB_BLOCK_END 3
`define CPG_MIT_SB_FLAGS_W 4
`define CPG_MIT_SB_RAW_I 7:4
`define CPG_MIT_SB_RAW_Q 11:8
`define CPG_MIT_SB_OVERLOAD 12
`define CPG_MIT_SB_APPLIED0 13
`define CPG_MIT_SB_APPLIED1 14
`define CPG_MIT_SB_STAGE_W 15

// notch stage latencies, of out_* and of the state outputs (applied, z,
// zmag), and its internal widths
`define CPG_MIT_NOTCH_LATENCY 11
`define CPG_MIT_NOTCH_STATE_LATENCY 6
`define CPG_MIT_NOTCH_SUM_W 49
`define CPG_MIT_NOTCH_SPLIT_W 12
`define CPG_MIT_NOTCH_ZC_W 43
`define CPG_MIT_NOTCH_SQUARE_W 45
`define CPG_MIT_NOTCH_SAT_W 3
`define CPG_MIT_NOTCH_SHIFT_W 4
`define CPG_MIT_NOTCH_M_OFFSET 6

`endif
