[options]
mode cover
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -Igold --top M84_probe gold/cnr_ram_1r1w.v gold/cnr_context_ram.v gold/cnr_carrier_cordic.v gold/cnr_carrier_fine.v M84_probe.sv
rename M84_probe gold_fine
read_slang -Igate --top M84_probe gate/cnr_ram_1r1w.v gate/cnr_context_ram.v gate/cnr_carrier_cordic.v gate/cnr_carrier_fine.v M84_probe.sv
rename M84_probe gate_fine
read_slang -Igold --top M84_miter M84_miter.sv
prep -top M84_miter
memory_map
opt -fast

[files]
gold
gate
M84_probe.sv
M84_miter.sv
