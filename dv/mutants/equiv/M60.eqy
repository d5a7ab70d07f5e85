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

# one partition per signal rather than per bit, which saves a solver start on every bit of the queue
[partition *]
merge * \0

[strategy sat]
use sat
depth 2
noapply cnr_ldpc_sched.pick_entry
noapply cnr_ldpc_sched.closure_entry_sel

# the two queue multiplexers go to PDR, whose AIG rewriting merges the identical copies at once, where
# the SAT strategy spends half a minute on them
[strategy pdr]
use sby
engine abc pdr
apply cnr_ldpc_sched.pick_entry
apply cnr_ldpc_sched.closure_entry_sel
