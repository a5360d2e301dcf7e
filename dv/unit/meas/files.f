+incdir+../../../rtl
+incdir+../common
../../../rtl/cpg_ram_1r1w.v
../../../rtl/cpg_fifo_sync.v
../../../rtl/cpg_meas_snap.v
../../../rtl/cpg_meas_writer.v
../../../rtl/cpg_meas.v
../../checkers/cpg_fifo_sync_chk.sv
../../checkers/cpg_meas_chk.sv
tb_meas.sv
