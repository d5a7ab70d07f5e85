# every field of early_wr is assigned after the default in the same block, so the default value never
# reaches the context RAM and the two designs are the same at the ports of cnr_eq

[gold]
read_verilog -Igold -lib gold/cnr_context_ram.v
read_verilog -Igold gold/cnr_eq_slicer.v gold/cnr_eq_ffsum.v gold/cnr_eq_lms.v gold/cnr_eq_symbol.v gold/cnr_eq.v
prep -top cnr_eq
memory_map

[gate]
read_verilog -Igate -lib gate/cnr_context_ram.v
read_verilog -Igate gate/cnr_eq_slicer.v gate/cnr_eq_ffsum.v gate/cnr_eq_lms.v gate/cnr_eq_symbol.v gate/cnr_eq.v
prep -top cnr_eq
memory_map

[strategy sat]
use sat
depth 2
