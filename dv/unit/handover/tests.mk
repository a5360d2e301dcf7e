# Handover engine tests. Each run writes its case with the reference model
# (dv/unit/handover/handover_case.py) into the run folder.

HANDOVER_FILES := dv/unit/handover/files.f
HANDOVER_ROOT := +root=$(abspath .)

define handover_test
TESTS += $(1)
$(1)_FILES := $$(HANDOVER_FILES)
$(1)_TOP := $(2)
$(1)_ARGS := $$(HANDOVER_ROOT) $(3)
$(1)_SEED := $(4)
$(1)_SIM := $(5)
$(1)_TIMEOUT := $(6)
endef

$(eval $(call handover_test,handover_4s_l1,tb_handover,+test=run +case=4s_l1,1,,900))
$(eval $(call handover_test,handover_switch_error,tb_handover,+test=run +case=switch_error,2,,))
$(eval $(call handover_test,handover_l5,tb_handover_l1l5,+test=run +case=l5,3,,))
$(eval $(call handover_test,handover_refused,tb_handover,+test=refused +case=refused,4,,))
$(eval $(call handover_test,handover_refused_l1l5,tb_handover_l1l5,+test=refused +case=refused,5,,))
$(eval $(call handover_test,handover_time_break,tb_handover,+test=time_break +case=time_break,6,,))
$(eval $(call handover_test,handover_switch_error_verilator,tb_handover,+test=run +case=switch_error,7,verilator,))
$(eval $(call handover_test,handover_late_segment,tb_handover,+test=run +case=late,8,,))
$(eval $(call handover_test,handover_ring_end,tb_handover_l1l5,+test=run +case=ring_end,9,,))
