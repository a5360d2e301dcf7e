# cpg_fe_mit against the reference model, each test on both builds. Every run
# writes its case with dv/unit/mit/mit_case.py into the run folder.

MIT_FILES := dv/unit/mit/files.f
MIT_ROOT := +root=$(abspath .)

define mit_test
TESTS += $(1) $(1)_l1
$(1)_FILES := $$(MIT_FILES)
$(1)_TOP := tb_fe_mit
$(1)_ARGS := $$(MIT_ROOT) $(2)
$(1)_SEED := $(3)
$(1)_TIMEOUT := $(4)
$(1)_l1_FILES := $$(MIT_FILES)
$(1)_l1_TOP := tb_fe_mit_l1
$(1)_l1_ARGS := $$(MIT_ROOT) $(2)
$(1)_l1_SEED := $(3)
$(1)_l1_TIMEOUT := $(4)
endef

$(eval $(call mit_test,mit_identity,+test=identity,1,900))
$(eval $(call mit_test,mit_random_1,+test=random +case_seed=1,2,900))
$(eval $(call mit_test,mit_random_2,+test=random +case_seed=2,3,900))
$(eval $(call mit_test,mit_random_3,+test=random +case_seed=3,4,900))
$(eval $(call mit_test,mit_random_4,+test=random +case_seed=4,5,900))
$(eval $(call mit_test,mit_apply_refused,+test=apply_refused,6,600))
$(eval $(call mit_test,mit_apply_cancel,+test=apply_cancel,7,600))
$(eval $(call mit_test,mit_restart_line,+test=restart_line,8,900))
$(eval $(call mit_test,mit_blank_threshold,+test=blank_threshold,9,600))
$(eval $(call mit_test,mit_coast,+test=coast +tone_mhz=0.4,10,900))
$(eval $(call mit_test,mit_auto_gain,+test=auto_gain,11,900))
$(eval $(call mit_test,mit_k_change,+test=k_change,12,900))
$(eval $(call mit_test,mit_regs,+test=regs,13,300))
$(eval $(call mit_test,mit_edges,+test=edges,17,600))
$(eval $(call mit_test,mit_throughput,+test=throughput,14,600))

# The same testbench under Verilator, from random register values
TESTS += mit_random_1_verilator mit_restart_line_l1_verilator
mit_random_1_verilator_FILES := $(MIT_FILES)
mit_random_1_verilator_TOP := tb_fe_mit
mit_random_1_verilator_ARGS := $(MIT_ROOT) +test=random +case_seed=1
mit_random_1_verilator_SEED := 15
mit_random_1_verilator_TIMEOUT := 900
mit_random_1_verilator_SIM := verilator
mit_restart_line_l1_verilator_FILES := $(MIT_FILES)
mit_restart_line_l1_verilator_TOP := tb_fe_mit_l1
mit_restart_line_l1_verilator_ARGS := $(MIT_ROOT) +test=restart_line
mit_restart_line_l1_verilator_SEED := 16
mit_restart_line_l1_verilator_TIMEOUT := 900
mit_restart_line_l1_verilator_SIM := verilator

# From random register values in the chain, so that nothing rests on initial values
TESTS += mit_random_2_random_state
mit_random_2_random_state_FILES := $(MIT_FILES)
mit_random_2_random_state_TOP := tb_fe_mit
mit_random_2_random_state_ARGS := $(MIT_ROOT) +test=random +case_seed=2 $(call SIM_RANDOM_START,18,cpg_fe_mit)
mit_random_2_random_state_SEED := 18
mit_random_2_random_state_TIMEOUT := 900
