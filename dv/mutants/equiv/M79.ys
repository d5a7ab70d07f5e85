# the function returns the same largest edge count with either compare, so both copies elaborate to the
# same engine
#
# The engine is compared at its ports with every submodule as a black box, because the row leaves their files
# alone. The hierarchy is kept, so every instance has a module of its own with its parameters elaborated, and
# a parameter that differed between the copies would change a port width, which the logger turns into an
# error. The equivalence passes match the two by name, inputs of the black boxes included, and prove every
# matched signal equal from equal states; equiv_status stops the script unless all are proved

logger -werror "Resizing cell port"

read_slang --keep-hierarchy -F gold/cnr_ldpc_engine.f --top cnr_ldpc_engine
hierarchy -top cnr_ldpc_engine
blackbox cnr_ldpc_code_rom* cnr_ldpc_engine_* cnr_ram_1r1w*
rename cnr_ldpc_engine gold_engine
design -stash gold_design

read_slang --keep-hierarchy -F gate/cnr_ldpc_engine.f --top cnr_ldpc_engine
hierarchy -top cnr_ldpc_engine
blackbox cnr_ldpc_code_rom* cnr_ldpc_engine_* cnr_ram_1r1w*
rename cnr_ldpc_engine gate_engine
design -copy-from gold_design gold_engine

proc
memory_map
opt_clean

equiv_make gold_engine gate_engine equiv
hierarchy -top equiv
equiv_struct -icells
equiv_simple
equiv_induct -seq 2
equiv_status -assert
