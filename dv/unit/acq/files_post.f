+incdir+../../../rtl
+incdir+.
../../../rtl/cpg_ram_sp.v
../../../rtl/cpg_ram_1r1w.v
../../../rtl/cpg_acqmf_mul.v
../../../rtl/cpg_acqpost_twiddle.v
../../../rtl/cpg_acqpost_cells.v
../../../rtl/cpg_acqpost_scan.v
../../../rtl/cpg_acqpost_sum.v
../../../rtl/cpg_acqpost_slot.v
../../../rtl/cpg_acqpost.v
tb_acqpost.sv
