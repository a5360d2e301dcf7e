# Library wrapper tests

TESTS += lib_fifo_async_fast_to_slow
lib_fifo_async_fast_to_slow_FILES := dv/unit/lib/files.f
lib_fifo_async_fast_to_slow_TOP := tb_lib_fifo_async
lib_fifo_async_fast_to_slow_ARGS := +test=traffic +s_period_ps=2778 +m_period_ps=24438
lib_fifo_async_fast_to_slow_SEED := 1

TESTS += lib_fifo_async_slow_to_fast
lib_fifo_async_slow_to_fast_FILES := dv/unit/lib/files.f
lib_fifo_async_slow_to_fast_TOP := tb_lib_fifo_async
lib_fifo_async_slow_to_fast_ARGS := +test=traffic +s_period_ps=24438 +m_period_ps=2778
lib_fifo_async_slow_to_fast_SEED := 2

TESTS += lib_fifo_async_reset
lib_fifo_async_reset_FILES := dv/unit/lib/files.f
lib_fifo_async_reset_TOP := tb_lib_fifo_async
lib_fifo_async_reset_ARGS := +test=reset_mid_traffic +swap_ratio +s_period_ps=2778 +m_period_ps=24438
lib_fifo_async_reset_SEED := 3

TESTS += lib_fifo_async_reset_slow_first
lib_fifo_async_reset_slow_first_FILES := dv/unit/lib/files.f
lib_fifo_async_reset_slow_first_TOP := tb_lib_fifo_async
lib_fifo_async_reset_slow_first_ARGS := +test=reset_mid_traffic +swap_ratio +s_period_ps=24438 +m_period_ps=2778
lib_fifo_async_reset_slow_first_SEED := 4

TESTS += lib_fifo_async_reset_overlap
lib_fifo_async_reset_overlap_FILES := dv/unit/lib/files.f
lib_fifo_async_reset_overlap_TOP := tb_lib_fifo_async
lib_fifo_async_reset_overlap_ARGS := +test=reset_overlap +swap_ratio +s_period_ps=24438 +m_period_ps=2778
lib_fifo_async_reset_overlap_SEED := 5

TESTS += lib_fifo_async_reset_burst
lib_fifo_async_reset_burst_FILES := dv/unit/lib/files.f
lib_fifo_async_reset_burst_TOP := tb_lib_fifo_async
lib_fifo_async_reset_burst_ARGS := +test=reset_burst +resets=40 +s_period_ps=5000 +m_period_ps=6180
lib_fifo_async_reset_burst_SEED := 11

TESTS += lib_fifo_async_reset_pairs
lib_fifo_async_reset_pairs_FILES := dv/unit/lib/files.f
lib_fifo_async_reset_pairs_TOP := tb_lib_fifo_async
lib_fifo_async_reset_pairs_ARGS := +test=reset_pairs +resets=40 +s_period_ps=5000 +m_period_ps=6180
lib_fifo_async_reset_pairs_SEED := 12

TESTS += lib_fifo_async_reset_pairs_equal
lib_fifo_async_reset_pairs_equal_FILES := dv/unit/lib/files.f
lib_fifo_async_reset_pairs_equal_TOP := tb_lib_fifo_async
lib_fifo_async_reset_pairs_equal_ARGS := +test=reset_pairs +resets=40 +s_period_ps=5000 +m_period_ps=5000
lib_fifo_async_reset_pairs_equal_SEED := 13

TESTS += lib_fifo_async_reset_pairs_product
lib_fifo_async_reset_pairs_product_FILES := dv/unit/lib/files.f
lib_fifo_async_reset_pairs_product_TOP := tb_lib_fifo_async
lib_fifo_async_reset_pairs_product_ARGS := +test=reset_pairs +resets=40 +swap_ratio +s_period_ps=2778 +m_period_ps=24438
lib_fifo_async_reset_pairs_product_SEED := 14

TESTS += lib_fifo_async_reset_pairs_double
lib_fifo_async_reset_pairs_double_FILES := dv/unit/lib/files.f
lib_fifo_async_reset_pairs_double_TOP := tb_lib_fifo_async
lib_fifo_async_reset_pairs_double_ARGS := +test=reset_pairs +resets=40 +swap_ratio +s_period_ps=2778 +m_period_ps=5556
lib_fifo_async_reset_pairs_double_SEED := 15

TESTS += lib_fifo_async_x_start
lib_fifo_async_x_start_FILES := dv/unit/lib/files.f
lib_fifo_async_x_start_TOP := tb_lib_fifo_async
lib_fifo_async_x_start_ARGS := +test=traffic +power_on_cycles=1 +s_period_ps=2778 +m_period_ps=24438
lib_fifo_async_x_start_SEED := 16

TESTS += lib_fifo_async_x_start_slow_first
lib_fifo_async_x_start_slow_first_FILES := dv/unit/lib/files.f
lib_fifo_async_x_start_slow_first_TOP := tb_lib_fifo_async
lib_fifo_async_x_start_slow_first_ARGS := +test=traffic +power_on_cycles=1 +s_period_ps=24438 +m_period_ps=2778
lib_fifo_async_x_start_slow_first_SEED := 17

TESTS += lib_fifo_async_reset_verilator
lib_fifo_async_reset_verilator_FILES := dv/unit/lib/files.f
lib_fifo_async_reset_verilator_TOP := tb_lib_fifo_async
lib_fifo_async_reset_verilator_ARGS := +test=reset_mid_traffic +swap_ratio +s_period_ps=2778 +m_period_ps=24438
lib_fifo_async_reset_verilator_SEED := 6
lib_fifo_async_reset_verilator_SIM := verilator

TESTS += lib_fifo_sync_traffic
lib_fifo_sync_traffic_FILES := dv/unit/lib/files.f
lib_fifo_sync_traffic_TOP := tb_lib_fifo_sync
lib_fifo_sync_traffic_ARGS := +test=traffic
lib_fifo_sync_traffic_SEED := 1

TESTS += lib_fifo_sync_reset
lib_fifo_sync_reset_FILES := dv/unit/lib/files.f
lib_fifo_sync_reset_TOP := tb_lib_fifo_sync
lib_fifo_sync_reset_ARGS := +test=reset
lib_fifo_sync_reset_SEED := 2

TESTS += lib_fifo_sync_reset_verilator
lib_fifo_sync_reset_verilator_FILES := dv/unit/lib/files.f
lib_fifo_sync_reset_verilator_TOP := tb_lib_fifo_sync
lib_fifo_sync_reset_verilator_ARGS := +test=reset
lib_fifo_sync_reset_verilator_SEED := 3
lib_fifo_sync_reset_verilator_SIM := verilator

TESTS += lib_ram
lib_ram_FILES := dv/unit/lib/files.f
lib_ram_TOP := tb_lib_ram
lib_ram_SEED := 1

TESTS += lib_sync
lib_sync_FILES := dv/unit/lib/files.f
lib_sync_TOP := tb_lib_sync
lib_sync_SEED := 1

TESTS += lib_ram_verilator
lib_ram_verilator_FILES := dv/unit/lib/files.f
lib_ram_verilator_TOP := tb_lib_ram
lib_ram_verilator_SEED := 2
lib_ram_verilator_SIM := verilator
