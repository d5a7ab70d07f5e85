+incdir+.
-GNUM_CARRIERS=16
cnr_ram_1r1w.v
cnr_ram_sp.v
cnr_context_ram.v
cnr_fifo.v
cnr_regs_loop.v
cnr_regs.v
cnr_ingest.v
cnr_mf.v
cnr_sincos.v
cnr_derotator.v
cnr_replay.v
cnr_acq_sum.v
cnr_acq_delay.v
cnr_acq_hist.v
cnr_acq_corr.v
cnr_acq_track.v
cnr_acq_freq.v
cnr_acq_est.v
cnr_acq.v
cnr_bc_intake.v
cnr_bc_queue.v
cnr_bc_search.v
cnr_bc_release.v
cnr_burst_ctrl.v
cnr_farrow.v
cnr_timing_diff.v
cnr_timing_nco.v
cnr_timing_arrival.v
cnr_timing_seq.v
cnr_timing_lock.v
cnr_timing_line.v
cnr_timing_loop.v
cnr_timing_estimator.v
cnr_timing.v
cnr_eq_slicer.v
cnr_eq_ffsum.v
cnr_eq_lms.v
cnr_eq_symbol.v
cnr_eq.v
cnr_carrier_sincos.v
cnr_carrier_detect.v
cnr_carrier_loop.v
cnr_carrier_cordic.v
cnr_carrier_fine.v
cnr_carrier_status.v
cnr_carrier.v
cnr_output_arb.v
cnr_output_desc.v
cnr_output.v
cnr_rx.v
