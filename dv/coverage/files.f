+incdir+../../rtl
cpg_chan_ff_cov.sv
cpg_chan_state_cov.sv
cpg_core_cov.sv
cpg_fe_mit_cov.sv
cpg_fe_mit_regs_cov.sv
cpg_corr_cov.sv
cpg_loop_aiding_cov.sv
cpg_loop_cov.sv
cpg_loop_record_cov.sv
cpg_pred_fetch_cov.sv
cpg_time_cov.sv
