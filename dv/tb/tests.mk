# Top-level tests, both builds

TESTS += model_selftest
model_selftest_FILES := dv/tb/files_model.f
model_selftest_TOP := tb_model
model_selftest_SEED := 1

TESTS += top_smoke_l1
top_smoke_l1_FILES := dv/tb/files_l1.f
top_smoke_l1_TOP := tb_top
top_smoke_l1_ARGS := +test=smoke +reset_sync_edges=2 $(call SIM_RANDOM_START,11,cpg_top_l1)
top_smoke_l1_SEED := 1

TESTS += top_smoke_l1l5
top_smoke_l1l5_FILES := dv/tb/files_l1l5.f
top_smoke_l1l5_TOP := tb_top
top_smoke_l1l5_ARGS := +test=smoke +reset_sync_edges=2 $(call SIM_RANDOM_START,12,cpg_top_l1l5)
top_smoke_l1l5_SEED := 2

TESTS += top_resets_l1
top_resets_l1_FILES := dv/tb/files_l1.f
top_resets_l1_TOP := tb_top
top_resets_l1_ARGS := +test=resets +reset_sync_edges=2 +rounds=4 $(call SIM_RANDOM_START,13,cpg_top_l1)
top_resets_l1_SEED := 4

TESTS += top_resets_l1l5
top_resets_l1l5_FILES := dv/tb/files_l1l5.f
top_resets_l1l5_TOP := tb_top
top_resets_l1l5_ARGS := +test=resets +reset_sync_edges=2 +rounds=4 $(call SIM_RANDOM_START,14,cpg_top_l1l5)
top_resets_l1l5_SEED := 5

# Tracking, records and error cases

TESTS += top_track_one_l1
top_track_one_l1_FILES := dv/tb/files_l1.f
top_track_one_l1_TOP := tb_top
top_track_one_l1_ARGS := +test=track_one +reset_sync_edges=2 +end_count=150000 +max_cycles=4000000
top_track_one_l1_SEED := 21

TESTS += top_track_one_l1l5
top_track_one_l1l5_FILES := dv/tb/files_l1l5.f
top_track_one_l1l5_TOP := tb_top
top_track_one_l1l5_ARGS := +test=track_one +reset_sync_edges=2 +end_count=150000 +max_cycles=4000000
top_track_one_l1l5_SEED := 22

TESTS += top_track_all_l1
top_track_all_l1_FILES := dv/tb/files_l1.f
top_track_all_l1_TOP := tb_top
top_track_all_l1_ARGS := +test=track_all +reset_sync_edges=2 +end_count=95000 +max_cycles=4000000
top_track_all_l1_SEED := 23

TESTS += top_track_all_l1l5
top_track_all_l1l5_FILES := dv/tb/files_l1l5.f
top_track_all_l1l5_TOP := tb_top
top_track_all_l1l5_ARGS := +test=track_all +reset_sync_edges=2 +end_count=95000 +max_cycles=4000000
top_track_all_l1l5_SEED := 24

TESTS += top_track_backpressure_l1
top_track_backpressure_l1_FILES := dv/tb/files_l1.f
top_track_backpressure_l1_TOP := tb_top
top_track_backpressure_l1_ARGS := +test=track_one +reset_sync_edges=2 +backpressure +end_count=150000 +max_cycles=4000000
top_track_backpressure_l1_SEED := 25

TESTS += top_track_backpressure_l1l5
top_track_backpressure_l1l5_FILES := dv/tb/files_l1l5.f
top_track_backpressure_l1l5_TOP := tb_top
top_track_backpressure_l1l5_ARGS := +test=track_one +reset_sync_edges=2 +backpressure +end_count=150000 +max_cycles=4000000
top_track_backpressure_l1l5_SEED := 26

# The run ends once the second record after the overflow is in memory
TESTS += top_fifo_overflow_l1
top_fifo_overflow_l1_FILES := dv/tb/files_l1.f
top_fifo_overflow_l1_TOP := tb_top
top_fifo_overflow_l1_ARGS := +test=track_one +reset_sync_edges=2 +fifo_overflow +end_count=131000 +max_cycles=4000000
top_fifo_overflow_l1_SEED := 27
top_fifo_overflow_l1_TIMEOUT := 1200

TESTS += top_fifo_overflow_l1l5
top_fifo_overflow_l1l5_FILES := dv/tb/files_l1l5.f
top_fifo_overflow_l1l5_TOP := tb_top
top_fifo_overflow_l1l5_ARGS := +test=track_one +reset_sync_edges=2 +fifo_overflow +end_count=131000 +max_cycles=4000000
top_fifo_overflow_l1l5_SEED := 28
top_fifo_overflow_l1l5_TIMEOUT := 1200

TESTS += top_ring_full_l1
top_ring_full_l1_FILES := dv/tb/files_l1.f
top_ring_full_l1_TOP := tb_top
top_ring_full_l1_ARGS := +test=track_one +reset_sync_edges=2 +ring_full +ring_size=3 +scenario_ms=9 +end_count=350000 +max_cycles=9000000
top_ring_full_l1_SEED := 29

TESTS += top_ring_full_l1l5
top_ring_full_l1l5_FILES := dv/tb/files_l1l5.f
top_ring_full_l1l5_TOP := tb_top
top_ring_full_l1l5_ARGS := +test=track_one +reset_sync_edges=2 +ring_full +ring_size=3 +scenario_ms=9 +end_count=350000 +max_cycles=9000000
top_ring_full_l1l5_SEED := 30

TESTS += top_ring_error_l1
top_ring_error_l1_FILES := dv/tb/files_l1.f
top_ring_error_l1_TOP := tb_top
top_ring_error_l1_ARGS := +test=track_one +reset_sync_edges=2 +ring_error +scenario_ms=7 +end_count=270000 +max_cycles=7000000
top_ring_error_l1_SEED := 31

