cnr_ram_1r1w.v
cnr_context_ram.v
cnr_fifo.v
cnr_ldpc_regs.v
cnr_ldpc_demap.v
cnr_ldpc_intake_cmd.v
cnr_ldpc_intake_pack.v
cnr_ldpc_intake.v
cnr_ldpc_pool.v
cnr_ldpc_sched.v
cnr_ldpc_output.v
cnr_ldpc.v
ldpc_pool_ram.sv
ldpc_engine_model.sv
cnr_ldpc_sva.sv
cnr_ldpc_bank_sva.sv
ldpc_bank_formal.sv
