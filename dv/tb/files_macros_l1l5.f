+define+CPG_RAM_MACROS
-F ../macros/files_models.f
-F files_l1l5.f
-F ../../rtl/cpg_ram_macros.f
../macros/cpg_macro_bind.sv
