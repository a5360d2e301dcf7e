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
