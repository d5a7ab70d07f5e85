cnr_ldpc_sva.sv
cnr_ldpc_intake_sva.sv
cnr_ldpc_pool_sva.sv
cnr_ldpc_sched_sva.sv
cnr_ldpc_output_sva.sv
cnr_ldpc_bank_sva.sv
