+incdir+../../../rtl
../../../rtl/cpg_fe_blank.v
../../checkers/cpg_fe_blank_chk.sv
tb_fe_blank.sv
