// Cooperstown-GNSS shared widths, fields, codes and register map
`ifndef CPG_DEFS_VH
`define CPG_DEFS_VH

// ---------------------------------------------------------------------------
// Build sizes
// ---------------------------------------------------------------------------
`define CPG_NUM_L1_CH 24
`define CPG_NUM_L5_CH 12
`define CPG_MAX_CH 36
`define CPG_NUM_SLOTS 2
`define CPG_MAX_TARGETS 38
`define CPG_MAX_LANES 4
`define CPG_CH_PER_L1_LANE 12
`define CPG_CH_PER_L5_LANE 6
`define CPG_CH_W 6
`define CPG_TARGET_W 6
`define CPG_LANE_W 2
`define CPG_SLOT_W 1

// bands
`define CPG_BAND_L1 1'b0
`define CPG_BAND_L5 1'b1

// ---------------------------------------------------------------------------
// Samples and time
// ---------------------------------------------------------------------------
`define CPG_FE_SAMPLE_W 4
`define CPG_L1_SAMPLE_W 6
`define CPG_L5_SAMPLE_W 5
`define CPG_TRK_SAMPLE_W 6
`define CPG_COUNT_W 64
`define CPG_INDEX_W 64
`define CPG_BLOCK_LOG2 10
`define CPG_BLOCK_LEN 1024
`define CPG_BLOCK_W 32
`define CPG_EPOCH_NUM_W 32
`define CPG_RING_BLOCKS 4
`define CPG_NOMINAL_SPS 40920000

// receiver time: whole seconds and sub-second nominal samples with a fraction
`define CPG_TIME_SEC_W 32
`define CPG_TIME_SUB_W 58
`define CPG_TIME_SUB_FRAC_W 32

// ---------------------------------------------------------------------------
// NCO formats (tracking samples of the band)
// ---------------------------------------------------------------------------
// carrier phase P: signed integer cycles and fraction
`define CPG_PHASE_INT_W 32
`define CPG_PHASE_FRAC_W 64
`define CPG_PHASE_W 96
// frequency F_p, F_o: signed, 2^-64 cycle per sample
`define CPG_FREQ_W 64
// rate R_p, R_o: signed, 2^-72 cycle per sample squared
`define CPG_RATE_W 64
`define CPG_RATE_SHIFT 8
// jerk J: signed, 2^-72 cycle per sample squared, added once per block
`define CPG_JERK_W 32
// code phase C: period count, chip index and fraction
`define CPG_PERIOD_W 32
`define CPG_CHIP_W 14
`define CPG_CODE_FRAC_W 40
`define CPG_CODE_PHASE_W 86
// code rate G: unsigned 2^-40 chip per sample; components signed; K_aid 2^-38
`define CPG_CODE_RATE_W 40
`define CPG_CODE_CORR_W 32
`define CPG_KAID_W 32
// record precision
`define CPG_REPORT_FRAC_W 32

// carrier table
`define CPG_CARRIER_INDEX_W 6
`define CPG_CARRIER_AMP_W 6

// replica weights
`define CPG_REPLICA_W 7
`define CPG_REPLICA_ONE 32
`define CPG_WEIGHT_W 6

// correlator
`define CPG_WIPE_W 13
`define CPG_ACC_W 36
`define CPG_NUM_TAPS 6
`define CPG_TAP_VE 0
`define CPG_TAP_E 1
`define CPG_TAP_P 2
`define CPG_TAP_L 3
`define CPG_TAP_VL 4
`define CPG_TAP_N 5
`define CPG_SPACING_W 5
`define CPG_PN_W 23

// code memory
`define CPG_CODE_MAX_CHIPS 10230
`define CPG_SEC_MAX_CHIPS 2048
`define CPG_CODE_WORD_W 64
`define CPG_CODE_WORDS_PRIMARY 160
`define CPG_CODE_WORDS_SECONDARY 32
`define CPG_CODE_WORDS_TARGET 192
`define CPG_CODE_WORD_ADDR_W 8
`define CPG_SEC_INDEX_W 11

