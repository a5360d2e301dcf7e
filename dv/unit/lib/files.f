+incdir+../../../rtl
../../../rtl/cpg_sync.v
../../../rtl/cpg_reset_sync.v
../../../rtl/cpg_clock_gate.v
../../../rtl/cpg_ram_sp.v
../../../rtl/cpg_ram_1r1w.v
../../../rtl/cpg_fifo_sync.v
../../../rtl/cpg_fifo_async.v
../../checkers/cpg_fifo_async_chk.sv
../../checkers/cpg_fifo_sync_chk.sv
../../checkers/cpg_reset_sync_chk.sv
lib_fifo_sync_agent.sv
lib_ram_agent.sv
tb_lib_fifo_async.sv
tb_lib_fifo_sync.sv
tb_lib_ram.sv
tb_lib_sync.sv
