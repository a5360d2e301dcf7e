# cpg_corr lane tests
#
# Case files are written by dv/unit/corr/corr_case.py into dv/tests/cases
# (python3 dv/unit/corr/corr_case.py all dv/tests/cases).

TESTS += corr_basic
corr_basic_FILES := dv/unit/corr/files.f
corr_basic_TOP := tb_corr
corr_basic_ARGS := +case=$(abspath dv/tests/cases/corr_basic.case)
corr_basic_SEED := 1

TESTS += corr_epoch_edges
corr_epoch_edges_FILES := dv/unit/corr/files.f
corr_epoch_edges_TOP := tb_corr
corr_epoch_edges_ARGS := +case=$(abspath dv/tests/cases/corr_epoch_edges.case)
corr_epoch_edges_SEED := 2

TESTS += corr_doppler_zero
corr_doppler_zero_FILES := dv/unit/corr/files.f
corr_doppler_zero_TOP := tb_corr
corr_doppler_zero_ARGS := +case=$(abspath dv/tests/cases/corr_doppler_zero.case)
corr_doppler_zero_SEED := 3

TESTS += corr_seg_code_meas
corr_seg_code_meas_FILES := dv/unit/corr/files.f
corr_seg_code_meas_TOP := tb_corr
corr_seg_code_meas_ARGS := +case=$(abspath dv/tests/cases/corr_seg_code_meas.case)
corr_seg_code_meas_SEED := 4

TESTS += corr_corr_k2
corr_corr_k2_FILES := dv/unit/corr/files.f
corr_corr_k2_TOP := tb_corr
corr_corr_k2_ARGS := +case=$(abspath dv/tests/cases/corr_corr_k2.case)
corr_corr_k2_SEED := 5

TESTS += corr_stale_corr
corr_stale_corr_FILES := dv/unit/corr/files.f
corr_stale_corr_TOP := tb_corr
corr_stale_corr_ARGS := +case=$(abspath dv/tests/cases/corr_stale_corr.case)
corr_stale_corr_SEED := 6

TESTS += corr_due_wrap
corr_due_wrap_FILES := dv/unit/corr/files.f
corr_due_wrap_TOP := tb_corr
corr_due_wrap_ARGS := +case=$(abspath dv/tests/cases/corr_due_wrap.case)
corr_due_wrap_SEED := 34

TESTS += corr_cmd_due_wrap
corr_cmd_due_wrap_FILES := dv/unit/corr/files.f
corr_cmd_due_wrap_TOP := tb_corr
corr_cmd_due_wrap_ARGS := +case=$(abspath dv/tests/cases/corr_cmd_due_wrap.case)
corr_cmd_due_wrap_SEED := 35

TESTS += corr_late
corr_late_FILES := dv/unit/corr/files.f
corr_late_TOP := tb_corr
corr_late_ARGS := +case=$(abspath dv/tests/cases/corr_late.case)
corr_late_SEED := 7

TESTS += corr_overrun
corr_overrun_FILES := dv/unit/corr/files.f
corr_overrun_TOP := tb_corr
corr_overrun_ARGS := +case=$(abspath dv/tests/cases/corr_overrun.case)
corr_overrun_SEED := 8

TESTS += corr_budget
corr_budget_FILES := dv/unit/corr/files.f
corr_budget_TOP := tb_corr
corr_budget_ARGS := +case=$(abspath dv/tests/cases/corr_budget.case)
corr_budget_SEED := 9

TESTS += corr_time_break
corr_time_break_FILES := dv/unit/corr/files.f
corr_time_break_TOP := tb_corr
corr_time_break_ARGS := +case=$(abspath dv/tests/cases/corr_time_break.case)
corr_time_break_SEED := 10

TESTS += corr_l5_basic
corr_l5_basic_FILES := dv/unit/corr/files.f
corr_l5_basic_TOP := tb_corr_l5
corr_l5_basic_ARGS := +case=$(abspath dv/tests/cases/corr_l5_basic.case)
corr_l5_basic_SEED := 11

