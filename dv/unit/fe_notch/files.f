+incdir+../../../rtl
../../../rtl/cpg_fe_notch_mult.v
../../../rtl/cpg_fe_notch.v
../../checkers/cpg_fe_notch_chk.sv
tb_fe_notch.sv
