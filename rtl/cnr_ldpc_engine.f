+incdir+.
cnr_ram_1r1w.v
cnr_ldpc_code_rom.v
cnr_ldpc_engine_shifter.v
cnr_ldpc_engine_issue.v
cnr_ldpc_engine_minsum.v
cnr_ldpc_engine_update.v
cnr_ldpc_engine_loader.v
cnr_ldpc_engine_output.v
cnr_ldpc_engine.v
