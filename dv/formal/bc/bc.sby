[options]
mode bmc
depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DCNR_BC_AGE_BOUND=36 -I. cnr_ram_1r1w.v cnr_context_ram.v cnr_fifo.v cnr_bc_intake.v cnr_bc_search.v cnr_bc_release.v cnr_burst_ctrl.v cnr_burst_ctrl_sva.sv bc_formal.sv --top bc_formal
prep -top bc_formal

[files]
../../../rtl/cnr_defs.vh
../../../rtl/cnr_ram_1r1w.v
../../../rtl/cnr_context_ram.v
../../../rtl/cnr_fifo.v
../../../rtl/cnr_bc_intake.v
../../../rtl/cnr_bc_search.v
../../../rtl/cnr_bc_release.v
../../../rtl/cnr_burst_ctrl.v
../../../rtl/sva/cnr_burst_ctrl_sva.sv
../../../dv/formal/bc/bc_formal.sv
