# the third pass of the column store loop compares the one-bit half numbers with 2, so its RAMs are never
# read or written and their read data goes to no element of the two-entry array

[gold]
read_slang -I gold --top cnr_ldpc_engine --blackboxed-module cnr_ram_1r1w gold/cnr_ram_1r1w.v gold/cnr_ldpc_code_rom.v gold/cnr_ldpc_engine_shifter.v gold/cnr_ldpc_engine_issue.v gold/cnr_ldpc_engine_minsum.v gold/cnr_ldpc_engine_update.v gold/cnr_ldpc_engine_loader.v gold/cnr_ldpc_engine_output.v gold/cnr_ldpc_engine.v
prep -top cnr_ldpc_engine

[gate]
read_slang -I gate --top cnr_ldpc_engine --blackboxed-module cnr_ram_1r1w gate/cnr_ram_1r1w.v gate/cnr_ldpc_code_rom.v gate/cnr_ldpc_engine_shifter.v gate/cnr_ldpc_engine_issue.v gate/cnr_ldpc_engine_minsum.v gate/cnr_ldpc_engine_update.v gate/cnr_ldpc_engine_loader.v gate/cnr_ldpc_engine_output.v gate/cnr_ldpc_engine.v
prep -top cnr_ldpc_engine

[strategy sat]
use sat
depth 2
