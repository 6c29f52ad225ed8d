#ifndef ALP_REGS_H
#define ALP_REGS_H

/* Register offsets, in bytes from the base of the APB4 port */
#define ALP_ID_OFFSET             0x000u
#define ALP_CONFIG_OFFSET         0x004u
#define ALP_CTRL_OFFSET           0x008u
#define ALP_GATE_HEADROOM_OFFSET  0x00Cu
#define ALP_GATE_DELAY_OFFSET     0x010u
#define ALP_RET_IDLE_OFFSET       0x014u
#define ALP_ERR_STATUS_OFFSET     0x018u
#define ALP_ERR_ENABLE_OFFSET     0x01Cu
#define ALP_BANK_STATE_INT_OFFSET 0x020u
#define ALP_BANK_STATE_FP_OFFSET  0x024u
#define ALP_CKPT_FREE_OFFSET      0x028u
#define ALP_CNT_CTRL_OFFSET       0x02Cu
#define ALP_FLOOR_INT_OFFSET      0x030u
#define ALP_FLOOR_FP_OFFSET       0x034u
#define ALP_FLOOR_INT_LM_OFFSET   0x038u
#define ALP_FLOOR_FP_LM_OFFSET    0x03Cu
#define ALP_COUNTER_OFFSET(n)     (0x100u + 4u * (n))

/* Reset values */
#define ALP_ID_VALUE              0x414C5001u
#define ALP_CTRL_RESET            0x0000003Fu
#define ALP_GATE_HEADROOM_RESET   0x00000010u
#define ALP_GATE_DELAY_RESET      0x00000040u
#define ALP_RET_IDLE_RESET        0x00000100u
#define ALP_ERR_STATUS_RESET      0x00000000u
#define ALP_ERR_ENABLE_RESET      0x00000000u
#define ALP_CNT_CTRL_RESET        0x00000000u

/* Reset values of the capacity floor registers, per build (both files) */
#define ALP_FLOOR_RESET_LARGE     0x0000080Au
#define ALP_FLOOR_LM_RESET_LARGE  0x00000204u
#define ALP_FLOOR_RESET_SMALL     0x00000406u
#define ALP_FLOOR_LM_RESET_SMALL  0x00000204u

/* CONFIG fields */
#define ALP_CONFIG_THREADS_SHIFT  0
#define ALP_CONFIG_THREADS_MASK   0x0000000Fu
#define ALP_CONFIG_WIDTH_SHIFT    4
#define ALP_CONFIG_WIDTH_MASK     0x000000F0u
#define ALP_CONFIG_BANKS_SHIFT    8
#define ALP_CONFIG_BANKS_MASK     0x00000F00u
#define ALP_CONFIG_INT_REGS_SHIFT 12
#define ALP_CONFIG_INT_REGS_MASK  0x003FF000u
#define ALP_CONFIG_FP_REGS_SHIFT  22
#define ALP_CONFIG_FP_REGS_MASK   0xFFC00000u

/* CTRL fields */
#define ALP_CTRL_MOVE_EN          0x00000001u
#define ALP_CTRL_ZERO_EN          0x00000002u
#define ALP_CTRL_RC_INT_EN        0x00000004u
#define ALP_CTRL_RC_FP_EN         0x00000008u
#define ALP_CTRL_GATE_EN          0x00000010u
#define ALP_CTRL_RET_EN           0x00000020u

/* Threshold fields (the small build keeps bits 8:0 of the headroom) */
#define ALP_GATE_HEADROOM_MASK    0x000003FFu
#define ALP_GATE_DELAY_MASK       0x0000FFFFu
#define ALP_RET_IDLE_MASK         0x0000FFFFu

/* FLOOR_INT, FLOOR_FP, FLOOR_INT_LM and FLOOR_FP_LM fields. A write that
   leaves GATE less than WAKE + 2 is refused with PSLVERR. */
#define ALP_FLOOR_GATE_SHIFT      0
#define ALP_FLOOR_GATE_MASK       0x0000001Fu
#define ALP_FLOOR_WAKE_SHIFT      8
#define ALP_FLOOR_WAKE_MASK       0x00001F00u
#define ALP_FLOOR_MIN_GAP         2u

/* ERR_STATUS and ERR_ENABLE bits */
#define ALP_ERR_UNDERFLOW_INT     0x00000001u
#define ALP_ERR_UNDERFLOW_FP      0x00000002u
#define ALP_ERR_WFREE_INT         0x00000004u
#define ALP_ERR_WFREE_FP          0x00000008u
#define ALP_ERR_NOVALUE_INT       0x00000010u
#define ALP_ERR_NOVALUE_FP        0x00000020u
#define ALP_ERR_CKPT              0x00000040u
#define ALP_ERR_CREDIT            0x00000080u
#define ALP_ERR_RENAME            0x00000100u
#define ALP_ERR_FILL_SLOT         0x00000200u
#define ALP_ERR_MASK              0x000003FFu

/* BANK_STATE_INT and BANK_STATE_FP, three bits per bank */
#define ALP_BANK_STATE_SHIFT(b)   (3 * (b))
#define ALP_BANK_STATE_MASK(b)    (0x7u << (3 * (b)))
#define ALP_BANK_ON               0u
#define ALP_BANK_GATING           1u
#define ALP_BANK_GATED            2u
#define ALP_BANK_WAKING           3u
#define ALP_BANK_RETAINED         4u
#define ALP_BANK_EXITING          5u

/* CKPT_FREE */
#define ALP_CKPT_FREE_MASK        0x0000001Fu

/* CNT_CTRL fields */
#define ALP_CNT_CTRL_FREEZE       0x00000001u
#define ALP_CNT_CTRL_CLEAR        0x00000002u

/* Event counters, by number */
#define ALP_EV_RENAMED            0
#define ALP_EV_RN_STALL           1
#define ALP_EV_REQ_INT            2
#define ALP_EV_REQ_FP             3
#define ALP_EV_ARRAY_INT          4
#define ALP_EV_ARRAY_FP           5
#define ALP_EV_BYPASS_INT         6
#define ALP_EV_BYPASS_FP          7
#define ALP_EV_CACHE_INT          8
#define ALP_EV_CACHE_FP           9
#define ALP_EV_QUEUE_INT          10
#define ALP_EV_QUEUE_FP           11
#define ALP_EV_REPLAY_INT         12
#define ALP_EV_REPLAY_FP          13
#define ALP_EV_GATED_INT          14
#define ALP_EV_GATED_FP           15
#define ALP_EV_RET_INT            16
#define ALP_EV_RET_FP             17
#define ALP_EV_WAKE               18
#define ALP_NUM_EVENTS            19

#endif
