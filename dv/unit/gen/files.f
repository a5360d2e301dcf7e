+incdir+../../../rtl
+incdir+../common
../../../rtl/cpg_ram_sp.v
../../../rtl/cpg_gen_arbiter.v
../../../rtl/cpg_gen_tcfg.v
../../../rtl/cpg_gen_codemem.v
../../../rtl/cpg_gen_ca_fill.v
../../../rtl/cpg_gen_nco_jump.v
../../../rtl/cpg_gen.v
../../checkers/cpg_gen_chk.sv
tb_gen.sv
tb_gen_jump.sv
