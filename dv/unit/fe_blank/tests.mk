# Pulse blanker tests. Each run writes its vector file into the run folder,
# either with the reference model (mit-vectors --stage blank) from the seed and
# scenario options given here, commas standing for spaces, or as a directed
# case of dv/unit/fe_blank/blank_case.py, whose expected values also come from
# the model.

FE_BLANK_FILES := dv/unit/fe_blank/files.f
FE_BLANK_ROOT := +root=$(abspath .)

# A tone near the threshold of most configurations, so windows run into MAX_RUN
# and hold, and one a little weaker
FE_BLANK_TONE_AT := +model_options=--tone-amp,14,--noise,1.5,--length,40000,--configs,8
FE_BLANK_TONE_BELOW := +model_options=--tone-amp,12,--noise,2,--length,40000,--configs,8

# Many pulses, missing runs, restarts and configurations
FE_BLANK_DENSE := +model_options=--pulses,200,--missing,60,--restarts,8,--configs,10
FE_BLANK_L5 := +model_options=--band,L5,--tone-amp,10,--noise,3

define fe_blank_test
TESTS += $(1)
$(1)_FILES := $$(FE_BLANK_FILES)
$(1)_TOP := tb_fe_blank
$(1)_ARGS := $$(FE_BLANK_ROOT) +model_seed=$(2) $(3)
$(1)_SEED := $(4)
$(1)_SIM := $(5)
endef

define fe_blank_case
TESTS += fe_blank_$(1)
fe_blank_$(1)_FILES := $$(FE_BLANK_FILES)
fe_blank_$(1)_TOP := tb_fe_blank
fe_blank_$(1)_ARGS := $$(FE_BLANK_ROOT) +case=$(1) $(2)
fe_blank_$(1)_SEED := $(3)
endef

$(eval $(call fe_blank_case,tone,,11))
$(eval $(call fe_blank_case,pre_post,+extra_idle=5,12))
$(eval $(call fe_blank_case,run_release,,13))
$(eval $(call fe_blank_case,restart,+extra_idle=3,14))
$(eval $(call fe_blank_case,missing,+extra_idle=9,15))

$(eval $(call fe_blank_test,fe_blank_default,1,+min_pulses=1 +min_overloads=1,1,))
$(eval $(call fe_blank_test,fe_blank_spaced,2,+extra_idle=20 +min_pulses=1,2,))
$(eval $(call fe_blank_test,fe_blank_tone_at,3,$(FE_BLANK_TONE_AT) +min_overloads=100,3,))
$(eval $(call fe_blank_test,fe_blank_tone_below,4,$(FE_BLANK_TONE_BELOW) +min_overloads=10,4,))
$(eval $(call fe_blank_test,fe_blank_dense,5,$(FE_BLANK_DENSE) +min_pulses=100,5,))
$(eval $(call fe_blank_test,fe_blank_l5,6,$(FE_BLANK_L5) +min_pulses=1,6,))

# From random register values under Verilator
$(eval $(call fe_blank_test,fe_blank_dense_verilator,7,$(FE_BLANK_DENSE) +extra_idle=3 \
  +min_pulses=100,7,verilator))

# From random register values in the blanker, so that nothing rests on
# initial values
$(eval $(call fe_blank_test,fe_blank_dense_random_state,8,$(FE_BLANK_DENSE) \
  $(call SIM_RANDOM_START,101,cpg_fe_blank) +min_pulses=100,8,))
