cnr_context_ram_sva.sv
cnr_fifo_sva.sv
cnr_ingest_sva.sv
cnr_mf_sva.sv
cnr_replay_sva.sv
cnr_acq_sva.sv
cnr_burst_ctrl_sva.sv
cnr_bc_queue_sva.sv
cnr_eq_sva.sv
cnr_carrier_sva.sv
cnr_carrier_input_sva.sv
cnr_output_sva.sv
cnr_output_arb_sva.sv
cnr_regs_sva.sv
cnr_timing_nco_sva.sv
cnr_timing_sva.sv
cnr_window_sva.sv
