`ifndef CNR_DEFS_VH
`define CNR_DEFS_VH

// slots and time base
`define CNR_CAR_W 6
`define CNR_MAX_CARRIERS 64
`define CNR_FRAME_W 48
`define CNR_FRAME_LO_W 16
`define CNR_SNUM_W 16
`define CNR_LOOP_SPAN 16

// sample words
`define CNR_IN_W 12
`define CNR_MF_W 16
`define CNR_SAMPLE_W 16
`define CNR_UNIT 4096
`define CNR_PHASE_W 16
`define CNR_GAIN_W 16
`define CNR_FRAC_W 8
`define CNR_SOFT_W 8
`define CNR_SOFT_SCALE 32
`define CNR_METRIC_W 24
`define CNR_CLASS_W 4
`define CNR_LAUNCH_LEAD 7
`define CNR_QIDX_W 5
`define CNR_CAND_W 7
`define CNR_ETA_W 16
`define CNR_GAIN_CFG_W 16
`define CNR_TIMEOUT_W 12
`define CNR_SHIFT_W 4
`define CNR_MF_TAPS 17
`define CNR_MF_DELAY 8

// burst control tag latency after the matched-filter record
`define CNR_BC_LATENCY 3

// command word
`define CNR_CMD_W 128
`define CNR_CMD_CARRIER 7:0
`define CNR_CMD_START 55:8
`define CNR_CMD_WINDOW 63:56
`define CNR_CMD_SEGMENTS 71:64
`define CNR_CMD_MOD 73:72
`define CNR_CMD_PILOT_LEN 78:76
`define CNR_CMD_PAYLOAD 92:80
`define CNR_CMD_PILOT_SPACE 104:96
`define CNR_CMD_TAG 127:112
`define CNR_CMD_RSVD_MASK 128'h0000_FE00_E000_8C00_0000_0000_0000_0000

// command field widths and limits
`define CNR_WIN_W 7
`define CNR_SEG_W 6
`define CNR_MOD_W 2
`define CNR_PLEN_W 3
`define CNR_PAY_W 13
`define CNR_PSPACE_W 9
`define CNR_TAG_W 16
`define CNR_WIN_MAX 64
`define CNR_SEG_MIN 4
`define CNR_PLEN_MAX 4
`define CNR_PAY_MAX 4096
`define CNR_PSPACE_MIN 16
`define CNR_PSPACE_MAX 256
`define CNR_PILOT_PAT_W 4

// modulation
`define CNR_MOD_BPSK 2'd0
`define CNR_MOD_QPSK 2'd1
`define CNR_MOD_8PSK 2'd2

// symbol kinds
`define CNR_KIND_W 2
`define CNR_KIND_PREAMBLE 2'd0
`define CNR_KIND_PILOT 2'd1
`define CNR_KIND_DATA 2'd2

// in-band burst states
`define CNR_BST_W 3
`define CNR_BST_IDLE 3'd0
`define CNR_BST_TIMING 3'd1
`define CNR_BST_TRAINING 3'd2
`define CNR_BST_TRACKING 3'd3
`define CNR_BST_PAYLOAD 3'd4

// outcomes
`define CNR_OUT_W 2
`define CNR_OUT_FOUND 2'd0
`define CNR_OUT_MISSED 2'd1
`define CNR_OUT_ABORTED 2'd2

// reason codes
`define CNR_RSN_W 4
`define CNR_RSN_NONE 4'd0
`define CNR_RSN_NO_PEAK 4'd1
`define CNR_RSN_TIMING 4'd2
`define CNR_RSN_TRAINING 4'd3
`define CNR_RSN_CARRIER 4'd4
`define CNR_RSN_FREQUENCY 4'd5
`define CNR_RSN_AMBIGUITY 4'd6
`define CNR_RSN_OVERLAP 4'd7
`define CNR_RSN_FIELD 4'd8
`define CNR_RSN_TOO_CLOSE 4'd9
`define CNR_RSN_ORDER 4'd10
`define CNR_RSN_CARRIER_RANGE 4'd11
`define CNR_RSN_LATE 4'd12
`define CNR_RSN_FLUSH 4'd13
`define CNR_RSN_REALIGN 4'd14
`define CNR_RSN_DISABLED 4'd15

// soft beat
`define CNR_SOFT_DATA_W 16
`define CNR_SOFT_USER_W 25
`define CNR_SOFT_CARRIER 5:0
`define CNR_SOFT_ERASURE 6
`define CNR_SOFT_ABORT 7
`define CNR_SOFT_NO_DATA 8
`define CNR_SOFT_TAG 24:9

// descriptor word
`define CNR_DESC_W 256
`define CNR_DESC_OUTCOME 1:0
`define CNR_DESC_REASON 7:4
`define CNR_DESC_CARRIER 15:8
`define CNR_DESC_TAG 31:16
`define CNR_DESC_ARRIVAL 86:32
`define CNR_DESC_FREQ 111:96
`define CNR_DESC_GAIN 127:112
`define CNR_DESC_PEAK 151:128
`define CNR_DESC_RUNNER 175:152
`define CNR_DESC_THRESH 199:176
`define CNR_DESC_TLOCK 200
`define CNR_DESC_CLOCK 201
`define CNR_DESC_FROZEN 202
`define CNR_DESC_GAP 203
`define CNR_DESC_OVERFLOW 204
`define CNR_DESC_TRUNC 205
`define CNR_DESC_SLIPS 211:208
`define CNR_DESC_COUNT 228:216
`define CNR_DESC_ERASURES 244:232
`define CNR_ARRIVAL_W 55
`define CNR_ARRIVAL_FRAC_W 7
`define CNR_SLIP_W 4
`define CNR_COUNT_W 13

// register interface
`define CNR_AXIL_ADDR_W 16
`define CNR_AXIL_DATA_W 32

`endif
