[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 3
cover: mode cover
cover: depth 4

[engines]
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang --unroll-limit=20000 -I. --top ldpc_shifter_formal cnr_ldpc_engine_shifter.v ldpc_shifter_formal.sv
prep -top ldpc_shifter_formal
opt -fast

[files]
../../../rtl/cnr_ldpc_defs.vh
../../../rtl/cnr_ldpc_engine_shifter.v
ldpc_shifter_formal.sv
