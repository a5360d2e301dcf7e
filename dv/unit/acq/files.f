+incdir+../../../rtl
+incdir+.
../../../rtl/cpg_ram_sp.v
../../../rtl/cpg_ram_1r1w.v
../../../rtl/cpg_fifo_sync.v
../../../rtl/cpg_gen_carrier_nco.v
../../../rtl/cpg_gen_code_nco.v
../../../rtl/cpg_corr_wipe.v
../../../rtl/cpg_acqmf_mul.v
../../../rtl/cpg_acqmf_nco.v
../../../rtl/cpg_acqmf_front.v
../../../rtl/cpg_acqmf_slot.v
../../../rtl/cpg_acqmf_filter.v
../../../rtl/cpg_acqmf.v
../../../rtl/cpg_acqpost_twiddle.v
../../../rtl/cpg_acqpost_cells.v
../../../rtl/cpg_acqpost_scan.v
../../../rtl/cpg_acqpost_slot.v
../../../rtl/cpg_acqpost_sum.v
../../../rtl/cpg_acqpost.v
../../../rtl/cpg_acq.v
../../checkers/cpg_acq_chk.sv
tb_acq.sv