// run number of a channel start, carried in dumps and corrections
`define CPG_RUN_W 8
`define CPG_SEQ_W 8

// ---------------------------------------------------------------------------
// Prediction segment (32-byte ring entry, two 128-bit beats)
// ---------------------------------------------------------------------------
`define CPG_SEG_W 256
`define CPG_SEG_START 63:0
`define CPG_SEG_FREQ 127:64
`define CPG_SEG_RATE 191:128
`define CPG_SEG_JERK 223:192
`define CPG_SEG_CODE 255:224

// ---------------------------------------------------------------------------
// Channel state words
// ---------------------------------------------------------------------------
// full NCO state at a block start (command mailbox, handover, context)
`define CPG_NCO_STATE_W 590
`define CPG_NCO_PHASE 95:0
`define CPG_NCO_FREQ_P 159:96
`define CPG_NCO_FREQ_O 223:160
`define CPG_NCO_RATE_P 287:224
`define CPG_NCO_RATE_O 351:288
`define CPG_NCO_JERK 383:352
`define CPG_NCO_CODE_SEG 415:384
`define CPG_NCO_CODE_DLL 447:416
`define CPG_NCO_CODE_PHASE 533:448
`define CPG_NCO_CODE_FRAC 487:448
`define CPG_NCO_CODE_CHIP 501:488
`define CPG_NCO_CODE_PERIOD 533:502
`define CPG_NCO_SEC_INDEX 544:534
`define CPG_NCO_PN 567:545
`define CPG_NCO_SPARE 589:568

// command mailbox entry (chan writes, lane reads)
`define CPG_CMD_NONE 2'd0
`define CPG_CMD_START 2'd1
`define CPG_CMD_STOP 2'd2
// loop commands only: a mode change
`define CPG_CMD_MODE 2'd3
`define CPG_CMD_W 640
`define CPG_CMD_SEQ 7:0
`define CPG_CMD_RUN 15:8
`define CPG_CMD_KIND 17:16
`define CPG_CMD_BLOCK 49:18
`define CPG_CMD_STATE 639:50

// loop correction entry (loop writes, lane reads)
`define CPG_CORR_W 192
`define CPG_CORR_SEQ 7:0
`define CPG_CORR_RUN 15:8
`define CPG_CORR_BLOCK 47:16
`define CPG_CORR_BLOCK_LSB 16
`define CPG_CORR_DFREQ 111:48
`define CPG_CORR_DRATE 159:112
`define CPG_CORR_DCODE 191:160
`define CPG_CORR_DRATE_W 48

// target configuration (gen owns, lanes and slots read)
`define CPG_TCFG_W 128
`define CPG_TCFG_CODE_LEN 13:0
`define CPG_TCFG_SEC_LEN 25:14
`define CPG_TCFG_BOC 26
`define CPG_TCFG_BAND 27
`define CPG_TCFG_KAID 63:32
`define CPG_TCFG_CODE_NOM 103:64
`define CPG_TCFG_SPARE 127:104

// ---------------------------------------------------------------------------
// Correlator dump (lane to loop)
// ---------------------------------------------------------------------------
`define CPG_DUMP_ACC_W 432
`define CPG_DUMP_W 752
`define CPG_DUMP_ACC 431:0
`define CPG_DUMP_CHANNEL 437:432
`define CPG_DUMP_RUN 445:438
`define CPG_DUMP_PERIOD 477:446
`define CPG_DUMP_EPOCH_INDEX 541:478
`define CPG_DUMP_BLOCK 573:542
`define CPG_DUMP_FLAGS 591:574
// dump flag bits (within CPG_DUMP_FLAGS)
`define CPG_DFLAG_INVALID 0
`define CPG_DFLAG_PARTIAL 1
`define CPG_DFLAG_OVERRUN 2
`define CPG_DFLAG_LATE_CORR 3
`define CPG_DFLAG_SEG_LATE 4
`define CPG_DFLAG_SEC_CHIP 5
`define CPG_DFLAG_BAND 6

// ---------------------------------------------------------------------------
// Measurement snapshot (lane to meas)
// ---------------------------------------------------------------------------
`define CPG_SNAP_W 256
`define CPG_SNAP_CHANNEL 5:0
`define CPG_SNAP_FLAGS 15:6
`define CPG_SNAP_EPOCH 47:16
`define CPG_SNAP_PERIOD 79:48
`define CPG_SNAP_CHIP 95:80
`define CPG_SNAP_CODE_FRAC 127:96
`define CPG_SNAP_CYCLES 159:128
`define CPG_SNAP_CARRIER_FRAC 191:160
`define CPG_SNAP_FREQ 223:192
`define CPG_SNAP_CODE_RATE 255:224
`define CPG_SFLAG_VALID 0
`define CPG_SFLAG_INVALID_BLOCK 1
`define CPG_SFLAG_SEG_LATE 2
`define CPG_SFLAG_LATE_CORR 3

