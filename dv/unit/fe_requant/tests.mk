# Requantizer unit tests, each on vectors that the model writes into its run folder

FE_REQUANT_FILES := dv/unit/fe_requant/files.f
FE_REQUANT_ROOT := +root=$(abspath .)

# Band levels at the notch output, FIXED and AUTO gains, restarts and switches
TESTS += fe_requant_codes
fe_requant_codes_FILES := $(FE_REQUANT_FILES)
fe_requant_codes_TOP := tb_fe_requant
fe_requant_codes_ARGS := $(FE_REQUANT_ROOT) +model_seed=1 +model_options=--length,20000
fe_requant_codes_SEED := 1

# Inputs over the whole 16-bit range, so most parts clamp
TESTS += fe_requant_wide
fe_requant_wide_FILES := $(FE_REQUANT_FILES)
fe_requant_wide_TOP := tb_fe_requant
fe_requant_wide_ARGS := $(FE_REQUANT_ROOT) +model_seed=3 +model_options=--wide,--band,L5 +min_saturations=20000
fe_requant_wide_SEED := 3

# AUTO steps over 58 L5 blocks with eight configuration changes
TESTS += fe_requant_auto
fe_requant_auto_FILES := $(FE_REQUANT_FILES)
fe_requant_auto_TOP := tb_fe_requant
fe_requant_auto_ARGS := $(FE_REQUANT_ROOT) +model_seed=4 +model_options=--length,60000,--band,L5,--configs,8 +min_steps=30
fe_requant_auto_SEED := 4

# Long runs of missing counts and heavy blanking under AUTO. Every block with
# fewer than MIN counted samples must hold the gain.
TESTS += fe_requant_held
fe_requant_held_FILES := $(FE_REQUANT_FILES)
fe_requant_held_TOP := tb_fe_requant
fe_requant_held_ARGS := $(FE_REQUANT_ROOT) +model_seed=14 +model_options=--length,40000,--band,L5,--missing,8,--missing-len,5000,--pulses,300,--pulse-len,80,--configs,6 +min_held=15 +min_steps=5
fe_requant_held_SEED := 14

# From random register values
TESTS += fe_requant_random_state
fe_requant_random_state_FILES := $(FE_REQUANT_FILES)
fe_requant_random_state_TOP := tb_fe_requant
fe_requant_random_state_ARGS := $(FE_REQUANT_ROOT) +model_seed=7 +model_options=--length,60000,--band,L5,--configs,8 $(call SIM_RANDOM_START,7,cpg_fe_requant)
fe_requant_random_state_SEED := 7

# The same testbench under Verilator
TESTS += fe_requant_auto_verilator
fe_requant_auto_verilator_FILES := $(FE_REQUANT_FILES)
fe_requant_auto_verilator_TOP := tb_fe_requant
fe_requant_auto_verilator_ARGS := $(FE_REQUANT_ROOT) +model_seed=6 +model_options=--length,60000,--band,L5,--configs,8
fe_requant_auto_verilator_SEED := 6
fe_requant_auto_verilator_SIM := verilator
