// Macro census in the top-level testbench
bind tb_top cpg_macro_census_chk u_macro_census ();
