+incdir+../../rtl
+incdir+.
cpg_tb_axil_master.sv
cpg_tb_axi_mem.sv
cpg_tb_band.sv
tb_top.sv
../macros/cpg_macro_bind.sv
