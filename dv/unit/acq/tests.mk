# Acquisition unit tests (cpg_acqmf and cpg_acqpost through cpg_acq)

ACQ_FILES := dv/unit/acq/files.f
ACQ_CASES := $(abspath dv/tests/cases)
ACQ_MODEL := $(abspath dv/model)

define acq_test
TESTS += $(1)
$(1)_FILES := $$(ACQ_FILES)
$(1)_TOP := $(2)
$(1)_ARGS := $(3)
$(1)_SEED := $(4)
$(1)_TIMEOUT := $(5)
$(1)_SIM := $(6)
endef

# statistic against the floating-point detector, record against the bit-exact model
$(eval $(call acq_test,acq_l1_basic,tb_acq,+test=case +case0=$(ACQ_CASES)/acq_l1_basic.case,1,300,))
$(eval $(call acq_test,acq_l1_rate,tb_acq,+test=case +case0=$(ACQ_CASES)/acq_l1_rate.case,2,900,))
$(eval $(call acq_test,acq_l1_long,tb_acq,+test=case +case0=$(ACQ_CASES)/acq_l1_long.case,3,900,))
$(eval $(call acq_test,acq_l1_boc,tb_acq,+test=case +case0=$(ACQ_CASES)/acq_l1_boc.case,4,300,))
$(eval $(call acq_test,acq_l1_assist_shift,tb_acq,+test=case +case0=$(ACQ_CASES)/acq_l1_assist_shift.case,5,600,))
$(eval $(call acq_test,acq_l5_basic,tb_acq_l1l5,+test=case +case0=$(ACQ_CASES)/acq_l5_basic.case,6,900,))
$(eval $(call acq_test,acq_l5_rate,tb_acq_l1l5,+test=case +case0=$(ACQ_CASES)/acq_l5_rate.case,7,900,))
$(eval $(call acq_test,acq_l5_epoch_start,tb_acq_l1l5,+test=case +case0=$(ACQ_CASES)/acq_l5_epoch_start.case,17,900,))
$(eval $(call acq_test,acq_l1_epoch_assist,tb_acq,+test=case +case0=$(ACQ_CASES)/acq_l1_epoch_assist.case,18,600,))

# no code drift in any rate or bin, every map cell against the model's map
$(eval $(call acq_test,acq_l1_drift_zero,tb_acq,+test=case +case1=$(ACQ_CASES)/acq_l1_drift_zero.case +model=$(ACQ_MODEL),39,300,))

# residual inside the grid (rate, Doppler and delay on or midway), as in the sweep below
$(eval $(call acq_test,acq_sweep_l1_ca_mid,tb_acq,+test=case +case0=$(ACQ_CASES)/acq_sweep_l1_ca_mid.case,21,600,))
$(eval $(call acq_test,acq_sweep_l1_boc_on,tb_acq,+test=case +case0=$(ACQ_CASES)/acq_sweep_l1_boc_on.case,22,600,))
$(eval $(call acq_test,acq_sweep_l1_boc_mid,tb_acq,+test=case +case0=$(ACQ_CASES)/acq_sweep_l1_boc_mid.case,23,600,))
$(eval $(call acq_test,acq_sweep_l5_on,tb_acq_l1l5,+test=case +case0=$(ACQ_CASES)/acq_sweep_l5_on.case,24,900,))
$(eval $(call acq_test,acq_sweep_l5_mid,tb_acq_l1l5,+test=case +case0=$(ACQ_CASES)/acq_sweep_l5_mid.case,25,900,))
$(eval $(call acq_test,acq_sweep_l1_long_mid,tb_acq,+test=case +case0=$(ACQ_CASES)/acq_sweep_l1_long_mid.case,26,900,))

# drift-compensated non-coherent sums over 64 blocks, cpg_acqpost fed by the model
ACQ_POST_FILES := dv/unit/acq/files_post.f
TESTS += acq_drift_l5
acq_drift_l5_FILES := $(ACQ_POST_FILES)
acq_drift_l5_TOP := tb_acqpost
acq_drift_l5_ARGS := +case=$(ACQ_CASES)/acq_drift_l5.case +model=$(ACQ_MODEL)
acq_drift_l5_SEED := 30
acq_drift_l5_TIMEOUT := 900

# the split sum of the search slots against a plain sum, edge and random operands
TESTS += acq_post_sum
acq_post_sum_FILES := dv/unit/acq/files_sum.f
acq_post_sum_TOP := tb_acqpost_sum
acq_post_sum_SEED := 40
acq_post_sum_TIMEOUT := 120

