[options]
mode cover
depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -Igold --top M101_probe gold/cnr_ram_1r1w.v gold/cnr_context_ram.v gold/cnr_carrier_cordic.v gold/cnr_carrier_fine.v M101_probe.sv
rename M101_probe gold_fine
read_slang -Igate --top M101_probe gate/cnr_ram_1r1w.v gate/cnr_context_ram.v gate/cnr_carrier_cordic.v gate/cnr_carrier_fine.v M101_probe.sv
rename M101_probe gate_fine
read_slang -Igold --top M101_miter M101_miter.sv
prep -top M101_miter
memory_map
opt -fast

[files]
gold
gate
M101_probe.sv
M101_miter.sv
