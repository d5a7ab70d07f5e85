`ifndef CNR_LDPC_BANK_VH
`define CNR_LDPC_BANK_VH

// codeword record, the status word's fields that the intake knows
`define CNR_LDPC_REC_W 49
`define CNR_LDPC_REC_CARRIER 7:0
`define CNR_LDPC_REC_TAG 23:8
`define CNR_LDPC_REC_INDEX 28:24
`define CNR_LDPC_REC_LAST 29
`define CNR_LDPC_REC_CODE 33:30
`define CNR_LDPC_REC_MOD 35:34
`define CNR_LDPC_REC_TRUNC 36
`define CNR_LDPC_REC_ERASURES 48:37

// ready queue entry, a full slot or a closure of count status beats from the record's index on
`define CNR_LDPC_ENT_W 65
`define CNR_LDPC_ENT_REC 48:0
`define CNR_LDPC_ENT_CLOSURE 49
`define CNR_LDPC_ENT_OUTCOME 52:50
`define CNR_LDPC_ENT_COUNT 57:53
`define CNR_LDPC_ENT_SLOT 64:58
`define CNR_LDPC_ENT_SLOT_W 7

// dispatch record, a run or a closure in dispatch order
`define CNR_LDPC_NUMBER_W 8
`define CNR_LDPC_DSP_W 218
`define CNR_LDPC_DSP_RECS 195:0
`define CNR_LDPC_DSP_CLOSURE 196
`define CNR_LDPC_DSP_ENGINE 198:197
`define CNR_LDPC_DSP_RUN_COUNT 201:199
`define CNR_LDPC_DSP_NUMBER 209:202
`define CNR_LDPC_DSP_OUTCOME 212:210
`define CNR_LDPC_DSP_COUNT 217:213

// pool slot
`define CNR_LDPC_POOL_WORD_W 240
`define CNR_LDPC_WORD_INDEX_W 6

`endif