TESTS += top_ring_error_l1l5
top_ring_error_l1l5_FILES := dv/tb/files_l1l5.f
top_ring_error_l1l5_TOP := tb_top
top_ring_error_l1l5_ARGS := +test=track_one +reset_sync_edges=2 +ring_error +scenario_ms=7 +end_count=270000 +max_cycles=7000000
top_ring_error_l1l5_SEED := 32

TESTS += top_reset_dma_l1
top_reset_dma_l1_FILES := dv/tb/files_l1.f
top_reset_dma_l1_TOP := tb_top
top_reset_dma_l1_ARGS := +test=track_one +reset_sync_edges=2 +reset_dma +scenario_ms=7 +end_count=270000 +max_cycles=7000000
top_reset_dma_l1_SEED := 33

TESTS += top_reset_dma_l1l5
top_reset_dma_l1l5_FILES := dv/tb/files_l1l5.f
top_reset_dma_l1l5_TOP := tb_top
top_reset_dma_l1l5_ARGS := +test=track_one +reset_sync_edges=2 +reset_dma +scenario_ms=7 +end_count=270000 +max_cycles=7000000
top_reset_dma_l1l5_SEED := 34

TESTS += top_segment_l1
top_segment_l1_FILES := dv/tb/files_l1.f
top_segment_l1_TOP := tb_top
top_segment_l1_ARGS := +test=segment +reset_sync_edges=2 +end_count=270000 +max_cycles=7000000
top_segment_l1_SEED := 35

TESTS += top_segment_l1l5
top_segment_l1l5_FILES := dv/tb/files_l1l5.f
top_segment_l1l5_TOP := tb_top
top_segment_l1l5_ARGS := +test=segment +reset_sync_edges=2 +end_count=270000 +max_cycles=7000000
top_segment_l1l5_SEED := 36

TESTS += top_reset_read_l1
top_reset_read_l1_FILES := dv/tb/files_l1.f
top_reset_read_l1_TOP := tb_top
top_reset_read_l1_ARGS := +test=segment +reset_sync_edges=2 +reset_read +end_count=270000 +max_cycles=7000000
top_reset_read_l1_SEED := 37

TESTS += top_reset_read_l1l5
top_reset_read_l1l5_FILES := dv/tb/files_l1l5.f
top_reset_read_l1l5_TOP := tb_top
top_reset_read_l1l5_ARGS := +test=segment +reset_sync_edges=2 +reset_read +end_count=270000 +max_cycles=7000000
top_reset_read_l1l5_SEED := 38

# Assisted tracking and the corner cases of the requirements at the top level

TESTS += top_wipe_l1
top_wipe_l1_FILES := dv/tb/files_l1.f
top_wipe_l1_TOP := tb_top
top_wipe_l1_ARGS := +test=wipe +reset_sync_edges=2 +end_count=3330000 +max_cycles=31000000
top_wipe_l1_SEED := 91
top_wipe_l1_TIMEOUT := 1500

TESTS += top_wipe_l1l5
top_wipe_l1l5_FILES := dv/tb/files_l1l5.f
top_wipe_l1l5_TOP := tb_top
top_wipe_l1l5_ARGS := +test=wipe +reset_sync_edges=2 +end_count=3330000 +max_cycles=31000000
top_wipe_l1l5_SEED := 92
top_wipe_l1l5_TIMEOUT := 1500

TESTS += top_mismatch_l1
top_mismatch_l1_FILES := dv/tb/files_l1.f
top_mismatch_l1_TOP := tb_top
top_mismatch_l1_ARGS := +test=mismatch +reset_sync_edges=2 +end_count=2510000 +max_cycles=24000000
top_mismatch_l1_SEED := 93
top_mismatch_l1_TIMEOUT := 1200

TESTS += top_mismatch_l1l5
top_mismatch_l1l5_FILES := dv/tb/files_l1l5.f
top_mismatch_l1l5_TOP := tb_top
top_mismatch_l1l5_ARGS := +test=mismatch +reset_sync_edges=2 +end_count=2510000 +max_cycles=24000000
top_mismatch_l1l5_SEED := 94
top_mismatch_l1l5_TIMEOUT := 1200

TESTS += top_seg_code_meas_l1
top_seg_code_meas_l1_FILES := dv/tb/files_l1.f
top_seg_code_meas_l1_TOP := tb_top
top_seg_code_meas_l1_ARGS := +test=seg_code_meas +reset_sync_edges=2 +end_count=170000 +max_cycles=4000000
top_seg_code_meas_l1_SEED := 95

TESTS += top_seg_code_meas_l1l5
top_seg_code_meas_l1l5_FILES := dv/tb/files_l1l5.f
top_seg_code_meas_l1l5_TOP := tb_top
top_seg_code_meas_l1l5_ARGS := +test=seg_code_meas +reset_sync_edges=2 +end_count=170000 +max_cycles=4000000
top_seg_code_meas_l1l5_SEED := 96

# The shortest run from a band port to a record, which make netlist-test also
# runs on the netlists
TESTS += top_track_short_l1
top_track_short_l1_FILES := dv/tb/files_l1.f
top_track_short_l1_TOP := tb_top
top_track_short_l1_ARGS := +test=track_short +reset_sync_edges=2 +end_count=68000 +max_cycles=1000000
top_track_short_l1_SEED := 97

TESTS += top_track_short_l1l5
top_track_short_l1l5_FILES := dv/tb/files_l1l5.f
top_track_short_l1l5_TOP := tb_top
top_track_short_l1l5_ARGS := +test=track_short +reset_sync_edges=2 +end_count=68000 +max_cycles=1000000
top_track_short_l1l5_SEED := 98

# Acquisition and handover

TESTS += top_search_l1
top_search_l1_FILES := dv/tb/files_l1.f
top_search_l1_TOP := tb_top
top_search_l1_ARGS := +test=search_l1 +reset_sync_edges=2 +max_cycles=6000000
top_search_l1_SEED := 51

