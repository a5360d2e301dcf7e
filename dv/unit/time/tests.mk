# cpg_time unit tests, each on both builds

TESTS += time_epochs
time_epochs_FILES := dv/unit/time/files.f
time_epochs_TOP := tb_time
time_epochs_ARGS := +test=epochs
time_epochs_SEED := 1

TESTS += time_epochs_l1
time_epochs_l1_FILES := dv/unit/time/files.f
time_epochs_l1_TOP := tb_time_l1
time_epochs_l1_ARGS := +test=epochs
time_epochs_l1_SEED := 2

TESTS += time_break
time_break_FILES := dv/unit/time/files.f
time_break_TOP := tb_time
time_break_ARGS := +test=break
time_break_SEED := 3

TESTS += time_break_l1
time_break_l1_FILES := dv/unit/time/files.f
time_break_l1_TOP := tb_time_l1
time_break_l1_ARGS := +test=break
time_break_l1_SEED := 4

TESTS += time_pps
time_pps_FILES := dv/unit/time/files.f
time_pps_TOP := tb_time
time_pps_ARGS := +test=pps
time_pps_SEED := 5

TESTS += time_pps_l1
time_pps_l1_FILES := dv/unit/time/files.f
time_pps_l1_TOP := tb_time_l1
time_pps_l1_ARGS := +test=pps
time_pps_l1_SEED := 6

TESTS += time_events
time_events_FILES := dv/unit/time/files.f
time_events_TOP := tb_time
time_events_ARGS := +test=events
time_events_SEED := 7

TESTS += time_events_l1
time_events_l1_FILES := dv/unit/time/files.f
time_events_l1_TOP := tb_time_l1
time_events_l1_ARGS := +test=events
time_events_l1_SEED := 8

TESTS += time_snapshot
time_snapshot_FILES := dv/unit/time/files.f
time_snapshot_TOP := tb_time
time_snapshot_ARGS := +test=snapshot
time_snapshot_SEED := 9

TESTS += time_snapshot_l1
time_snapshot_l1_FILES := dv/unit/time/files.f
time_snapshot_l1_TOP := tb_time_l1
time_snapshot_l1_ARGS := +test=snapshot
time_snapshot_l1_SEED := 10

TESTS += time_pps_verilator
time_pps_verilator_FILES := dv/unit/time/files.f
time_pps_verilator_TOP := tb_time
time_pps_verilator_ARGS := +test=pps
time_pps_verilator_SEED := 11
time_pps_verilator_SIM := verilator

TESTS += time_break_l1_verilator
time_break_l1_verilator_FILES := dv/unit/time/files.f
time_break_l1_verilator_TOP := tb_time_l1
time_break_l1_verilator_ARGS := +test=break
time_break_l1_verilator_SEED := 12
time_break_l1_verilator_SIM := verilator

TESTS += time_pps_enable
time_pps_enable_FILES := dv/unit/time/files.f
time_pps_enable_TOP := tb_time
time_pps_enable_ARGS := +test=pps_enable
time_pps_enable_SEED := 13

TESTS += time_pps_enable_l1
time_pps_enable_l1_FILES := dv/unit/time/files.f
time_pps_enable_l1_TOP := tb_time_l1
time_pps_enable_l1_ARGS := +test=pps_enable
time_pps_enable_l1_SEED := 14

TESTS += time_pps_enable_edge
time_pps_enable_edge_FILES := dv/unit/time/files.f
time_pps_enable_edge_TOP := tb_time
time_pps_enable_edge_ARGS := +test=pps_enable_edge
time_pps_enable_edge_SEED := 15

TESTS += time_pps_enable_edge_l1
time_pps_enable_edge_l1_FILES := dv/unit/time/files.f
time_pps_enable_edge_l1_TOP := tb_time_l1
time_pps_enable_edge_l1_ARGS := +test=pps_enable_edge
time_pps_enable_edge_l1_SEED := 16

TESTS += time_mitigation
time_mitigation_FILES := dv/unit/time/files.f
time_mitigation_TOP := tb_time
time_mitigation_ARGS := +test=mitigation
time_mitigation_SEED := 17

TESTS += time_mitigation_l1
time_mitigation_l1_FILES := dv/unit/time/files.f
time_mitigation_l1_TOP := tb_time_l1
time_mitigation_l1_ARGS := +test=mitigation
time_mitigation_l1_SEED := 18

TESTS += time_mitigation_verilator
time_mitigation_verilator_FILES := dv/unit/time/files.f
time_mitigation_verilator_TOP := tb_time
time_mitigation_verilator_ARGS := +test=mitigation
time_mitigation_verilator_SEED := 19
time_mitigation_verilator_SIM := verilator

TESTS += time_pps_set_back
time_pps_set_back_FILES := dv/unit/time/files.f
time_pps_set_back_TOP := tb_time
time_pps_set_back_ARGS := +test=pps_set_back
time_pps_set_back_SEED := 20

TESTS += time_pps_set_back_l1
time_pps_set_back_l1_FILES := dv/unit/time/files.f
time_pps_set_back_l1_TOP := tb_time_l1
time_pps_set_back_l1_ARGS := +test=pps_set_back
time_pps_set_back_l1_SEED := 21
