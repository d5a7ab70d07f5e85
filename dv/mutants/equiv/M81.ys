# the extra result lane assigns a range that lies wholly above result_data, which the front end drops with
# its out-of-range warnings turned off, so both copies elaborate to the same min-sum stage (the shifter
# inlined). The equivalence passes match the two by name and prove every matched signal equal, by
# induction over the cycles from equal states, and equiv_status stops the script unless all are proved

read_slang -Igold --top cnr_ldpc_engine_minsum -Wno-index-oob -Wno-range-oob gold/cnr_ldpc_engine_shifter.v gold/cnr_ldpc_engine_minsum.v
hierarchy -top cnr_ldpc_engine_minsum
rename cnr_ldpc_engine_minsum gold_minsum
design -stash gold_design

read_slang -Igate --top cnr_ldpc_engine_minsum -Wno-index-oob -Wno-range-oob gate/cnr_ldpc_engine_shifter.v gate/cnr_ldpc_engine_minsum.v
hierarchy -top cnr_ldpc_engine_minsum
rename cnr_ldpc_engine_minsum gate_minsum
design -copy-from gold_design gold_minsum

proc
memory_map
opt_clean

equiv_make gold_minsum gate_minsum equiv
hierarchy -top equiv
equiv_struct -icells
equiv_simple
equiv_induct -seq 2
equiv_status -assert
