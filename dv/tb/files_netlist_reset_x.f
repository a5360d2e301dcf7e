+incdir+../../rtl
+incdir+.
tb_reset_x.sv
../macros/cpg_macro_bind_reset_x.sv
