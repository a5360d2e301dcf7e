+incdir+../../../rtl
+incdir+.
../../../rtl/cpg_ram_sp.v
../../../rtl/cpg_ram_1r1w.v
../../../rtl/cpg_fifo_sync.v
../../../rtl/cpg_loop_divmod.v
../../../rtl/cpg_loop_mult.v
../../../rtl/cpg_loop_scale.v
../../../rtl/cpg_loop_cordic.v
../../../rtl/cpg_loop_lindiv.v
../../../rtl/cpg_loop_log.v
../../../rtl/cpg_loop_ctab.v
../../../rtl/cpg_loop_cn0.v
../../../rtl/cpg_loop_lock.v
../../../rtl/cpg_loop_assist.v
../../../rtl/cpg_loop_intake.v
../../../rtl/cpg_loop_disc.v
../../../rtl/cpg_loop_stats.v
../../../rtl/cpg_loop_filter.v
../../../rtl/cpg_loop_integ.v
../../../rtl/cpg_loop_regs.v
../../../rtl/cpg_loop_aiding.v
../../../rtl/cpg_loop_record.v
../../../rtl/cpg_loop.v
../../checkers/cpg_fifo_sync_chk.sv
../../checkers/cpg_loop_chk.sv
../../checkers/cpg_loop_aiding_chk.sv
../../checkers/cpg_loop_record_chk.sv
tb_loop.sv
