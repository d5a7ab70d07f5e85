[tasks]
slots_e1
slots_e2
stream_e1
stream_e2
slots_pdr
stream_pdr

[options]
slots_e1: mode bmc
slots_e1: depth 40
slots_e2: mode bmc
slots_e2: depth 40
stream_e1: mode bmc
stream_e1: depth 40
stream_e2: mode bmc
stream_e2: depth 40
slots_pdr: mode prove
stream_pdr: mode prove

[engines]
slots_e1: abc bmc3
slots_e2: abc bmc3
stream_e1: abc bmc3
stream_e2: abc bmc3
slots_pdr: abc pdr
stream_pdr: abc pdr

[script]
slots_e1: read_slang -DFORMAL -DCNR_INVARIANTS -I. --top ldpc_bank_formal -F files.f
slots_e2: read_slang -DFORMAL -DCNR_INVARIANTS -DCNR_LDPC_FORMAL_ENGINES=2 -I. --top ldpc_bank_formal -F files.f
stream_e1: read_slang -DFORMAL -DCNR_LDPC_PROVE_STREAM -I. --top ldpc_bank_formal -F files.f
stream_e2: read_slang -DFORMAL -DCNR_LDPC_PROVE_STREAM -DCNR_LDPC_FORMAL_ENGINES=2 -I. --top ldpc_bank_formal -F files.f
slots_pdr: read_slang -DFORMAL -DCNR_INVARIANTS -I. --top ldpc_bank_formal -F files.f
stream_pdr: read_slang -DFORMAL -DCNR_LDPC_PROVE_STREAM -I. --top ldpc_bank_formal -F files.f
prep -top ldpc_bank_formal
memory_map
opt -fast
setundef -init -zero
opt -full
techmap
opt -fast
setundef -anyseq
opt -fast

[files]
files.f
../../../rtl/cnr_ldpc_defs.vh
../../../rtl/cnr_ldpc_bank.vh
../../../rtl/cnr_ram_1r1w.v
../../../rtl/cnr_context_ram.v
../../../rtl/cnr_fifo.v
../../../rtl/cnr_ldpc_regs.v
../../../rtl/cnr_ldpc_demap.v
../../../rtl/cnr_ldpc_intake_cmd.v
../../../rtl/cnr_ldpc_intake_pack.v
../../../rtl/cnr_ldpc_intake.v
../../../rtl/cnr_ldpc_pool.v
../../../rtl/cnr_ldpc_sched.v
../../../rtl/cnr_ldpc_output.v
../../../rtl/cnr_ldpc.v
../../../rtl/sva/cnr_ldpc_sva.sv
../../../rtl/sva/cnr_ldpc_intake_sva.sv
../../../rtl/sva/cnr_ldpc_pool_sva.sv
../../../rtl/sva/cnr_ldpc_sched_sva.sv
../../../rtl/sva/cnr_ldpc_output_sva.sv
../../../rtl/sva/cnr_ldpc_bank_sva.sv
ldpc_pool_ram.sv
ldpc_engine_model.sv
ldpc_bank_formal.sv
