# the row writes the class context on every valid record, and in any cycle whose unreset preamble or launch
# label pipe is set. The miter runs both copies at 4 carriers from reset under the unit's input rules, which
# here include that a preamble symbol comes only after a launch of its carrier since reset. It proves that
# the copies hold the same word for every carrier whose launch has cleared it, and that every preamble symbol
# and every record of a launched carrier reads the same class word and forms the same sums. A record's class
# is a function of its sums alone, the fine word and the lock check do not read the class context, and the
# carrier unit takes all three only on the last preamble symbol of a burst, so every output that is used is
# the same. The invariants on the record pipes and on the cycles since reset that the induction needs are
# asserted as well
[options]
mode prove
depth 4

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
