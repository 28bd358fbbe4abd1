/* Obihiro-PUSCH register map */
#ifndef PUD_REGS_H
#define PUD_REGS_H

#define PUD_ID                0x000u
#define PUD_BUILD             0x004u
#define PUD_CTRL              0x008u
#define PUD_STATUS            0x00Cu
#define PUD_IRQ_STATUS        0x010u
#define PUD_IRQ_ENABLE        0x014u
#define PUD_RING_BASE_LO      0x018u
#define PUD_RING_BASE_HI      0x01Cu
#define PUD_RING_SIZE         0x020u
#define PUD_RING_TAIL         0x024u
#define PUD_RING_HEAD         0x028u
#define PUD_COMP_LEVEL        0x02Cu
#define PUD_COMP_POP          0x030u
#define PUD_TIME              0x034u
#define PUD_COMP_DATA0        0x040u
#define PUD_COMP_DATA1        0x044u
#define PUD_COMP_DATA2        0x048u
#define PUD_COMP_DATA3        0x04Cu
#define PUD_STAT_CLEAR        0x05Cu
#define PUD_STAT_JOBS         0x060u
#define PUD_STAT_BLOCKS       0x064u
#define PUD_STAT_CRC_FAIL     0x068u
#define PUD_STAT_ITERS        0x06Cu
#define PUD_STAT_EARLY_STOP   0x070u
#define PUD_STAT_FRAME_ERR    0x074u
#define PUD_STAT_DESC_ERR     0x078u
#define PUD_STAT_AXI_ERR      0x07Cu
#define PUD_STAT_STRAY        0x080u
#define PUD_STAT_LATE         0x084u
#define PUD_STAT_CAPPED       0x088u
#define PUD_STAT_DL_STOP      0x08Cu
#define PUD_STAT_SOFT         0x090u
#define PUD_PARK_BASE_LO      0x094u
#define PUD_PARK_BASE_HI      0x098u
#define PUD_PARK_BLOCKS       0x09Cu
#define PUD_STAT_PREEMPT      0x0A0u
#define PUD_STAT_PARKED       0x0A4u
#define PUD_STAT_RESUMED      0x0A8u

#define PUD_ID_VALUE          0x50554401u

/* BUILD */
#define PUD_BUILD_ENGINES(v)    ((v) & 0xFu)
#define PUD_BUILD_LLR_LANES(v)  (((v) >> 8) & 0x1Fu)
#define PUD_BUILD_Z_LANES(v)    (((v) >> 16) & 0x1FFu)

/* CTRL */
#define PUD_CTRL_ENABLE       (1u << 0)
#define PUD_CTRL_QUIESCE      (1u << 1)

/* STATUS */
#define PUD_STATUS_IDLE       (1u << 0)
#define PUD_STATUS_QUIESCED   (1u << 1)
#define PUD_STATUS_IN_FLIGHT(v) (((v) >> 4) & 0x1Fu)

/* IRQ_STATUS and IRQ_ENABLE */
#define PUD_IRQ_COMPLETION    (1u << 0)
#define PUD_IRQ_ERROR         (1u << 1)
#define PUD_IRQ_STRAY         (1u << 2)
#define PUD_IRQ_QUIESCED      (1u << 3)

/* Ring */
#define PUD_RING_BASE_LO_MASK 0xFFFFFE00u
#define PUD_RING_BASE_HI_MASK 0x000000FFu
#define PUD_RING_INDEX_MASK   0x0000FFFFu
#define PUD_COMP_LEVEL_MASK   0x0000001Fu
#define PUD_COMP_POP_BIT      (1u << 0)
#define PUD_STAT_CLEAR_BIT    (1u << 0)
#define PUD_COMP_FIFO_DEPTH   16u
#define PUD_DESC_BYTES        512u

