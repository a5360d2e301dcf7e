+incdir+../../../rtl
../../../rtl/cpg_ram_1r1w.v
../../../rtl/cpg_fifo_sync.v
../../../rtl/cpg_loop_aiding.v
../../../rtl/cpg_loop_record.v
../../checkers/cpg_fifo_sync_chk.sv
../../checkers/cpg_loop_aiding_chk.sv
tb_loop_aiding.sv
../../checkers/cpg_loop_record_chk.sv
tb_loop_record.sv
