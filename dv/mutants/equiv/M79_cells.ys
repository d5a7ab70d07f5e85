# the submodules are black boxes, so pin every parameter that they take
select -assert-count 1 cnr_ldpc_engine/u_loader r:SLOT_W=6 %i r:POOL_ADDR_W=12 %i
select -assert-count 1 cnr_ldpc_engine/u_rom t:cnr_ldpc_code_rom %i
select -assert-count 1 cnr_ldpc_engine/u_issue r:QUEUE_DEPTH=64 %i r:QUEUE_W=6 %i r:LAYER_DEPTH=2 %i r:PENDING_W=3 %i
select -assert-count 1 cnr_ldpc_engine/u_minsum r:QUEUE_W=6 %i r:LAYER_SLOT_W=1 %i r:MAG_W=7 %i r:RESULT_W=20 %i r:ENTRY_W=9 %i r:QUEUE_DATA_W=876 %i
select -assert-count 1 cnr_ldpc_engine/u_update r:QUEUE_W=6 %i r:LAYER_DEPTH=2 %i r:LAYER_SLOT_W=1 %i r:MAG_W=7 %i r:RESULT_W=20 %i r:ENTRY_W=9 %i r:QUEUE_DATA_W=876 %i
select -assert-count 1 cnr_ldpc_engine/u_output t:cnr_ldpc_engine_output %i
select -assert-count 1 cnr_ldpc_engine/u_messages r:WIDTH=576 %i r:DEPTH=128 %i r:ADDR_W=7 %i r:LANES=1 %i
select -assert-count 1 cnr_ldpc_engine/u_queue r:WIDTH=876 %i r:DEPTH=64 %i r:ADDR_W=6 %i r:LANES=1 %i
select -assert-none t:cnr_ram_1r1w cnr_ldpc_engine/u_messages cnr_ldpc_engine/u_queue %u %d r:WIDTH=192 r:DEPTH=32 %i r:ADDR_W=5 %i r:LANES=1 %i %d
select -clear
