// cpg_pred register offsets and queue sizes
`ifndef CPG_PRED_DEFS_VH
`define CPG_PRED_DEFS_VH

// registers (word offsets within 0x0600)
`define CPG_PREG_W 6
`define CPG_PREG_FETCH_COUNT 6'h00
`define CPG_PREG_ENTRY_COUNT 6'h01
`define CPG_PREG_ERROR_COUNT 6'h02
`define CPG_PREG_LEVEL_TARGET 6'h03
`define CPG_PREG_LEVEL 6'h04

// LEVEL fields
`define CPG_PLEVEL_COUNT 2:0
`define CPG_PLEVEL_FETCH 8
`define CPG_PLEVEL_WAIT 9

// queue of next segments per target
`define CPG_PRED_QUEUE_LOG2 2
`define CPG_PRED_QUEUE_DEPTH 4
`define CPG_PRED_COUNT_W 3

// a target whose ring ran dry waits this many cycles (log2) before it is asked again
`define CPG_PRED_RETRY_LOG2 10
`define CPG_PRED_INFLIGHT 4

`endif
