/* Cooperstown-GNSS register map as seen from software */
#ifndef CPG_REGS_H
#define CPG_REGS_H

/* Register regions (byte offsets from the block's base) */
#define CPG_REGION_GLOBAL   0x0000u
#define CPG_REGION_TIME     0x0100u
#define CPG_REGION_FE       0x0200u
#define CPG_REGION_CORR     0x0300u
#define CPG_REGION_LOOP     0x0400u
#define CPG_REGION_MEAS     0x0500u
#define CPG_REGION_PRED     0x0600u
#define CPG_REGION_GEN      0x0700u
#define CPG_REGION_ACQMF    0x0800u
#define CPG_REGION_ACQPOST  0x0900u
#define CPG_REGION_FE_STATS 0x0A00u
#define CPG_REGION_CHAN     0x0C00u
#define CPG_REGION_RING     0x1000u
#define CPG_REGION_TARGET   0x3000u
#define CPG_REGION_CHAN_CH  0x4000u
#define CPG_REGION_LOOP_CH  0x6000u
#define CPG_REGION_CORR_CH  0x7000u
#define CPG_REGION_MIT      0x8000u

#define CPG_TARGET_STRIDE   64u
#define CPG_CHAN_CH_STRIDE  128u
#define CPG_LOOP_CH_STRIDE  64u
#define CPG_CORR_CH_STRIDE  32u

/* Global registers */
#define CPG_ID              0x000u
#define CPG_VERSION         0x004u
#define CPG_CONFIG          0x008u
#define CPG_SCRATCH         0x00Cu
#define CPG_IRQ_STATUS      0x010u
#define CPG_IRQ_ENABLE      0x014u
#define CPG_IRQ_PENDING     0x018u
#define CPG_RING_ERROR(n)   (0x020u + 4u * (n))  /* n = 0 to 4, ring r in bit r % 32 of word r / 32 */

#define CPG_ID_VALUE        0x43504701u
#define CPG_VERSION_VALUE   0x00010001u

/* CONFIG fields */
#define CPG_CONFIG_CHANNELS_SHIFT  0
#define CPG_CONFIG_CHANNELS_MASK   0x000000FFu
#define CPG_CONFIG_TARGETS_SHIFT   8
#define CPG_CONFIG_TARGETS_MASK    0x0000FF00u
#define CPG_CONFIG_LANES_SHIFT     16
#define CPG_CONFIG_LANES_MASK      0x000F0000u
#define CPG_CONFIG_SLOTS_SHIFT     20
#define CPG_CONFIG_SLOTS_MASK      0x00F00000u
#define CPG_CONFIG_L5              0x01000000u

/* Interrupt bits of IRQ_STATUS, IRQ_ENABLE and IRQ_PENDING */
#define CPG_IRQ_TIME_BREAK       (1u << 0)
#define CPG_IRQ_FE_LOSS          (1u << 1)
#define CPG_IRQ_LANE_OVERRUN     (1u << 2)
#define CPG_IRQ_LATE_CORR        (1u << 3)
#define CPG_IRQ_SEG_LATE         (1u << 4)
#define CPG_IRQ_ASSIST_UNDERRUN  (1u << 5)
#define CPG_IRQ_WIPE_MISMATCH    (1u << 6)
#define CPG_IRQ_RING_ERROR       (1u << 7)
#define CPG_IRQ_MEAS_RECORD      (1u << 8)
#define CPG_IRQ_MEAS_DROP        (1u << 9)
#define CPG_IRQ_SEARCH_DONE      (1u << 10)
#define CPG_IRQ_SEARCH_ERROR     (1u << 11)
#define CPG_IRQ_CHAN_STATE       (1u << 12)
#define CPG_IRQ_CHAN_CMD         (1u << 13)
#define CPG_IRQ_PPS              (1u << 14)
#define CPG_IRQ_EVENT            (1u << 15)
#define CPG_IRQ_STEER            (1u << 16)
#define CPG_IRQ_ACQ_SAT          (1u << 17)
#define CPG_IRQ_FE_STATS         (1u << 18)
#define CPG_IRQ_RECORD           (1u << 19)  /* discriminator record written to ring 132 */
#define CPG_IRQ_MIT_OVERLOAD     (1u << 20)  /* a blanker window of either band closed by force */
#define CPG_IRQ_MIT_NOTCH        (1u << 21)  /* a notch stage of either band applied or removed */
#define CPG_IRQ_MASK             0x003FFFFFu

/* Ring ids; NT is 26 in the L1 build and 38 in the L1/L5 build */
#define CPG_RING_PRED(t)         (t)
#define CPG_RING_ASSIST(t)       (64u + (t))
#define CPG_RING_MEAS            128u
#define CPG_RING_ACQ_RESULT      129u
#define CPG_RING_ACQ_MAP(s)      (130u + (s))
#define CPG_RING_PRED_BASE       0u
#define CPG_RING_ASSIST_BASE     64u
#define CPG_RING_ACQ_MAP0        130u
#define CPG_RING_DISC            132u

/* Entry sizes in bytes */
#define CPG_PRED_ENTRY_BYTES         32u
#define CPG_ASSIST_ENTRY_BYTES       16u
#define CPG_MEAS_RECORD_BYTES(ch)    (32u + 32u * (ch))  /* 800 in L1, 1184 in L1/L5 */
#define CPG_ACQ_RESULT_ENTRY_BYTES   128u
#define CPG_ACQ_MAP_ENTRY_BYTES      131072u
#define CPG_DISC_RECORD_BYTES        128u

/* Ring table: eight words per ring */
#define CPG_RING_STRIDE      32u
#define CPG_RING(r)          (CPG_REGION_RING + CPG_RING_STRIDE * (r))
#define CPG_RING_BASE_LO     0x00u  /* address bits 31:4, bits 3:0 read 0 */
#define CPG_RING_BASE_HI     0x04u  /* address bits 39:32 in bits 7:0 */
#define CPG_RING_SIZE        0x08u  /* entries, 2 to 65535 */
#define CPG_RING_HEAD        0x0Cu
#define CPG_RING_TAIL        0x10u
#define CPG_RING_CTRL        0x14u
#define CPG_RING_STATUS      0x18u

#define CPG_RING_PTR_MASK          0x0000FFFFu
#define CPG_RING_BASE_LO_MASK      0xFFFFFFF0u
#define CPG_RING_BASE_HI_MASK      0x000000FFu
#define CPG_RING_CTRL_ENABLE       0x00000001u
#define CPG_RING_STATUS_STOPPED    0x00000001u
#define CPG_RING_STATUS_RESP_SHIFT 1
#define CPG_RING_STATUS_RESP_MASK  0x00000006u  /* 2 SLVERR, 3 DECERR */
#define CPG_RING_STATUS_BUSY       0x00000008u

/* Per-index register blocks */
#define CPG_TARGET(t)        (CPG_REGION_TARGET + CPG_TARGET_STRIDE * (t))
#define CPG_CHAN_CH(ch)      (CPG_REGION_CHAN_CH + CPG_CHAN_CH_STRIDE * (ch))
#define CPG_LOOP_CH(ch)      (CPG_REGION_LOOP_CH + CPG_LOOP_CH_STRIDE * (ch))
#define CPG_CORR_CH(ch)      (CPG_REGION_CORR_CH + CPG_CORR_CH_STRIDE * (ch))
#define CPG_ACQ_SLOT_STRIDE  0x40u
#define CPG_ACQ_SLOT(s)      (CPG_REGION_ACQMF + CPG_ACQ_SLOT_STRIDE * (s))

