// RAM tiles on the platform macros, read with CPG_RAM_MACROS defined
cpg_ram_sp_tiles.v
cpg_ram_sp_macro.v
cpg_ram_1r1w_tiles.v
cpg_ram_1r1w_macro.v
