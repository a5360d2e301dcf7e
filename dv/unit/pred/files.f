+incdir+../../../rtl
+incdir+../common
../../../rtl/cpg_ram_1r1w.v
../../../rtl/cpg_gen_arbiter.v
../../../rtl/cpg_pred_fetch.v
../../../rtl/cpg_pred_flush.v
../../../rtl/cpg_pred_lookup.v
../../../rtl/cpg_pred.v
../../checkers/cpg_pred_chk.sv
tb_pred.sv
