/* Register addresses checked against the interface specification */
#include "cpg_regs.h"

/* Global and ring table */
_Static_assert(CPG_IRQ_STATUS == 0x0010u, "IRQ_STATUS");
_Static_assert(CPG_RING_ERROR(4) == 0x0030u, "RING_ERROR4");
_Static_assert(CPG_RING(CPG_RING_MEAS) + CPG_RING_TAIL == 0x2010u, "TAIL of ring 128");
_Static_assert(CPG_RING(CPG_RING_ACQ_MAP(1)) + CPG_RING_STATUS == 0x2078u, "STATUS of ring 131");
_Static_assert(CPG_RING(CPG_RING_DISC) == 0x1000u + 32u * 132u, "ring 132");
_Static_assert(CPG_RING(CPG_RING_DISC) + CPG_RING_TAIL == 0x2090u, "TAIL of ring 132");
_Static_assert((CPG_RING_DISC % 32u) == 4u && CPG_RING_ERROR(CPG_RING_DISC / 32u) == 0x0030u,
               "ring 132 in RING_ERROR4 bit 4");
_Static_assert(CPG_IRQ_RECORD == 0x00080000u && (CPG_IRQ_RECORD & CPG_IRQ_MASK) == CPG_IRQ_RECORD,
               "RECORD interrupt bit 19");
_Static_assert(CPG_DISC_RECORD_BYTES == 8u * 16u, "record of 8 beats");

/* Unit regions */
_Static_assert(CPG_TIME_CHANGE_CMD == 0x0158u, "CHANGE_CMD");
_Static_assert(CPG_FE_COUNT_HI == 0x021Cu, "FE_COUNT_HI");
_Static_assert(CPG_FE_STATS_LOST_L5 == 0x022Cu, "FE_STATS_LOST_L5");
_Static_assert(CPG_FE_STATS(0) + CPG_FE_STATS_HIST_I(0) == 0x0A40u, "STATS_HIST_I 0 of L1");
_Static_assert(CPG_FE_STATS(1) + CPG_FE_STATS_HIST_Q(15) == 0x0BBCu, "STATS_HIST_Q 15 of L5");
_Static_assert(CPG_CORR_LANE_CYCLES(3) == 0x033Cu, "LANE_CYCLES of lane 3");
_Static_assert(CPG_LOOP_FETCH_ERRORS == 0x0440u, "FETCH_ERRORS");
_Static_assert(CPG_LOOP_RECORDS == 0x0444u, "RECORDS");
_Static_assert(CPG_LOOP_RECORDS_LOST == 0x0448u, "RECORDS_LOST");
_Static_assert(CPG_MEAS_RECORD_BEATS == 0x0518u, "RECORD_BEATS");
_Static_assert(CPG_PRED_LEVEL == 0x0610u, "LEVEL");
_Static_assert(CPG_GEN_FILL_STATUS == 0x0714u, "FILL_STATUS");
_Static_assert(CPG_ACQ_SAT_CELL(1) == 0x087Cu, "SAT_CELL of slot 1");
_Static_assert(CPG_ACQ_MF_PASSES == 0x0884u, "MF_PASSES");
_Static_assert(CPG_ACQ_TABLE(7) == 0x093Cu, "TABLE7");
_Static_assert(CPG_ACQ_VIEW_WORD(31) == 0x09FCu, "VIEW31");
_Static_assert(CPG_CHAN_LOCK_CONFIG == 0x0C60u, "LOCK_CONFIG");

/* Per-target and per-channel blocks, from the loading and command examples */
_Static_assert(CPG_TARGET_SEC_LEN(30) == 0x3784u, "SEC_LEN of target 30");
_Static_assert(CPG_CHAN_CMD(3) == 0x4180u, "CMD of channel 3");
_Static_assert(CPG_CHAN_PN_SEED(3) == 0x41DCu, "PN_SEED of channel 3");
_Static_assert(CPG_CHAN_RESULT(3) == 0x41E0u, "RESULT of channel 3");
_Static_assert(CPG_CHAN_HANDOVER(5) == 0x42E8u, "HANDOVER of channel 5");
_Static_assert(CPG_LOOP_STATUS(35) == 0x68F4u, "STATUS of loop channel 35");
_Static_assert(CPG_CORR_STATUS(24) == 0x7304u, "STATUS of correlator channel 24");
_Static_assert(CPG_CHAN_AIDING(0) == 0x406Cu && CPG_CHAN_AIDING(7) == 0x43ECu, "channel AIDING");
_Static_assert(CPG_LOOP_AIDING(0) == 0x603Cu && CPG_LOOP_AIDING(35) == 0x68FCu, "loop AIDING");

