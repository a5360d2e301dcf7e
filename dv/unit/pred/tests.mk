# Prediction segment unit tests

PRED_FILES := dv/unit/pred/files.f

define pred_test
TESTS += $(1)
$(1)_FILES := $$(PRED_FILES)
$(1)_TOP := $(2)
$(1)_ARGS := $(3)
$(1)_SEED := $(4)
$(1)_SIM := $(5)
endef

$(eval $(call pred_test,pred_registers,tb_pred,+test=registers,1,))
$(eval $(call pred_test,pred_flush,tb_pred,+test=flush,2,))
$(eval $(call pred_test,pred_flush_l1l5,tb_pred_l1l5,+test=flush,3,))
$(eval $(call pred_test,pred_traffic,tb_pred,+test=traffic,4,))
$(eval $(call pred_test,pred_traffic_l1l5,tb_pred_l1l5,+test=traffic,5,))
$(eval $(call pred_test,pred_errors_toggles,tb_pred,+test=traffic +error_pct=10 +toggle_per_mille=2 +break_per_mille=1,6,))
$(eval $(call pred_test,pred_errors_toggles_l1l5,tb_pred_l1l5,+test=traffic +error_pct=10 +toggle_per_mille=2 +break_per_mille=1,7,))
$(eval $(call pred_test,pred_reset,tb_pred,+test=reset,8,))
$(eval $(call pred_test,pred_reset_l1l5,tb_pred_l1l5,+test=reset,9,))
$(eval $(call pred_test,pred_errors_toggles_verilator,tb_pred_l1l5,+test=traffic +error_pct=10 +toggle_per_mille=2 +break_per_mille=1,10,verilator))
$(eval $(call pred_test,pred_reset_verilator,tb_pred,+test=reset,11,verilator))