/* Time base */
#define CPG_TIME_CTRL              (CPG_REGION_TIME + 0x00u)
#define CPG_TIME_STATUS            (CPG_REGION_TIME + 0x04u)
#define CPG_TIME_EPOCH_START_LO    (CPG_REGION_TIME + 0x08u)
#define CPG_TIME_EPOCH_START_HI    (CPG_REGION_TIME + 0x0Cu)
#define CPG_TIME_EPOCH_PERIOD      (CPG_REGION_TIME + 0x10u)
#define CPG_TIME_EPOCH_NUMBER      (CPG_REGION_TIME + 0x14u)
#define CPG_TIME_EPOCH_NEXT_LO     (CPG_REGION_TIME + 0x18u)
#define CPG_TIME_EPOCH_NEXT_HI     (CPG_REGION_TIME + 0x1Cu)
#define CPG_TIME_COUNT_LO          (CPG_REGION_TIME + 0x20u)
#define CPG_TIME_COUNT_HI          (CPG_REGION_TIME + 0x24u)
#define CPG_TIME_SEC               (CPG_REGION_TIME + 0x28u)
#define CPG_TIME_FRAC              (CPG_REGION_TIME + 0x2Cu)
#define CPG_TIME_SAMPLES           (CPG_REGION_TIME + 0x30u)
#define CPG_TIME_RATE              (CPG_REGION_TIME + 0x34u)
#define CPG_TIME_CHANGE_COUNT_LO   (CPG_REGION_TIME + 0x40u)
#define CPG_TIME_CHANGE_COUNT_HI   (CPG_REGION_TIME + 0x44u)
#define CPG_TIME_CHANGE_SEC        (CPG_REGION_TIME + 0x48u)
#define CPG_TIME_CHANGE_FRAC       (CPG_REGION_TIME + 0x4Cu)
#define CPG_TIME_CHANGE_SAMPLES    (CPG_REGION_TIME + 0x50u)
#define CPG_TIME_CHANGE_RATE       (CPG_REGION_TIME + 0x54u)
#define CPG_TIME_CHANGE_CMD        (CPG_REGION_TIME + 0x58u)
#define CPG_TIME_PPS_WIDTH         (CPG_REGION_TIME + 0x60u)
#define CPG_TIME_PPS_SEC           (CPG_REGION_TIME + 0x64u)
#define CPG_TIME_PPS_COUNT_LO      (CPG_REGION_TIME + 0x68u)
#define CPG_TIME_PPS_COUNT_HI      (CPG_REGION_TIME + 0x6Cu)
#define CPG_TIME_PPS_FRAC          (CPG_REGION_TIME + 0x70u)
#define CPG_TIME_PPS_SAMPLES       (CPG_REGION_TIME + 0x74u)
#define CPG_TIME_PPS_SKIPPED       (CPG_REGION_TIME + 0x78u)
#define CPG_TIME_PPS_FLAGS         (CPG_REGION_TIME + 0x7Cu)
#define CPG_TIME_EVENT_STATUS      (CPG_REGION_TIME + 0x80u)
#define CPG_TIME_EVENT_COUNT_LO    (CPG_REGION_TIME + 0x84u)
#define CPG_TIME_EVENT_COUNT_HI    (CPG_REGION_TIME + 0x88u)
#define CPG_TIME_EVENT_SEC         (CPG_REGION_TIME + 0x8Cu)
#define CPG_TIME_EVENT_FRAC        (CPG_REGION_TIME + 0x90u)
#define CPG_TIME_EVENT_SAMPLES     (CPG_REGION_TIME + 0x94u)
#define CPG_TIME_EVENT_FLAGS       (CPG_REGION_TIME + 0x98u)
#define CPG_TIME_EVENT_POP         (CPG_REGION_TIME + 0x9Cu)

#define CPG_TIME_CTRL_EPOCH_EN            0x00000001u
#define CPG_TIME_CTRL_PPS_EN              0x00000002u
#define CPG_TIME_STATUS_BREAK             0x00000001u  /* W1C */
#define CPG_TIME_STATUS_VALID             0x00000002u
#define CPG_TIME_STATUS_PENDING           0x00000004u
#define CPG_TIME_STATUS_REFUSED           0x00000008u  /* W1C */
#define CPG_TIME_STATUS_EVENT_OVERFLOW    0x00000010u  /* W1C */
#define CPG_TIME_STATUS_PPS_LATE          0x00000020u  /* W1C */
#define CPG_TIME_PPS_FLAGS_LATE           0x00000001u
#define CPG_TIME_EVENT_STATUS_READY_SHIFT 0
#define CPG_TIME_EVENT_STATUS_READY_MASK  0x0000000Fu
#define CPG_TIME_EVENT_STATUS_OVERFLOW    0x00000100u
#define CPG_TIME_EVENT_FLAGS_VALID        0x00000001u

#define CPG_TIME_CMD_SET                  1u
#define CPG_TIME_CMD_STEER                2u

#define CPG_TIME_SAMPLES_PER_SECOND       40920000u
#define CPG_TIME_EPOCH_PERIOD_MIN         40920u     /* even, 1 ms */
#define CPG_TIME_CHANGE_LEAD_MIN          4096u      /* counts ahead of the live count */
#define CPG_TIME_PPS_WIDTH_RESET          4092000u   /* fe_clk cycles, 100 ms */

/* Front end */
#define CPG_FE_CTRL                (CPG_REGION_FE + 0x00u)
#define CPG_FE_STATUS              (CPG_REGION_FE + 0x04u)
#define CPG_FE_MISSING_L1          (CPG_REGION_FE + 0x08u)
#define CPG_FE_MISSING_L5          (CPG_REGION_FE + 0x0Cu)
#define CPG_FE_GAP                 (CPG_REGION_FE + 0x10u)
#define CPG_FE_DROPPED             (CPG_REGION_FE + 0x14u)
#define CPG_FE_COUNT_LO            (CPG_REGION_FE + 0x18u)
#define CPG_FE_COUNT_HI            (CPG_REGION_FE + 0x1Cu)
#define CPG_FE_STATS_CTRL          (CPG_REGION_FE + 0x20u)
#define CPG_FE_STATS_HELD          (CPG_REGION_FE + 0x24u)
#define CPG_FE_STATS_LOST_L1       (CPG_REGION_FE + 0x28u)
#define CPG_FE_STATS_LOST_L5       (CPG_REGION_FE + 0x2Cu)

#define CPG_FE_CTRL_CAPTURE_EN            0x00000001u
#define CPG_FE_STATUS_CAPTURING           0x00000001u
#define CPG_FE_STATUS_CROSSING_RESET      0x00000002u
#define CPG_FE_STATUS_COUNT_KNOWN         0x00000004u
#define CPG_FE_STATS_CTRL_EN              0x00000001u
#define CPG_FE_STATS_CTRL_LOG2_SHIFT      8
#define CPG_FE_STATS_CTRL_LOG2_MASK       0x00001F00u
#define CPG_FE_STATS_CTRL_SOURCE_L1       0x00010000u  /* statistics of the chain's output codes */
#define CPG_FE_STATS_CTRL_SOURCE_L5       0x00020000u
#define CPG_FE_STATS_LOG2_MIN             12u
#define CPG_FE_STATS_LOG2_MAX             24u
#define CPG_FE_STATS_HELD_L1              0x00000001u
#define CPG_FE_STATS_HELD_L5              0x00000002u

