#ifndef WB_REGS_H
#define WB_REGS_H

/* byte offsets from the block's APB base, every register 32 bits wide */
#define WB_ID_OFFSET            0x000u
#define WB_BUILD_OFFSET         0x004u
#define WB_CAP_T0_OFFSET        0x010u
#define WB_CAP_T1_OFFSET        0x014u /* unmapped in a one-thread build */
#define WB_CAP_OFFSET(t)        (WB_CAP_T0_OFFSET + 4u * (t))
#define WB_STARVE_OFFSET        0x020u
#define WB_REPLAY_OFFSET        0x024u
#define WB_HANG_OFFSET          0x028u
#define WB_SYND_OFFSET          0x040u
#define WB_SYND_CLR_OFFSET      0x044u
#define WB_CNT_CE_OFFSET        0x050u
#define WB_CNT_ROLLBACK_OFFSET  0x054u
#define WB_CNT_REPLAY_OFFSET    0x058u
#define WB_CNT_MCHECK_OFFSET    0x05Cu
#define WB_CNT_RETRY_OFFSET     0x060u

/* ID */
#define WB_ID_RESET             0x57420100u

/* BUILD */
#define WB_BUILD_TWO_THREADS_SHIFT  0u
#define WB_BUILD_TWO_THREADS_MASK   0x00000001u
#define WB_BUILD_FP_SHIFT           1u
#define WB_BUILD_FP_MASK            0x00000002u
#define WB_BUILD_LOAD_SPEC_SHIFT    2u
#define WB_BUILD_LOAD_SPEC_MASK     0x00000004u
#define WB_BUILD_ROB_ROWS_SHIFT     8u
#define WB_BUILD_ROB_ROWS_MASK      0x0000FF00u
#define WB_BUILD_CKPT_SHIFT         16u
#define WB_BUILD_CKPT_MASK          0x00FF0000u

/* CAP_T0, CAP_T1: entries a thread may hold, reorder buffer in rows of four */
#define WB_CAP_ROB_SHIFT        0u
#define WB_CAP_ROB_MASK         0x000000FFu
#define WB_CAP_IQ_SHIFT         8u
#define WB_CAP_IQ_MASK          0x0000FF00u
#define WB_CAP_RESET_TWO_THREADS    0x000060A0u /* 160 and 96 */
#define WB_CAP_RESET_ONE_THREAD     0x000070C0u /* 192 and 112, full sizes */
#define WB_CAP_RESET_REDUCED        0x00001C40u /* 64 and 28, layout build */

/* STARVE */
#define WB_STARVE_LIMIT_SHIFT   0u
#define WB_STARVE_LIMIT_MASK    0x000000FFu
#define WB_STARVE_RESET         0x00000010u

/* REPLAY */
#define WB_REPLAY_LIMIT_SHIFT   0u
#define WB_REPLAY_LIMIT_MASK    0x000000FFu
#define WB_REPLAY_BACKOFF_SHIFT 8u
#define WB_REPLAY_BACKOFF_MASK  0x0000FF00u
#define WB_REPLAY_RESET         0x00004008u

/* HANG: cycles without retire at a live head before the head is flushed, 0 turns it off */
#define WB_HANG_LIMIT_SHIFT     0u
#define WB_HANG_LIMIT_MASK      0x0000FFFFu
#define WB_HANG_RESET           0x00004000u

/* SYND */
#define WB_SYND_VALID_SHIFT     0u
#define WB_SYND_VALID_MASK      0x00000001u
#define WB_SYND_OVERFLOW_SHIFT  1u
#define WB_SYND_OVERFLOW_MASK   0x00000002u
#define WB_SYND_SOURCE_SHIFT    2u
#define WB_SYND_SOURCE_MASK     0x0000003Cu
#define WB_SYND_INDEX_SHIFT     6u
#define WB_SYND_INDEX_MASK      0x00003FC0u
#define WB_SYND_THREAD_SHIFT    14u
#define WB_SYND_THREAD_MASK     0x00004000u
#define WB_SYND_THREAD_KNOWN_SHIFT  15u
#define WB_SYND_THREAD_KNOWN_MASK   0x00008000u
#define WB_SYND_KIND_SHIFT      16u
#define WB_SYND_KIND_MASK       0x00010000u
#define WB_SYND_RESET           0x00000000u

/* SYND source field */
#define WB_ERR_NONE             0u
#define WB_ERR_RESULT           1u
#define WB_ERR_CLUSTER          2u
#define WB_ERR_IQ_PAYLOAD       3u
#define WB_ERR_SPEC_MAP         4u
#define WB_ERR_CKPT             5u
#define WB_ERR_COMMIT_MAP       6u
#define WB_ERR_FREE_LIST        7u
#define WB_ERR_SHADOW           8u
#define WB_ERR_ROB              9u
#define WB_ERR_ROLLBACK_NR      10u
#define WB_ERR_UNKNOWN_TAG      11u
#define WB_ERR_HANG             12u
#define WB_ERR_ORDER_NR         13u

/* SYND kind field */
#define WB_SYND_KIND_CORRECTED  0u
#define WB_SYND_KIND_MCHECK     1u

/* SYND_CLR */
#define WB_SYND_CLR_SHIFT       0u
#define WB_SYND_CLR_MASK        0x00000001u

/* event counters saturate at all ones and reset to zero */
#define WB_CNT_MAX              0xFFFFFFFFu
#define WB_CNT_RESET            0x00000000u

#endif