TESTS += corr_l5_budget
corr_l5_budget_FILES := dv/unit/corr/files.f
corr_l5_budget_TOP := tb_corr_l5
corr_l5_budget_ARGS := +case=$(abspath dv/tests/cases/corr_l5_budget.case)
corr_l5_budget_SEED := 12

TESTS += corr_random_1
corr_random_1_FILES := dv/unit/corr/files.f
corr_random_1_TOP := tb_corr
corr_random_1_ARGS := +case=$(abspath dv/tests/cases/corr_random_1.case)
corr_random_1_SEED := 13

TESTS += corr_random_2
corr_random_2_FILES := dv/unit/corr/files.f
corr_random_2_TOP := tb_corr
corr_random_2_ARGS := +case=$(abspath dv/tests/cases/corr_random_2.case)
corr_random_2_SEED := 14

TESTS += corr_random_3
corr_random_3_FILES := dv/unit/corr/files.f
corr_random_3_TOP := tb_corr
corr_random_3_ARGS := +case=$(abspath dv/tests/cases/corr_random_3.case)
corr_random_3_SEED := 15

TESTS += corr_l5_random_4
corr_l5_random_4_FILES := dv/unit/corr/files.f
corr_l5_random_4_TOP := tb_corr_l5
corr_l5_random_4_ARGS := +case=$(abspath dv/tests/cases/corr_l5_random_4.case)
corr_l5_random_4_SEED := 16

TESTS += corr_l5_random_5
corr_l5_random_5_FILES := dv/unit/corr/files.f
corr_l5_random_5_TOP := tb_corr_l5
corr_l5_random_5_ARGS := +case=$(abspath dv/tests/cases/corr_l5_random_5.case)
corr_l5_random_5_SEED := 17

# Offset part of the dumps: F_o growing, corrections and a START on epoch samples

TESTS += corr_offset
corr_offset_FILES := dv/unit/corr/files.f
corr_offset_TOP := tb_corr
corr_offset_ARGS := +case=$(abspath dv/tests/cases/corr_offset.case)
corr_offset_SEED := 38

TESTS += corr_l5_offset
corr_l5_offset_FILES := dv/unit/corr/files.f
corr_l5_offset_TOP := tb_corr_l5
corr_l5_offset_ARGS := +case=$(abspath dv/tests/cases/corr_l5_offset.case)
corr_l5_offset_SEED := 39

# Reset in mid traffic, then the case again
TESTS += corr_reset_mid
corr_reset_mid_FILES := dv/unit/corr/files.f
corr_reset_mid_TOP := tb_corr
corr_reset_mid_ARGS := +reset_mid +case=$(abspath dv/tests/cases/corr_corr_k2.case)
corr_reset_mid_SEED := 90

TESTS += corr_reset_mid_l5
corr_reset_mid_l5_FILES := dv/unit/corr/files.f
corr_reset_mid_l5_TOP := tb_corr_l5
corr_reset_mid_l5_ARGS := +reset_mid +case=$(abspath dv/tests/cases/corr_l5_random_4.case)
corr_reset_mid_l5_SEED := 91

# L1 lanes of the L1/L5 build

TESTS += corr_basic_l1l5
corr_basic_l1l5_FILES := dv/unit/corr/files.f
corr_basic_l1l5_TOP := tb_corr_l5
corr_basic_l1l5_ARGS := +case=$(abspath dv/tests/cases/corr_basic.case)
corr_basic_l1l5_SEED := 18

TESTS += corr_budget_l1l5
corr_budget_l1l5_FILES := dv/unit/corr/files.f
corr_budget_l1l5_TOP := tb_corr_l5
corr_budget_l1l5_ARGS := +case=$(abspath dv/tests/cases/corr_budget.case)
corr_budget_l1l5_SEED := 19