/* Front-end statistics bank of band b (0 L1, 1 L5) */
#define CPG_FE_STATS_STRIDE        0x100u
#define CPG_FE_STATS(b)            (CPG_REGION_FE_STATS + CPG_FE_STATS_STRIDE * (b))
#define CPG_FE_STATS_SEQ           0x00u
#define CPG_FE_STATS_START_LO      0x04u
#define CPG_FE_STATS_START_HI      0x08u
#define CPG_FE_STATS_PRESENT       0x0Cu
#define CPG_FE_STATS_MISSING       0x10u
#define CPG_FE_STATS_SUM_I         0x14u
#define CPG_FE_STATS_SUM_Q         0x18u
#define CPG_FE_STATS_SUM_II        0x1Cu
#define CPG_FE_STATS_SUM_QQ        0x20u
#define CPG_FE_STATS_SUM_IQ_LO     0x24u
#define CPG_FE_STATS_SUM_IQ_HI     0x28u
#define CPG_FE_STATS_HIST_I(j)     (0x40u + 4u * (j))
#define CPG_FE_STATS_HIST_Q(j)     (0x80u + 4u * (j))

/* Mitigation chain of band b (0 L1, 1 L5); the L5 block answers with an error in the L1 build */
#define CPG_MIT_STRIDE             0x100u
#define CPG_MIT(b)                 (CPG_REGION_MIT + CPG_MIT_STRIDE * (b))
#define CPG_MIT_BLANK_CTRL         0x00u
#define CPG_MIT_BLANK_THRESHOLD    0x04u
#define CPG_MIT_BLANK_RUN          0x08u
#define CPG_MIT_NOTCH_CTRL(n)      (0x10u + 0x10u * (n))  /* n = 0, 1 */
#define CPG_MIT_NOTCH_Z(n)         (0x14u + 0x10u * (n))
#define CPG_MIT_NOTCH_DETECT(n)    (0x18u + 0x10u * (n))
#define CPG_MIT_REQUANT_CTRL       0x30u
#define CPG_MIT_REQUANT_AUTO       0x34u
#define CPG_MIT_APPLY              0x38u
#define CPG_MIT_APPLY_STATUS       0x3Cu
#define CPG_MIT_IN_FORCE(r)        (0x40u + (r))  /* r a staged offset, 0x00 to 0x34 */
#define CPG_MIT_FORCE_BLOCK        0x78u
#define CPG_MIT_BLANKED            0x80u
#define CPG_MIT_PULSES             0x84u
#define CPG_MIT_OVERLOADS          0x88u
#define CPG_MIT_STATUS             0x8Cu
#define CPG_MIT_NOTCH_STATE_Z(n)   (0x90u + 0x10u * (n))
#define CPG_MIT_NOTCH_ZMAG(n)      (0x94u + 0x10u * (n))
#define CPG_MIT_NOTCH_REFUSED(n)   (0x98u + 0x10u * (n))
#define CPG_MIT_NOTCH_SAT(n)       (0x9Cu + 0x10u * (n))
#define CPG_MIT_GAIN               0xB0u
#define CPG_MIT_REQUANT_SAT        0xB4u

#define CPG_MIT_BLANK_EN                  0x00000001u
#define CPG_MIT_BLANK_PRE_SHIFT           8
#define CPG_MIT_BLANK_PRE_MASK            0x00000F00u
#define CPG_MIT_BLANK_POST_SHIFT          16
#define CPG_MIT_BLANK_POST_MASK           0x03FF0000u
#define CPG_MIT_THRESHOLD_MASK            0x000001FFu  /* level squared, 2 to 450 */
#define CPG_MIT_THRESHOLD_MIN             2u
#define CPG_MIT_THRESHOLD_MAX             450u
#define CPG_MIT_MAX_RUN_SHIFT             0
#define CPG_MIT_MAX_RUN_MASK              0x0000FFFFu
#define CPG_MIT_RELEASE_SHIFT             16
#define CPG_MIT_RELEASE_MASK              0xFFFF0000u
#define CPG_MIT_NOTCH_MODE_SHIFT          0
#define CPG_MIT_NOTCH_MODE_MASK           0x00000003u
#define CPG_MIT_NOTCH_OFF                 0u
#define CPG_MIT_NOTCH_ADAPT               1u
#define CPG_MIT_NOTCH_FIXED               2u
#define CPG_MIT_NOTCH_K_SHIFT             4
#define CPG_MIT_NOTCH_K_MASK              0x000000F0u
#define CPG_MIT_NOTCH_K_MIN               2u
#define CPG_MIT_NOTCH_K_MAX               8u
#define CPG_MIT_NOTCH_M_SHIFT             8
#define CPG_MIT_NOTCH_M_MASK              0x00003F00u
#define CPG_MIT_NOTCH_M_MIN               6u
#define CPG_MIT_NOTCH_M_MAX               40u
#define CPG_MIT_Z_RE_SHIFT                0
#define CPG_MIT_Z_RE_MASK                 0x0000FFFFu  /* 2^-14, re^2 + im^2 at most 2^28 */
#define CPG_MIT_Z_IM_SHIFT                16
#define CPG_MIT_Z_IM_MASK                 0xFFFF0000u
#define CPG_MIT_DETECT_ON_SHIFT           0
#define CPG_MIT_DETECT_ON_MASK            0x0000FFFFu  /* 2^-16 of |z|^2 */
#define CPG_MIT_DETECT_OFF_SHIFT          16
#define CPG_MIT_DETECT_OFF_MASK           0xFFFF0000u  /* below DETECT_ON */
#define CPG_MIT_REQUANT_AUTO_EN           0x00000001u
#define CPG_MIT_REQUANT_GAIN_SHIFT        4
#define CPG_MIT_REQUANT_GAIN_MASK         0x0000FFF0u  /* 2^-8, 1 to 4095 */
#define CPG_MIT_TARGET_SHIFT              0
#define CPG_MIT_TARGET_MASK               0x000000FFu  /* 2^-3 */
#define CPG_MIT_MIN_SHIFT                 16
#define CPG_MIT_MIN_MASK                  0x0FFF0000u  /* 0 to 2048 */
#define CPG_MIT_MIN_MAX                   2048u
#define CPG_MIT_APPLY_PENDING             0x00000001u
#define CPG_MIT_APPLY_REFUSED             0x00000002u
#define CPG_MIT_APPLY_CANCELLED           0x00000004u
#define CPG_MIT_APPLY_FORCED              0x00000008u
#define CPG_MIT_STATUS_APPLIED0           0x00000001u
#define CPG_MIT_STATUS_APPLIED1           0x00000002u
#define CPG_MIT_STATUS_OPEN               0x00000004u
#define CPG_MIT_STATUS_HOLD               0x00000008u
#define CPG_MIT_STATE_Z_RE_MASK           0x0000FFFFu  /* 2^-14 */
#define CPG_MIT_STATE_Z_IM_SHIFT          16
#define CPG_MIT_STATE_Z_IM_MASK           0xFFFF0000u
#define CPG_MIT_GAIN_MASK                 0x00000FFFu  /* MIT_GAIN, 2^-8 */
#define CPG_MIT_L1_BLOCK_LOG2             11u  /* block b of L1 is counts b * 2048 on */
#define CPG_MIT_L5_BLOCK_LOG2             10u

