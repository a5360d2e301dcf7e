// FE crossing entry and register offsets
`ifndef CPG_FE_DEFS_VH
`define CPG_FE_DEFS_VH

// sample FIFO entry
`define CPG_FE_ENTRY_W 83
`define CPG_FE_E_COUNT 63:0
`define CPG_FE_E_L1_VALID 64
`define CPG_FE_E_L1_I 68:65
`define CPG_FE_E_L1_Q 72:69
`define CPG_FE_E_L5_VALID 73
`define CPG_FE_E_L5_I 77:74
`define CPG_FE_E_L5_Q 81:78
`define CPG_FE_E_RESTART 82

// register offsets within the region
`define CPG_FE_OFFSET_W 8
`define CPG_FE_R_CTRL 8'h00
`define CPG_FE_R_STATUS 8'h04
`define CPG_FE_R_MISSING_L1 8'h08
`define CPG_FE_R_MISSING_L5 8'h0c
`define CPG_FE_R_GAP 8'h10
`define CPG_FE_R_DROPPED 8'h14
`define CPG_FE_R_COUNT_LO 8'h18
`define CPG_FE_R_COUNT_HI 8'h1c
`define CPG_FE_R_STATS_CTRL 8'h20
`define CPG_FE_R_STATS_HELD 8'h24
`define CPG_FE_R_STATS_LOST_L1 8'h28
`define CPG_FE_R_STATS_LOST_L5 8'h2c

// FE_CTRL and FE_STATUS bits
`define CPG_FE_CTRL_CAPTURE 0
`define CPG_FE_STATUS_CAPTURING 0
`define CPG_FE_STATUS_CROSSING_RESET 1
`define CPG_FE_STATUS_COUNT_KNOWN 2

// FE_STATS_CTRL fields
`define CPG_FE_STATS_EN 0
`define CPG_FE_STATS_LOG2 12:8
`define CPG_FE_STATS_LOG2_W 5
`define CPG_FE_STATS_LOG2_MIN 5'd12
`define CPG_FE_STATS_LOG2_MAX 5'd24
`define CPG_FE_STATS_LOG2_RESET 5'd12

// statistics widths, enough for a window of 2^24 samples
`define CPG_FE_STATS_BANDS 2
`define CPG_FE_STATS_SEQ_W 32
`define CPG_FE_STATS_TALLY_W 25
`define CPG_FE_STATS_SUM_W 29
`define CPG_FE_STATS_SQUARE_W 32
`define CPG_FE_STATS_CROSS_W 33
`define CPG_FE_STATS_BINS 16

// bank word index (address bits 7:2); histogram I at 16 to 31, Q at 32 to 47
`define CPG_FE_BANK_WORD_W 6
`define CPG_FE_B_SEQ 6'd0
`define CPG_FE_B_START_LO 6'd1
`define CPG_FE_B_START_HI 6'd2
`define CPG_FE_B_PRESENT 6'd3
`define CPG_FE_B_MISSING 6'd4
`define CPG_FE_B_SUM_I 6'd5
`define CPG_FE_B_SUM_Q 6'd6
`define CPG_FE_B_SUM_II 6'd7
`define CPG_FE_B_SUM_QQ 6'd8
`define CPG_FE_B_SUM_IQ_LO 6'd9
`define CPG_FE_B_SUM_IQ_HI 6'd10
`define CPG_FE_B_GROUP_HIST_I 2'b01
`define CPG_FE_B_GROUP_HIST_Q 2'b10

// event synchronizer depth, also the tag correction
`define CPG_FE_EVENT_SYNC_STAGES 2

`endif
