// Acquisition register offsets, fields, states and sizes
`ifndef CPG_ACQ_DEFS_VH
`define CPG_ACQ_DEFS_VH

// slot registers (word offsets within a slot's 64 bytes of 0x0800)
`define CPG_AREG_W 4
`define CPG_AREG_CTRL 4'h0
`define CPG_AREG_STATUS 4'h1
`define CPG_AREG_CONFIG 4'h2
`define CPG_AREG_START_BLOCK 4'h3
`define CPG_AREG_BIN_SPACING 4'h4
`define CPG_AREG_RATE_STEP 4'h5
`define CPG_AREG_FREQ_LO 4'h6
`define CPG_AREG_FREQ_HI 4'h7
`define CPG_AREG_RATE_LO 4'h8
`define CPG_AREG_RATE_HI 4'h9
`define CPG_AREG_CODE_FRAC 4'ha
`define CPG_AREG_CODE_CHIP 4'hb
`define CPG_AREG_CODE_PERIOD 4'hc
`define CPG_AREG_CODE_SEC 4'hd
`define CPG_AREG_SAT_MF 4'he
`define CPG_AREG_SAT_CELL 4'hf

// shared acqmf registers (byte offsets within 0x0800)
`define CPG_AREG_MF_BUSY 8'h80
`define CPG_AREG_MF_PASSES 8'h84

// CTRL bits
`define CPG_ACTRL_START 0
`define CPG_ACTRL_ABORT 1

// CONFIG fields
`define CPG_ACFG_BAND 0
`define CPG_ACFG_ASSIST 1
`define CPG_ACFG_MAP 2
`define CPG_ACFG_COH_LOG2 6:4
`define CPG_ACFG_NONCOH 13:8
`define CPG_ACFG_MF_SHIFT 19:16
`define CPG_ACFG_FE_SHIFT 27:24

// slot states
`define CPG_ASTATE_W 3
`define CPG_ASTATE_IDLE 3'd0
`define CPG_ASTATE_ARM 3'd1
`define CPG_ASTATE_WAIT 3'd2
`define CPG_ASTATE_SAMPLE 3'd3
`define CPG_ASTATE_FINISH 3'd4
`define CPG_ASTATE_STOP 3'd5

// search parameters handed from acqmf to acqpost at the start of a search
`define CPG_APARAM_W 720
`define CPG_APARAM_HEAD 639:0
`define CPG_APARAM_KAID 671:640
`define CPG_APARAM_MAP 672
`define CPG_APARAM_COH_LOG2 675:673
`define CPG_APARAM_NONCOH 681:676
`define CPG_APARAM_BAND 682
`define CPG_APARAM_SPARE 719:683

// record words of the seed head (bit ranges within the 640-bit head)
`define CPG_AREC_WORD0 31:0
`define CPG_AREC_NUMBER 15:0
`define CPG_AREC_STATUS 19:16
`define CPG_AREC_SLOT 20
`define CPG_AREC_BAND 21
`define CPG_AREC_MAP 22
`define CPG_AREC_SEG_LATE 23
`define CPG_AREC_COH_LOG2 26:24
`define CPG_AREC_ASSIST 27
`define CPG_AREC_START 63:32
`define CPG_AREC_WORD2 95:64
`define CPG_AREC_FLOOR 127:96
`define CPG_AREC_BIN 159:128
`define CPG_AREC_RATE_STEP 191:160
`define CPG_AREC_SAT 223:192

// matched filter
`define CPG_AMF_LANES 32
`define CPG_AMF_PASSES 16
`define CPG_AMF_ACC_W 20
`define CPG_APS_W 16
`define CPG_AHYP_W 9

// Read address copies of the L5 sample buffer, whose 40 macro rows then come
// in groups of five. The L1 buffer (4 rows) has one copy.
`define CPG_AMF_L5_ADDR_COPIES 8

// band constants
`define CPG_AL1_MS_SAMPLES 20460
`define CPG_AL5_MS_SAMPLES 40920
`define CPG_AL1_DECIM 10
`define CPG_AL5_DECIM 2
`define CPG_AL1_MS_PAIRS 1023
`define CPG_AL5_MS_PAIRS 10230

// replica ring in 64-value words
`define CPG_AREP_WORDS_SMALL 128
`define CPG_AREP_WORDS_LARGE 1024

`endif
