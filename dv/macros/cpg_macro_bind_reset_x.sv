// Macro census in the reset testbench
bind tb_reset_x cpg_macro_census_chk u_macro_census ();
