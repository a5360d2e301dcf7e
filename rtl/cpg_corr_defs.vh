// Correlator lane constants and context layouts
`ifndef CPG_CORR_DEFS_VH
`define CPG_CORR_DEFS_VH

// The lane correlates a sample this many samples after it generated its replica
`define CPG_CORR_LAG 31
`define CPG_CORR_HIST 64
`define CPG_CORR_HIST_SAVE 62
`define CPG_CORR_TURN_W 11
`define CPG_CORR_BLOCK_ID_W 54

// ring words: eight samples of {i, q}
`define CPG_CORR_RING_WORDS 512
`define CPG_CORR_RING_ADDR_W 9
`define CPG_CORR_WORDS_PER_BLOCK 128
`define CPG_CORR_META 8

// replica and carrier history as stored
`define CPG_CORR_RHIST_W 434
`define CPG_CORR_KHIST_W 186

// prediction context (written by the prep stage)
`define CPG_CTXA_W 434
`define CPG_CTXA_FREQ_P 63:0
`define CPG_CTXA_FREQ_O 127:64
`define CPG_CTXA_RATE_P 191:128
`define CPG_CTXA_RATE_O 255:192
`define CPG_CTXA_JERK 287:256
`define CPG_CTXA_CODE_SEG 319:288
`define CPG_CTXA_CODE_DLL 351:320
`define CPG_CTXA_CORR_SEQ0 359:352
`define CPG_CTXA_CORR_SEEN0 360
`define CPG_CTXA_CORR_SEQ1 368:361
`define CPG_CTXA_CORR_SEEN1 369
`define CPG_CTXA_CORR_BLOCK0 401:370
`define CPG_CTXA_CORR_BLOCK1 433:402

// running context (written at the end of every turn)
// A dump left open at the end of a turn closes within the first LAG + 1 samples of
// the next, so its turn count is kept in five bits and the context fills exactly
// six RAM columns of 256 bits.
`define CPG_CTXB_W 1536
`define CPG_CTXB_PHASE 95:0
`define CPG_CTXB_CODE_FRAC 135:96
`define CPG_CTXB_CODE_CHIP 149:136
`define CPG_CTXB_CODE_PERIOD 181:150
`define CPG_CTXB_SEC_INDEX 192:182
`define CPG_CTXB_SEC_INDEX_LSB 182
`define CPG_CTXB_SEC_INDEX_MSB 192
`define CPG_CTXB_PN 215:193
`define CPG_CTXB_ACC 647:216
`define CPG_CTXB_ACC_LSB 216
`define CPG_CTXB_RHIST 1081:648
`define CPG_CTXB_RHIST_LSB 648
`define CPG_CTXB_KHIST 1267:1082
`define CPG_CTXB_KHIST_LSB 1082
`define CPG_CTXB_PEND_VALID 1268
`define CPG_CTXB_PEND_TURN_W 5
`define CPG_CTXB_PEND_TURN 1273:1269
`define CPG_CTXB_PEND_INDEX 1337:1274
`define CPG_CTXB_PEND_PERIOD 1369:1338
`define CPG_CTXB_PEND_SEC 1370
`define CPG_CTXB_FLAG_INVALID 1371
`define CPG_CTXB_FLAG_OVERRUN 1372
`define CPG_CTXB_FLAG_LATE_CORR 1373
`define CPG_CTXB_FLAG_SEG_LATE 1374
`define CPG_CTXB_FLAG_PARTIAL 1375
`define CPG_CTXB_PEND_FREQ_O 1439:1376
`define CPG_CTXB_PEND_RATE_O 1503:1440
`define CPG_CTXB_PEND_CODE_DLL 1535:1504

// plan kinds
`define CPG_PLAN_SKIP 2'd0
`define CPG_PLAN_RUN 2'd1
`define CPG_PLAN_STOP 2'd2

`endif
