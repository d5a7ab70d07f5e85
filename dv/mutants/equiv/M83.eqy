# the row weakens only the elaboration guard on the stage spans, which is false for the shipped stage
# numbers either way, so both copies elaborate to the same cnr_carrier_fine

[gold]
read_verilog -Igold -lib gold/cnr_context_ram.v
read_verilog -Igold gold/cnr_carrier_cordic.v gold/cnr_carrier_fine.v
prep -top cnr_carrier_fine
memory_map

[gate]
read_verilog -Igate -lib gate/cnr_context_ram.v
read_verilog -Igate gate/cnr_carrier_cordic.v gate/cnr_carrier_fine.v
prep -top cnr_carrier_fine
memory_map

[strategy sat]
use sat
depth 2
