# cpg_chan unit tests, each on both builds

TESTS += chan_start
chan_start_FILES := dv/unit/chan/files.f
chan_start_TOP := tb_chan
chan_start_ARGS := +test=start
chan_start_SEED := 1

TESTS += chan_start_l1l5
chan_start_l1l5_FILES := dv/unit/chan/files.f
chan_start_l1l5_TOP := tb_chan_l1l5
chan_start_l1l5_ARGS := +test=start
chan_start_l1l5_SEED := 2

TESTS += chan_stop
chan_stop_FILES := dv/unit/chan/files.f
chan_stop_TOP := tb_chan
chan_stop_ARGS := +test=stop
chan_stop_SEED := 3

TESTS += chan_stop_l1l5
chan_stop_l1l5_FILES := dv/unit/chan/files.f
chan_stop_l1l5_TOP := tb_chan_l1l5
chan_stop_l1l5_ARGS := +test=stop
chan_stop_l1l5_SEED := 4

TESTS += chan_lock
chan_lock_FILES := dv/unit/chan/files.f
chan_lock_TOP := tb_chan
chan_lock_ARGS := +test=lock
chan_lock_SEED := 5

TESTS += chan_lock_l1l5
chan_lock_l1l5_FILES := dv/unit/chan/files.f
chan_lock_l1l5_TOP := tb_chan_l1l5
chan_lock_l1l5_ARGS := +test=lock
chan_lock_l1l5_SEED := 6

TESTS += chan_time_break
chan_time_break_FILES := dv/unit/chan/files.f
chan_time_break_TOP := tb_chan
chan_time_break_ARGS := +test=time_break
chan_time_break_SEED := 7

TESTS += chan_time_break_l1l5
chan_time_break_l1l5_FILES := dv/unit/chan/files.f
chan_time_break_l1l5_TOP := tb_chan_l1l5
chan_time_break_l1l5_ARGS := +test=time_break
chan_time_break_l1l5_SEED := 8

TESTS += chan_race
chan_race_FILES := dv/unit/chan/files.f
chan_race_TOP := tb_chan
chan_race_ARGS := +test=race
chan_race_SEED := 9

TESTS += chan_race_l1l5
chan_race_l1l5_FILES := dv/unit/chan/files.f
chan_race_l1l5_TOP := tb_chan_l1l5
chan_race_l1l5_ARGS := +test=race
chan_race_l1l5_SEED := 10

TESTS += chan_reset
chan_reset_FILES := dv/unit/chan/files.f
chan_reset_TOP := tb_chan
chan_reset_ARGS := +test=reset
chan_reset_SEED := 11

TESTS += chan_reset_l1l5
chan_reset_l1l5_FILES := dv/unit/chan/files.f
chan_reset_l1l5_TOP := tb_chan_l1l5
chan_reset_l1l5_ARGS := +test=reset
chan_reset_l1l5_SEED := 12

TESTS += chan_race_verilator
chan_race_verilator_FILES := dv/unit/chan/files.f
chan_race_verilator_TOP := tb_chan
chan_race_verilator_ARGS := +test=race
chan_race_verilator_SEED := 13
chan_race_verilator_SIM := verilator

TESTS += chan_reset_verilator
chan_reset_verilator_FILES := dv/unit/chan/files.f
chan_reset_verilator_TOP := tb_chan
chan_reset_verilator_ARGS := +test=reset
chan_reset_verilator_SEED := 14
chan_reset_verilator_SIM := verilator

# Handovers through the engine, with the engine's model script writing each case
CHAN_ROOT := +root=$(abspath .)

TESTS += chan_handover
chan_handover_FILES := dv/unit/chan/files.f
chan_handover_TOP := tb_chan
chan_handover_ARGS := $(CHAN_ROOT) +test=handover
chan_handover_SEED := 15

TESTS += chan_handover_l1l5
chan_handover_l1l5_FILES := dv/unit/chan/files.f
chan_handover_l1l5_TOP := tb_chan_l1l5
chan_handover_l1l5_ARGS := $(CHAN_ROOT) +test=handover
chan_handover_l1l5_SEED := 16

TESTS += chan_handover_refused
chan_handover_refused_FILES := dv/unit/chan/files.f
chan_handover_refused_TOP := tb_chan
chan_handover_refused_ARGS := $(CHAN_ROOT) +test=handover_refused
chan_handover_refused_SEED := 17

TESTS += chan_handover_break
chan_handover_break_FILES := dv/unit/chan/files.f
chan_handover_break_TOP := tb_chan
chan_handover_break_ARGS := $(CHAN_ROOT) +test=handover_break
chan_handover_break_SEED := 18

TESTS += chan_handover_verilator
chan_handover_verilator_FILES := dv/unit/chan/files.f
chan_handover_verilator_TOP := tb_chan
chan_handover_verilator_ARGS := $(CHAN_ROOT) +test=handover_refused
chan_handover_verilator_SEED := 19
chan_handover_verilator_SIM := verilator

# From random register values in the DUT, so that an interrupt counted during
# reset would show
TESTS += chan_start_random_state
chan_start_random_state_FILES := dv/unit/chan/files.f
chan_start_random_state_TOP := tb_chan
chan_start_random_state_ARGS := +test=start $(call SIM_RANDOM_START,202,cpg_chan)
chan_start_random_state_SEED := 20

