[tasks]
periods

[options]
mode prove
depth 26

[engines]
smtbmc yices

[script]
read_slang --top cpg_corr_dump_fv -I . cpg_gen_carrier_nco.v cpg_gen_code_nco.v cpg_gen_replica.v cpg_corr_wipe.v cpg_corr_snap.v cpg_corr_lane_dp.v cpg_corr_dump_fv.sv
prep -flatten -top cpg_corr_dump_fv

[files]
../../rtl/cpg_defs.vh
../../rtl/cpg_corr_defs.vh
../../rtl/cpg_gen_carrier_nco.v
../../rtl/cpg_gen_code_nco.v
../../rtl/cpg_gen_replica.v
../../rtl/cpg_corr_wipe.v
../../rtl/cpg_corr_snap.v
../../rtl/cpg_corr_lane_dp.v
cpg_corr_dump_fv.sv
