#ifndef CNR_RX_REGS_H
#define CNR_RX_REGS_H

#define CNR_RX_ID_VALUE 0x434E5231u

/* byte offsets from the block base */
#define CNR_RX_ID       0x0000u
#define CNR_RX_PARAMS   0x0004u
#define CNR_RX_STATUS   0x0008u
#define CNR_RX_CONTROL  0x000Cu
#define CNR_RX_COUNT_LO 0x0010u
#define CNR_RX_COUNT_HI 0x0014u
#define CNR_RX_LOAD_LO  0x0018u
#define CNR_RX_LOAD_HI  0x001Cu

/* global settings */
#define CNR_RX_SHIFTS        0x0020u
#define CNR_RX_MIN_LEAD      0x0024u
#define CNR_RX_CAPTURE       0x0028u
#define CNR_RX_TM_KP_ACQ     0x0030u
#define CNR_RX_TM_KI_ACQ     0x0034u
#define CNR_RX_TM_KP_TRK     0x0038u
#define CNR_RX_TM_KI_TRK     0x003Cu
#define CNR_RX_TM_LOCK       0x0040u
#define CNR_RX_TM_TIMEOUT    0x0044u
#define CNR_RX_LMS_MU        0x0048u
#define CNR_RX_TRAIN_THR     0x004Cu
#define CNR_RX_FREEZE_HI     0x0050u
#define CNR_RX_FREEZE_LO     0x0054u
#define CNR_RX_TRAIN_TIMEOUT 0x0058u
#define CNR_RX_CR_KP_ACQ     0x0060u
#define CNR_RX_CR_KI_ACQ     0x0064u
#define CNR_RX_CR_KP_TRK     0x0068u
#define CNR_RX_CR_KI_TRK     0x006Cu
#define CNR_RX_CR_LOCK       0x0070u

/* statistics, any write clears */
#define CNR_RX_STAT_DROPS     0x0080u
#define CNR_RX_STAT_COMMANDS  0x0084u
#define CNR_RX_STAT_FOUND     0x0088u
#define CNR_RX_STAT_MISSED    0x008Cu
#define CNR_RX_STAT_ABORTED   0x0090u
#define CNR_RX_STAT_OVERFLOWS 0x0094u

/* tables, k = L / 8, c = carrier, w = preamble word */
#define CNR_RX_ETA(k)           (0x0100u + 4u * (unsigned)(k))
#define CNR_RX_CARRIER_CFG(c)   (0x1000u + 16u * (unsigned)(c))
#define CNR_RX_PREAMBLE(c, w)   (0x2000u + 32u * (unsigned)(c) + 4u * (unsigned)(w))
#define CNR_RX_PREAMBLE_WORDS(max_preamble) ((unsigned)(max_preamble) / 32u)

/* PARAMS */
#define CNR_RX_PARAMS_NUM_CARRIERS_SHIFT 0
#define CNR_RX_PARAMS_NUM_CARRIERS_MASK  0x000000FFu
#define CNR_RX_PARAMS_MAX_PREAMBLE_SHIFT 8
#define CNR_RX_PARAMS_MAX_PREAMBLE_MASK  0x0003FF00u
#define CNR_RX_PARAMS_QUEUE_DEPTH_SHIFT  18
#define CNR_RX_PARAMS_QUEUE_DEPTH_MASK   0x00FC0000u
#define CNR_RX_PARAMS_FF_TAPS_SHIFT      24
#define CNR_RX_PARAMS_FF_TAPS_MASK       0x0F000000u

/* STATUS */
#define CNR_RX_STATUS_ALIGNED 0x00000001u

/* CONTROL, write one to act */
#define CNR_RX_CONTROL_REALIGN             0x00000001u
#define CNR_RX_CONTROL_FLUSH               0x00000002u
#define CNR_RX_CONTROL_FLUSH_ALL           0x00000004u
#define CNR_RX_CONTROL_FLUSH_CARRIER_SHIFT 8
#define CNR_RX_CONTROL_FLUSH_CARRIER_MASK  0x00003F00u

/* SHIFTS */
#define CNR_RX_SHIFTS_DC_SHIFT         0
#define CNR_RX_SHIFTS_DC_MASK          0x0000000Fu
#define CNR_RX_SHIFTS_HISTORY_SHIFT    8
#define CNR_RX_SHIFTS_HISTORY_MASK     0x00000F00u

/* LMS_MU */
#define CNR_RX_LMS_MU_TRAIN_SHIFT 0
#define CNR_RX_LMS_MU_TRAIN_MASK  0x0000000Fu
#define CNR_RX_LMS_MU_DD_SHIFT    8
#define CNR_RX_LMS_MU_DD_MASK     0x00000F00u

/* CARRIER_CFG */
#define CNR_RX_CARRIER_CFG_ENABLE        0x00000001u
#define CNR_RX_CARRIER_CFG_ROLLOFF_SHIFT 1
#define CNR_RX_CARRIER_CFG_ROLLOFF_MASK  0x00000006u
#define CNR_RX_CARRIER_CFG_PILOT_SHIFT   4
#define CNR_RX_CARRIER_CFG_PILOT_MASK    0x000000F0u
#define CNR_RX_ROLLOFF_020 0u
#define CNR_RX_ROLLOFF_025 1u
#define CNR_RX_ROLLOFF_035 2u

/* bus responses */
#define CNR_RX_RESP_OKAY   0u
#define CNR_RX_RESP_SLVERR 2u

#endif