/* Last register of each block stays inside its stride */
_Static_assert(CPG_CHAN_HANDOVER(0) < CPG_CHAN_CH(1), "channel block");
_Static_assert(CPG_LOOP_AIDING(0) < CPG_LOOP_CH(1), "loop block");
_Static_assert(CPG_CHAN_AIDING(0) < CPG_CHAN_CH(1), "channel block");
_Static_assert(CPG_TARGET_CODE_NOM_HI(0) < CPG_TARGET(1), "target block");
_Static_assert(CPG_ACQ_SAT_CELL(0) < CPG_ACQ_SLOT(1), "slot block");

/* RESULT values of the channel control examples */
_Static_assert((CPG_CHAN_CMD_START << CPG_CHAN_RESULT_COMMAND_SHIFT
                | CPG_CHAN_OUTCOME_REFUSED << CPG_CHAN_RESULT_OUTCOME_SHIFT
                | CPG_CHAN_CODE_START_LATE << CPG_CHAN_RESULT_CODE_SHIFT) == 0x19u,
               "START refused with START_LATE");
_Static_assert((CPG_CHAN_CMD_HANDOVER << CPG_CHAN_RESULT_COMMAND_SHIFT
                | CPG_CHAN_OUTCOME_REFUSED << CPG_CHAN_RESULT_OUTCOME_SHIFT
                | CPG_CHAN_CODE_NOT_HELD << CPG_CHAN_RESULT_CODE_SHIFT) == 0x6Bu,
               "HANDOVER refused with NOT_HELD");

/* The AIDING example: records from block 9000, carrier external, DLL closed */
_Static_assert((CPG_AID_RECORD | CPG_CARRIER_EXTERNAL << CPG_AID_CARRIER_SHIFT) == 0xCu,
               "AIDING word of the example");
_Static_assert(((CPG_CHAN_CMD_AIDING << CPG_CHAN_CMD_COMMAND_SHIFT) & CPG_CHAN_CMD_COMMAND_MASK)
               == 0x4u, "CMD of the example");
_Static_assert((CPG_CHAN_CMD_AIDING | CPG_CHAN_CMD_NEXT | CPG_CHAN_CMD_FLUSH) == 0x34u,
               "AIDING with NEXT and FLUSH");
_Static_assert(((CPG_CHAN_CMD_AIDING & CPG_CHAN_RESULT_COMMAND_MASK)
                | CPG_CHAN_OUTCOME_ACCEPTED << CPG_CHAN_RESULT_OUTCOME_SHIFT
                | CPG_CHAN_RESULT_AIDING) == 0x104u,
               "AIDING accepted");
_Static_assert((CPG_CHAN_OUTCOME_REFUSED << CPG_CHAN_RESULT_OUTCOME_SHIFT
                | CPG_CHAN_CODE_NOT_RUNNING << CPG_CHAN_RESULT_CODE_SHIFT
                | CPG_CHAN_RESULT_AIDING) == 0x1C8u,
               "AIDING refused with NOT_RUNNING");
_Static_assert(CPG_LSTAT_AIDED == 1u << 24, "AIDED status bit");

/* Record layout: word w at byte 4w, the fields of words 0 and 1 disjoint */
_Static_assert(CPG_DREC_BLOCK == 4u * 3u && CPG_DREC_PERIOD == 4u * 6u, "record words 3 and 6");
_Static_assert(CPG_DREC_PROMPT_I_LO == 4u * 10u && CPG_DREC_DCODE == 4u * 20u,
               "record words 10 and 20");
_Static_assert(CPG_DREC_RATE_O_HI == 4u * 25u && CPG_DREC_ZERO == 4u * 26u, "record words 25, 26");
_Static_assert((CPG_DREC_CHANNEL_MASK | CPG_DREC_RUN_MASK | CPG_DREC_SEQ_MASK | CPG_DREC_AIDING_MASK
                | CPG_DREC_GATE_PLL | CPG_DREC_GATE_FLL | CPG_DREC_GATE_DLL | CPG_DREC_FE_VALID)
               == 0xFFFFFF3Fu, "record word 0 fields");
_Static_assert((CPG_DREC_INT_LEN_MASK | CPG_DREC_MODE_MASK | CPG_DREC_WIPED | CPG_DREC_LOST_MASK)
               == 0xFFFF00FFu, "record word 1 fields");
_Static_assert(CPG_DREC_AIDING_MASK >> CPG_DREC_AIDING_SHIFT == CPG_AID_MASK, "record AIDING");