TESTS += corr_time_break_l1l5
corr_time_break_l1l5_FILES := dv/unit/corr/files.f
corr_time_break_l1l5_TOP := tb_corr_l5
corr_time_break_l1l5_ARGS := +case=$(abspath dv/tests/cases/corr_time_break.case)
corr_time_break_l1l5_SEED := 20

TESTS += corr_random_1_l1l5
corr_random_1_l1l5_FILES := dv/unit/corr/files.f
corr_random_1_l1l5_TOP := tb_corr_l5
corr_random_1_l1l5_ARGS := +case=$(abspath dv/tests/cases/corr_random_1.case)
corr_random_1_l1l5_SEED := 21

# Verilator builds from random register values

TESTS += corr_basic_verilator
corr_basic_verilator_FILES := dv/unit/corr/files.f
corr_basic_verilator_TOP := tb_corr
corr_basic_verilator_ARGS := +case=$(abspath dv/tests/cases/corr_basic.case)
corr_basic_verilator_SEED := 22
corr_basic_verilator_SIM := verilator

TESTS += corr_l5_basic_verilator
corr_l5_basic_verilator_FILES := dv/unit/corr/files.f
corr_l5_basic_verilator_TOP := tb_corr_l5
corr_l5_basic_verilator_ARGS := +reset_mid +case=$(abspath dv/tests/cases/corr_l5_basic.case)
corr_l5_basic_verilator_SEED := 23
corr_l5_basic_verilator_SIM := verilator

# Lane cases written by the reference model at run time

TESTS += corr_model_epoch_block_edges
corr_model_epoch_block_edges_FILES := dv/unit/corr/files.f
corr_model_epoch_block_edges_TOP := tb_corr
corr_model_epoch_block_edges_ARGS := +model_case=epoch_block_edges +root=$(abspath .)
corr_model_epoch_block_edges_SEED := 24

TESTS += corr_model_dump_across_blocks
corr_model_dump_across_blocks_FILES := dv/unit/corr/files.f
corr_model_dump_across_blocks_TOP := tb_corr_l5
corr_model_dump_across_blocks_ARGS := +model_case=dump_across_blocks +root=$(abspath .)
corr_model_dump_across_blocks_SEED := 25

TESTS += corr_model_doppler_zero_wrap
corr_model_doppler_zero_wrap_FILES := dv/unit/corr/files.f
corr_model_doppler_zero_wrap_TOP := tb_corr
corr_model_doppler_zero_wrap_ARGS := +model_case=doppler_zero_wrap +root=$(abspath .)
corr_model_doppler_zero_wrap_SEED := 26

TESTS += corr_model_switch_epoch_measure
corr_model_switch_epoch_measure_FILES := dv/unit/corr/files.f
corr_model_switch_epoch_measure_TOP := tb_corr
corr_model_switch_epoch_measure_ARGS := +model_case=switch_epoch_measure +root=$(abspath .)
corr_model_switch_epoch_measure_SEED := 27

TESTS += corr_model_correction_k2
corr_model_correction_k2_FILES := dv/unit/corr/files.f
corr_model_correction_k2_TOP := tb_corr
corr_model_correction_k2_ARGS := +model_case=correction_k2 +root=$(abspath .)
corr_model_correction_k2_SEED := 28

TESTS += corr_model_stale_correction
corr_model_stale_correction_FILES := dv/unit/corr/files.f
corr_model_stale_correction_TOP := tb_corr
corr_model_stale_correction_ARGS := +model_case=stale_correction +root=$(abspath .)
corr_model_stale_correction_SEED := 29

TESTS += corr_model_invalid_block
corr_model_invalid_block_FILES := dv/unit/corr/files.f
corr_model_invalid_block_TOP := tb_corr
corr_model_invalid_block_ARGS := +model_case=invalid_block +root=$(abspath .)
corr_model_invalid_block_SEED := 30

