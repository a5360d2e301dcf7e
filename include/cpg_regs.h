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
#define CPG_REGION_CHAN     0x0C00u
#define CPG_REGION_RING     0x1000u
#define CPG_REGION_TARGET   0x3000u
#define CPG_REGION_CHAN_CH  0x4000u
#define CPG_REGION_LOOP_CH  0x6000u
#define CPG_REGION_CORR_CH  0x7000u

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
#define CPG_VERSION_VALUE   0x00010000u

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
#define CPG_IRQ_MASK             0x000FFFFFu

/* Ring ids; NT is 26 in the L1 build and 38 in the L1/L5 build */
#define CPG_RING_PRED(t)         (t)
#define CPG_RING_ASSIST(t)       (64u + (t))
#define CPG_RING_MEAS            128u
#define CPG_RING_ACQ_RESULT      129u
#define CPG_RING_ACQ_MAP(s)      (130u + (s))

/* Entry sizes in bytes */
#define CPG_PRED_ENTRY_BYTES         32u
#define CPG_ASSIST_ENTRY_BYTES       16u
#define CPG_MEAS_RECORD_BYTES(ch)    (32u + 32u * (ch))  /* 800 in L1, 1184 in L1/L5 */
#define CPG_ACQ_RESULT_ENTRY_BYTES   128u
#define CPG_ACQ_MAP_ENTRY_BYTES      131072u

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

#endif /* CPG_REGS_H */
