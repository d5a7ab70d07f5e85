# the third half's selects compare a 1-bit half index with 2 and never match, so its quarters are never
# written or read, and its read data goes to an element outside half_rd_data, which the front end drops
# with the index-oob warning turned off; the submodules are black boxes with their parameters pinned

[gold]
read_slang -F gold/cnr_ldpc_engine.f --top cnr_ldpc_engine -Wno-index-oob --blackboxed-module cnr_ram_1r1w --blackboxed-module cnr_ldpc_code_rom --blackboxed-module cnr_ldpc_engine_issue --blackboxed-module cnr_ldpc_engine_minsum --blackboxed-module cnr_ldpc_engine_update --blackboxed-module cnr_ldpc_engine_loader --blackboxed-module cnr_ldpc_engine_output
prep -top cnr_ldpc_engine -run coarse:
script M72_cells.ys
memory_map

[gate]
read_slang -F gate/cnr_ldpc_engine.f --top cnr_ldpc_engine -Wno-index-oob --blackboxed-module cnr_ram_1r1w --blackboxed-module cnr_ldpc_code_rom --blackboxed-module cnr_ldpc_engine_issue --blackboxed-module cnr_ldpc_engine_minsum --blackboxed-module cnr_ldpc_engine_update --blackboxed-module cnr_ldpc_engine_loader --blackboxed-module cnr_ldpc_engine_output
prep -top cnr_ldpc_engine -run coarse:
script M72_cells.ys
memory_map

[strategy sat]
use sat
depth 2
