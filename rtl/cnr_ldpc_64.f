+incdir+.
-GNUM_CARRIERS=64
cnr_ram_1r1w.v
cnr_ram_sp.v
cnr_context_ram.v
cnr_fifo.v
cnr_ldpc_regs.v
cnr_ldpc_demap.v
cnr_ldpc_intake_cmd.v
cnr_ldpc_intake_pack.v
cnr_ldpc_intake.v
cnr_ldpc_pool.v
cnr_ldpc_sched.v
cnr_ldpc_code_rom.v
cnr_ldpc_engine_shifter.v
cnr_ldpc_engine_minsum.v
cnr_ldpc_engine_update.v
cnr_ldpc_engine_issue.v
cnr_ldpc_engine_loader.v
cnr_ldpc_engine_output.v
cnr_ldpc_engine.v
cnr_ldpc_output.v
cnr_ldpc.v