// ---------------------------------------------------------------------------
// Loop status per channel (loop to chan and meas)
// ---------------------------------------------------------------------------
`define CPG_LSTAT_W 32
`define CPG_LSTAT_CN0 15:0
`define CPG_LSTAT_PHASE_LOCK 16
`define CPG_LSTAT_FREQ_LOCK 17
`define CPG_LSTAT_CODE_LOCK 18
`define CPG_LSTAT_BIT_SYNC 19
`define CPG_LSTAT_LOST 20
`define CPG_LSTAT_WIPE_MISMATCH 21
`define CPG_LSTAT_ASSIST_UNDERRUN 22
`define CPG_LSTAT_COSTAS 23

// loop modes set by chan
`define CPG_MODE_W 2
`define CPG_MODE_OFF 2'd0
`define CPG_MODE_FLL 2'd1
`define CPG_MODE_FLL_PLL 2'd2
`define CPG_MODE_PLL 2'd3

// channel states
`define CPG_CH_STATE_W 3
`define CPG_CH_IDLE 3'd0
`define CPG_CH_HANDOVER 3'd1
`define CPG_CH_PULL_IN 3'd2
`define CPG_CH_PLL_LOCK 3'd3
`define CPG_CH_TRACKING 3'd4
`define CPG_CH_LOST 3'd5
`define CPG_CH_ARMED 3'd6

// ---------------------------------------------------------------------------
// Epoch mark (time to meas)
// ---------------------------------------------------------------------------
`define CPG_EPOCH_W 200
`define CPG_EPOCH_NUMBER 31:0
`define CPG_EPOCH_COUNT 95:32
`define CPG_EPOCH_SEC 127:96
`define CPG_EPOCH_SUB 185:128
`define CPG_EPOCH_FLAGS 191:186
`define CPG_EPOCH_MIT 199:192
`define CPG_EPOCH_MIT_L1 195:192
`define CPG_EPOCH_MIT_L5 199:196
// epoch flag bits (within CPG_EPOCH_FLAGS)
`define CPG_EFLAG_TIME_VALID 0
`define CPG_EFLAG_FIRST 1
`define CPG_EFLAG_SKIPPED 2

// ---------------------------------------------------------------------------
// Internal register bus and interrupts
// ---------------------------------------------------------------------------
`define CPG_REG_ADDR_W 16
`define CPG_REG_DATA_W 32

// interrupt status bits
// Units other than the front end raise bits below CPG_IRQ_W on their event
// ports. The interrupt registers and the front end's port are CPG_IRQ_REG_W
// wide, with the mitigation bits above the others.
`define CPG_IRQ_W 20
`define CPG_IRQ_REG_W 22
`define CPG_IRQ_TIME_BREAK 0
`define CPG_IRQ_FE_LOSS 1
`define CPG_IRQ_LANE_OVERRUN 2
`define CPG_IRQ_LATE_CORR 3
`define CPG_IRQ_SEG_LATE 4
`define CPG_IRQ_ASSIST_UNDERRUN 5
`define CPG_IRQ_WIPE_MISMATCH 6
`define CPG_IRQ_RING_ERROR 7
`define CPG_IRQ_MEAS_RECORD 8
`define CPG_IRQ_MEAS_DROP 9
`define CPG_IRQ_SEARCH_DONE 10
`define CPG_IRQ_SEARCH_ERROR 11
`define CPG_IRQ_CHAN_STATE 12
`define CPG_IRQ_CHAN_CMD 13
`define CPG_IRQ_PPS 14
`define CPG_IRQ_EVENT 15
`define CPG_IRQ_STEER 16
`define CPG_IRQ_ACQ_SAT 17
`define CPG_IRQ_FE_STATS 18
`define CPG_IRQ_MIT_OVERLOAD 20
`define CPG_IRQ_MIT_NOTCH 21

