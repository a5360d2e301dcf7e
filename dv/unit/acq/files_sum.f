+incdir+../../../rtl
+incdir+.
../../../rtl/cpg_acqpost_sum.v
tb_acqpost_sum.sv
