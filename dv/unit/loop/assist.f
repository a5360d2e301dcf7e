+incdir+../../../rtl
../../../rtl/cpg_ram_1r1w.v
../../../rtl/cpg_loop_assist.v
../../checkers/cpg_loop_chk.sv
tb_loop_assist.sv