// register regions (byte addresses)
`define CPG_REGION_GLOBAL 16'h0000
`define CPG_REGION_TIME 16'h0100
`define CPG_REGION_FE 16'h0200
`define CPG_REGION_CORR 16'h0300
`define CPG_REGION_LOOP 16'h0400
`define CPG_REGION_MEAS 16'h0500
`define CPG_REGION_PRED 16'h0600
`define CPG_REGION_GEN 16'h0700
`define CPG_REGION_ACQMF 16'h0800
`define CPG_REGION_ACQPOST 16'h0900
`define CPG_REGION_FE_STATS 16'h0a00
`define CPG_REGION_CHAN 16'h0c00
`define CPG_REGION_RING 16'h1000
`define CPG_REGION_TARGET 16'h3000
`define CPG_REGION_CHAN_CH 16'h4000
`define CPG_REGION_LOOP_CH 16'h6000
`define CPG_REGION_CORR_CH 16'h7000

// per-item strides
`define CPG_RING_STRIDE 32
`define CPG_TARGET_STRIDE 64
`define CPG_CHAN_CH_STRIDE 128
`define CPG_LOOP_CH_STRIDE 64
`define CPG_CORR_CH_STRIDE 32

// register clients of the bus, in decode order
`define CPG_NUM_REG_CLIENTS 10
`define CPG_RC_TIME 0
`define CPG_RC_FE 1
`define CPG_RC_CORR 2
`define CPG_RC_LOOP 3
`define CPG_RC_MEAS 4
`define CPG_RC_PRED 5
`define CPG_RC_GEN 6
`define CPG_RC_ACQMF 7
`define CPG_RC_ACQPOST 8
`define CPG_RC_CHAN 9

// ---------------------------------------------------------------------------
// Rings and DMA
// ---------------------------------------------------------------------------
`define CPG_RING_W 8
// ring id = kind * 64 + index
`define CPG_RING_KIND_PRED 2'd0
`define CPG_RING_KIND_ASSIST 2'd1
`define CPG_RING_KIND_OUT 2'd2
`define CPG_RING_PRED_BASE 8'd0
`define CPG_RING_ASSIST_BASE 8'd64
`define CPG_RING_MEAS 8'd128
`define CPG_RING_ACQ_RESULT 8'd129
`define CPG_RING_ACQ_MAP0 8'd130
`define CPG_RING_ACQ_MAP1 8'd131
`define CPG_NUM_OUT_RINGS 5

// entry sizes in 128-bit beats
`define CPG_PRED_ENTRY_BEATS 2
`define CPG_ASSIST_ENTRY_BEATS 1
`define CPG_ACQ_RESULT_BEATS 8
`define CPG_ACQ_MAP_BEATS 8192
`define CPG_MEAS_HEADER_BEATS 2
`define CPG_MEAS_ENTRY_BEATS 2

`define CPG_AXI_ADDR_W 40
`define CPG_AXI_DATA_W 128
`define CPG_AXI_STRB_W 16
`define CPG_AXI_ID_W 4
`define CPG_AXI_MAX_BURST 16
`define CPG_AXI_MAX_OUTSTANDING 4
`define CPG_AXIL_ADDR_W 16

// DMA read clients
`define CPG_NUM_RD_CLIENTS 4
`define CPG_RD_PRED 0
`define CPG_RD_LOOP 1
`define CPG_RD_ACQMF 2
`define CPG_RD_CHAN 3
`define CPG_RD_COUNT_W 5

// DMA write clients
`define CPG_NUM_WR_CLIENTS 3
`define CPG_WR_MEAS 0
`define CPG_WR_ACQ 1
`define CPG_WR_BEATS_W 14

// handover seed of one peak (acqpost result table to chan)
`define CPG_SEED_W 1024

