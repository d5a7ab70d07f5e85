[tasks]
free
steady
window
reach
next
prove
pdr

[options]
free: mode bmc
free: depth 17
steady: mode bmc
steady: depth 30
window: mode bmc
window: depth 56
reach: mode bmc
reach: depth 56
next: mode bmc
next: depth 96
prove: mode prove
prove: depth 6
pdr: mode prove

[engines]
free: abc bmc3
steady: abc bmc3
window: abc bmc3
reach: abc bmc3
next: abc bmc3
prove: smtbmc yices
pdr: abc pdr

[script]
free: read_slang -DFORMAL -I. --top bc_out_formal cnr_ram_1r1w.v cnr_context_ram.v cnr_fifo.v cnr_bc_intake.v cnr_bc_queue.v cnr_bc_search.v cnr_bc_release.v cnr_burst_ctrl.v cnr_output_arb.v cnr_output_desc.v cnr_output.v cnr_burst_ctrl_sva.sv cnr_bc_queue_sva.sv cnr_window_sva.sv bc_cmd_source.sv bc_acq_model.sv bc_out_formal.sv
steady: read_slang -DFORMAL -DCNR_BC_OUT_ONE -DCNR_BC_OUT_STEADY -I. --top bc_out_formal cnr_ram_1r1w.v cnr_context_ram.v cnr_fifo.v cnr_bc_intake.v cnr_bc_queue.v cnr_bc_search.v cnr_bc_release.v cnr_burst_ctrl.v cnr_output_arb.v cnr_output_desc.v cnr_output.v cnr_burst_ctrl_sva.sv cnr_bc_queue_sva.sv cnr_window_sva.sv bc_cmd_source.sv bc_acq_model.sv bc_out_formal.sv
window: read_slang -DFORMAL -DCNR_BC_OUT_ONE -DCNR_BC_OUT_FAIR -I. --top bc_out_formal cnr_ram_1r1w.v cnr_context_ram.v cnr_fifo.v cnr_bc_intake.v cnr_bc_queue.v cnr_bc_search.v cnr_bc_release.v cnr_burst_ctrl.v cnr_output_arb.v cnr_output_desc.v cnr_output.v cnr_burst_ctrl_sva.sv cnr_bc_queue_sva.sv cnr_window_sva.sv bc_cmd_source.sv bc_acq_model.sv bc_out_formal.sv
reach: read_slang -DFORMAL -DCNR_BC_OUT_REACH -DCNR_BC_OUT_ONE -DCNR_BC_OUT_FAIR -I. --top bc_out_formal cnr_ram_1r1w.v cnr_context_ram.v cnr_fifo.v cnr_bc_intake.v cnr_bc_queue.v cnr_bc_search.v cnr_bc_release.v cnr_burst_ctrl.v cnr_output_arb.v cnr_output_desc.v cnr_output.v cnr_burst_ctrl_sva.sv cnr_bc_queue_sva.sv cnr_window_sva.sv bc_cmd_source.sv bc_acq_model.sv bc_out_formal.sv
next: read_slang -DFORMAL -DCNR_BC_OUT_REACH_NEXT -DCNR_BC_OUT_ONE -DCNR_BC_OUT_FAIR -I. --top bc_out_formal cnr_ram_1r1w.v cnr_context_ram.v cnr_fifo.v cnr_bc_intake.v cnr_bc_queue.v cnr_bc_search.v cnr_bc_release.v cnr_burst_ctrl.v cnr_output_arb.v cnr_output_desc.v cnr_output.v cnr_burst_ctrl_sva.sv cnr_bc_queue_sva.sv cnr_window_sva.sv bc_cmd_source.sv bc_acq_model.sv bc_out_formal.sv
prove: read_slang -DFORMAL -DCNR_INVARIANTS -DCNR_BC_OUT_ONE -I. --top bc_out_formal cnr_ram_1r1w.v cnr_context_ram.v cnr_fifo.v cnr_bc_intake.v cnr_bc_queue.v cnr_bc_search.v cnr_bc_release.v cnr_burst_ctrl.v cnr_output_arb.v cnr_output_desc.v cnr_output.v cnr_burst_ctrl_sva.sv cnr_bc_queue_sva.sv cnr_window_sva.sv bc_cmd_source.sv bc_acq_model.sv bc_out_formal.sv
pdr: read_slang -DFORMAL -DCNR_INVARIANTS -DCNR_BC_OUT_ONE -I. --top bc_out_formal cnr_ram_1r1w.v cnr_context_ram.v cnr_fifo.v cnr_bc_intake.v cnr_bc_queue.v cnr_bc_search.v cnr_bc_release.v cnr_burst_ctrl.v cnr_output_arb.v cnr_output_desc.v cnr_output.v cnr_burst_ctrl_sva.sv cnr_bc_queue_sva.sv cnr_window_sva.sv bc_cmd_source.sv bc_acq_model.sv bc_out_formal.sv
prep -top bc_out_formal
memory_map
opt -fast
setundef -init -zero
opt -full
~prove: techmap
~prove: opt -fast
setundef -anyseq
opt -fast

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
../../../rtl/cnr_output_arb.v
../../../rtl/cnr_output_desc.v
../../../rtl/cnr_output.v
../../../rtl/sva/cnr_burst_ctrl_sva.sv
../../../rtl/sva/cnr_bc_queue_sva.sv
../../../rtl/sva/cnr_window_sva.sv
../common/bc_cmd_source.sv
../common/bc_acq_model.sv
bc_out_formal.sv
