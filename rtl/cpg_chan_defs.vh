// cpg_chan register offsets and codes
`ifndef CPG_CHAN_DEFS_VH
`define CPG_CHAN_DEFS_VH

// per-channel register words (offset / 4)
`define CPG_CHREG_CMD 5'd0
`define CPG_CHREG_BLOCK 5'd1
`define CPG_CHREG_MODE 5'd2
`define CPG_CHREG_STATUS 5'd3
`define CPG_CHREG_STATE_FIRST 5'd4
`define CPG_CHREG_STATE_LAST 5'd23
`define CPG_CHREG_CODE_CHIP 5'd19
`define CPG_CHREG_CODE_FRAC1 5'd21
`define CPG_CHREG_SEC_INDEX 5'd22
`define CPG_CHREG_PN_SEED 5'd23
`define CPG_CHREG_RESULT 5'd24
`define CPG_CHREG_LAST_BLOCK 5'd25
`define CPG_CHREG_HANDOVER 5'd26
`define CPG_CHREG_AIDING 5'd27

// global register words (offset from 0x0C00, / 4)
`define CPG_CHG_STATE0 8'h00
`define CPG_CHG_STATE4 8'h04
`define CPG_CHG_ACTIVE_LO 8'h08
`define CPG_CHG_ACTIVE_HI 8'h09
`define CPG_CHG_ENABLE_LO 8'h0a
`define CPG_CHG_ENABLE_HI 8'h0b
`define CPG_CHG_RUNNING_LO 8'h0c
`define CPG_CHG_RUNNING_HI 8'h0d
`define CPG_CHG_BLOCK_L1 8'h10
`define CPG_CHG_BLOCK_L5 8'h11
`define CPG_CHG_ACCEPTED 8'h14
`define CPG_CHG_REFUSED 8'h15
`define CPG_CHG_LOSSES 8'h16
`define CPG_CHG_BREAKS 8'h17
`define CPG_CHG_LOCK_CONFIG 8'h18

// staging RAM words per channel
`define CPG_CHAN_STAGE_WORDS 24
`define CPG_CHAN_STAGE_BLOCK 5'd0
`define CPG_CHAN_STAGE_MODE 5'd1
`define CPG_CHAN_STAGE_STATE 5'd2
`define CPG_CHAN_STAGE_LAST 5'd21
`define CPG_CHAN_STAGE_LAST_BLOCK 5'd22
`define CPG_CHAN_STAGE_HANDOVER 5'd23

// CMD register fields and command kinds
`define CPG_CHAN_CMD_W 3
`define CPG_CHAN_CMD_KIND 2:0
`define CPG_CHAN_CMD_NEXT 4
`define CPG_CHAN_CMD_FLUSH 5
`define CPG_CHAN_CMD_NONE 3'd0
`define CPG_CHAN_CMD_START 3'd1
`define CPG_CHAN_CMD_STOP 3'd2
`define CPG_CHAN_CMD_HANDOVER 3'd3
`define CPG_CHAN_CMD_AIDING 3'd4
`define CPG_CHAN_CMD_HANDOVER_LOW 2'd3

// RESULT register fields
`define CPG_CHAN_RESULT_W 9
`define CPG_CHAN_RESULT_AIDING 8

// HANDOVER register fields
`define CPG_CHAN_HO_W 19
`define CPG_CHAN_HO_RESULT 15:0
`define CPG_CHAN_HO_PEAK 18:16

// loop command kind for a mode change (START and STOP use CPG_CMD_*)
`define CPG_LOOP_CMD_MODE `CPG_CMD_MODE

// command outcomes
`define CPG_CHAN_OUTCOME_NONE 2'd0
`define CPG_CHAN_OUTCOME_ACCEPTED 2'd1
`define CPG_CHAN_OUTCOME_REFUSED 2'd2
`define CPG_CHAN_OUTCOME_PENDING 2'd3

// refusal codes, 6 to 10 come from the handover engine
`define CPG_CHAN_REFUSE_W 4
`define CPG_CHAN_REFUSE_NONE 4'd0
`define CPG_CHAN_REFUSE_LATE 4'd1
`define CPG_CHAN_REFUSE_BUSY 4'd2
`define CPG_CHAN_REFUSE_BAD_MODE 4'd3
`define CPG_CHAN_REFUSE_BAD_COMMAND 4'd4
`define CPG_CHAN_REFUSE_TIME_BREAK 4'd5
`define CPG_CHAN_REFUSE_ACTIVE 4'd11
`define CPG_CHAN_REFUSE_NOT_RUNNING 4'd12

// reasons of a state change
`define CPG_CHAN_REASON_W 3
`define CPG_CHAN_REASON_NONE 3'd0
`define CPG_CHAN_REASON_COMMAND 3'd1
`define CPG_CHAN_REASON_LOCK 3'd2
`define CPG_CHAN_REASON_UNLOCK 3'd3
`define CPG_CHAN_REASON_LOST 3'd4
`define CPG_CHAN_REASON_TIME_BREAK 3'd5

// commits from the command engine to the channel state
`define CPG_CHAN_COMMIT_W 3
`define CPG_CHAN_COMMIT_START 3'd1
`define CPG_CHAN_COMMIT_STOP 3'd2
`define CPG_CHAN_COMMIT_LOSS 3'd3
`define CPG_CHAN_COMMIT_HANDOVER 3'd4
`define CPG_CHAN_COMMIT_DROP 3'd5

// lock thresholds after reset
`define CPG_CHAN_FLL_COUNT_RESET 8'd4
`define CPG_CHAN_PLL_COUNT_RESET 8'd4
`define CPG_CHAN_UNLOCK_COUNT_RESET 8'd8

`endif
