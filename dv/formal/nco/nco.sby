[tasks]
prove
advance
cover

[options]
prove: mode prove
advance: mode prove
advance: depth 24
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
advance: smtbmc yices
cover: smtbmc boolector

[script]
prove: read_slang -I. --top nco_formal cnr_context_ram.v cnr_ram_1r1w.v cnr_timing_nco.v nco_formal.sv
advance: read_slang -I. -DNCO_ADVANCE --top nco_formal cnr_context_ram.v cnr_ram_1r1w.v cnr_timing_nco.v nco_formal.sv
cover: read_slang -I. --top nco_formal cnr_context_ram.v cnr_ram_1r1w.v cnr_timing_nco.v nco_formal.sv
prep -top nco_formal
memory_map
opt -fast

[files]
../../../rtl/cnr_defs.vh
../../../rtl/cnr_context_ram.v
../../../rtl/cnr_ram_1r1w.v
../../../rtl/cnr_timing_nco.v
nco_formal.sv
