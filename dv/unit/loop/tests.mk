# cpg_loop unit tests

TESTS += loop_regs
loop_regs_FILES := dv/unit/loop/files.f
loop_regs_TOP := tb_loop
loop_regs_ARGS := +test=regs
loop_regs_SEED := 1

TESTS += loop_regs_l1l5
loop_regs_l1l5_FILES := dv/unit/loop/files.f
loop_regs_l1l5_TOP := tb_loop_l1l5
loop_regs_l1l5_ARGS := +test=regs
loop_regs_l1l5_SEED := 2

TESTS += loop_random
loop_random_FILES := dv/unit/loop/files.f
loop_random_TOP := tb_loop
loop_random_ARGS := +test=random
loop_random_SEED := 3

TESTS += loop_random_l1l5
loop_random_l1l5_FILES := dv/unit/loop/files.f
loop_random_l1l5_TOP := tb_loop_l1l5
loop_random_l1l5_ARGS := +test=random
loop_random_l1l5_SEED := 4

TESTS += loop_stale
loop_stale_FILES := dv/unit/loop/files.f
loop_stale_TOP := tb_loop
loop_stale_ARGS := +test=stale
loop_stale_SEED := 5

TESTS += loop_bitsync
loop_bitsync_FILES := dv/unit/loop/files.f
loop_bitsync_TOP := tb_loop
loop_bitsync_ARGS := +test=bitsync
loop_bitsync_SEED := 6

TESTS += loop_underrun
loop_underrun_FILES := dv/unit/loop/files.f
loop_underrun_TOP := tb_loop
loop_underrun_ARGS := +test=underrun
loop_underrun_SEED := 7

# The 60-s closed-loop jitter run at 18 dB-Hz takes well under a minute
TESTS += loop_jitter
loop_jitter_FILES := dv/unit/loop/files.f
loop_jitter_TOP := tb_loop
loop_jitter_ARGS := +test=jitter +seconds=60 +cn0=18 +max_cycles=20000000
loop_jitter_SEED := 8

TESTS += loop_switch
loop_switch_FILES := dv/unit/loop/files.f
loop_switch_TOP := tb_loop
loop_switch_ARGS := +test=switch +max_cycles=20000000
loop_switch_SEED := 9

TESTS += loop_mismatch
loop_mismatch_FILES := dv/unit/loop/files.f
loop_mismatch_TOP := tb_loop
loop_mismatch_ARGS := +test=mismatch +max_cycles=20000000
loop_mismatch_SEED := 10

TESTS += loop_reset
loop_reset_FILES := dv/unit/loop/files.f
loop_reset_TOP := tb_loop
loop_reset_ARGS := +test=reset
loop_reset_SEED := 11

TESTS += loop_reset_l1l5
loop_reset_l1l5_FILES := dv/unit/loop/files.f
loop_reset_l1l5_TOP := tb_loop_l1l5
loop_reset_l1l5_ARGS := +test=reset
loop_reset_l1l5_SEED := 12

TESTS += loop_random_verilator
loop_random_verilator_FILES := dv/unit/loop/files.f
loop_random_verilator_TOP := tb_loop
loop_random_verilator_ARGS := +test=random
loop_random_verilator_SEED := 13
loop_random_verilator_SIM := verilator

TESTS += loop_reset_l1l5_verilator
loop_reset_l1l5_verilator_FILES := dv/unit/loop/files.f
loop_reset_l1l5_verilator_TOP := tb_loop_l1l5
loop_reset_l1l5_verilator_ARGS := +test=reset
loop_reset_l1l5_verilator_SEED := 14
loop_reset_l1l5_verilator_SIM := verilator

# From random register values in the DUT, so that an interrupt counted during
# reset would show
TESTS += loop_underrun_random_state
loop_underrun_random_state_FILES := dv/unit/loop/files.f
loop_underrun_random_state_TOP := tb_loop
loop_underrun_random_state_ARGS := +test=underrun $(call SIM_RANDOM_START,101,cpg_loop)
loop_underrun_random_state_SEED := 15

TESTS += loop_mismatch_random_state
loop_mismatch_random_state_FILES := dv/unit/loop/files.f
loop_mismatch_random_state_TOP := tb_loop
loop_mismatch_random_state_ARGS := +test=mismatch $(call SIM_RANDOM_START,101,cpg_loop)
loop_mismatch_random_state_SEED := 16

# The assistance buffer alone, with lookups in any cycle and on any channel
TESTS += loop_assist
loop_assist_FILES := dv/unit/loop/assist.f
loop_assist_TOP := tb_loop_assist
loop_assist_ARGS := +cycles=200000
loop_assist_SEED := 17

TESTS += loop_assist_dense
loop_assist_dense_FILES := dv/unit/loop/assist.f
loop_assist_dense_TOP := tb_loop_assist
loop_assist_dense_ARGS := +cycles=200000 +lookup_percent=95
loop_assist_dense_SEED := 18