/* Correlator */
#define CPG_CORR_OVERRUN_COUNT     (CPG_REGION_CORR + 0x00u)
#define CPG_CORR_LATE_CORR_COUNT   (CPG_REGION_CORR + 0x04u)
#define CPG_CORR_SEG_LATE_COUNT    (CPG_REGION_CORR + 0x08u)
#define CPG_CORR_COUNT_CLEAR       (CPG_REGION_CORR + 0x0Cu)
#define CPG_CORR_LANE_STATUS       (CPG_REGION_CORR + 0x10u)
#define CPG_CORR_LANE_BLOCK(l)     (CPG_REGION_CORR + 0x20u + 4u * (l))
#define CPG_CORR_LANE_CYCLES(l)    (CPG_REGION_CORR + 0x30u + 4u * (l))

#define CPG_CORR_COUNT_CLEAR_OVERRUN      0x00000001u
#define CPG_CORR_COUNT_CLEAR_LATE_CORR    0x00000002u
#define CPG_CORR_COUNT_CLEAR_SEG_LATE     0x00000004u
#define CPG_CORR_COUNT_CLEAR_LANE_ERROR   0x00000008u
#define CPG_CORR_LANE_STATUS_BUSY(l)      (1u << (l))
#define CPG_CORR_LANE_STATUS_PRESENT(l)   (1u << (8u + (l)))
#define CPG_CORR_LANE_STATUS_ERROR(l)     (1u << (16u + (l)))

/* Correlator, per channel */
#define CPG_CORR_SPACING(ch)       (CPG_CORR_CH(ch) + 0x00u)
#define CPG_CORR_STATUS(ch)        (CPG_CORR_CH(ch) + 0x04u)

#define CPG_CORR_SPACING_D1_SHIFT         0
#define CPG_CORR_SPACING_D1_MASK          0x0000001Fu
#define CPG_CORR_SPACING_D2_SHIFT         8
#define CPG_CORR_SPACING_D2_MASK          0x00001F00u
#define CPG_CORR_STATUS_RUNNING           0x00000001u
#define CPG_CORR_STATUS_LATE_START        0x00000002u
#define CPG_CORR_STATUS_RUN_SHIFT         8
#define CPG_CORR_STATUS_RUN_MASK          0x0000FF00u
#define CPG_CORR_STATUS_SEQ_SHIFT         16
#define CPG_CORR_STATUS_SEQ_MASK          0x00FF0000u

/* Tracking loops */
#define CPG_LOOP_AVG_CTRL          (CPG_REGION_LOOP + 0x00u)
#define CPG_LOOP_LOCK_CTRL         (CPG_REGION_LOOP + 0x04u)
#define CPG_LOOP_FL_THRESH         (CPG_REGION_LOOP + 0x08u)
#define CPG_LOOP_CL_THRESH         (CPG_REGION_LOOP + 0x0Cu)
#define CPG_LOOP_BS_THRESH         (CPG_REGION_LOOP + 0x10u)
#define CPG_LOOP_MM_CTRL           (CPG_REGION_LOOP + 0x14u)
#define CPG_LOOP_DUMPS             (CPG_REGION_LOOP + 0x20u)
#define CPG_LOOP_INVALID           (CPG_REGION_LOOP + 0x24u)
#define CPG_LOOP_STALE             (CPG_REGION_LOOP + 0x28u)
#define CPG_LOOP_PARTIAL           (CPG_REGION_LOOP + 0x2Cu)
#define CPG_LOOP_INTEGRATIONS      (CPG_REGION_LOOP + 0x30u)
#define CPG_LOOP_DISCARDED         (CPG_REGION_LOOP + 0x34u)
#define CPG_LOOP_UNDERRUNS         (CPG_REGION_LOOP + 0x38u)
#define CPG_LOOP_MISMATCHES        (CPG_REGION_LOOP + 0x3Cu)
#define CPG_LOOP_FETCH_ERRORS      (CPG_REGION_LOOP + 0x40u)
#define CPG_LOOP_RECORDS           (CPG_REGION_LOOP + 0x44u)  /* records written to ring 132 */
#define CPG_LOOP_RECORDS_LOST      (CPG_REGION_LOOP + 0x48u)

#define CPG_LOOP_AVG_CTRL_CN0_AVG_SHIFT   0
#define CPG_LOOP_AVG_CTRL_CN0_AVG_MASK    0x0000000Fu
#define CPG_LOOP_AVG_CTRL_AMP_AVG_SHIFT   4
#define CPG_LOOP_AVG_CTRL_AMP_AVG_MASK    0x000000F0u
#define CPG_LOOP_AVG_CTRL_LOCK_AVG_SHIFT  8
#define CPG_LOOP_AVG_CTRL_LOCK_AVG_MASK   0x00000F00u
#define CPG_LOOP_LOCK_CTRL_PL_RATIO_SHIFT 0
#define CPG_LOOP_LOCK_CTRL_PL_RATIO_MASK  0x000000FFu
#define CPG_LOOP_LOCK_CTRL_LOCK_IN_SHIFT  8
#define CPG_LOOP_LOCK_CTRL_LOCK_IN_MASK   0x0000FF00u
#define CPG_LOOP_LOCK_CTRL_LOCK_OUT_SHIFT 16
#define CPG_LOOP_LOCK_CTRL_LOCK_OUT_MASK  0x00FF0000u
#define CPG_LOOP_FL_THRESH_MASK           0x00FFFFFFu  /* 2^-24 cycle */
#define CPG_LOOP_CL_THRESH_MASK           0x0000FFFFu  /* 2^-8 dB-Hz */
#define CPG_LOOP_BS_THRESH_MASK           0x000000FFu
#define CPG_LOOP_MM_CTRL_MM_WINDOW_SHIFT  0
#define CPG_LOOP_MM_CTRL_MM_WINDOW_MASK   0x000000FFu
#define CPG_LOOP_MM_CTRL_MM_THRESH_SHIFT  8
#define CPG_LOOP_MM_CTRL_MM_THRESH_MASK   0x0000FF00u

/* Tracking loops, per channel */
#define CPG_LOOP_CTRL(ch)          (CPG_LOOP_CH(ch) + 0x00u)
#define CPG_LOOP_ASSIST_START(ch)  (CPG_LOOP_CH(ch) + 0x04u)
#define CPG_LOOP_CN0_OFFSET(ch)    (CPG_LOOP_CH(ch) + 0x08u)
#define CPG_LOOP_K_PP(ch)          (CPG_LOOP_CH(ch) + 0x10u)
#define CPG_LOOP_K_PI(ch)          (CPG_LOOP_CH(ch) + 0x14u)
#define CPG_LOOP_K_PR(ch)          (CPG_LOOP_CH(ch) + 0x18u)
#define CPG_LOOP_K_FF(ch)          (CPG_LOOP_CH(ch) + 0x1Cu)
#define CPG_LOOP_K_FR(ch)          (CPG_LOOP_CH(ch) + 0x20u)
#define CPG_LOOP_K_DP(ch)          (CPG_LOOP_CH(ch) + 0x24u)
#define CPG_LOOP_K_DI(ch)          (CPG_LOOP_CH(ch) + 0x28u)
#define CPG_LOOP_SHIFT_P(ch)       (CPG_LOOP_CH(ch) + 0x2Cu)
#define CPG_LOOP_SHIFT_FD(ch)      (CPG_LOOP_CH(ch) + 0x30u)
#define CPG_LOOP_STATUS(ch)        (CPG_LOOP_CH(ch) + 0x34u)
#define CPG_LOOP_LSTAT(ch)         (CPG_LOOP_CH(ch) + 0x38u)
#define CPG_LOOP_AIDING(ch)        (CPG_LOOP_CH(ch) + 0x3Cu)

