[tasks]
prove
live
bmc

[options]
prove: mode prove
live: mode prove
bmc: mode bmc
bmc: depth 16

[engines]
prove: abc pdr
live: abc pdr
bmc: abc bmc3

[script]
prove: read_slang -DFORMAL -DCNR_INVARIANTS -I. --top bc_formal cnr_ram_1r1w.v cnr_context_ram.v cnr_fifo.v cnr_bc_intake.v cnr_bc_queue.v cnr_bc_search.v cnr_bc_release.v cnr_burst_ctrl.v cnr_burst_ctrl_sva.sv cnr_bc_queue_sva.sv bc_cmd_source.sv bc_acq_model.sv bc_formal.sv
live: read_slang -DFORMAL -DCNR_INVARIANTS -DCNR_BC_LIVE -DCNR_BC_AGE_BOUND=160 -I. --top bc_formal cnr_ram_1r1w.v cnr_context_ram.v cnr_fifo.v cnr_bc_intake.v cnr_bc_queue.v cnr_bc_search.v cnr_bc_release.v cnr_burst_ctrl.v cnr_burst_ctrl_sva.sv cnr_bc_queue_sva.sv bc_cmd_source.sv bc_acq_model.sv bc_formal.sv
bmc: read_slang -DFORMAL -DCNR_BC_TIME -I. --top bc_formal cnr_ram_1r1w.v cnr_context_ram.v cnr_fifo.v cnr_bc_intake.v cnr_bc_queue.v cnr_bc_search.v cnr_bc_release.v cnr_burst_ctrl.v cnr_burst_ctrl_sva.sv cnr_bc_queue_sva.sv bc_cmd_source.sv bc_acq_model.sv bc_formal.sv
prep -top bc_formal
memory_map
opt -fast
setundef -init -zero
opt -full

[files]
../../../rtl/cnr_defs.vh
../../../rtl/cnr_ram_1r1w.v
../../../rtl/cnr_context_ram.v
../../../rtl/cnr_fifo.v
../../../rtl/cnr_bc_intake.v
../../../rtl/cnr_bc_queue.v
../../../rtl/cnr_bc_search.v
../../../rtl/cnr_bc_release.v
../../../rtl/cnr_burst_ctrl.v
../../../rtl/sva/cnr_burst_ctrl_sva.sv
../../../rtl/sva/cnr_bc_queue_sva.sv
../common/bc_cmd_source.sv
../common/bc_acq_model.sv
bc_formal.sv
