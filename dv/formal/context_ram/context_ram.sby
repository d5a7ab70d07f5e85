[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 32
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
bmc: abc bmc3
prove: abc pdr
cover: smtbmc yices

[script]
read_slang cnr_ram_1r1w.v cnr_context_ram.v context_ram_formal.sv --top context_ram_formal
prep -top context_ram_formal
memory_map
opt -fast

[files]
rtl/cnr_ram_1r1w.v
rtl/cnr_context_ram.v
dv/formal/context_ram/context_ram_formal.sv