#define CPG_LOOP_CTRL_INT_LEN_SHIFT       0
#define CPG_LOOP_CTRL_INT_LEN_MASK        0x0000001Fu
#define CPG_LOOP_CTRL_SYM_LEN_SHIFT       8
#define CPG_LOOP_CTRL_SYM_LEN_MASK        0x00001F00u
#define CPG_LOOP_CTRL_ASSIST_EN           0x00010000u
#define CPG_LOOP_CN0_OFFSET_MASK          0x0000FFFFu  /* signed, 2^-8 dB */
#define CPG_LOOP_SHIFT_P_S_PP_SHIFT       0
#define CPG_LOOP_SHIFT_P_S_PP_MASK        0x0000003Fu
#define CPG_LOOP_SHIFT_P_S_PI_SHIFT       8
#define CPG_LOOP_SHIFT_P_S_PI_MASK        0x00003F00u
#define CPG_LOOP_SHIFT_P_S_PR_SHIFT       16
#define CPG_LOOP_SHIFT_P_S_PR_MASK        0x003F0000u
#define CPG_LOOP_SHIFT_FD_S_FF_SHIFT      0
#define CPG_LOOP_SHIFT_FD_S_FF_MASK       0x0000003Fu
#define CPG_LOOP_SHIFT_FD_S_FR_SHIFT      8
#define CPG_LOOP_SHIFT_FD_S_FR_MASK       0x00003F00u
#define CPG_LOOP_SHIFT_FD_S_DP_SHIFT      16
#define CPG_LOOP_SHIFT_FD_S_DP_MASK       0x003F0000u
#define CPG_LOOP_SHIFT_FD_S_DI_SHIFT      24
#define CPG_LOOP_SHIFT_FD_S_DI_MASK       0x3F000000u
#define CPG_LOOP_STATUS_ACTIVE            0x00000001u
#define CPG_LOOP_STATUS_MODE_SHIFT        1
#define CPG_LOOP_STATUS_MODE_MASK         0x00000006u
#define CPG_LOOP_STATUS_RUN_SHIFT         8
#define CPG_LOOP_STATUS_RUN_MASK          0x0000FF00u
#define CPG_LOOP_STATUS_BIT_SYNC          0x00010000u
#define CPG_LOOP_STATUS_EDGE_SHIFT        17
#define CPG_LOOP_STATUS_EDGE_MASK         0x003E0000u
#define CPG_LOOP_STATUS_UNDERRUN          0x01000000u  /* W1C */
#define CPG_LOOP_STATUS_MISMATCH          0x02000000u  /* W1C, also ends wipe fallback */
#define CPG_LOOP_AIDING_FORCE_SHIFT       0
#define CPG_LOOP_AIDING_FORCE_MASK        0x0000000Fu  /* aiding word in force */
#define CPG_LOOP_AIDING_PENDING_SHIFT     4
#define CPG_LOOP_AIDING_PENDING_MASK      0x000000F0u  /* pending aiding word */
#define CPG_LOOP_AIDING_PENDING_VALID     0x00000100u

/* Loop status word, as read from LSTAT */
#define CPG_LSTAT_CN0_SHIFT               0
#define CPG_LSTAT_CN0_MASK                0x0000FFFFu  /* 2^-8 dB-Hz */
#define CPG_LSTAT_PHASE_LOCK              0x00010000u
#define CPG_LSTAT_FREQ_LOCK               0x00020000u
#define CPG_LSTAT_CODE_LOCK               0x00040000u
#define CPG_LSTAT_BIT_SYNC                0x00080000u
#define CPG_LSTAT_LOST                    0x00100000u
#define CPG_LSTAT_WIPE_MISMATCH           0x00200000u
#define CPG_LSTAT_ASSIST_UNDERRUN         0x00400000u
#define CPG_LSTAT_COSTAS                  0x00800000u
#define CPG_LSTAT_AIDED                   0x01000000u  /* CODE or CARRIER of the aiding word not 0 */

/* Aiding word, in the channel and loop AIDING registers and in records */
#define CPG_AID_CODE                      0x00000001u  /* software steers the code */
#define CPG_AID_CARRIER_SHIFT             1
#define CPG_AID_CARRIER_MASK              0x00000006u
#define CPG_AID_RECORD                    0x00000008u  /* a record for every integration */
#define CPG_AID_MASK                      0x0000000Fu

#define CPG_CARRIER_SCALAR                0u
#define CPG_CARRIER_AIDED                 1u
#define CPG_CARRIER_EXTERNAL              2u

/* Loop modes, for the channel MODE register and the loop STATUS */
#define CPG_MODE_OFF                      0u
#define CPG_MODE_FLL                      1u
#define CPG_MODE_FLL_PLL                  2u
#define CPG_MODE_PLL                      3u

/* Measurement records */
#define CPG_MEAS_CTRL              (CPG_REGION_MEAS + 0x00u)
#define CPG_MEAS_STATUS            (CPG_REGION_MEAS + 0x04u)
#define CPG_MEAS_RECORDS           (CPG_REGION_MEAS + 0x08u)
#define CPG_MEAS_DROPPED           (CPG_REGION_MEAS + 0x0Cu)
#define CPG_MEAS_DISCARDED         (CPG_REGION_MEAS + 0x10u)
#define CPG_MEAS_LAST_EPOCH        (CPG_REGION_MEAS + 0x14u)
#define CPG_MEAS_RECORD_BEATS      (CPG_REGION_MEAS + 0x18u)

#define CPG_MEAS_CTRL_ENABLE              0x00000001u
#define CPG_MEAS_STATUS_BUF0_SHIFT        0
#define CPG_MEAS_STATUS_BUF0_MASK         0x00000003u
#define CPG_MEAS_STATUS_BUF1_SHIFT        2
#define CPG_MEAS_STATUS_BUF1_MASK         0x0000000Cu
#define CPG_MEAS_STATUS_PORT_BUSY         0x00000010u

#define CPG_MEAS_BUF_FREE                 0u
#define CPG_MEAS_BUF_OPEN                 1u
#define CPG_MEAS_BUF_COMPLETE             2u
#define CPG_MEAS_BUF_WRITING              3u

/* Prediction segments */
#define CPG_PRED_FETCH_COUNT       (CPG_REGION_PRED + 0x00u)
#define CPG_PRED_ENTRY_COUNT       (CPG_REGION_PRED + 0x04u)
#define CPG_PRED_ERROR_COUNT       (CPG_REGION_PRED + 0x08u)
#define CPG_PRED_LEVEL_TARGET      (CPG_REGION_PRED + 0x0Cu)
#define CPG_PRED_LEVEL             (CPG_REGION_PRED + 0x10u)

#define CPG_PRED_LEVEL_TARGET_MASK        0x0000003Fu
#define CPG_PRED_LEVEL_ENTRIES_SHIFT      0
#define CPG_PRED_LEVEL_ENTRIES_MASK       0x00000007u
#define CPG_PRED_LEVEL_IN_FLIGHT          0x00000100u
#define CPG_PRED_LEVEL_RESTING            0x00000200u

/* Code memory window and C/A fill */
#define CPG_GEN_CODE_TARGET        (CPG_REGION_GEN + 0x00u)
#define CPG_GEN_CODE_SELECT        (CPG_REGION_GEN + 0x04u)
#define CPG_GEN_CODE_INDEX         (CPG_REGION_GEN + 0x08u)
#define CPG_GEN_CODE_DATA          (CPG_REGION_GEN + 0x0Cu)
#define CPG_GEN_FILL_CMD           (CPG_REGION_GEN + 0x10u)
#define CPG_GEN_FILL_STATUS        (CPG_REGION_GEN + 0x14u)

