+incdir+../../../rtl
../../../rtl/cpg_ram_sp.v
../../../rtl/cpg_fifo_sync.v
../../../rtl/cpg_gen_carrier_nco.v
../../../rtl/cpg_gen_code_nco.v
../../../rtl/cpg_gen_replica.v
../../../rtl/cpg_corr_mac.v
../../../rtl/cpg_corr_code.v
../../../rtl/cpg_corr_samples.v
../../../rtl/cpg_corr_wipe.v
../../../rtl/cpg_corr_snap.v
../../../rtl/cpg_corr_lane_dp.v
../../../rtl/cpg_corr_prep.v
../../../rtl/cpg_corr_lane.v
../../../rtl/cpg_corr_ring.v
../../../rtl/cpg_corr.v
../../checkers/cpg_fifo_sync_chk.sv
../../checkers/cpg_corr_chk.sv
tb_corr.sv
tb_corr_l5.sv
