# the row changes only the segment context's write enable. The miter runs both copies at 4 carriers from reset
# under the unit's input rules and proves that they hold the same word for every carrier and read the same
# word for every record. A record's outputs depend only on its inputs and on its reads of the segment, class
# and slope contexts, and the other two are written only by records, so equal segment reads give equal
# outputs for every record, by induction over the records

[options]
mode prove
depth 6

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