#define CPG_GEN_CODE_TARGET_MASK          0x0000003Fu
#define CPG_GEN_CODE_SELECT_SECONDARY     0x00000001u
#define CPG_GEN_CODE_INDEX_MASK           0x00003FE0u  /* chip index, multiple of 32 */
#define CPG_GEN_FILL_CMD_PRN_MASK         0x000000FFu
#define CPG_GEN_FILL_STATUS_BUSY          0x00000001u
#define CPG_GEN_FILL_STATUS_DONE          0x00000002u
#define CPG_GEN_FILL_STATUS_REFUSED       0x00000004u

/* Target configuration, channels first, then the two search slots */
#define CPG_TARGET_CODE_LEN(t)     (CPG_TARGET(t) + 0x00u)
#define CPG_TARGET_SEC_LEN(t)      (CPG_TARGET(t) + 0x04u)
#define CPG_TARGET_BOC(t)          (CPG_TARGET(t) + 0x08u)
#define CPG_TARGET_BAND(t)         (CPG_TARGET(t) + 0x0Cu)
#define CPG_TARGET_KAID(t)         (CPG_TARGET(t) + 0x10u)
#define CPG_TARGET_CODE_NOM_LO(t)  (CPG_TARGET(t) + 0x14u)
#define CPG_TARGET_CODE_NOM_HI(t)  (CPG_TARGET(t) + 0x18u)

#define CPG_TARGET_CODE_LEN_MASK          0x00003FFFu
#define CPG_TARGET_SEC_LEN_MASK           0x00000FFFu
#define CPG_TARGET_BOC_ENABLE             0x00000001u
#define CPG_TARGET_BAND_L5                0x00000001u
#define CPG_TARGET_CODE_NOM_HI_MASK       0x000000FFu

/* Channel control, global */
#define CPG_CHAN_STATE(w)          (CPG_REGION_CHAN + 4u * (w))  /* w = 0 to 4, channel 8w + i in bits 4i + 3:4i */
#define CPG_CHAN_ACTIVE_LO         (CPG_REGION_CHAN + 0x20u)
#define CPG_CHAN_ACTIVE_HI         (CPG_REGION_CHAN + 0x24u)
#define CPG_CHAN_ENABLE_LO         (CPG_REGION_CHAN + 0x28u)
#define CPG_CHAN_ENABLE_HI         (CPG_REGION_CHAN + 0x2Cu)
#define CPG_CHAN_RUNNING_LO        (CPG_REGION_CHAN + 0x30u)
#define CPG_CHAN_RUNNING_HI        (CPG_REGION_CHAN + 0x34u)
#define CPG_CHAN_BLOCK_L1          (CPG_REGION_CHAN + 0x40u)
#define CPG_CHAN_BLOCK_L5          (CPG_REGION_CHAN + 0x44u)
#define CPG_CHAN_ACCEPTED          (CPG_REGION_CHAN + 0x50u)
#define CPG_CHAN_REFUSED           (CPG_REGION_CHAN + 0x54u)
#define CPG_CHAN_LOSSES            (CPG_REGION_CHAN + 0x58u)
#define CPG_CHAN_BREAKS            (CPG_REGION_CHAN + 0x5Cu)
#define CPG_CHAN_LOCK_CONFIG       (CPG_REGION_CHAN + 0x60u)

#define CPG_CHAN_LOCK_CONFIG_FLL_COUNT_SHIFT     0
#define CPG_CHAN_LOCK_CONFIG_FLL_COUNT_MASK      0x000000FFu
#define CPG_CHAN_LOCK_CONFIG_PLL_COUNT_SHIFT     8
#define CPG_CHAN_LOCK_CONFIG_PLL_COUNT_MASK      0x0000FF00u
#define CPG_CHAN_LOCK_CONFIG_UNLOCK_COUNT_SHIFT  16
#define CPG_CHAN_LOCK_CONFIG_UNLOCK_COUNT_MASK   0x00FF0000u

/* Channel control, per channel */
#define CPG_CHAN_CMD(ch)           (CPG_CHAN_CH(ch) + 0x00u)
#define CPG_CHAN_BLOCK(ch)         (CPG_CHAN_CH(ch) + 0x04u)
#define CPG_CHAN_MODE(ch)          (CPG_CHAN_CH(ch) + 0x08u)
#define CPG_CHAN_STATUS(ch)        (CPG_CHAN_CH(ch) + 0x0Cu)
#define CPG_CHAN_P0(ch)            (CPG_CHAN_CH(ch) + 0x10u)
#define CPG_CHAN_P1(ch)            (CPG_CHAN_CH(ch) + 0x14u)
#define CPG_CHAN_P2(ch)            (CPG_CHAN_CH(ch) + 0x18u)
#define CPG_CHAN_FREQ_P0(ch)       (CPG_CHAN_CH(ch) + 0x1Cu)
#define CPG_CHAN_FREQ_P1(ch)       (CPG_CHAN_CH(ch) + 0x20u)
#define CPG_CHAN_FREQ_O0(ch)       (CPG_CHAN_CH(ch) + 0x24u)
#define CPG_CHAN_FREQ_O1(ch)       (CPG_CHAN_CH(ch) + 0x28u)
#define CPG_CHAN_RATE_P0(ch)       (CPG_CHAN_CH(ch) + 0x2Cu)
#define CPG_CHAN_RATE_P1(ch)       (CPG_CHAN_CH(ch) + 0x30u)
#define CPG_CHAN_RATE_O0(ch)       (CPG_CHAN_CH(ch) + 0x34u)
#define CPG_CHAN_RATE_O1(ch)       (CPG_CHAN_CH(ch) + 0x38u)
#define CPG_CHAN_JERK(ch)          (CPG_CHAN_CH(ch) + 0x3Cu)
#define CPG_CHAN_CODE_SEG(ch)      (CPG_CHAN_CH(ch) + 0x40u)
#define CPG_CHAN_CODE_DLL(ch)      (CPG_CHAN_CH(ch) + 0x44u)
#define CPG_CHAN_CODE_PERIOD(ch)   (CPG_CHAN_CH(ch) + 0x48u)
#define CPG_CHAN_CODE_CHIP(ch)     (CPG_CHAN_CH(ch) + 0x4Cu)
#define CPG_CHAN_CODE_FRAC0(ch)    (CPG_CHAN_CH(ch) + 0x50u)
#define CPG_CHAN_CODE_FRAC1(ch)    (CPG_CHAN_CH(ch) + 0x54u)
#define CPG_CHAN_SEC_INDEX(ch)     (CPG_CHAN_CH(ch) + 0x58u)
#define CPG_CHAN_PN_SEED(ch)       (CPG_CHAN_CH(ch) + 0x5Cu)
#define CPG_CHAN_RESULT(ch)        (CPG_CHAN_CH(ch) + 0x60u)
#define CPG_CHAN_LAST_BLOCK(ch)    (CPG_CHAN_CH(ch) + 0x64u)
#define CPG_CHAN_HANDOVER(ch)      (CPG_CHAN_CH(ch) + 0x68u)
#define CPG_CHAN_AIDING(ch)        (CPG_CHAN_CH(ch) + 0x6Cu)  /* staged aiding word */

