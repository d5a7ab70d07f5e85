[tasks]
top_e1
top_e2
units_e1
units_e2
stream_e1
stream_e2
top_pdr
reach_handoff
reach_status
reach_closure

[options]
top_e1: mode bmc
top_e1: depth 22
top_e2: mode bmc
top_e2: depth 22
units_e1: mode bmc
units_e1: depth 17
units_e2: mode bmc
units_e2: depth 17
stream_e1: mode bmc
stream_e1: depth 18
stream_e2: mode bmc
stream_e2: depth 18
top_pdr: mode prove
reach_handoff: mode bmc
reach_handoff: depth 30
reach_status: mode bmc
reach_status: depth 40
reach_closure: mode bmc
reach_closure: depth 30

[engines]
top_e1: abc bmc3
top_e2: abc bmc3
units_e1: abc bmc3
units_e2: abc bmc3
stream_e1: abc bmc3
stream_e2: abc bmc3
top_pdr: abc pdr
reach_handoff: abc bmc3
reach_status: abc bmc3
reach_closure: abc bmc3

[script]
top_e1: read_slang -DFORMAL -DCNR_INVARIANTS -I. --top ldpc_bank_formal -F top.f
top_e2: read_slang -DFORMAL -DCNR_INVARIANTS -DCNR_LDPC_FORMAL_ENGINES=2 -I. --top ldpc_bank_formal -F top.f
units_e1: read_slang -DFORMAL -DCNR_INVARIANTS -I. --top ldpc_bank_formal -F units.f
units_e2: read_slang -DFORMAL -DCNR_INVARIANTS -DCNR_LDPC_FORMAL_ENGINES=2 -I. --top ldpc_bank_formal -F units.f
stream_e1: read_slang -DFORMAL -DCNR_LDPC_PROVE_STREAM -I. --top ldpc_bank_formal -F stream.f
stream_e2: read_slang -DFORMAL -DCNR_LDPC_PROVE_STREAM -DCNR_LDPC_FORMAL_ENGINES=2 -I. --top ldpc_bank_formal -F stream.f
top_pdr: read_slang -DFORMAL -DCNR_INVARIANTS -I. --top ldpc_bank_formal -F top.f
reach_handoff: read_slang -DFORMAL -DCNR_LDPC_FORMAL_REACH -I. --top ldpc_bank_formal -F stream.f
reach_status: read_slang -DFORMAL -DCNR_LDPC_FORMAL_REACH -DCNR_LDPC_FORMAL_REACH_STATUS -I. --top ldpc_bank_formal -F stream.f
reach_closure: read_slang -DFORMAL -DCNR_LDPC_FORMAL_REACH -DCNR_LDPC_FORMAL_REACH_CLOSURE -I. --top ldpc_bank_formal -F stream.f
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
top.f
units.f
stream.f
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
