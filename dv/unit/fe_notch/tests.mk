# cpg_fe_notch unit tests. Each test has the reference model write its notch
# vectors into the run folder with a fixed seed (options separated by colons),
# and +needs= fails the test when the file lacks the case it is meant to cover.

FE_NOTCH_ARGS := +root=$(abspath .)

# a tone in ADAPT found and then applied at a block start
TESTS += fe_notch_tone
fe_notch_tone_FILES := dv/unit/fe_notch/files.f
fe_notch_tone_TOP := tb_fe_notch
fe_notch_tone_ARGS := $(FE_NOTCH_ARGS) +vector_seed=5 +vector_options=--configs:12:--length:40000 \
                      +needs=rise,applied
fe_notch_tone_SEED := 1

# K changed twice each way while the notch is applied, so d is rescaled on a locked notch
TESTS += fe_notch_k_change
fe_notch_k_change_FILES := dv/unit/fe_notch/files.f
fe_notch_k_change_TOP := tb_fe_notch
fe_notch_k_change_ARGS := $(FE_NOTCH_ARGS) +vector_seed=6 +vector_options=--configs:12:--length:40000 \
                          +needs=k_both
fe_notch_k_change_SEED := 2

# pulses blanked while the notch is applied, so the stage coasts
TESTS += fe_notch_blanked
fe_notch_blanked_FILES := dv/unit/fe_notch/files.f
fe_notch_blanked_TOP := tb_fe_notch
fe_notch_blanked_ARGS := $(FE_NOTCH_ARGS) +vector_seed=1 \
                         +vector_options=--pulses:80:--pulse-len:40:--length:20000 +needs=blanked
fe_notch_blanked_SEED := 3

TESTS += fe_notch_fixed
fe_notch_fixed_FILES := dv/unit/fe_notch/files.f
fe_notch_fixed_TOP := tb_fe_notch
fe_notch_fixed_ARGS := $(FE_NOTCH_ARGS) +vector_seed=1 +vector_options=--configs:12:--length:40000 \
                       +needs=fixed
fe_notch_fixed_SEED := 4

# updates refused at the unit circle with a large step (small M)
TESTS += fe_notch_refused
fe_notch_refused_FILES := dv/unit/fe_notch/files.f
fe_notch_refused_TOP := tb_fe_notch
fe_notch_refused_ARGS := $(FE_NOTCH_ARGS) +vector_seed=2 +vector_options=--configs:12:--length:40000 \
                         +needs=refused_small_m
fe_notch_refused_SEED := 5

# inputs over the whole 16-bit range, so d and y saturate
TESTS += fe_notch_saturation
fe_notch_saturation_FILES := dv/unit/fe_notch/files.f
fe_notch_saturation_TOP := tb_fe_notch
fe_notch_saturation_ARGS := $(FE_NOTCH_ARGS) +vector_seed=3 +vector_options=--wide:--length:20000 \
                            +needs=sat
fe_notch_saturation_SEED := 6

TESTS += fe_notch_restart
fe_notch_restart_FILES := dv/unit/fe_notch/files.f
fe_notch_restart_TOP := tb_fe_notch
fe_notch_restart_ARGS := $(FE_NOTCH_ARGS) +vector_seed=1 \
                         +vector_options=--restarts:8:--pulses:60:--length:20000 +needs=restart
fe_notch_restart_SEED := 7

# every count as early as the pacing allows, with restarts and new
# configurations on missing counts that a sample reads ahead of their commit
TESTS += fe_notch_tight
fe_notch_tight_FILES := dv/unit/fe_notch/files.f
fe_notch_tight_TOP := tb_fe_notch
fe_notch_tight_ARGS := $(FE_NOTCH_ARGS) +vector_seed=8 +pace=tight \
    +vector_options=--restarts:150:--missing:1500:--missing-len:5:--configs:60:--length:30000:--band:L5:--wide \
    +needs=ahead_restart,ahead_switch,restart,sat,fixed
fe_notch_tight_SEED := 8

# the same vectors at the spacing the file gives
TESTS += fe_notch_spaced
fe_notch_spaced_FILES := dv/unit/fe_notch/files.f
fe_notch_spaced_TOP := tb_fe_notch
fe_notch_spaced_ARGS := $(FE_NOTCH_ARGS) +vector_seed=8 \
    +vector_options=--restarts:150:--missing:1500:--missing-len:5:--configs:60:--length:30000:--band:L5:--wide \
    +needs=restart,sat,fixed
fe_notch_spaced_SEED := 11

TESTS += fe_notch_l5
fe_notch_l5_FILES := dv/unit/fe_notch/files.f
fe_notch_l5_TOP := tb_fe_notch
fe_notch_l5_ARGS := $(FE_NOTCH_ARGS) +vector_seed=3 +vector_options=--band:L5:--length:20000 +needs=applied
fe_notch_l5_SEED := 9

# from random register values
TESTS += fe_notch_verilator
fe_notch_verilator_FILES := dv/unit/fe_notch/files.f
fe_notch_verilator_TOP := tb_fe_notch
fe_notch_verilator_ARGS := $(FE_NOTCH_ARGS) +vector_seed=4 +pace=tight \
                           +vector_options=--restarts:8:--length:20000 +needs=restart
fe_notch_verilator_SEED := 10
fe_notch_verilator_SIM := verilator