#define CPG_CHAN_CMD_COMMAND_SHIFT        0
#define CPG_CHAN_CMD_COMMAND_MASK         0x00000007u
#define CPG_CHAN_CMD_NEXT                 0x00000010u  /* block c + 2 instead of BLOCK */
#define CPG_CHAN_CMD_FLUSH                0x00000020u  /* AIDING only */
#define CPG_CHAN_MODE_MASK                0x00000003u
#define CPG_CHAN_STATUS_STATE_SHIFT       0
#define CPG_CHAN_STATUS_STATE_MASK        0x00000007u
#define CPG_CHAN_STATUS_REASON_SHIFT      4
#define CPG_CHAN_STATUS_REASON_MASK       0x00000070u
#define CPG_CHAN_STATUS_RUN_SHIFT         8
#define CPG_CHAN_STATUS_RUN_MASK          0x0000FF00u
#define CPG_CHAN_STATUS_SEQ_SHIFT         16
#define CPG_CHAN_STATUS_SEQ_MASK          0x00FF0000u
#define CPG_CHAN_STATUS_ENABLE            0x01000000u
#define CPG_CHAN_STATUS_RUNNING           0x02000000u
#define CPG_CHAN_CODE_CHIP_MASK           0x00003FFFu
#define CPG_CHAN_CODE_FRAC1_MASK          0x000000FFu
#define CPG_CHAN_SEC_INDEX_MASK           0x000007FFu
#define CPG_CHAN_PN_SEED_MASK             0x007FFFFFu
#define CPG_CHAN_RESULT_COMMAND_SHIFT     0
#define CPG_CHAN_RESULT_COMMAND_MASK      0x00000003u
#define CPG_CHAN_RESULT_OUTCOME_SHIFT     2
#define CPG_CHAN_RESULT_OUTCOME_MASK      0x0000000Cu
#define CPG_CHAN_RESULT_CODE_SHIFT        4
#define CPG_CHAN_RESULT_CODE_MASK         0x000000F0u
#define CPG_CHAN_RESULT_AIDING            0x00000100u  /* the last command was AIDING */
#define CPG_CHAN_HANDOVER_RESULT_SHIFT    0
#define CPG_CHAN_HANDOVER_RESULT_MASK     0x0000FFFFu
#define CPG_CHAN_HANDOVER_PEAK_SHIFT      16
#define CPG_CHAN_HANDOVER_PEAK_MASK       0x00070000u

/* Channel commands */
#define CPG_CHAN_CMD_START                1u
#define CPG_CHAN_CMD_STOP                 2u
#define CPG_CHAN_CMD_HANDOVER             3u
#define CPG_CHAN_CMD_AIDING               4u

/* Channel states */
#define CPG_CHAN_STATE_IDLE               0u
#define CPG_CHAN_STATE_HANDOVER           1u
#define CPG_CHAN_STATE_PULL_IN            2u
#define CPG_CHAN_STATE_PLL_LOCK           3u
#define CPG_CHAN_STATE_TRACKING           4u
#define CPG_CHAN_STATE_LOST               5u

/* State change reasons */
#define CPG_CHAN_REASON_NONE              0u
#define CPG_CHAN_REASON_COMMAND           1u
#define CPG_CHAN_REASON_LOCK              2u
#define CPG_CHAN_REASON_UNLOCK            3u
#define CPG_CHAN_REASON_LOST              4u
#define CPG_CHAN_REASON_TIME_BREAK        5u

/* Command outcomes in RESULT */
#define CPG_CHAN_OUTCOME_NONE             0u
#define CPG_CHAN_OUTCOME_ACCEPTED         1u
#define CPG_CHAN_OUTCOME_REFUSED          2u
#define CPG_CHAN_OUTCOME_IN_PROGRESS      3u

/* Result codes of channel commands and of the handover engine */
#define CPG_CHAN_CODE_NONE                0u
#define CPG_CHAN_CODE_START_LATE          1u
#define CPG_CHAN_CODE_BUSY                2u
#define CPG_CHAN_CODE_BAD_MODE            3u
#define CPG_CHAN_CODE_BAD_COMMAND         4u
#define CPG_CHAN_CODE_TIME_BREAK          5u
#define CPG_CHAN_CODE_NOT_HELD            6u
#define CPG_CHAN_CODE_BAD_BAND            7u
#define CPG_CHAN_CODE_BAD_CHANNEL         8u
#define CPG_CHAN_CODE_SEG_LATE            9u
#define CPG_CHAN_CODE_SEG_WAIT            10u
#define CPG_CHAN_CODE_ACTIVE              11u
#define CPG_CHAN_CODE_NOT_RUNNING         12u

/* Search slots */
#define CPG_ACQ_CTRL(s)            (CPG_ACQ_SLOT(s) + 0x00u)
#define CPG_ACQ_STATUS(s)          (CPG_ACQ_SLOT(s) + 0x04u)
#define CPG_ACQ_CONFIG(s)          (CPG_ACQ_SLOT(s) + 0x08u)
#define CPG_ACQ_START_BLOCK(s)     (CPG_ACQ_SLOT(s) + 0x0Cu)
#define CPG_ACQ_BIN_SPACING(s)     (CPG_ACQ_SLOT(s) + 0x10u)
#define CPG_ACQ_RATE_STEP(s)       (CPG_ACQ_SLOT(s) + 0x14u)
#define CPG_ACQ_FREQ_LO(s)         (CPG_ACQ_SLOT(s) + 0x18u)
#define CPG_ACQ_FREQ_HI(s)         (CPG_ACQ_SLOT(s) + 0x1Cu)
#define CPG_ACQ_RATE_LO(s)         (CPG_ACQ_SLOT(s) + 0x20u)
#define CPG_ACQ_RATE_HI(s)         (CPG_ACQ_SLOT(s) + 0x24u)
#define CPG_ACQ_CODE_FRAC(s)       (CPG_ACQ_SLOT(s) + 0x28u)
#define CPG_ACQ_CODE_CHIP(s)       (CPG_ACQ_SLOT(s) + 0x2Cu)
#define CPG_ACQ_CODE_PERIOD(s)     (CPG_ACQ_SLOT(s) + 0x30u)
#define CPG_ACQ_CODE_SEC(s)        (CPG_ACQ_SLOT(s) + 0x34u)
#define CPG_ACQ_SAT_MF(s)          (CPG_ACQ_SLOT(s) + 0x38u)
#define CPG_ACQ_SAT_CELL(s)        (CPG_ACQ_SLOT(s) + 0x3Cu)
#define CPG_ACQ_MF_BUSY            (CPG_REGION_ACQMF + 0x80u)
#define CPG_ACQ_MF_PASSES          (CPG_REGION_ACQMF + 0x84u)

