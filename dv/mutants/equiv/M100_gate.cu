--library gate
-I gate
gate/cnr_ram_1r1w.v
gate/cnr_context_ram.v
gate/cnr_carrier_cordic.v
gate/cnr_carrier_fine.v