TESTS += chan_handover_refused_random_state
chan_handover_refused_random_state_FILES := dv/unit/chan/files.f
chan_handover_refused_random_state_TOP := tb_chan
chan_handover_refused_random_state_ARGS := $(CHAN_ROOT) +test=handover_refused \
  $(call SIM_RANDOM_START,202,cpg_chan)
chan_handover_refused_random_state_SEED := 21

# AIDING command, on both builds, with a flush stub in place of cpg_pred
TESTS += chan_aiding
chan_aiding_FILES := dv/unit/chan/files.f
chan_aiding_TOP := tb_chan
chan_aiding_ARGS := +test=aiding
chan_aiding_SEED := 22

TESTS += chan_aiding_l1l5
chan_aiding_l1l5_FILES := dv/unit/chan/files.f
chan_aiding_l1l5_TOP := tb_chan_l1l5
chan_aiding_l1l5_ARGS := +test=aiding
chan_aiding_l1l5_SEED := 23

TESTS += chan_aiding_flush
chan_aiding_flush_FILES := dv/unit/chan/files.f
chan_aiding_flush_TOP := tb_chan
chan_aiding_flush_ARGS := +test=aiding_flush
chan_aiding_flush_SEED := 24

TESTS += chan_aiding_flush_l1l5
chan_aiding_flush_l1l5_FILES := dv/unit/chan/files.f
chan_aiding_flush_l1l5_TOP := tb_chan_l1l5
chan_aiding_flush_l1l5_ARGS := +test=aiding_flush
chan_aiding_flush_l1l5_SEED := 25

TESTS += chan_aiding_lost
chan_aiding_lost_FILES := dv/unit/chan/files.f
chan_aiding_lost_TOP := tb_chan
chan_aiding_lost_ARGS := +test=aiding_lost
chan_aiding_lost_SEED := 26

TESTS += chan_aiding_lost_l1l5
chan_aiding_lost_l1l5_FILES := dv/unit/chan/files.f
chan_aiding_lost_l1l5_TOP := tb_chan_l1l5
chan_aiding_lost_l1l5_ARGS := +test=aiding_lost
chan_aiding_lost_l1l5_SEED := 27

TESTS += chan_aiding_handover
chan_aiding_handover_FILES := dv/unit/chan/files.f
chan_aiding_handover_TOP := tb_chan
chan_aiding_handover_ARGS := $(CHAN_ROOT) +test=aiding_handover
chan_aiding_handover_SEED := 28

TESTS += chan_aiding_handover_l1l5
chan_aiding_handover_l1l5_FILES := dv/unit/chan/files.f
chan_aiding_handover_l1l5_TOP := tb_chan_l1l5
chan_aiding_handover_l1l5_ARGS := $(CHAN_ROOT) +test=aiding_handover
chan_aiding_handover_l1l5_SEED := 29

TESTS += chan_aiding_race
chan_aiding_race_FILES := dv/unit/chan/files.f
chan_aiding_race_TOP := tb_chan
chan_aiding_race_ARGS := +test=aiding_race
chan_aiding_race_SEED := 30

TESTS += chan_aiding_race_l1l5
chan_aiding_race_l1l5_FILES := dv/unit/chan/files.f
chan_aiding_race_l1l5_TOP := tb_chan_l1l5
chan_aiding_race_l1l5_ARGS := +test=aiding_race
chan_aiding_race_l1l5_SEED := 31

TESTS += chan_aiding_reset
chan_aiding_reset_FILES := dv/unit/chan/files.f
chan_aiding_reset_TOP := tb_chan
chan_aiding_reset_ARGS := +test=aiding_reset
chan_aiding_reset_SEED := 32

TESTS += chan_aiding_reset_l1l5
chan_aiding_reset_l1l5_FILES := dv/unit/chan/files.f
chan_aiding_reset_l1l5_TOP := tb_chan_l1l5
chan_aiding_reset_l1l5_ARGS := +test=aiding_reset
chan_aiding_reset_l1l5_SEED := 33

TESTS += chan_aiding_flush_verilator
chan_aiding_flush_verilator_FILES := dv/unit/chan/files.f
chan_aiding_flush_verilator_TOP := tb_chan
chan_aiding_flush_verilator_ARGS := +test=aiding_flush
chan_aiding_flush_verilator_SEED := 34
chan_aiding_flush_verilator_SIM := verilator

TESTS += chan_seq_wrap
chan_seq_wrap_FILES := dv/unit/chan/files.f
chan_seq_wrap_TOP := tb_chan
chan_seq_wrap_ARGS := +test=seq_wrap
chan_seq_wrap_SEED := 35

TESTS += chan_seq_wrap_l1l5
chan_seq_wrap_l1l5_FILES := dv/unit/chan/files.f
chan_seq_wrap_l1l5_TOP := tb_chan_l1l5
chan_seq_wrap_l1l5_ARGS := +test=seq_wrap
chan_seq_wrap_l1l5_SEED := 36

TESTS += chan_run_wrap
chan_run_wrap_FILES := dv/unit/chan/files.f
chan_run_wrap_TOP := tb_chan
chan_run_wrap_ARGS := +test=run_wrap
chan_run_wrap_SEED := 37

TESTS += chan_run_wrap_l1l5
chan_run_wrap_l1l5_FILES := dv/unit/chan/files.f
chan_run_wrap_l1l5_TOP := tb_chan_l1l5
chan_run_wrap_l1l5_ARGS := +test=run_wrap
chan_run_wrap_l1l5_SEED := 38
