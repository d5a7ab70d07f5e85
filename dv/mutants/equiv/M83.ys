# the row weakens only the elaboration guard on the stage spans, which is false for the shipped stage
# numbers either way, so both copies elaborate to the same cnr_carrier_fine
#
# The unit is compared at its ports with its context RAMs as black boxes, because the row leaves their file
# alone. The hierarchy is kept while reading, so every RAM instance has a module of its own with its
# parameters elaborated, and a parameter that differed between the copies would change a port width, which
# the logger turns into an error. Each copy is flattened down to those black boxes before the two meet. The
# equivalence passes match the two by name, inputs of the black boxes included, and prove every matched
# signal equal from equal states; equiv_status stops the script unless all are proved

logger -werror "Resizing cell port"

read_slang --keep-hierarchy -Igold gold/cnr_ram_1r1w.v gold/cnr_context_ram.v gold/cnr_carrier_cordic.v gold/cnr_carrier_fine.v --top cnr_carrier_fine
hierarchy -top cnr_carrier_fine
blackbox cnr_context_ram* cnr_ram_1r1w*
flatten
rename cnr_carrier_fine gold_unit
design -stash gold_design

read_slang --keep-hierarchy -Igate gate/cnr_ram_1r1w.v gate/cnr_context_ram.v gate/cnr_carrier_cordic.v gate/cnr_carrier_fine.v --top cnr_carrier_fine
hierarchy -top cnr_carrier_fine
blackbox cnr_context_ram* cnr_ram_1r1w*
flatten
rename cnr_carrier_fine gate_unit
design -copy-from gold_design gold_unit

proc
memory_map
opt_clean

equiv_make gold_unit gate_unit equiv
hierarchy -top equiv
equiv_struct -icells
equiv_simple
equiv_induct -seq 2
equiv_status -assert