// lookup clients
`define CPG_NUM_SEG_CLIENTS 7
`define CPG_SEG_CLIENT_SLOT0 4
`define CPG_SEG_CLIENT_CHAN 6
`define CPG_NUM_TCFG_CLIENTS 7
`define CPG_TCFG_CLIENT_SLOT0 4
`define CPG_TCFG_CLIENT_CHAN 6
`define CPG_NUM_CODE_CLIENTS 6
`define CPG_CODE_CLIENT_SLOT0 4

// search result and status codes
`define CPG_SEARCH_STATUS_W 4
`define CPG_SEARCH_OK 4'd0
`define CPG_SEARCH_DATA_LOST 4'd1
`define CPG_SEARCH_ASSIST_UNDERRUN 4'd2
`define CPG_SEARCH_ABORTED 4'd3
`define CPG_SEARCH_REFUSED_LATE 4'd4
`define CPG_SEARCH_TIME_BREAK 4'd5

// ---------------------------------------------------------------------------
// Vector-tracking aiding
// ---------------------------------------------------------------------------
// aiding word (channel register AIDING, loop word in force and pending word)
`define CPG_AID_W 4
`define CPG_AID_CODE 0
`define CPG_AID_CARRIER 2:1
`define CPG_AID_RECORD 3
`define CPG_CARRIER_SCALAR 2'd0
`define CPG_CARRIER_AIDED 2'd1
`define CPG_CARRIER_EXTERNAL 2'd2

// loop status bit: the integration ran with CODE or CARRIER not 0
`define CPG_LSTAT_AIDED 24

// offset part carried by a dump (the lane's state at the closing code epoch)
`define CPG_DUMP_FREQ_O 655:592
`define CPG_DUMP_RATE_O 719:656
`define CPG_DUMP_CODE_DLL 751:720

// discriminator record: 8 beats of 128 bits, 32-bit words little-endian
`define CPG_RING_DISC 8'd132
`define CPG_DREC_BEATS 8
`define CPG_DREC_W 1024
`define CPG_DREC_CHANNEL 5:0
`define CPG_DREC_RUN 15:8
`define CPG_DREC_SEQ 23:16
`define CPG_DREC_AIDING 27:24
`define CPG_DREC_GATE_PLL 28
`define CPG_DREC_GATE_FLL 29
`define CPG_DREC_GATE_DLL 30
`define CPG_DREC_FE_VALID 31
`define CPG_DREC_INT_LEN 36:32
`define CPG_DREC_MODE 38:37
`define CPG_DREC_WIPED 39
`define CPG_DREC_LOST 63:48
`define CPG_DREC_LSTAT 95:64
`define CPG_DREC_BLOCK 127:96
`define CPG_DREC_COUNT 191:128
`define CPG_DREC_PERIOD 223:192
`define CPG_DREC_PHI 255:224
`define CPG_DREC_FE 287:256
`define CPG_DREC_DISC_CODE 319:288
`define CPG_DREC_PROMPT_I 383:320
`define CPG_DREC_PROMPT_Q 447:384
`define CPG_DREC_NOISE 511:448
`define CPG_DREC_DFREQ 575:512
`define CPG_DREC_DRATE 639:576
`define CPG_DREC_DCODE 671:640
`define CPG_DREC_CODE_DLL 703:672
`define CPG_DREC_FREQ_O 767:704
`define CPG_DREC_RATE_O 831:768
`define CPG_DREC_LOST_W 16
`define CPG_DREC_FIFO_DEPTH 8

// record write client and interrupt
`define CPG_WR_LOOP 2
`define CPG_IRQ_DISC_RECORD 19

`endif