TESTS += top_handover_l1
top_handover_l1_FILES := dv/tb/files_l1.f
top_handover_l1_TOP := tb_top
top_handover_l1_ARGS := +test=handover +reset_sync_edges=2 +max_cycles=10000000
top_handover_l1_SEED := 52

TESTS += top_search_l5_l1l5
top_search_l5_l1l5_FILES := dv/tb/files_l1l5.f
top_search_l5_l1l5_TOP := tb_top
top_search_l5_l1l5_ARGS := +test=search_l5 +reset_sync_edges=2 +max_cycles=6000000
top_search_l5_l1l5_SEED := 53

# An fe reset of 1 to 60 fe_clk cycles while slot 0 takes samples
TESTS += top_search_fe_reset_slot_l1
top_search_fe_reset_slot_l1_FILES := dv/tb/files_l1.f
top_search_fe_reset_slot_l1_TOP := tb_top
top_search_fe_reset_slot_l1_ARGS := +test=search_fe_reset_slot_l1 +reset_sync_edges=2 +max_cycles=6000000
top_search_fe_reset_slot_l1_SEED := 166

TESTS += top_search_fe_reset_slot_l1l5
top_search_fe_reset_slot_l1l5_FILES := dv/tb/files_l1l5.f
top_search_fe_reset_slot_l1l5_TOP := tb_top
top_search_fe_reset_slot_l1l5_ARGS := +test=search_fe_reset_slot_l5 +reset_sync_edges=2 +max_cycles=6000000
top_search_fe_reset_slot_l1l5_SEED := 167

# A search, 20 ms with no channel running, then the handover. A 100-ms gap took
# 9 and 11 minutes on a loaded machine.
TESTS += top_handover_gap_l1
top_handover_gap_l1_FILES := dv/tb/files_cover_l1.f
top_handover_gap_l1_TOP := tb_top
top_handover_gap_l1_ARGS := +test=handover_late +reset_sync_edges=2 +gap_ms=20 +max_cycles=30000000
top_handover_gap_l1_SEED := 55
top_handover_gap_l1_TIMEOUT := 1200

TESTS += top_handover_gap_l1l5
top_handover_gap_l1l5_FILES := dv/tb/files_cover_l1l5.f
top_handover_gap_l1l5_TOP := tb_top
top_handover_gap_l1l5_ARGS := +test=handover_late +reset_sync_edges=2 +gap_ms=20 +max_cycles=30000000
top_handover_gap_l1l5_SEED := 56
top_handover_gap_l1l5_TIMEOUT := 1200

TESTS += top_search_pair_l1l5
top_search_pair_l1l5_FILES := dv/tb/files_l1l5.f
top_search_pair_l1l5_TOP := tb_top
top_search_pair_l1l5_ARGS := +test=search_pair +reset_sync_edges=2 +max_cycles=6000000
top_search_pair_l1l5_SEED := 54

# The 200-ms code-bias runs take far longer than CI allows and run through
# their own target.
BIAS_TESTS := top_bias_l1 top_bias_l1l5
top_bias_l1_FILES := dv/tb/files_l1.f
top_bias_l1_TOP := tb_top
top_bias_l1_ARGS := +test=bias +reset_sync_edges=2 +bias +end_count=8300000 +max_cycles=80000000
top_bias_l1_SEED := 41
top_bias_l1_TIMEOUT := 36000

top_bias_l1l5_FILES := dv/tb/files_l1l5.f
top_bias_l1l5_TOP := tb_top
top_bias_l1l5_ARGS := +test=bias +reset_sync_edges=2 +bias +end_count=8300000 +max_cycles=80000000
top_bias_l1l5_SEED := 42
top_bias_l1l5_TIMEOUT := 36000

.PHONY: test-bias
test-bias:
	$(shell mkdir -p build/test)$(file >build/test/bias.tsv,$(foreach t,$(BIAS_TESTS),$(call test_row,$(t))$(newline)))
	@$(PYTHON) scripts/run_tests.py --manifest build/test/bias.tsv --jobs $(JOBS) --out build/test

# The top level runs under Verilator through its own target, make
# test-verilator. Each of its two builds takes about two minutes.
VERILATOR_TESTS := top_smoke_l1_verilator top_smoke_l1l5_verilator
top_smoke_l1_verilator_FILES := dv/tb/files_l1.f
top_smoke_l1_verilator_TOP := tb_top
top_smoke_l1_verilator_ARGS := +test=smoke +reset_sync_edges=2
top_smoke_l1_verilator_SEED := 3
top_smoke_l1_verilator_SIM := verilator
top_smoke_l1l5_verilator_FILES := dv/tb/files_l1l5.f
top_smoke_l1l5_verilator_TOP := tb_top
top_smoke_l1l5_verilator_ARGS := +test=smoke +reset_sync_edges=2
top_smoke_l1l5_verilator_SEED := 4
top_smoke_l1l5_verilator_SIM := verilator

.PHONY: test-verilator
test-verilator:
	$(shell mkdir -p build/test)$(file >build/test/verilator.tsv,$(foreach t,$(VERILATOR_TESTS),$(call test_row,$(t))$(newline)))
	@$(PYTHON) scripts/run_tests.py --manifest build/test/verilator.tsv --jobs $(JOBS) --out build/test

# Code-bias runs at zero Doppler, code phase 0.3 sample past a whole chip,
# through make test-bias
BIAS_TESTS += top_bias_zero_l1 top_bias_zero_l1l5
top_bias_zero_l1_FILES := dv/tb/files_l1.f
top_bias_zero_l1_TOP := tb_top
top_bias_zero_l1_ARGS := +test=bias_zero +reset_sync_edges=2 +bias +end_count=8300000 +max_cycles=80000000
top_bias_zero_l1_SEED := 43
top_bias_zero_l1_TIMEOUT := 36000

