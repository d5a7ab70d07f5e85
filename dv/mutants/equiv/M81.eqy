# the extra result lane assigns a range that lies wholly above result_data, which the front end drops with
# its out-of-range warnings turned off, so both copies elaborate to the same min-sum stage; the shifter,
# whose file the row leaves alone, is a black box with its parameters pinned

[gold]
read_slang -Igold --top cnr_ldpc_engine_minsum -Wno-index-oob -Wno-range-oob --blackboxed-module cnr_ldpc_engine_shifter gold/cnr_ldpc_engine_shifter.v gold/cnr_ldpc_engine_minsum.v
prep -top cnr_ldpc_engine_minsum -run coarse:
select -assert-count 1 cnr_ldpc_engine_minsum/u_shifter r:LANE_W=8 %i r:LANES=96 %i
select -clear
memory_map

[gate]
read_slang -Igate --top cnr_ldpc_engine_minsum -Wno-index-oob -Wno-range-oob --blackboxed-module cnr_ldpc_engine_shifter gate/cnr_ldpc_engine_shifter.v gate/cnr_ldpc_engine_minsum.v
prep -top cnr_ldpc_engine_minsum -run coarse:
select -assert-count 1 cnr_ldpc_engine_minsum/u_shifter r:LANE_W=8 %i r:LANES=96 %i
select -clear
memory_map

[strategy sat]
use sat
depth 2
