# cpg_bus unit tests

TESTS += bus_axil
bus_axil_FILES := dv/unit/bus/files.f
bus_axil_TOP := tb_bus
bus_axil_ARGS := +test=axil
bus_axil_SEED := 1

TESTS += bus_axil_l1l5
bus_axil_l1l5_FILES := dv/unit/bus/files.f
bus_axil_l1l5_TOP := tb_bus_l1l5
bus_axil_l1l5_ARGS := +test=axil
bus_axil_l1l5_SEED := 2

TESTS += bus_dma_read
bus_dma_read_FILES := dv/unit/bus/files.f
bus_dma_read_TOP := tb_bus
bus_dma_read_ARGS := +test=dma_read
bus_dma_read_SEED := 3

TESTS += bus_dma_write
bus_dma_write_FILES := dv/unit/bus/files.f
bus_dma_write_TOP := tb_bus
bus_dma_write_ARGS := +test=dma_write
bus_dma_write_SEED := 4

TESTS += bus_dma_write_l1l5
bus_dma_write_l1l5_FILES := dv/unit/bus/files.f
bus_dma_write_l1l5_TOP := tb_bus_l1l5
bus_dma_write_l1l5_ARGS := +test=dma_write
bus_dma_write_l1l5_SEED := 5

TESTS += bus_dma_mixed
bus_dma_mixed_FILES := dv/unit/bus/files.f
bus_dma_mixed_TOP := tb_bus
bus_dma_mixed_ARGS := +test=dma_mixed
bus_dma_mixed_SEED := 6

TESTS += bus_reset
bus_reset_FILES := dv/unit/bus/files.f
bus_reset_TOP := tb_bus
bus_reset_ARGS := +test=reset
bus_reset_SEED := 7

TESTS += bus_dma_mixed_verilator
bus_dma_mixed_verilator_FILES := dv/unit/bus/files.f
bus_dma_mixed_verilator_TOP := tb_bus
bus_dma_mixed_verilator_ARGS := +test=dma_mixed
bus_dma_mixed_verilator_SEED := 8
bus_dma_mixed_verilator_SIM := verilator

TESTS += bus_dma_mixed_random_state
bus_dma_mixed_random_state_FILES := dv/unit/bus/files.f
bus_dma_mixed_random_state_TOP := tb_bus
bus_dma_mixed_random_state_ARGS := +test=dma_mixed $(call SIM_RANDOM_START,9,cpg_bus)
bus_dma_mixed_random_state_SEED := 9

TESTS += bus_disc
bus_disc_FILES := dv/unit/bus/files.f
bus_disc_TOP := tb_bus
bus_disc_ARGS := +test=disc
bus_disc_SEED := 10

TESTS += bus_disc_l1l5
bus_disc_l1l5_FILES := dv/unit/bus/files.f
bus_disc_l1l5_TOP := tb_bus_l1l5
bus_disc_l1l5_ARGS := +test=disc
bus_disc_l1l5_SEED := 11

TESTS += bus_three_writers
bus_three_writers_FILES := dv/unit/bus/files.f
bus_three_writers_TOP := tb_bus
bus_three_writers_ARGS := +test=three_writers
bus_three_writers_SEED := 12

TESTS += bus_ring_move
bus_ring_move_FILES := dv/unit/bus/files.f
bus_ring_move_TOP := tb_bus
bus_ring_move_ARGS := +test=ring_move
bus_ring_move_SEED := 13

TESTS += bus_ring_move_l1l5
bus_ring_move_l1l5_FILES := dv/unit/bus/files.f
bus_ring_move_l1l5_TOP := tb_bus_l1l5
bus_ring_move_l1l5_ARGS := +test=ring_move
bus_ring_move_l1l5_SEED := 14

TESTS += bus_tail_wake
bus_tail_wake_FILES := dv/unit/bus/files.f
bus_tail_wake_TOP := tb_bus
bus_tail_wake_ARGS := +test=tail_wake
bus_tail_wake_SEED := 15

TESTS += bus_tail_wake_l1l5
bus_tail_wake_l1l5_FILES := dv/unit/bus/files.f
bus_tail_wake_l1l5_TOP := tb_bus_l1l5
bus_tail_wake_l1l5_ARGS := +test=tail_wake
bus_tail_wake_l1l5_SEED := 16

TESTS += bus_read_depth
bus_read_depth_FILES := dv/unit/bus/files.f
bus_read_depth_TOP := tb_bus
bus_read_depth_ARGS := +test=read_depth
bus_read_depth_SEED := 17

TESTS += bus_read_depth_l1l5
bus_read_depth_l1l5_FILES := dv/unit/bus/files.f
bus_read_depth_l1l5_TOP := tb_bus_l1l5
bus_read_depth_l1l5_ARGS := +test=read_depth
bus_read_depth_l1l5_SEED := 20

TESTS += bus_read_depth_verilator
bus_read_depth_verilator_FILES := dv/unit/bus/files.f
bus_read_depth_verilator_TOP := tb_bus
bus_read_depth_verilator_ARGS := +test=read_depth
bus_read_depth_verilator_SEED := 18
bus_read_depth_verilator_SIM := verilator

TESTS += bus_reset_aiding
bus_reset_aiding_FILES := dv/unit/bus/files.f
bus_reset_aiding_TOP := tb_bus
bus_reset_aiding_ARGS := +test=reset_aiding
bus_reset_aiding_SEED := 19

TESTS += bus_move_order
bus_move_order_FILES := dv/unit/bus/files.f
bus_move_order_TOP := tb_bus
bus_move_order_ARGS := +test=move_order
bus_move_order_SEED := 20

TESTS += bus_move_order_l1l5
bus_move_order_l1l5_FILES := dv/unit/bus/files.f
bus_move_order_l1l5_TOP := tb_bus_l1l5
bus_move_order_l1l5_ARGS := +test=move_order
bus_move_order_l1l5_SEED := 21
