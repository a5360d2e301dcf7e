/* Register addresses checked against the interface specification */
#include "cpg_regs.h"

/* Global and ring table */
_Static_assert(CPG_IRQ_STATUS == 0x0010u, "IRQ_STATUS");
_Static_assert(CPG_RING_ERROR(4) == 0x0030u, "RING_ERROR4");
_Static_assert(CPG_RING(CPG_RING_MEAS) + CPG_RING_TAIL == 0x2010u, "TAIL of ring 128");
_Static_assert(CPG_RING(CPG_RING_ACQ_MAP(1)) + CPG_RING_STATUS == 0x2078u, "STATUS of ring 131");

/* Unit regions */
_Static_assert(CPG_TIME_CHANGE_CMD == 0x0158u, "CHANGE_CMD");
_Static_assert(CPG_FE_COUNT_HI == 0x021Cu, "FE_COUNT_HI");
_Static_assert(CPG_FE_STATS_LOST_L5 == 0x022Cu, "FE_STATS_LOST_L5");
_Static_assert(CPG_FE_STATS(0) + CPG_FE_STATS_HIST_I(0) == 0x0A40u, "STATS_HIST_I 0 of L1");
_Static_assert(CPG_FE_STATS(1) + CPG_FE_STATS_HIST_Q(15) == 0x0BBCu, "STATS_HIST_Q 15 of L5");
_Static_assert(CPG_CORR_LANE_CYCLES(3) == 0x033Cu, "LANE_CYCLES of lane 3");
_Static_assert(CPG_LOOP_FETCH_ERRORS == 0x0440u, "FETCH_ERRORS");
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

/* Last register of each block stays inside its stride */
_Static_assert(CPG_CHAN_HANDOVER(0) < CPG_CHAN_CH(1), "channel block");
_Static_assert(CPG_LOOP_LSTAT(0) < CPG_LOOP_CH(1), "loop block");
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