#define CPG_ACQ_CTRL_START                0x00000001u
#define CPG_ACQ_CTRL_ABORT                0x00000002u
#define CPG_ACQ_STATUS_STATE_SHIFT        0
#define CPG_ACQ_STATUS_STATE_MASK         0x00000007u
#define CPG_ACQ_STATUS_CODE_SHIFT         4
#define CPG_ACQ_STATUS_CODE_MASK          0x000000F0u  /* last CPG_SEARCH_* code */
#define CPG_ACQ_STATUS_REFUSED            0x00000100u
#define CPG_ACQ_STATUS_OVERRUN            0x00000200u
#define CPG_ACQ_STATUS_SEG_LATE           0x00000400u
#define CPG_ACQ_STATUS_SUMS_SHIFT         16
#define CPG_ACQ_STATUS_SUMS_MASK          0xFFFF0000u  /* partial sums done */
#define CPG_ACQ_CONFIG_BAND               0x00000001u  /* slot 0 of the L1/L5 build only */
#define CPG_ACQ_CONFIG_ASSIST_EN          0x00000002u
#define CPG_ACQ_CONFIG_MAP_EN             0x00000004u
#define CPG_ACQ_CONFIG_COH_LOG2_SHIFT     4
#define CPG_ACQ_CONFIG_COH_LOG2_MASK      0x00000070u
#define CPG_ACQ_CONFIG_NONCOH_SHIFT       8
#define CPG_ACQ_CONFIG_NONCOH_MASK        0x00003F00u
#define CPG_ACQ_CONFIG_MF_SHIFT_SHIFT     16
#define CPG_ACQ_CONFIG_MF_SHIFT_MASK      0x000F0000u
#define CPG_ACQ_CONFIG_FE_SHIFT_SHIFT     24
#define CPG_ACQ_CONFIG_FE_SHIFT_MASK      0x0F000000u
#define CPG_ACQ_CODE_CHIP_FRAC_HI_SHIFT   0
#define CPG_ACQ_CODE_CHIP_FRAC_HI_MASK    0x000000FFu  /* fraction bits 39:32 */
#define CPG_ACQ_CODE_CHIP_CHIP_SHIFT      16
#define CPG_ACQ_CODE_CHIP_CHIP_MASK       0x3FFF0000u
#define CPG_ACQ_CODE_SEC_INDEX_SHIFT      0
#define CPG_ACQ_CODE_SEC_INDEX_MASK       0x000007FFu
#define CPG_ACQ_CODE_SEC_SYM_LEN_SHIFT    16
#define CPG_ACQ_CODE_SEC_SYM_LEN_MASK     0x001F0000u
#define CPG_ACQ_CODE_SEC_SYM_PHASE_SHIFT  24
#define CPG_ACQ_CODE_SEC_SYM_PHASE_MASK   0x1F000000u

/* Search slot states */
#define CPG_ACQ_STATE_IDLE                0u
#define CPG_ACQ_STATE_ARMING              1u
#define CPG_ACQ_STATE_WAITING             2u
#define CPG_ACQ_STATE_SAMPLING            3u
#define CPG_ACQ_STATE_FINISHING           4u
#define CPG_ACQ_STATE_STOPPING            5u

/* Search status codes */
#define CPG_SEARCH_OK                     0u
#define CPG_SEARCH_DATA_LOST              1u
#define CPG_SEARCH_ASSIST_UNDERRUN        2u
#define CPG_SEARCH_ABORTED                3u
#define CPG_SEARCH_REFUSED_LATE           4u
#define CPG_SEARCH_TIME_BREAK             5u

/* Search results and result table */
#define CPG_ACQ_RESULT_NEXT        (CPG_REGION_ACQPOST + 0x00u)
#define CPG_ACQ_LAST(s)            (CPG_REGION_ACQPOST + 0x04u + 4u * (s))
#define CPG_ACQ_FLOOR(s)           (CPG_REGION_ACQPOST + 0x0Cu + 4u * (s))
#define CPG_ACQ_TABLE(e)           (CPG_REGION_ACQPOST + 0x20u + 4u * (e))  /* e = 0 to 7, slot e >> 2 */
#define CPG_ACQ_VIEW               (CPG_REGION_ACQPOST + 0x40u)
#define CPG_ACQ_VIEW_WORD(w)       (CPG_REGION_ACQPOST + 0x80u + 4u * (w))  /* VIEW0 to VIEW31 */

#define CPG_ACQ_RESULT_NEXT_MASK          0x0000FFFFu
#define CPG_ACQ_LAST_NUMBER_SHIFT         0
#define CPG_ACQ_LAST_NUMBER_MASK          0x0000FFFFu
#define CPG_ACQ_LAST_STATUS_SHIFT         16
#define CPG_ACQ_LAST_STATUS_MASK          0x000F0000u
#define CPG_ACQ_LAST_WRITTEN              0x80000000u
#define CPG_ACQ_TABLE_NUMBER_SHIFT        0
#define CPG_ACQ_TABLE_NUMBER_MASK         0x0000FFFFu
#define CPG_ACQ_TABLE_STATUS_SHIFT        16
#define CPG_ACQ_TABLE_STATUS_MASK         0x000F0000u
#define CPG_ACQ_TABLE_HELD                0x80000000u
#define CPG_ACQ_VIEW_MASK                 0x00000007u

/* Discriminator record in ring 132: byte offsets of its words, 64-bit
   fields low word first, and the fields of words 0 and 1 */
#define CPG_DREC_WORD0             0x00u
#define CPG_DREC_WORD1             0x04u
#define CPG_DREC_LSTAT             0x08u
#define CPG_DREC_BLOCK             0x0Cu
#define CPG_DREC_COUNT_LO          0x10u
#define CPG_DREC_COUNT_HI          0x14u
#define CPG_DREC_PERIOD            0x18u
#define CPG_DREC_PHI               0x1Cu
#define CPG_DREC_FE                0x20u
#define CPG_DREC_DISC_CODE         0x24u
#define CPG_DREC_PROMPT_I_LO       0x28u
#define CPG_DREC_PROMPT_I_HI       0x2Cu
#define CPG_DREC_PROMPT_Q_LO       0x30u
#define CPG_DREC_PROMPT_Q_HI       0x34u
#define CPG_DREC_NOISE_LO          0x38u
#define CPG_DREC_NOISE_HI          0x3Cu
#define CPG_DREC_DFREQ_LO          0x40u
#define CPG_DREC_DFREQ_HI          0x44u
#define CPG_DREC_DRATE_LO          0x48u
#define CPG_DREC_DRATE_HI          0x4Cu
#define CPG_DREC_DCODE             0x50u
#define CPG_DREC_CODE_DLL          0x54u
#define CPG_DREC_FREQ_O_LO         0x58u
#define CPG_DREC_FREQ_O_HI         0x5Cu
#define CPG_DREC_RATE_O_LO         0x60u
#define CPG_DREC_RATE_O_HI         0x64u
#define CPG_DREC_ZERO              0x68u  /* words 26 to 31 read 0 */

#define CPG_DREC_CHANNEL_SHIFT            0
#define CPG_DREC_CHANNEL_MASK             0x0000003Fu
#define CPG_DREC_RUN_SHIFT                8
#define CPG_DREC_RUN_MASK                 0x0000FF00u
#define CPG_DREC_SEQ_SHIFT                16
#define CPG_DREC_SEQ_MASK                 0x00FF0000u
#define CPG_DREC_AIDING_SHIFT             24
#define CPG_DREC_AIDING_MASK              0x0F000000u
#define CPG_DREC_GATE_PLL                 0x10000000u
#define CPG_DREC_GATE_FLL                 0x20000000u
#define CPG_DREC_GATE_DLL                 0x40000000u
#define CPG_DREC_FE_VALID                 0x80000000u
#define CPG_DREC_INT_LEN_SHIFT            0
#define CPG_DREC_INT_LEN_MASK             0x0000001Fu
#define CPG_DREC_MODE_SHIFT               5
#define CPG_DREC_MODE_MASK                0x00000060u
#define CPG_DREC_WIPED                    0x00000080u
#define CPG_DREC_LOST_SHIFT               16
#define CPG_DREC_LOST_MASK                0xFFFF0000u  /* saturates at 65535 */

#endif /* CPG_REGS_H */
