# the function returns the same largest edge count with either compare, so both copies elaborate to the
# same engine, which is compared here with its submodules as black boxes because the row leaves their files
# alone, and eqy does not compare the parameters of a black box, so the cells script pins them

[gold]
read_slang -F gold/cnr_ldpc_engine.f --top cnr_ldpc_engine --blackboxed-module cnr_ram_1r1w --blackboxed-module cnr_ldpc_code_rom --blackboxed-module cnr_ldpc_engine_issue --blackboxed-module cnr_ldpc_engine_minsum --blackboxed-module cnr_ldpc_engine_update --blackboxed-module cnr_ldpc_engine_loader --blackboxed-module cnr_ldpc_engine_output
prep -top cnr_ldpc_engine
script M79_cells.ys
memory_map

[gate]
read_slang -F gate/cnr_ldpc_engine.f --top cnr_ldpc_engine --blackboxed-module cnr_ram_1r1w --blackboxed-module cnr_ldpc_code_rom --blackboxed-module cnr_ldpc_engine_issue --blackboxed-module cnr_ldpc_engine_minsum --blackboxed-module cnr_ldpc_engine_update --blackboxed-module cnr_ldpc_engine_loader --blackboxed-module cnr_ldpc_engine_output
prep -top cnr_ldpc_engine
script M79_cells.ys
memory_map

[strategy sat]
use sat
depth 2
