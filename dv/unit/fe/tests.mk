# cpg_fe unit tests, each on both builds

TESTS += fe_traffic
fe_traffic_FILES := dv/unit/fe/files.f
fe_traffic_TOP := tb_fe
fe_traffic_ARGS := +test=traffic
fe_traffic_SEED := 1

TESTS += fe_traffic_l1
fe_traffic_l1_FILES := dv/unit/fe/files.f
fe_traffic_l1_TOP := tb_fe_l1
fe_traffic_l1_ARGS := +test=traffic
fe_traffic_l1_SEED := 2

TESTS += fe_fe_reset
fe_fe_reset_FILES := dv/unit/fe/files.f
fe_fe_reset_TOP := tb_fe
fe_fe_reset_ARGS := +test=fe_reset
fe_fe_reset_SEED := 3

TESTS += fe_fe_reset_l1
fe_fe_reset_l1_FILES := dv/unit/fe/files.f
fe_fe_reset_l1_TOP := tb_fe_l1
fe_fe_reset_l1_ARGS := +test=fe_reset
fe_fe_reset_l1_SEED := 4

TESTS += fe_core_reset
fe_core_reset_FILES := dv/unit/fe/files.f
fe_core_reset_TOP := tb_fe
fe_core_reset_ARGS := +test=core_reset
fe_core_reset_SEED := 5

TESTS += fe_core_reset_l1
fe_core_reset_l1_FILES := dv/unit/fe/files.f
fe_core_reset_l1_TOP := tb_fe_l1
fe_core_reset_l1_ARGS := +test=core_reset
fe_core_reset_l1_SEED := 6

TESTS += fe_pps
fe_pps_FILES := dv/unit/fe/files.f
fe_pps_TOP := tb_fe
fe_pps_ARGS := +test=pps
fe_pps_SEED := 7

TESTS += fe_pps_l1
fe_pps_l1_FILES := dv/unit/fe/files.f
fe_pps_l1_TOP := tb_fe_l1
fe_pps_l1_ARGS := +test=pps
fe_pps_l1_SEED := 8

TESTS += fe_event
fe_event_FILES := dv/unit/fe/files.f
fe_event_TOP := tb_fe
fe_event_ARGS := +test=event
fe_event_SEED := 9

TESTS += fe_event_l1
fe_event_l1_FILES := dv/unit/fe/files.f
fe_event_l1_TOP := tb_fe_l1
fe_event_l1_ARGS := +test=event
fe_event_l1_SEED := 10

TESTS += fe_traffic_verilator
fe_traffic_verilator_FILES := dv/unit/fe/files.f
fe_traffic_verilator_TOP := tb_fe
fe_traffic_verilator_ARGS := +test=traffic
fe_traffic_verilator_SEED := 11
fe_traffic_verilator_SIM := verilator

TESTS += fe_fe_reset_l1_verilator
fe_fe_reset_l1_verilator_FILES := dv/unit/fe/files.f
fe_fe_reset_l1_verilator_TOP := tb_fe_l1
fe_fe_reset_l1_verilator_ARGS := +test=fe_reset
fe_fe_reset_l1_verilator_SEED := 12
fe_fe_reset_l1_verilator_SIM := verilator

TESTS += fe_core_reset_verilator
fe_core_reset_verilator_FILES := dv/unit/fe/files.f
fe_core_reset_verilator_TOP := tb_fe
fe_core_reset_verilator_ARGS := +test=core_reset
fe_core_reset_verilator_SEED := 13
fe_core_reset_verilator_SIM := verilator

TESTS += fe_stats_windows
fe_stats_windows_FILES := dv/unit/fe/files.f
fe_stats_windows_TOP := tb_fe
fe_stats_windows_ARGS := +test=stats_windows
fe_stats_windows_SEED := 14

TESTS += fe_stats_windows_l1
fe_stats_windows_l1_FILES := dv/unit/fe/files.f
fe_stats_windows_l1_TOP := tb_fe_l1
fe_stats_windows_l1_ARGS := +test=stats_windows
fe_stats_windows_l1_SEED := 15

TESTS += fe_stats_hold
fe_stats_hold_FILES := dv/unit/fe/files.f
fe_stats_hold_TOP := tb_fe
fe_stats_hold_ARGS := +test=stats_hold
fe_stats_hold_SEED := 16

TESTS += fe_stats_hold_l1
fe_stats_hold_l1_FILES := dv/unit/fe/files.f
fe_stats_hold_l1_TOP := tb_fe_l1
fe_stats_hold_l1_ARGS := +test=stats_hold
fe_stats_hold_l1_SEED := 17

TESTS += fe_stats_resets
fe_stats_resets_FILES := dv/unit/fe/files.f
fe_stats_resets_TOP := tb_fe
fe_stats_resets_ARGS := +test=stats_resets
fe_stats_resets_SEED := 18

