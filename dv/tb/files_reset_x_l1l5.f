+define+CPG_L1L5
+incdir+../../rtl
+incdir+.
-F ../../rtl/cpg_l1l5.f
../checkers/cpg_acq_chk.sv
../checkers/cpg_axi_chk.sv
../checkers/cpg_axil_chk.sv
../checkers/cpg_bus_chk.sv
../checkers/cpg_chan_chk.sv
../checkers/cpg_corr_chk.sv
../checkers/cpg_fe_chk.sv
../checkers/cpg_fe_blank_chk.sv
../checkers/cpg_fe_notch_chk.sv
../checkers/cpg_fe_requant_chk.sv
../checkers/cpg_fe_chain_chk.sv
../checkers/cpg_fe_mit_chk.sv
../checkers/cpg_fifo_async_chk.sv
../checkers/cpg_fifo_sync_chk.sv
../checkers/cpg_gen_chk.sv
../checkers/cpg_loop_chk.sv
../checkers/cpg_meas_chk.sv
../checkers/cpg_pred_chk.sv
../checkers/cpg_reset_sync_chk.sv
../checkers/cpg_time_chk.sv
tb_reset_x.sv
