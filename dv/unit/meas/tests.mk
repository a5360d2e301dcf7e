# cpg_meas unit tests, each on both builds

TESTS += meas_records
meas_records_FILES := dv/unit/meas/files.f
meas_records_TOP := tb_meas
meas_records_ARGS := +test=records
meas_records_SEED := 1

TESTS += meas_records_l1l5
meas_records_l1l5_FILES := dv/unit/meas/files.f
meas_records_l1l5_TOP := tb_meas_l1l5
meas_records_l1l5_ARGS := +test=records
meas_records_l1l5_SEED := 2

TESTS += meas_burst
meas_burst_FILES := dv/unit/meas/files.f
meas_burst_TOP := tb_meas
meas_burst_ARGS := +test=burst
meas_burst_SEED := 3

TESTS += meas_burst_l1l5
meas_burst_l1l5_FILES := dv/unit/meas/files.f
meas_burst_l1l5_TOP := tb_meas_l1l5
meas_burst_l1l5_ARGS := +test=burst
meas_burst_l1l5_SEED := 4

TESTS += meas_full
meas_full_FILES := dv/unit/meas/files.f
meas_full_TOP := tb_meas
meas_full_ARGS := +test=full
meas_full_SEED := 5

TESTS += meas_full_l1l5
meas_full_l1l5_FILES := dv/unit/meas/files.f
meas_full_l1l5_TOP := tb_meas_l1l5
meas_full_l1l5_ARGS := +test=full
meas_full_l1l5_SEED := 6

TESTS += meas_refused
meas_refused_FILES := dv/unit/meas/files.f
meas_refused_TOP := tb_meas
meas_refused_ARGS := +test=refused
meas_refused_SEED := 7

TESTS += meas_refused_l1l5
meas_refused_l1l5_FILES := dv/unit/meas/files.f
meas_refused_l1l5_TOP := tb_meas_l1l5
meas_refused_l1l5_ARGS := +test=refused
meas_refused_l1l5_SEED := 8

TESTS += meas_time_break
meas_time_break_FILES := dv/unit/meas/files.f
meas_time_break_TOP := tb_meas
meas_time_break_ARGS := +test=time_break
meas_time_break_SEED := 9

TESTS += meas_time_break_l1l5
meas_time_break_l1l5_FILES := dv/unit/meas/files.f
meas_time_break_l1l5_TOP := tb_meas_l1l5
meas_time_break_l1l5_ARGS := +test=time_break
meas_time_break_l1l5_SEED := 10

TESTS += meas_discard
meas_discard_FILES := dv/unit/meas/files.f
meas_discard_TOP := tb_meas
meas_discard_ARGS := +test=discard
meas_discard_SEED := 11

TESTS += meas_discard_l1l5
meas_discard_l1l5_FILES := dv/unit/meas/files.f
meas_discard_l1l5_TOP := tb_meas_l1l5
meas_discard_l1l5_ARGS := +test=discard
meas_discard_l1l5_SEED := 12

TESTS += meas_reset
meas_reset_FILES := dv/unit/meas/files.f
meas_reset_TOP := tb_meas
meas_reset_ARGS := +test=reset
meas_reset_SEED := 13

TESTS += meas_reset_l1l5
meas_reset_l1l5_FILES := dv/unit/meas/files.f
meas_reset_l1l5_TOP := tb_meas_l1l5
meas_reset_l1l5_ARGS := +test=reset
meas_reset_l1l5_SEED := 14

TESTS += meas_records_verilator
meas_records_verilator_FILES := dv/unit/meas/files.f
meas_records_verilator_TOP := tb_meas
meas_records_verilator_ARGS := +test=records
meas_records_verilator_SEED := 15
meas_records_verilator_SIM := verilator

TESTS += meas_full_verilator
meas_full_verilator_FILES := dv/unit/meas/files.f
meas_full_verilator_TOP := tb_meas
meas_full_verilator_ARGS := +test=full
meas_full_verilator_SEED := 16
meas_full_verilator_SIM := verilator

# From random register values in the DUT, so that an interrupt counted during
# reset would show
TESTS += meas_records_random_state
meas_records_random_state_FILES := dv/unit/meas/files.f
meas_records_random_state_TOP := tb_meas
meas_records_random_state_ARGS := +test=records $(call SIM_RANDOM_START,202,cpg_meas)
meas_records_random_state_SEED := 17

TESTS += meas_full_random_state
meas_full_random_state_FILES := dv/unit/meas/files.f
meas_full_random_state_TOP := tb_meas
meas_full_random_state_ARGS := +test=full $(call SIM_RANDOM_START,202,cpg_meas)
meas_full_random_state_SEED := 18

TESTS += meas_mitigation
meas_mitigation_FILES := dv/unit/meas/files.f
meas_mitigation_TOP := tb_meas
meas_mitigation_ARGS := +test=mitigation
meas_mitigation_SEED := 19

TESTS += meas_mitigation_l1l5
meas_mitigation_l1l5_FILES := dv/unit/meas/files.f
meas_mitigation_l1l5_TOP := tb_meas_l1l5
meas_mitigation_l1l5_ARGS := +test=mitigation
meas_mitigation_l1l5_SEED := 20
