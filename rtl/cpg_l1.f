+incdir+.
cpg_acq.v
cpg_acqmf.v
cpg_acqmf_filter.v
cpg_acqmf_front.v
cpg_acqmf_mul.v
cpg_acqmf_nco.v
cpg_acqmf_slot.v
cpg_acqpost.v
cpg_acqpost_cells.v
cpg_acqpost_scan.v
cpg_acqpost_slot.v
cpg_acqpost_sum.v
cpg_acqpost_twiddle.v
cpg_bus.v
cpg_bus_axil.v
cpg_bus_global.v
cpg_bus_rd.v
cpg_bus_ring.v
cpg_bus_ring_port.v
cpg_bus_wr.v
cpg_chan.v
cpg_chan_ff.v
cpg_chan_ff_acc.v
cpg_chan_ff_rate.v
cpg_chan_ff_seg.v
cpg_chan_mbox.v
cpg_chan_state.v
cpg_clock_gate.v
cpg_core.v
cpg_corr.v
cpg_corr_code.v
cpg_corr_lane.v
cpg_corr_lane_dp.v
cpg_corr_mac.v
cpg_corr_prep.v
cpg_corr_ring.v
cpg_corr_samples.v
cpg_corr_snap.v
cpg_corr_wipe.v
cpg_fe.v
cpg_fe_capture.v
cpg_fe_event.v
cpg_fe_pps.v
cpg_fe_regs.v
cpg_fe_stats.v
cpg_fe_stats_acc.v
cpg_fe_stats_band.v
cpg_fe_stream.v
cpg_fe_stream_fill.v
cpg_fe_mit.v
cpg_fe_mit_regs.v
cpg_fe_chain.v
cpg_fe_blank.v
cpg_fe_notch.v
cpg_fe_notch_mult.v
cpg_fe_requant.v
cpg_fifo_async.v
cpg_fifo_sync.v
cpg_gen.v
cpg_gen_arbiter.v
cpg_gen_ca_fill.v
cpg_gen_carrier_nco.v
cpg_gen_code_nco.v
cpg_gen_codemem.v
cpg_gen_nco_jump.v
cpg_gen_replica.v
cpg_gen_tcfg.v
cpg_loop.v
cpg_loop_aiding.v
cpg_loop_assist.v
cpg_loop_cn0.v
cpg_loop_cordic.v
cpg_loop_ctab.v
cpg_loop_disc.v
cpg_loop_divmod.v
cpg_loop_filter.v
cpg_loop_intake.v
cpg_loop_integ.v
cpg_loop_lindiv.v
cpg_loop_lock.v
cpg_loop_log.v
cpg_loop_mult.v
cpg_loop_record.v
cpg_loop_regs.v
cpg_loop_scale.v
cpg_loop_stats.v
cpg_meas.v
cpg_meas_snap.v
cpg_meas_writer.v
cpg_pred.v
cpg_pred_fetch.v
cpg_pred_flush.v
cpg_pred_lookup.v
cpg_ram_1r1w.v
cpg_ram_sp.v
cpg_reset_sync.v
cpg_sync.v
cpg_time.v
cpg_time_change.v
cpg_time_epoch.v
cpg_time_mit.v
cpg_time_event.v
cpg_time_integ.v
cpg_time_pps.v
cpg_time_regs.v
cpg_top_l1.v
