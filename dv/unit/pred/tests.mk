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
$(eval $(call pred_test,pred_aiding_flush,tb_pred,+test=aiding_flush,12,))
$(eval $(call pred_test,pred_aiding_flush_l1l5,tb_pred_l1l5,+test=aiding_flush,13,))
$(eval $(call pred_test,pred_flush_in_flight,tb_pred,+test=flush_in_flight,14,))
$(eval $(call pred_test,pred_flush_in_flight_l1l5,tb_pred_l1l5,+test=flush_in_flight,15,))
$(eval $(call pred_test,pred_flush_break,tb_pred,+test=flush_break,16,))
$(eval $(call pred_test,pred_flush_break_l1l5,tb_pred_l1l5,+test=flush_break,17,))
$(eval $(call pred_test,pred_tail_wake,tb_pred,+test=tail_wake,18,))
$(eval $(call pred_test,pred_tail_wake_l1l5,tb_pred_l1l5,+test=tail_wake,19,))
$(eval $(call pred_test,pred_fetch_time,tb_pred,+test=fetch_time +read_latency=256,20,))
$(eval $(call pred_test,pred_fetch_time_l1l5,tb_pred_l1l5,+test=fetch_time +read_latency=256,21,))
$(eval $(call pred_test,pred_reset_flush,tb_pred,+test=reset_flush,22,))
$(eval $(call pred_test,pred_reset_flush_l1l5,tb_pred_l1l5,+test=reset_flush,23,))
$(eval $(call pred_test,pred_aiding_traffic,tb_pred,+test=traffic +flush_per_mille=2 +wake_pct=20 +read_latency=40 +done_with_last_pct=10,24,))
$(eval $(call pred_test,pred_aiding_traffic_l1l5,tb_pred_l1l5,+test=traffic +flush_per_mille=2 +wake_pct=20 +error_pct=5 +toggle_per_mille=1 +break_per_mille=1,25,))
$(eval $(call pred_test,pred_fetch_time_slow_l1l5,tb_pred_l1l5,+test=fetch_time +read_latency=1024,26,))