TESTS += corr_model_correction_edges
corr_model_correction_edges_FILES := dv/unit/corr/files.f
corr_model_correction_edges_TOP := tb_corr
corr_model_correction_edges_ARGS := +model_case=correction_edges +root=$(abspath .)
corr_model_correction_edges_SEED := 36

TESTS += corr_model_correction_edges_l5
corr_model_correction_edges_l5_FILES := dv/unit/corr/files.f
corr_model_correction_edges_l5_TOP := tb_corr_l5
corr_model_correction_edges_l5_ARGS := +model_case=correction_edges_l5 +root=$(abspath .)
corr_model_correction_edges_l5_SEED := 37

TESTS += corr_model_offset_epoch_corrections
corr_model_offset_epoch_corrections_FILES := dv/unit/corr/files.f
corr_model_offset_epoch_corrections_TOP := tb_corr
corr_model_offset_epoch_corrections_ARGS := +model_case=offset_epoch_corrections +root=$(abspath .)
corr_model_offset_epoch_corrections_SEED := 40

TESTS += corr_model_offset_epoch_corrections_l5
corr_model_offset_epoch_corrections_l5_FILES := dv/unit/corr/files.f
corr_model_offset_epoch_corrections_l5_TOP := tb_corr_l5
corr_model_offset_epoch_corrections_l5_ARGS := +model_case=offset_epoch_corrections_l5 +root=$(abspath .)
corr_model_offset_epoch_corrections_l5_SEED := 41

# Corrections due in consecutive blocks, from a code period of 1,200 samples
TESTS += corr_model_correction_consecutive
corr_model_correction_consecutive_FILES := dv/unit/corr/files.f
corr_model_correction_consecutive_TOP := tb_corr
corr_model_correction_consecutive_ARGS := +model_case=correction_consecutive +root=$(abspath .)
corr_model_correction_consecutive_SEED := 42

TESTS += corr_model_correction_consecutive_l5
corr_model_correction_consecutive_l5_FILES := dv/unit/corr/files.f
corr_model_correction_consecutive_l5_TOP := tb_corr_l5
corr_model_correction_consecutive_l5_ARGS := +model_case=correction_consecutive_l5 +root=$(abspath .)
corr_model_correction_consecutive_l5_SEED := 43

TESTS += corr_l5_overrun
corr_l5_overrun_FILES := dv/unit/corr/files.f
corr_l5_overrun_TOP := tb_corr_l5
corr_l5_overrun_ARGS := +case=$(abspath dv/tests/cases/corr_l5_overrun.case)
corr_l5_overrun_SEED := 31

# Turn overhead with every lookup answered in the next cycle

TESTS += corr_budget_fast
corr_budget_fast_FILES := dv/unit/corr/files.f
corr_budget_fast_TOP := tb_corr
corr_budget_fast_ARGS := +fast_lookups +case=$(abspath dv/tests/cases/corr_budget.case)
corr_budget_fast_SEED := 32

TESTS += corr_l5_budget_fast
corr_l5_budget_fast_FILES := dv/unit/corr/files.f
corr_l5_budget_fast_TOP := tb_corr_l5
corr_l5_budget_fast_ARGS := +fast_lookups +case=$(abspath dv/tests/cases/corr_l5_budget.case)
corr_l5_budget_fast_SEED := 33

# A late correction kept, replaced before the lookup of b + 2, and replaced after it

TESTS += corr_late_replaced
corr_late_replaced_FILES := dv/unit/corr/files.f
corr_late_replaced_TOP := tb_corr
corr_late_replaced_ARGS := +case=$(abspath dv/tests/cases/corr_late_replaced.case)
corr_late_replaced_SEED := 44

TESTS += corr_l5_late_replaced
corr_l5_late_replaced_FILES := dv/unit/corr/files.f
corr_l5_late_replaced_TOP := tb_corr_l5
corr_l5_late_replaced_ARGS := +case=$(abspath dv/tests/cases/corr_l5_late_replaced.case)
corr_l5_late_replaced_SEED := 45

