# DLL settling error near zero Doppler, weighted replica against a hard-limited one
TESTS += bias_zero_doppler
bias_zero_doppler_FILES := dv/unit/bias/files.f
bias_zero_doppler_TOP := tb_bias
bias_zero_doppler_SEED := 1

# The same sweep at zero Doppler on the correlator lanes (lane testbench), whose
# zero crossings must equal the model's. L1 took 4 to 6 minutes and L5 about
# 20 on a busy machine, so they run through make test-bias-lane, outside CI.
BIAS_LANE_TESTS := bias_lane_l1 bias_lane_l5
bias_lane_l1_FILES := dv/unit/corr/files.f
bias_lane_l1_TOP := tb_corr
bias_lane_l1_ARGS := +bias_sweep=l1 +root=$(abspath .) +max_cycles=25000000
bias_lane_l1_SEED := 2
bias_lane_l1_TIMEOUT := 3600

bias_lane_l5_FILES := dv/unit/corr/files.f
bias_lane_l5_TOP := tb_corr_l5
bias_lane_l5_ARGS := +bias_sweep=l5 +root=$(abspath .) +max_cycles=55000000
bias_lane_l5_SEED := 3
bias_lane_l5_TIMEOUT := 7200

.PHONY: test-bias-lane
test-bias-lane:
	$(shell mkdir -p $(TEST_OUT))$(file >$(TEST_OUT)/bias_lane.tsv,$(foreach t,$(BIAS_LANE_TESTS),$(call test_row,$(t))$(newline)))
	@$(PYTHON) scripts/run_tests.py --manifest $(TEST_OUT)/bias_lane.tsv --jobs $(JOBS) --out $(TEST_OUT)
