+incdir+../../../rtl
../../../rtl/cpg_fe_requant.v
../../checkers/cpg_fe_requant_chk.sv
tb_fe_requant.sv