# Vector-tracking aiding: gating, AIDING timing, the mismatch rule and records
TESTS += loop_gating
loop_gating_FILES := dv/unit/loop/files.f
loop_gating_TOP := tb_loop
loop_gating_ARGS := +test=gating
loop_gating_SEED := 19

TESTS += loop_gating_l1l5
loop_gating_l1l5_FILES := dv/unit/loop/files.f
loop_gating_l1l5_TOP := tb_loop_l1l5
loop_gating_l1l5_ARGS := +test=gating
loop_gating_l1l5_SEED := 20

TESTS += loop_aiding_block
loop_aiding_block_FILES := dv/unit/loop/files.f
loop_aiding_block_TOP := tb_loop
loop_aiding_block_ARGS := +test=aiding_block
loop_aiding_block_SEED := 21

TESTS += loop_aiding_block_l1l5
loop_aiding_block_l1l5_FILES := dv/unit/loop/files.f
loop_aiding_block_l1l5_TOP := tb_loop_l1l5
loop_aiding_block_l1l5_ARGS := +test=aiding_block
loop_aiding_block_l1l5_SEED := 22

TESTS += loop_aiding_pending
loop_aiding_pending_FILES := dv/unit/loop/files.f
loop_aiding_pending_TOP := tb_loop
loop_aiding_pending_ARGS := +test=aiding_pending
loop_aiding_pending_SEED := 23

TESTS += loop_aiding_pending_l1l5
loop_aiding_pending_l1l5_FILES := dv/unit/loop/files.f
loop_aiding_pending_l1l5_TOP := tb_loop_l1l5
loop_aiding_pending_l1l5_ARGS := +test=aiding_pending
loop_aiding_pending_l1l5_SEED := 24

TESTS += loop_aided_mismatch
loop_aided_mismatch_FILES := dv/unit/loop/files.f
loop_aided_mismatch_TOP := tb_loop
loop_aided_mismatch_ARGS := +test=aided_mismatch
loop_aided_mismatch_SEED := 25

TESTS += loop_aided_mismatch_l1l5
loop_aided_mismatch_l1l5_FILES := dv/unit/loop/files.f
loop_aided_mismatch_l1l5_TOP := tb_loop_l1l5
loop_aided_mismatch_l1l5_ARGS := +test=aided_mismatch
loop_aided_mismatch_l1l5_SEED := 26

TESTS += loop_aided_lost
loop_aided_lost_FILES := dv/unit/loop/files.f
loop_aided_lost_TOP := tb_loop
loop_aided_lost_ARGS := +test=aided_lost
loop_aided_lost_SEED := 27

TESTS += loop_aided_lost_l1l5
loop_aided_lost_l1l5_FILES := dv/unit/loop/files.f
loop_aided_lost_l1l5_TOP := tb_loop_l1l5
loop_aided_lost_l1l5_ARGS := +test=aided_lost
loop_aided_lost_l1l5_SEED := 28

TESTS += loop_records
loop_records_FILES := dv/unit/loop/files.f
loop_records_TOP := tb_loop
loop_records_ARGS := +test=records +max_cycles=20000000
loop_records_SEED := 29

TESTS += loop_records_l1l5
loop_records_l1l5_FILES := dv/unit/loop/files.f
loop_records_l1l5_TOP := tb_loop_l1l5
loop_records_l1l5_ARGS := +test=records +max_cycles=20000000
loop_records_l1l5_SEED := 30

TESTS += loop_record_loss
loop_record_loss_FILES := dv/unit/loop/files.f
loop_record_loss_TOP := tb_loop
loop_record_loss_ARGS := +test=record_loss
loop_record_loss_SEED := 31

TESTS += loop_record_loss_l1l5
loop_record_loss_l1l5_FILES := dv/unit/loop/files.f
loop_record_loss_l1l5_TOP := tb_loop_l1l5
loop_record_loss_l1l5_ARGS := +test=record_loss
loop_record_loss_l1l5_SEED := 32

# Correction table: both parities of the due block, and a START clearing them
TESTS += loop_ctab_start
loop_ctab_start_FILES := dv/unit/loop/files.f
loop_ctab_start_TOP := tb_loop
loop_ctab_start_ARGS := +test=ctab_start
loop_ctab_start_SEED := 33

TESTS += loop_ctab_start_l1l5
loop_ctab_start_l1l5_FILES := dv/unit/loop/files.f
loop_ctab_start_l1l5_TOP := tb_loop_l1l5
loop_ctab_start_l1l5_ARGS := +test=ctab_start
loop_ctab_start_l1l5_SEED := 34

# A late correction held in the table until the next of its parity replaces it
TESTS += loop_ctab_late
loop_ctab_late_FILES := dv/unit/loop/files.f
loop_ctab_late_TOP := tb_loop
loop_ctab_late_ARGS := +test=ctab_late
loop_ctab_late_SEED := 35

TESTS += loop_ctab_late_l1l5
loop_ctab_late_l1l5_FILES := dv/unit/loop/files.f
loop_ctab_late_l1l5_TOP := tb_loop_l1l5
loop_ctab_late_l1l5_ARGS := +test=ctab_late
loop_ctab_late_l1l5_SEED := 36
