--library gold
-I gold
gold/cnr_ram_1r1w.v
gold/cnr_context_ram.v
gold/cnr_carrier_sincos.v
gold/cnr_eq_slicer.v
gold/cnr_carrier_detect.v
gold/cnr_carrier_loop.v
gold/cnr_carrier_cordic.v
gold/cnr_carrier_fine.v
gold/cnr_carrier_status.v
gold/cnr_carrier.v
