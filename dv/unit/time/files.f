+incdir+../../../rtl
../../../rtl/cpg_time_integ.v
../../../rtl/cpg_time_change.v
../../../rtl/cpg_time_epoch.v
../../../rtl/cpg_time_mit.v
../../../rtl/cpg_time_pps.v
../../../rtl/cpg_time_event.v
../../../rtl/cpg_time_regs.v
../../../rtl/cpg_time.v
../../checkers/cpg_time_chk.sv
tb_time.sv