/* Completion record word 0 */
#define PUD_COMP0_TAG(v)        ((v) & 0xFFFFu)
#define PUD_COMP0_ERR(v)        (((v) >> 16) & 0xFFu)
#define PUD_COMP0_TB_CRC_OK     (1u << 24)
#define PUD_COMP0_TB_PRESENT    (1u << 25)
#define PUD_COMP0_PART1         (1u << 26)
#define PUD_COMP0_PREEMPTED     (1u << 27)
#define PUD_COMP0_NO_PREEMPT    (1u << 28)

/* Error flags in PUD_COMP0_ERR */
#define PUD_ERR_DESC          (1u << 0)
#define PUD_ERR_FRAME         (1u << 1)
#define PUD_ERR_HARQ_AXI      (1u << 2)
#define PUD_ERR_DESC_AXI      (1u << 3)
#define PUD_ERR_ABORT         (1u << 4)

/* Completion record word 1 */
#define PUD_COMP1_C(v)           ((v) & 0xFFu)
#define PUD_COMP1_FAILED_CBS(v)  (((v) >> 8) & 0xFFu)
#define PUD_COMP1_MAX_ITERS(v)   (((v) >> 16) & 0x3Fu)
#define PUD_COMP1_EARLY_STOPS(v) (((v) >> 24) & 0xFFu)

/* Completion record word 2 */
#define PUD_COMP2_ITER_SUM(v)    ((v) & 0xFFFFu)

/* Completion record word 3 */
#define PUD_COMP3_RING_INDEX(v)  ((v) & 0xFFFFu)
#define PUD_COMP3_CAPPED(v)      (((v) >> 16) & 0xFFu)
#define PUD_COMP3_MIN_CAP(v)     (((v) >> 24) & 0x3Fu)
#define PUD_COMP3_LATE           (1u << 30)

/* Descriptor word 0 flags */
#define PUD_DESC0_PART1          (1u << 16)
#define PUD_DESC0_BYPASS         (1u << 17)
#define PUD_DESC0_COMBINE        (1u << 18)
#define PUD_DESC0_ES_SYN         (1u << 19)
#define PUD_DESC0_ES_CRC         (1u << 20)
#define PUD_DESC0_HARQ4          (1u << 21)
#define PUD_DESC0_GOV            (1u << 22)
#define PUD_DESC0_CBS            (1u << 23)

/* Descriptor words of the governor */
#define PUD_DESC6_MIN_ITER(v)    (((v) & 0x3Fu) << 16)
#define PUD_DESC6_SOFT           (1u << 24)
#define PUD_DESC6_URGENT         (1u << 25)
#define PUD_DESC_WORD_DEADLINE   15u

/* TB status word, upper word */
#define PUD_TBST_HI_DL_STOPS(v)  (((v) >> 24) & 0xFFu)

/* Per-block status word of a job with CBS */
#define PUD_CBST_CRC_OK          (1u << 0)
#define PUD_CBST_STOP(v)         (((v) >> 1) & 0x3u)
#define PUD_CBST_ITERS(v)        (((v) >> 3) & 0x3Fu)
#define PUD_CBST_CAP(v)          (((v) >> 9) & 0x3Fu)
#define PUD_CBST_DURATION(v)     (((v) >> 16) & 0xFFFFu)
#define PUD_STOP_LIMIT           0u
#define PUD_STOP_SYNDROME        1u
#define PUD_STOP_CRC             2u
#define PUD_STOP_DEADLINE        3u

/* Park ring, written only while STATUS.IDLE is set */
#define PUD_PARK_BASE_LO_MASK    0xFFFFFE00u
#define PUD_PARK_BASE_HI_MASK    0x000000FFu
#define PUD_PARK_BLOCKS_MASK     0x000000FFu
#define PUD_PARK_SLOT_BYTES      25600u

/* 4-bit HARQ storage */
#define PUD_CB_STRIDE_BYTES      25600u
#define PUD_CB_STRIDE4_BYTES     12800u

#endif
