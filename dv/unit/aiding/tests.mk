# Aiding words and discriminator records of the loop, each on both builds

TESTS += aiding_directed
aiding_directed_FILES := dv/unit/aiding/files.f
aiding_directed_TOP := tb_loop_aiding
aiding_directed_ARGS := +test=directed
aiding_directed_SEED := 1

TESTS += aiding_directed_l1l5
aiding_directed_l1l5_FILES := dv/unit/aiding/files.f
aiding_directed_l1l5_TOP := tb_loop_aiding_l1l5
aiding_directed_l1l5_ARGS := +test=directed
aiding_directed_l1l5_SEED := 2

TESTS += aiding_random
aiding_random_FILES := dv/unit/aiding/files.f
aiding_random_TOP := tb_loop_aiding
aiding_random_ARGS := +test=random
aiding_random_SEED := 3

TESTS += aiding_random_l1l5
aiding_random_l1l5_FILES := dv/unit/aiding/files.f
aiding_random_l1l5_TOP := tb_loop_aiding_l1l5
aiding_random_l1l5_ARGS := +test=random
aiding_random_l1l5_SEED := 4

TESTS += record_bursts
record_bursts_FILES := dv/unit/aiding/files.f
record_bursts_TOP := tb_loop_record
record_bursts_ARGS := +test=bursts
record_bursts_SEED := 5

TESTS += record_bursts_l1l5
record_bursts_l1l5_FILES := dv/unit/aiding/files.f
record_bursts_l1l5_TOP := tb_loop_record_l1l5
record_bursts_l1l5_ARGS := +test=bursts
record_bursts_l1l5_SEED := 6

TESTS += record_full
record_full_FILES := dv/unit/aiding/files.f
record_full_TOP := tb_loop_record
record_full_ARGS := +test=full
record_full_SEED := 7

TESTS += record_full_l1l5
record_full_l1l5_FILES := dv/unit/aiding/files.f
record_full_l1l5_TOP := tb_loop_record_l1l5
record_full_l1l5_ARGS := +test=full
record_full_l1l5_SEED := 8

TESTS += record_saturation
record_saturation_FILES := dv/unit/aiding/files.f
record_saturation_TOP := tb_loop_record
record_saturation_ARGS := +test=saturation
record_saturation_SEED := 9

TESTS += record_saturation_l1l5
record_saturation_l1l5_FILES := dv/unit/aiding/files.f
record_saturation_l1l5_TOP := tb_loop_record_l1l5
record_saturation_l1l5_ARGS := +test=saturation
record_saturation_l1l5_SEED := 10

TESTS += record_reset
record_reset_FILES := dv/unit/aiding/files.f
record_reset_TOP := tb_loop_record
record_reset_ARGS := +test=reset
record_reset_SEED := 11

TESTS += record_reset_l1l5
record_reset_l1l5_FILES := dv/unit/aiding/files.f
record_reset_l1l5_TOP := tb_loop_record_l1l5
record_reset_l1l5_ARGS := +test=reset
record_reset_l1l5_SEED := 12

# the same testbenches on the second simulator
TESTS += aiding_random_verilator
aiding_random_verilator_FILES := dv/unit/aiding/files.f
aiding_random_verilator_TOP := tb_loop_aiding
aiding_random_verilator_ARGS := +test=random
aiding_random_verilator_SEED := 13
aiding_random_verilator_SIM := verilator

TESTS += record_bursts_verilator
record_bursts_verilator_FILES := dv/unit/aiding/files.f
record_bursts_verilator_TOP := tb_loop_record
record_bursts_verilator_ARGS := +test=bursts
record_bursts_verilator_SEED := 14
record_bursts_verilator_SIM := verilator
