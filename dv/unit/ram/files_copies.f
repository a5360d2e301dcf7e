+define+CPG_RAM_MACROS
+incdir+../../../rtl
+incdir+.
-F ../../macros/files_models.f
../../../rtl/cpg_ram_sp.v
../../../rtl/cpg_ram_1r1w.v
-F ../../../rtl/cpg_ram_macros.f
ram_tiles_agent.sv
tb_ram_copies.sv