top_bias_zero_l1l5_FILES := dv/tb/files_l1l5.f
top_bias_zero_l1l5_TOP := tb_top
top_bias_zero_l1l5_ARGS := +test=bias_zero +reset_sync_edges=2 +bias +end_count=8300000 +max_cycles=80000000
top_bias_zero_l1l5_SEED := 44
top_bias_zero_l1l5_TIMEOUT := 36000

# Code pull-in from 0.1 chip at zero Doppler with a 40 Hz DLL and the bias over
# the records after the first 30. A 60-ms run took seven to eight minutes on a
# busy machine, so it runs through make test-bias.
BIAS_TESTS += top_bias_pull_l1 top_bias_pull_l1l5
top_bias_pull_l1_FILES := dv/tb/files_l1.f
top_bias_pull_l1_TOP := tb_top
top_bias_pull_l1_ARGS := +test=bias_pull +reset_sync_edges=2 +end_count=2440000 +max_cycles=30000000
top_bias_pull_l1_SEED := 45
top_bias_pull_l1_TIMEOUT := 1800

top_bias_pull_l1l5_FILES := dv/tb/files_l1l5.f
top_bias_pull_l1l5_TOP := tb_top
top_bias_pull_l1l5_ARGS := +test=bias_pull +reset_sync_edges=2 +end_count=2440000 +max_cycles=30000000
top_bias_pull_l1l5_SEED := 46
top_bias_pull_l1l5_TIMEOUT := 1800

# PPS, event tags and front-end statistics, checked by the model's time-check
# and stats-check

TESTS += top_pps_l1
top_pps_l1_FILES := dv/tb/files_l1.f
top_pps_l1_TOP := tb_top
top_pps_l1_ARGS := +test=pps +reset_sync_edges=2 +max_cycles=4000000
top_pps_l1_SEED := 61

TESTS += top_pps_l1l5
top_pps_l1l5_FILES := dv/tb/files_l1l5.f
top_pps_l1l5_TOP := tb_top
top_pps_l1l5_ARGS := +test=pps +reset_sync_edges=2 +max_cycles=4000000
top_pps_l1l5_SEED := 62

TESTS += top_pps_steer_l1
top_pps_steer_l1_FILES := dv/tb/files_l1.f
top_pps_steer_l1_TOP := tb_top
top_pps_steer_l1_ARGS := +test=pps_steer +reset_sync_edges=2 +max_cycles=4000000
top_pps_steer_l1_SEED := 63

TESTS += top_pps_steer_l1l5
top_pps_steer_l1l5_FILES := dv/tb/files_l1l5.f
top_pps_steer_l1l5_TOP := tb_top
top_pps_steer_l1l5_ARGS := +test=pps_steer +reset_sync_edges=2 +max_cycles=4000000
top_pps_steer_l1l5_SEED := 64

TESTS += top_pps_resets_l1
top_pps_resets_l1_FILES := dv/tb/files_l1.f
top_pps_resets_l1_TOP := tb_top
top_pps_resets_l1_ARGS := +test=pps_resets +reset_sync_edges=2 +max_cycles=3000000
top_pps_resets_l1_SEED := 71

TESTS += top_pps_resets_l1l5
top_pps_resets_l1l5_FILES := dv/tb/files_l1l5.f
top_pps_resets_l1l5_TOP := tb_top
top_pps_resets_l1l5_ARGS := +test=pps_resets +reset_sync_edges=2 +max_cycles=3000000
top_pps_resets_l1l5_SEED := 72

TESTS += top_pps_late_l1
top_pps_late_l1_FILES := dv/tb/files_l1.f
top_pps_late_l1_TOP := tb_top
top_pps_late_l1_ARGS := +test=pps_late +reset_sync_edges=2 +max_cycles=3000000
top_pps_late_l1_SEED := 75

TESTS += top_pps_late_l1l5
top_pps_late_l1l5_FILES := dv/tb/files_l1l5.f
top_pps_late_l1l5_TOP := tb_top
top_pps_late_l1l5_ARGS := +test=pps_late +reset_sync_edges=2 +max_cycles=3000000
top_pps_late_l1l5_SEED := 76

TESTS += top_pps_disable_l1
top_pps_disable_l1_FILES := dv/tb/files_l1.f
top_pps_disable_l1_TOP := tb_top
top_pps_disable_l1_ARGS := +test=pps_disable +reset_sync_edges=2 +max_cycles=4000000
top_pps_disable_l1_SEED := 77

TESTS += top_pps_disable_l1l5
top_pps_disable_l1l5_FILES := dv/tb/files_l1l5.f
top_pps_disable_l1l5_TOP := tb_top
top_pps_disable_l1l5_ARGS := +test=pps_disable +reset_sync_edges=2 +max_cycles=4000000
top_pps_disable_l1l5_SEED := 78

TESTS += top_pps_enable_window_l1
top_pps_enable_window_l1_FILES := dv/tb/files_l1.f
top_pps_enable_window_l1_TOP := tb_top
top_pps_enable_window_l1_ARGS := +test=pps_enable_window +reset_sync_edges=2 +max_cycles=2000000
top_pps_enable_window_l1_SEED := 79

TESTS += top_pps_enable_window_l1l5
top_pps_enable_window_l1l5_FILES := dv/tb/files_l1l5.f
top_pps_enable_window_l1l5_TOP := tb_top
top_pps_enable_window_l1l5_ARGS := +test=pps_enable_window +reset_sync_edges=2 +max_cycles=2000000
top_pps_enable_window_l1l5_SEED := 80

TESTS += top_events_l1
top_events_l1_FILES := dv/tb/files_l1.f
top_events_l1_TOP := tb_top
top_events_l1_ARGS := +test=events +reset_sync_edges=2 +max_cycles=3000000
top_events_l1_SEED := 65

TESTS += top_events_l1l5
top_events_l1l5_FILES := dv/tb/files_l1l5.f
top_events_l1l5_TOP := tb_top
top_events_l1l5_ARGS := +test=events +reset_sync_edges=2 +max_cycles=3000000
top_events_l1l5_SEED := 66