# directed checks
$(eval $(call acq_test,acq_mf_load,tb_acq_l1l5,+test=case +case0=$(ACQ_CASES)/acq_mix_l5.case +case1=$(ACQ_CASES)/acq_mix_l1.case,8,900,))
$(eval $(call acq_test,acq_late,tb_acq,+test=late +case0=$(ACQ_CASES)/acq_l1_basic.case,9,300,))
$(eval $(call acq_test,acq_abort,tb_acq,+test=abort +case0=$(ACQ_CASES)/acq_l1_basic.case,10,300,))
$(eval $(call acq_test,acq_saturate,tb_acq,+test=saturate +case0=$(ACQ_CASES)/acq_l1_strong.case,11,300,))
$(eval $(call acq_test,acq_evict,tb_acq,+test=evict +case0=$(ACQ_CASES)/acq_l1_strong.case,12,600,))
$(eval $(call acq_test,acq_gap,tb_acq,+test=gap +case0=$(ACQ_CASES)/acq_l1_basic.case,13,300,))
$(eval $(call acq_test,acq_break,tb_acq,+test=break +case0=$(ACQ_CASES)/acq_l1_basic.case,15,300,))
$(eval $(call acq_test,acq_underrun,tb_acq,+test=underrun +case0=$(ACQ_CASES)/acq_l1_long.case,16,600,))
$(eval $(call acq_test,acq_l5_restart,tb_acq_l1l5,+test=restart +case0=$(ACQ_CASES)/acq_l5_basic.case,39,300,))
$(eval $(call acq_test,acq_l1_restart,tb_acq,+test=restart +case0=$(ACQ_CASES)/acq_l1_basic.case,40,300,))
$(eval $(call acq_test,acq_l5_skip,tb_acq_l1l5,+test=skip +case0=$(ACQ_CASES)/acq_l5_basic.case,41,300,))
$(eval $(call acq_test,acq_l1_skip,tb_acq,+test=skip +case0=$(ACQ_CASES)/acq_l1_basic.case,42,300,))
$(eval $(call acq_test,acq_l5_restart_wait,tb_acq_l1l5,+test=restart_wait +case0=$(ACQ_CASES)/acq_l5_basic.case,43,300,))
$(eval $(call acq_test,acq_l1_restart_wait,tb_acq,+test=restart_wait +case0=$(ACQ_CASES)/acq_l1_basic.case,44,300,))
$(eval $(call acq_test,acq_l5_restart_wait_at,tb_acq_l1l5,+test=restart_wait_at +case0=$(ACQ_CASES)/acq_l5_basic.case,45,300,))
$(eval $(call acq_test,acq_l1_restart_wait_at,tb_acq,+test=restart_wait_at +case0=$(ACQ_CASES)/acq_l1_basic.case,46,300,))

# RAM macro path: both slots' sample buffers and all four correlation buffers
# read on the tiled macros, an L5 search filling all 40 rows of slot 0's sample
# buffer. The macro counts are those of cpg_acqmf and cpg_acqpost in each build.
ACQ_MACRO_FILES := dv/unit/acq/files_macros.f
$(eval $(call acq_test,acq_l1_pair_macros,tb_acq,+test=pair +case0=$(ACQ_CASES)/acq_mix_l1.case +macro_models=83,37,600,))
$(eval $(call acq_test,acq_mf_load_macros,tb_acq_l1l5,+test=case +case0=$(ACQ_CASES)/acq_mix_l5.case +case1=$(ACQ_CASES)/acq_mix_l1.case +macro_models=126,38,900,))
acq_l1_pair_macros_FILES := $(ACQ_MACRO_FILES)
acq_mf_load_macros_FILES := $(ACQ_MACRO_FILES)

# the same testbench under Verilator, for coverage
$(eval $(call acq_test,acq_l1_basic_verilator,tb_acq,+test=case +case0=$(ACQ_CASES)/acq_l1_basic.case,14,600,verilator))
$(eval $(call acq_test,acq_late_verilator,tb_acq,+test=late +case0=$(ACQ_CASES)/acq_l1_basic.case,19,600,verilator))
$(eval $(call acq_test,acq_gap_verilator,tb_acq,+test=gap +case0=$(ACQ_CASES)/acq_l1_basic.case,20,600,verilator))

# the directed checks from random register values in the DUT
$(eval $(call acq_test,acq_late_random_state,tb_acq,+test=late +case0=$(ACQ_CASES)/acq_l1_basic.case $(call SIM_RANDOM_START,32,cpg_acq),32,300,))
$(eval $(call acq_test,acq_gap_random_state,tb_acq,+test=gap +case0=$(ACQ_CASES)/acq_l1_basic.case $(call SIM_RANDOM_START,33,cpg_acq),33,300,))
$(eval $(call acq_test,acq_underrun_random_state,tb_acq,+test=underrun +case0=$(ACQ_CASES)/acq_l1_long.case $(call SIM_RANDOM_START,34,cpg_acq),34,600,))
$(eval $(call acq_test,acq_abort_random_state,tb_acq,+test=abort +case0=$(ACQ_CASES)/acq_l1_basic.case $(call SIM_RANDOM_START,35,cpg_acq),35,300,))
$(eval $(call acq_test,acq_break_random_state,tb_acq,+test=break +case0=$(ACQ_CASES)/acq_l1_basic.case $(call SIM_RANDOM_START,36,cpg_acq),36,300,))

# Outside CI: the residual sweep on the bit-exact model (48 points, N = 8 with
# M = 64 and one 128-ms block, about 20 minutes at JOBS=2 on a busy machine),
# and the L1 search of 64 blocks of 128 ms with cpg_acqpost fed by the model
# (135 million cycles, about 12 minutes)
ACQ_SWEEP_OUT ?= build/acq_sweep

.PHONY: acq-sweep acq-drift-long

acq-sweep:
	@cd dv/model && $(PYTHON) acq_sweep.py --jobs $(JOBS) --out $(abspath $(ACQ_SWEEP_OUT))/sweep.txt

acq_drift_l1_long_FILES := $(ACQ_POST_FILES)
acq_drift_l1_long_TOP := tb_acqpost
acq_drift_l1_long_ARGS := +case=$(ACQ_CASES)/acq_drift_l1_long.case +model=$(ACQ_MODEL) +cycles=400000000
acq_drift_l1_long_SEED := 31
acq_drift_l1_long_TIMEOUT := 7200

acq-drift-long:
	@$(shell mkdir -p $(TEST_OUT)/long)$(file >$(TEST_OUT)/long/manifest.tsv,$(call test_row,acq_drift_l1_long))
	@$(PYTHON) scripts/run_tests.py --manifest $(TEST_OUT)/long/manifest.tsv --out $(TEST_OUT)/long \
	  --jobs 1 --xfail dv/xfail.list