TESTS += corr_model_late_correction_kept
corr_model_late_correction_kept_FILES := dv/unit/corr/files.f
corr_model_late_correction_kept_TOP := tb_corr
corr_model_late_correction_kept_ARGS := +model_case=late_correction_kept +root=$(abspath .)
corr_model_late_correction_kept_SEED := 46

TESTS += corr_model_late_correction_replaced
corr_model_late_correction_replaced_FILES := dv/unit/corr/files.f
corr_model_late_correction_replaced_TOP := tb_corr
corr_model_late_correction_replaced_ARGS := +model_case=late_correction_replaced +root=$(abspath .)
corr_model_late_correction_replaced_SEED := 47

TESTS += corr_model_late_correction_replaced_late
corr_model_late_correction_replaced_late_FILES := dv/unit/corr/files.f
corr_model_late_correction_replaced_late_TOP := tb_corr
corr_model_late_correction_replaced_late_ARGS := +model_case=late_correction_replaced_late +root=$(abspath .)
corr_model_late_correction_replaced_late_SEED := 48

TESTS += corr_model_late_correction_kept_l5
corr_model_late_correction_kept_l5_FILES := dv/unit/corr/files.f
corr_model_late_correction_kept_l5_TOP := tb_corr_l5
corr_model_late_correction_kept_l5_ARGS := +model_case=late_correction_kept_l5 +root=$(abspath .)
corr_model_late_correction_kept_l5_SEED := 49

TESTS += corr_model_late_correction_replaced_l5
corr_model_late_correction_replaced_l5_FILES := dv/unit/corr/files.f
corr_model_late_correction_replaced_l5_TOP := tb_corr_l5
corr_model_late_correction_replaced_l5_ARGS := +model_case=late_correction_replaced_l5 +root=$(abspath .)
corr_model_late_correction_replaced_l5_SEED := 50

TESTS += corr_model_late_correction_replaced_late_l5
corr_model_late_correction_replaced_late_l5_FILES := dv/unit/corr/files.f
corr_model_late_correction_replaced_late_l5_TOP := tb_corr_l5
corr_model_late_correction_replaced_late_l5_ARGS := +model_case=late_correction_replaced_late_l5 +root=$(abspath .)
corr_model_late_correction_replaced_late_l5_SEED := 51

# An entry whose SEQ repeats the last applied of its parity after 255 entries of the other,
# on time and written after the lookup of its due block

TESTS += corr_model_correction_seq_parity
corr_model_correction_seq_parity_FILES := dv/unit/corr/files.f
corr_model_correction_seq_parity_TOP := tb_corr
corr_model_correction_seq_parity_ARGS := +model_case=correction_seq_parity +root=$(abspath .)
corr_model_correction_seq_parity_SEED := 52

TESTS += corr_model_correction_seq_parity_l5
corr_model_correction_seq_parity_l5_FILES := dv/unit/corr/files.f
corr_model_correction_seq_parity_l5_TOP := tb_corr_l5
corr_model_correction_seq_parity_l5_ARGS := +model_case=correction_seq_parity_l5 +root=$(abspath .)
corr_model_correction_seq_parity_l5_SEED := 53

TESTS += corr_model_correction_seq_parity_late
corr_model_correction_seq_parity_late_FILES := dv/unit/corr/files.f
corr_model_correction_seq_parity_late_TOP := tb_corr
corr_model_correction_seq_parity_late_ARGS := +model_case=correction_seq_parity_late +root=$(abspath .)
corr_model_correction_seq_parity_late_SEED := 54

TESTS += corr_model_correction_seq_parity_late_l5
corr_model_correction_seq_parity_late_l5_FILES := dv/unit/corr/files.f
corr_model_correction_seq_parity_late_l5_TOP := tb_corr_l5
corr_model_correction_seq_parity_late_l5_ARGS := +model_case=correction_seq_parity_late_l5 +root=$(abspath .)
corr_model_correction_seq_parity_late_l5_SEED := 55