TESTS += top_events_second_l1
top_events_second_l1_FILES := dv/tb/files_l1.f
top_events_second_l1_TOP := tb_top
top_events_second_l1_ARGS := +test=events_second +reset_sync_edges=2 +max_cycles=2000000
top_events_second_l1_SEED := 73

TESTS += top_events_second_l1l5
top_events_second_l1l5_FILES := dv/tb/files_l1l5.f
top_events_second_l1l5_TOP := tb_top
top_events_second_l1l5_ARGS := +test=events_second +reset_sync_edges=2 +max_cycles=2000000
top_events_second_l1l5_SEED := 74

TESTS += top_stats_l1
top_stats_l1_FILES := dv/tb/files_l1.f
top_stats_l1_TOP := tb_top
top_stats_l1_ARGS := +test=stats +reset_sync_edges=2 +max_cycles=3000000
top_stats_l1_SEED := 67

TESTS += top_stats_l1l5
top_stats_l1l5_FILES := dv/tb/files_l1l5.f
top_stats_l1l5_TOP := tb_top
top_stats_l1l5_ARGS := +test=stats +reset_sync_edges=2 +max_cycles=3000000
top_stats_l1l5_SEED := 68

TESTS += top_stats_track_l1
top_stats_track_l1_FILES := dv/tb/files_l1.f
top_stats_track_l1_TOP := tb_top
top_stats_track_l1_ARGS := +test=stats_track +reset_sync_edges=2 +end_count=190000 +max_cycles=5000000
top_stats_track_l1_SEED := 69

TESTS += top_stats_track_l1l5
top_stats_track_l1l5_FILES := dv/tb/files_l1l5.f
top_stats_track_l1l5_TOP := tb_top
top_stats_track_l1l5_ARGS := +test=stats_track +reset_sync_edges=2 +end_count=190000 +max_cycles=5000000
top_stats_track_l1l5_SEED := 70

TESTS += top_fe_reset_burst_l1
top_fe_reset_burst_l1_FILES := dv/tb/files_l1.f
top_fe_reset_burst_l1_TOP := tb_top
top_fe_reset_burst_l1_ARGS := +test=fe_reset_burst +reset_sync_edges=2 +rounds=24 +max_cycles=8000000
top_fe_reset_burst_l1_SEED := 83

TESTS += top_fe_reset_burst_l1l5
top_fe_reset_burst_l1l5_FILES := dv/tb/files_l1l5.f
top_fe_reset_burst_l1l5_TOP := tb_top
top_fe_reset_burst_l1l5_ARGS := +test=fe_reset_burst +reset_sync_edges=2 +rounds=24 +max_cycles=8000000
top_fe_reset_burst_l1l5_SEED := 84

# RAM macro path: the wrappers tiled from the platform's macro models

TESTS += top_smoke_macros_l1
top_smoke_macros_l1_FILES := dv/tb/files_macros_l1.f
top_smoke_macros_l1_TOP := tb_top
top_smoke_macros_l1_ARGS := +test=smoke +reset_sync_edges=2 +macro_models=134 --two-state=random:11 --two-state-module cpg_top_l1
top_smoke_macros_l1_SEED := 1

TESTS += top_smoke_macros_l1l5
top_smoke_macros_l1l5_FILES := dv/tb/files_macros_l1l5.f
top_smoke_macros_l1l5_TOP := tb_top
top_smoke_macros_l1l5_ARGS := +test=smoke +reset_sync_edges=2 +macro_models=197 --two-state=random:12 --two-state-module cpg_top_l1l5
top_smoke_macros_l1l5_SEED := 2

TESTS += top_track_one_macros_l1
top_track_one_macros_l1_FILES := dv/tb/files_macros_l1.f
top_track_one_macros_l1_TOP := tb_top
top_track_one_macros_l1_ARGS := +test=track_one +reset_sync_edges=2 +end_count=150000 +max_cycles=4000000 +macro_models=134
top_track_one_macros_l1_SEED := 21

TESTS += top_track_one_macros_l1l5
top_track_one_macros_l1l5_FILES := dv/tb/files_macros_l1l5.f
top_track_one_macros_l1l5_TOP := tb_top
top_track_one_macros_l1l5_ARGS := +test=track_one +reset_sync_edges=2 +end_count=150000 +max_cycles=4000000 +macro_models=197
top_track_one_macros_l1l5_SEED := 22

# An L5 search on slot 0 and an L1 search on slot 1 on the macro path, both
# records and maps checked against the model
TESTS += top_search_pair_macros_l1l5
top_search_pair_macros_l1l5_FILES := dv/tb/files_macros_l1l5.f
top_search_pair_macros_l1l5_TOP := tb_top
top_search_pair_macros_l1l5_ARGS := +test=search_pair +reset_sync_edges=2 +max_cycles=6000000 +macro_models=197
top_search_pair_macros_l1l5_SEED := 54

# Both builds from unknown register values: every control output known after reset
TESTS += top_reset_x_l1
top_reset_x_l1_FILES := dv/tb/files_reset_x_l1.f
top_reset_x_l1_TOP := tb_reset_x
top_reset_x_l1_SEED := 81

TESTS += top_reset_x_l1l5
top_reset_x_l1l5_FILES := dv/tb/files_reset_x_l1l5.f
top_reset_x_l1l5_TOP := tb_reset_x
top_reset_x_l1l5_SEED := 82

# Vector-tracking aiding: discriminator records, AIDING and FLUSH, START behind a
# pending word, and a channel held externally through mismatch and LOST

TESTS += top_aiding_records_l1
top_aiding_records_l1_FILES := dv/tb/files_l1.f
top_aiding_records_l1_TOP := tb_top
top_aiding_records_l1_ARGS := +test=aiding_records +reset_sync_edges=2 +max_cycles=5000000
top_aiding_records_l1_SEED := 141
top_aiding_records_l1_TIMEOUT := 1200