TESTS += fe_stats_resets_l1
fe_stats_resets_l1_FILES := dv/unit/fe/files.f
fe_stats_resets_l1_TOP := tb_fe_l1
fe_stats_resets_l1_ARGS := +test=stats_resets
fe_stats_resets_l1_SEED := 19

TESTS += fe_stats_hold_verilator
fe_stats_hold_verilator_FILES := dv/unit/fe/files.f
fe_stats_hold_verilator_TOP := tb_fe
fe_stats_hold_verilator_ARGS := +test=stats_hold
fe_stats_hold_verilator_SEED := 20
fe_stats_hold_verilator_SIM := verilator

TESTS += fe_stats_ctrl_edges
fe_stats_ctrl_edges_FILES := dv/unit/fe/files.f
fe_stats_ctrl_edges_TOP := tb_fe
fe_stats_ctrl_edges_ARGS := +test=stats_ctrl_edges
fe_stats_ctrl_edges_SEED := 21

TESTS += fe_stats_ctrl_edges_l1
fe_stats_ctrl_edges_l1_FILES := dv/unit/fe/files.f
fe_stats_ctrl_edges_l1_TOP := tb_fe_l1
fe_stats_ctrl_edges_l1_ARGS := +test=stats_ctrl_edges
fe_stats_ctrl_edges_l1_SEED := 22

TESTS += fe_stats_restart_ready
fe_stats_restart_ready_FILES := dv/unit/fe/files.f
fe_stats_restart_ready_TOP := tb_fe
fe_stats_restart_ready_ARGS := +test=stats_restart_ready
fe_stats_restart_ready_SEED := 23

TESTS += fe_stats_restart_ready_l1
fe_stats_restart_ready_l1_FILES := dv/unit/fe/files.f
fe_stats_restart_ready_l1_TOP := tb_fe_l1
fe_stats_restart_ready_l1_ARGS := +test=stats_restart_ready
fe_stats_restart_ready_l1_SEED := 24

TESTS += fe_stats_release_edges
fe_stats_release_edges_FILES := dv/unit/fe/files.f
fe_stats_release_edges_TOP := tb_fe
fe_stats_release_edges_ARGS := +test=stats_release_edges
fe_stats_release_edges_SEED := 25

TESTS += fe_stats_release_edges_l1
fe_stats_release_edges_l1_FILES := dv/unit/fe/files.f
fe_stats_release_edges_l1_TOP := tb_fe_l1
fe_stats_release_edges_l1_ARGS := +test=stats_release_edges
fe_stats_release_edges_l1_SEED := 26

TESTS += fe_stats_held_read
fe_stats_held_read_FILES := dv/unit/fe/files.f
fe_stats_held_read_TOP := tb_fe
fe_stats_held_read_ARGS := +test=stats_held_read
fe_stats_held_read_SEED := 27

TESTS += fe_stats_held_read_l1
fe_stats_held_read_l1_FILES := dv/unit/fe/files.f
fe_stats_held_read_l1_TOP := tb_fe_l1
fe_stats_held_read_l1_ARGS := +test=stats_held_read
fe_stats_held_read_l1_SEED := 28

TESTS += fe_stats_ctrl_edges_l1_verilator
fe_stats_ctrl_edges_l1_verilator_FILES := dv/unit/fe/files.f
fe_stats_ctrl_edges_l1_verilator_TOP := tb_fe_l1
fe_stats_ctrl_edges_l1_verilator_ARGS := +test=stats_ctrl_edges
fe_stats_ctrl_edges_l1_verilator_SEED := 29
fe_stats_ctrl_edges_l1_verilator_SIM := verilator

TESTS += fe_stats_release_edges_verilator
fe_stats_release_edges_verilator_FILES := dv/unit/fe/files.f
fe_stats_release_edges_verilator_TOP := tb_fe
fe_stats_release_edges_verilator_ARGS := +test=stats_release_edges
fe_stats_release_edges_verilator_SEED := 30
fe_stats_release_edges_verilator_SIM := verilator

TESTS += fe_mit_off
fe_mit_off_FILES := dv/unit/fe/files.f
fe_mit_off_TOP := tb_fe
fe_mit_off_ARGS := +test=mit_off
fe_mit_off_SEED := 31

TESTS += fe_mit_off_l1
fe_mit_off_l1_FILES := dv/unit/fe/files.f
fe_mit_off_l1_TOP := tb_fe_l1
fe_mit_off_l1_ARGS := +test=mit_off
fe_mit_off_l1_SEED := 32

TESTS += fe_mit_off_verilator
fe_mit_off_verilator_FILES := dv/unit/fe/files.f
fe_mit_off_verilator_TOP := tb_fe
fe_mit_off_verilator_ARGS := +test=mit_off
fe_mit_off_verilator_SEED := 33
fe_mit_off_verilator_SIM := verilator
