+define+CPG_RAM_MACROS
-F ../../macros/files_models.f
-F files.f
-F ../../../rtl/cpg_ram_macros.f
acq_macro_reads.sv
tb_acq_macros.sv