TESTS += top_aiding_records_l1l5
top_aiding_records_l1l5_FILES := dv/tb/files_l1l5.f
top_aiding_records_l1l5_TOP := tb_top
top_aiding_records_l1l5_ARGS := +test=aiding_records +reset_sync_edges=2 +max_cycles=5000000
top_aiding_records_l1l5_SEED := 142
top_aiding_records_l1l5_TIMEOUT := 1200

TESTS += top_aiding_switch_l1
top_aiding_switch_l1_FILES := dv/tb/files_l1.f
top_aiding_switch_l1_TOP := tb_top
top_aiding_switch_l1_ARGS := +test=aiding_switch +reset_sync_edges=2 +max_cycles=6000000
top_aiding_switch_l1_SEED := 143
top_aiding_switch_l1_TIMEOUT := 1200

TESTS += top_aiding_switch_l1l5
top_aiding_switch_l1l5_FILES := dv/tb/files_l1l5.f
top_aiding_switch_l1l5_TOP := tb_top
top_aiding_switch_l1l5_ARGS := +test=aiding_switch +reset_sync_edges=2 +max_cycles=6000000
top_aiding_switch_l1l5_SEED := 144
top_aiding_switch_l1l5_TIMEOUT := 1200

TESTS += top_aiding_restart_l1
top_aiding_restart_l1_FILES := dv/tb/files_l1.f
top_aiding_restart_l1_TOP := tb_top
top_aiding_restart_l1_ARGS := +test=aiding_restart +reset_sync_edges=2 +max_cycles=5000000
top_aiding_restart_l1_SEED := 145
top_aiding_restart_l1_TIMEOUT := 1200

TESTS += top_aiding_restart_l1l5
top_aiding_restart_l1l5_FILES := dv/tb/files_l1l5.f
top_aiding_restart_l1l5_TOP := tb_top
top_aiding_restart_l1l5_ARGS := +test=aiding_restart +reset_sync_edges=2 +max_cycles=5000000
top_aiding_restart_l1l5_SEED := 146
top_aiding_restart_l1l5_TIMEOUT := 1200

TESTS += top_aiding_weak_l1
top_aiding_weak_l1_FILES := dv/tb/files_l1.f
top_aiding_weak_l1_TOP := tb_top
top_aiding_weak_l1_ARGS := +test=aiding_weak +reset_sync_edges=2 +max_cycles=5000000
top_aiding_weak_l1_SEED := 147
top_aiding_weak_l1_TIMEOUT := 1200

TESTS += top_aiding_weak_l1l5
top_aiding_weak_l1l5_FILES := dv/tb/files_l1l5.f
top_aiding_weak_l1l5_TOP := tb_top
top_aiding_weak_l1l5_ARGS := +test=aiding_weak +reset_sync_edges=2 +max_cycles=5000000
top_aiding_weak_l1l5_SEED := 148
top_aiding_weak_l1l5_TIMEOUT := 1200
TESTS += top_aiding_handover_l1
top_aiding_handover_l1_FILES := dv/tb/files_l1.f
top_aiding_handover_l1_TOP := tb_top
top_aiding_handover_l1_ARGS := +test=handover +aiding_word=10 +reset_sync_edges=2 +max_cycles=10000000
top_aiding_handover_l1_SEED := 149

# AIDING commands that name the block of a dump, three of them a dump on the
# block's first sample. The dispatch knows the scenario through aiding_switch.
TESTS += top_aiding_dump_edge_l1
top_aiding_dump_edge_l1_FILES := dv/tb/files_l1.f
top_aiding_dump_edge_l1_TOP := tb_top
top_aiding_dump_edge_l1_ARGS := +test=aiding_switch +aiding_case=dump_edge +reset_sync_edges=2 +max_cycles=6000000
top_aiding_dump_edge_l1_SEED := 150
top_aiding_dump_edge_l1_TIMEOUT := 1200

TESTS += top_aiding_dump_edge_l1l5
top_aiding_dump_edge_l1l5_FILES := dv/tb/files_l1l5.f
top_aiding_dump_edge_l1l5_TOP := tb_top
top_aiding_dump_edge_l1l5_ARGS := +test=aiding_switch +aiding_case=dump_edge +reset_sync_edges=2 +max_cycles=6000000
top_aiding_dump_edge_l1l5_SEED := 161
top_aiding_dump_edge_l1l5_TIMEOUT := 1200

# A handover 4 s after its search takes 1.45 billion core cycles, hours of
# simulation, so it runs through its own target, make test-handover-4s.
# HANDOVER_LONG_MS runs a shorter gap through the same target.
HANDOVER_LONG_MS ?= 4000
HANDOVER_4S_TESTS := top_handover_4s_l1 top_handover_4s_l1l5
top_handover_4s_l1_FILES := dv/tb/files_cover_l1.f
top_handover_4s_l1_TOP := tb_top
top_handover_4s_l1_ARGS := +test=handover_late +reset_sync_edges=2 +gap_ms=$(HANDOVER_LONG_MS) +max_cycles=1500000000
top_handover_4s_l1_SEED := 57
top_handover_4s_l1_TIMEOUT := 64800

top_handover_4s_l1l5_FILES := dv/tb/files_cover_l1l5.f
top_handover_4s_l1l5_TOP := tb_top
top_handover_4s_l1l5_ARGS := +test=handover_late +reset_sync_edges=2 +gap_ms=$(HANDOVER_LONG_MS) +max_cycles=1500000000
top_handover_4s_l1l5_SEED := 58
top_handover_4s_l1l5_TIMEOUT := 64800

.PHONY: test-handover-4s
test-handover-4s:
	$(shell mkdir -p $(TEST_OUT))$(file >$(TEST_OUT)/handover_4s.tsv,$(foreach t,$(HANDOVER_4S_TESTS),$(call test_row,$(t))$(newline)))
	@$(PYTHON) scripts/run_tests.py --manifest $(TEST_OUT)/handover_4s.tsv --jobs $(JOBS) --out $(TEST_OUT)

