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

// FE_CTRL and FE_STATUS bits
`define CPG_FE_CTRL_CAPTURE 0
`define CPG_FE_STATUS_CAPTURING 0
`define CPG_FE_STATUS_CROSSING_RESET 1
`define CPG_FE_STATUS_COUNT_KNOWN 2

// event synchronizer depth, also the tag correction
`define CPG_FE_EVENT_SYNC_STAGES 2

`endif
