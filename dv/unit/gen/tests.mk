# Code generation unit tests

GEN_FILES := dv/unit/gen/files.f

define gen_test
TESTS += $(1)
$(1)_FILES := $$(GEN_FILES)
$(1)_TOP := $(2)
$(1)_ARGS := $(3)
$(1)_SEED := $(4)
$(1)_SIM := $(5)
endef

$(eval $(call gen_test,gen_registers,tb_gen,+test=registers,1,))
$(eval $(call gen_test,gen_registers_l1l5,tb_gen_l1l5,+test=registers,2,))
$(eval $(call gen_test,gen_fill,tb_gen,+test=fill,3,))
$(eval $(call gen_test,gen_fill_l1l5,tb_gen_l1l5,+test=fill,4,))
$(eval $(call gen_test,gen_lookups,tb_gen,+test=lookups,5,))
$(eval $(call gen_test,gen_lookups_l1l5,tb_gen_l1l5,+test=lookups,6,))
$(eval $(call gen_test,gen_reset,tb_gen,+test=reset,7,))
$(eval $(call gen_test,gen_reset_l1l5,tb_gen_l1l5,+test=reset,8,))
$(eval $(call gen_test,gen_jump,tb_gen_jump,+jumps=2000,9,))
$(eval $(call gen_test,gen_lookups_verilator,tb_gen_l1l5,+test=lookups,10,verilator))
$(eval $(call gen_test,gen_reset_verilator,tb_gen,+test=reset,11,verilator))
$(eval $(call gen_test,gen_jump_verilator,tb_gen_jump,+jumps=1000,12,verilator))