# Vector-tracking aiding: fetch deadline at the memory's worst read latency
# (512 cycles), record load, and the closed vector loop

TESTS += top_fetch_all_l1
top_fetch_all_l1_FILES := dv/tb/files_l1.f
top_fetch_all_l1_TOP := tb_top
top_fetch_all_l1_ARGS := +test=fetch_all +reset_sync_edges=2 +mem_read_latency=512 +max_cycles=4000000
top_fetch_all_l1_SEED := 91
top_fetch_all_l1_TIMEOUT := 3600

TESTS += top_fetch_all_l1l5
top_fetch_all_l1l5_FILES := dv/tb/files_l1l5.f
top_fetch_all_l1l5_TOP := tb_top
top_fetch_all_l1l5_ARGS := +test=fetch_all +reset_sync_edges=2 +mem_read_latency=512 +max_cycles=4000000
top_fetch_all_l1l5_SEED := 92
top_fetch_all_l1l5_TIMEOUT := 3600

TESTS += top_record_load_l1
top_record_load_l1_FILES := dv/tb/files_l1.f
top_record_load_l1_TOP := tb_top
top_record_load_l1_ARGS := +test=record_load +reset_sync_edges=2 +max_cycles=6000000
top_record_load_l1_SEED := 93
top_record_load_l1_TIMEOUT := 3600

TESTS += top_record_load_l1l5
top_record_load_l1l5_FILES := dv/tb/files_l1l5.f
top_record_load_l1l5_TOP := tb_top
top_record_load_l1l5_ARGS := +test=record_load +reset_sync_edges=2 +max_cycles=6000000
top_record_load_l1l5_SEED := 94
top_record_load_l1l5_TIMEOUT := 3600

TESTS += top_vector_loop_l1
top_vector_loop_l1_FILES := dv/tb/files_l1.f
top_vector_loop_l1_TOP := tb_top
top_vector_loop_l1_ARGS := +test=vector_loop +reset_sync_edges=2 +mem_read_latency=512 +max_cycles=30000000
top_vector_loop_l1_SEED := 95
top_vector_loop_l1_TIMEOUT := 3600

TESTS += top_vector_loop_l1l5
top_vector_loop_l1l5_FILES := dv/tb/files_l1l5.f
top_vector_loop_l1l5_TOP := tb_top
top_vector_loop_l1l5_ARGS := +test=vector_loop +reset_sync_edges=2 +mem_read_latency=512 +max_cycles=30000000
top_vector_loop_l1l5_SEED := 96
top_vector_loop_l1l5_TIMEOUT := 3600

# Mitigation chain: tracking through a tone's onset and through pulses, a
# search under a tone, an fe reset with samples in the delay line, and the
# registers

TESTS += top_mit_tone_l1
top_mit_tone_l1_FILES := dv/tb/files_l1.f
top_mit_tone_l1_TOP := tb_top
top_mit_tone_l1_ARGS := +test=mit_tone +reset_sync_edges=2 +end_count=239000 +max_cycles=3500000
top_mit_tone_l1_SEED := 151
top_mit_tone_l1_TIMEOUT := 1200

TESTS += top_mit_tone_l1l5
top_mit_tone_l1l5_FILES := dv/tb/files_l1l5.f
top_mit_tone_l1l5_TOP := tb_top
top_mit_tone_l1l5_ARGS := +test=mit_tone +reset_sync_edges=2 +end_count=239000 +max_cycles=3500000
top_mit_tone_l1l5_SEED := 152
top_mit_tone_l1l5_TIMEOUT := 1200

TESTS += top_mit_pulses_l1
top_mit_pulses_l1_FILES := dv/tb/files_l1.f
top_mit_pulses_l1_TOP := tb_top
top_mit_pulses_l1_ARGS := +test=mit_pulses +reset_sync_edges=2 +watch_count=109950 +end_count=198000 +max_cycles=3000000
top_mit_pulses_l1_SEED := 153
top_mit_pulses_l1_TIMEOUT := 1200

TESTS += top_mit_pulses_l1l5
top_mit_pulses_l1l5_FILES := dv/tb/files_l1l5.f
top_mit_pulses_l1l5_TOP := tb_top
top_mit_pulses_l1l5_ARGS := +test=mit_pulses +reset_sync_edges=2 +watch_count=109950 +end_count=198000 +max_cycles=3000000
top_mit_pulses_l1l5_SEED := 154
top_mit_pulses_l1l5_TIMEOUT := 1200

TESTS += top_mit_search_l1
top_mit_search_l1_FILES := dv/tb/files_l1.f
top_mit_search_l1_TOP := tb_top
top_mit_search_l1_ARGS := +test=mit_search +reset_sync_edges=2 +max_cycles=6000000
top_mit_search_l1_SEED := 155
top_mit_search_l1_TIMEOUT := 1800

TESTS += top_mit_search_l1l5
top_mit_search_l1l5_FILES := dv/tb/files_l1l5.f
top_mit_search_l1l5_TOP := tb_top
top_mit_search_l1l5_ARGS := +test=mit_search +reset_sync_edges=2 +max_cycles=6000000
top_mit_search_l1l5_SEED := 156
top_mit_search_l1l5_TIMEOUT := 1800

# The fe reset comes once the band port has passed count 196,000 (4.8 ms) and
# the records so far are checked, at about count 198,500, and the run ends
# 5 ms into the new count
TESTS += top_mit_fe_reset_l1
top_mit_fe_reset_l1_FILES := dv/tb/files_l1.f
top_mit_fe_reset_l1_TOP := tb_top
top_mit_fe_reset_l1_ARGS := +test=mit_fe_reset +reset_sync_edges=2 +reset_count=196000 +end_count=198000 +max_cycles=6000000
top_mit_fe_reset_l1_SEED := 157
top_mit_fe_reset_l1_TIMEOUT := 1800

