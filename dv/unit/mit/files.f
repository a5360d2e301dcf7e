+incdir+../../../rtl
+incdir+.
../../../rtl/cpg_fe_blank.v
../../../rtl/cpg_fe_notch_mult.v
../../../rtl/cpg_fe_notch.v
../../../rtl/cpg_fe_requant.v
../../../rtl/cpg_fe_chain.v
../../../rtl/cpg_fe_mit_regs.v
../../../rtl/cpg_fe_mit.v
../../checkers/cpg_fe_blank_chk.sv
../../checkers/cpg_fe_notch_chk.sv
../../checkers/cpg_fe_requant_chk.sv
../../checkers/cpg_fe_chain_chk.sv
../../checkers/cpg_fe_mit_chk.sv
tb_fe_mit.sv
