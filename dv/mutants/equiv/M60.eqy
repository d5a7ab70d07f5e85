# the engine field of a dispatch record is two bits wide, so the assignment keeps the low two bits of the
# padded engine index and the extra zeros of the copy are cut off, for every engine count up to four

[gold]
read_verilog -Igold gold/cnr_ldpc_sched.v
prep -top cnr_ldpc_sched
memory_map

[gate]
read_verilog -Igate gate/cnr_ldpc_sched.v
prep -top cnr_ldpc_sched
memory_map

[strategy sat]
use sat
depth 2