TESTS += top_mit_fe_reset_l1l5
top_mit_fe_reset_l1l5_FILES := dv/tb/files_l1l5.f
top_mit_fe_reset_l1l5_TOP := tb_top
top_mit_fe_reset_l1l5_ARGS := +test=mit_fe_reset +reset_sync_edges=2 +reset_count=196000 +end_count=198000 +max_cycles=6000000
top_mit_fe_reset_l1l5_SEED := 158
top_mit_fe_reset_l1l5_TIMEOUT := 1800

TESTS += top_mit_regs_l1
top_mit_regs_l1_FILES := dv/tb/files_l1.f
top_mit_regs_l1_TOP := tb_top
top_mit_regs_l1_ARGS := +test=mit_regs +reset_sync_edges=2 +max_cycles=2000000
top_mit_regs_l1_SEED := 159

TESTS += top_mit_regs_l1l5
top_mit_regs_l1l5_FILES := dv/tb/files_l1l5.f
top_mit_regs_l1l5_TOP := tb_top
top_mit_regs_l1l5_ARGS := +test=mit_regs +reset_sync_edges=2 +max_cycles=2000000
top_mit_regs_l1l5_SEED := 160

# Loop corrections of integrations ending in consecutive blocks (a code period
# of 1.17 blocks), and run numbers reused after 256 STARTs

TESTS += top_corr_consecutive_l1
top_corr_consecutive_l1_FILES := dv/tb/files_l1.f
top_corr_consecutive_l1_TOP := tb_top
top_corr_consecutive_l1_ARGS := +test=corr_consecutive +reset_sync_edges=2 +max_cycles=3000000
top_corr_consecutive_l1_SEED := 151
top_corr_consecutive_l1_TIMEOUT := 900

TESTS += top_corr_consecutive_l1l5
top_corr_consecutive_l1l5_FILES := dv/tb/files_l1l5.f
top_corr_consecutive_l1l5_TOP := tb_top
top_corr_consecutive_l1l5_ARGS := +test=corr_consecutive +reset_sync_edges=2 +max_cycles=3000000
top_corr_consecutive_l1l5_SEED := 152
top_corr_consecutive_l1l5_TIMEOUT := 900

# A correction due in an odd block after 255 due in even blocks, carrying the
# SEQ of the last odd one. The channel starts in L1 block 6, for which the
# scenario places its code epochs.
TESTS += top_corr_parity_seq_l1
top_corr_parity_seq_l1_FILES := dv/tb/files_l1.f
top_corr_parity_seq_l1_TOP := tb_top
top_corr_parity_seq_l1_ARGS := +test=corr_parity_seq +reset_sync_edges=2 +start_block=6 +max_cycles=14000000
top_corr_parity_seq_l1_SEED := 181
top_corr_parity_seq_l1_TIMEOUT := 1200

TESTS += top_corr_parity_seq_l1l5
top_corr_parity_seq_l1l5_FILES := dv/tb/files_l1l5.f
top_corr_parity_seq_l1l5_TOP := tb_top
top_corr_parity_seq_l1l5_ARGS := +test=corr_parity_seq +reset_sync_edges=2 +start_block=6 +max_cycles=8000000
top_corr_parity_seq_l1l5_SEED := 182
top_corr_parity_seq_l1l5_TIMEOUT := 1200

TESTS += top_run_reuse_l1
top_run_reuse_l1_FILES := dv/tb/files_l1.f
top_run_reuse_l1_TOP := tb_top
top_run_reuse_l1_ARGS := +test=run_reuse +reset_sync_edges=2 +max_cycles=6000000
top_run_reuse_l1_SEED := 153
top_run_reuse_l1_TIMEOUT := 1200

TESTS += top_run_reuse_l1l5
top_run_reuse_l1l5_FILES := dv/tb/files_l1l5.f
top_run_reuse_l1l5_TOP := tb_top
top_run_reuse_l1l5_ARGS := +test=run_reuse +reset_sync_edges=2 +max_cycles=6000000
top_run_reuse_l1l5_SEED := 168
top_run_reuse_l1l5_TIMEOUT := 1200

# Searches ended by an fe reset of 1, 23 and 60 fe_clk cycles, one round each
TESTS += top_search_fe_reset_l1
top_search_fe_reset_l1_FILES := dv/tb/files_l1.f
top_search_fe_reset_l1_TOP := tb_top
top_search_fe_reset_l1_ARGS := +test=search_fe_reset +reset_sync_edges=2 +max_cycles=6000000
top_search_fe_reset_l1_SEED := 165
top_search_fe_reset_l1_TIMEOUT := 1800

TESTS += top_search_fe_reset_l1l5
top_search_fe_reset_l1l5_FILES := dv/tb/files_l1l5.f
top_search_fe_reset_l1l5_TOP := tb_top
top_search_fe_reset_l1l5_ARGS := +test=search_fe_reset +reset_sync_edges=2 +max_cycles=6000000
top_search_fe_reset_l1l5_SEED := 162
top_search_fe_reset_l1l5_TIMEOUT := 1800

# 256 STARTs on channel 0, the last one tracked for 4 ms
TESTS += top_mbox_seq_wrap_l1
top_mbox_seq_wrap_l1_FILES := dv/tb/files_l1.f
top_mbox_seq_wrap_l1_TOP := tb_top
top_mbox_seq_wrap_l1_ARGS := +test=mbox_seq_wrap +reset_sync_edges=2 +max_cycles=5000000
top_mbox_seq_wrap_l1_SEED := 163
top_mbox_seq_wrap_l1_TIMEOUT := 1800

TESTS += top_mbox_seq_wrap_l1l5
top_mbox_seq_wrap_l1l5_FILES := dv/tb/files_l1l5.f
top_mbox_seq_wrap_l1l5_TOP := tb_top
top_mbox_seq_wrap_l1l5_ARGS := +test=mbox_seq_wrap +reset_sync_edges=2 +max_cycles=5000000
top_mbox_seq_wrap_l1l5_SEED := 164
top_mbox_seq_wrap_l1l5_TIMEOUT := 1800
