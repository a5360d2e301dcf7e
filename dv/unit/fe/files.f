+incdir+../../../rtl
+incdir+.
../../../rtl/cpg_sync.v
../../../rtl/cpg_fifo_async.v
../../../rtl/cpg_fe_capture.v
../../../rtl/cpg_fe_stream.v
../../../rtl/cpg_fe_stream_fill.v
../../../rtl/cpg_fe_mit.v
../../../rtl/cpg_fe_mit_regs.v
../../../rtl/cpg_fe_chain.v
../../../rtl/cpg_fe_blank.v
../../../rtl/cpg_fe_notch.v
../../../rtl/cpg_fe_notch_mult.v
../../../rtl/cpg_fe_requant.v
../../../rtl/cpg_fe_regs.v
../../../rtl/cpg_fe_stats.v
../../../rtl/cpg_fe_stats_acc.v
../../../rtl/cpg_fe_stats_band.v
../../../rtl/cpg_fe_pps.v
../../../rtl/cpg_fe_event.v
../../../rtl/cpg_fe.v
../../checkers/cpg_fifo_async_chk.sv
../../checkers/cpg_fe_chk.sv
../../checkers/cpg_fe_blank_chk.sv
../../checkers/cpg_fe_notch_chk.sv
../../checkers/cpg_fe_requant_chk.sv
../../checkers/cpg_fe_chain_chk.sv
../../checkers/cpg_fe_mit_chk.sv
tb_fe.sv
