/* Marikina-L1D register map, as seen on its APB4 port. */
#ifndef MKL1_REGS_H
#define MKL1_REGS_H

#define MKL1_ID                   0x000u
#define MKL1_VERSION              0x004u
#define MKL1_BUILD                0x008u
#define MKL1_GEOMETRY             0x00Cu
#define MKL1_STATUS               0x010u
#define MKL1_WAY_ENABLE           0x020u
#define MKL1_WAY_CMD              0x024u
#define MKL1_WAY_STATUS           0x028u
#define MKL1_THREAD_PARK          0x030u
#define MKL1_THREAD_QUIESCED      0x034u
#define MKL1_MAINT_CMD            0x040u
#define MKL1_MAINT_ADDR_LO        0x044u
#define MKL1_MAINT_ADDR_HI        0x048u
#define MKL1_MAINT_STATUS         0x04Cu
#define MKL1_PREFETCH_CTRL        0x050u
#define MKL1_WAY_PREDICT          0x054u
#define MKL1_PART_MASK(t)         (0x080u + 4u * (t))
#define MKL1_ERR_STATUS           0x100u
#define MKL1_ERR_IRQ_ENABLE       0x104u
#define MKL1_ERR_LOG_INFO         0x108u
#define MKL1_ERR_LOG_ADDR_LO      0x10Cu
#define MKL1_ERR_LOG_ADDR_HI      0x110u
#define MKL1_ERR_RETIRE_THRESHOLD 0x114u
#define MKL1_ERR_COUNT(k)         (0x120u + 4u * (k))
#define MKL1_ERR_WAY_COUNT(w)     (0x140u + 4u * (w))
#define MKL1_COUNTER_CTRL         0x200u
#define MKL1_COUNTER(n)           (0x400u + 4u * (n))

#define MKL1_ID_VALUE             0x4D4B4C31u

/* BUILD */
#define MKL1_BUILD_SECDED         (1u << 0)
#define MKL1_BUILD_PARTITION      (1u << 1)
#define MKL1_BUILD_COUNTERS       (1u << 2)
#define MKL1_BUILD_PREFETCH       (1u << 3)

/* STATUS */
#define MKL1_STATUS_LINKS_ACTIVE  (1u << 0)
#define MKL1_STATUS_WAY_BUSY      (1u << 1)
#define MKL1_STATUS_MAINT_BUSY    (1u << 2)

/* WAY_CMD and WAY_STATUS */
#define MKL1_WAY_CMD_WAY(w)       ((w) & 0x7u)
#define MKL1_WAY_CMD_DISABLE      (1u << 8)
#define MKL1_WAY_STATUS_BUSY      (1u << 0)
#define MKL1_WAY_STATUS_REFUSED   (1u << 1)
#define MKL1_WAY_STATUS_DISABLED(v) (((v) >> 8) & 0xFFu)

/* WAY_PREDICT */
#define MKL1_WAY_PREDICT_ON       (1u << 0)

/* MAINT_CMD */
#define MKL1_MAINT_CLEAN          0x0u
#define MKL1_MAINT_INVAL          0x1u
#define MKL1_MAINT_FLUSH          0x2u
#define MKL1_MAINT_BY_ADDR        (1u << 2)
#define MKL1_MAINT_WHOLE          (1u << 3)
#define MKL1_MAINT_SET(s)         (((s) & 0x3Fu) << 8)
#define MKL1_MAINT_WAY(w)         (((w) & 0x7u) << 16)

/* PREFETCH_CTRL: thread mask, and distance in strides from 1 to 8 */
#define MKL1_PREFETCH_ENABLE(mask)     ((mask) & 0xFFu)
#define MKL1_PREFETCH_DISTANCE(d)      ((((d) - 1u) & 0x7u) << 8)
#define MKL1_PREFETCH_ENABLED(v)       ((v) & 0xFFu)
#define MKL1_PREFETCH_DISTANCE_OF(v)   ((((v) >> 8) & 0x7u) + 1u)

/* ERR_STATUS and ERR_IRQ_ENABLE */
#define MKL1_ERR_CORRECTED        (1u << 0)
#define MKL1_ERR_UNCORRECTABLE    (1u << 1)
#define MKL1_ERR_TAG_PARITY       (1u << 2)
#define MKL1_ERR_POISON_IN        (1u << 3)
#define MKL1_ERR_WAY_RETIRED      (1u << 4)

/* ERR_LOG_INFO */
#define MKL1_ERR_LOG_VALID        (1u << 0)
#define MKL1_ERR_LOG_KIND(v)      (((v) >> 1) & 0x7u)
#define MKL1_ERR_LOG_SET(v)       (((v) >> 4) & 0x3Fu)
#define MKL1_ERR_LOG_WAY(v)       (((v) >> 10) & 0x7u)
#define MKL1_ERR_LOG_WORD(v)      (((v) >> 13) & 0x7u)
#define MKL1_ERR_LOG_SYNDROME(v)  (((v) >> 16) & 0xFFu)

/* Error kinds, as logged and counted */
#define MKL1_ERR_KIND_CORRECTED       1u
#define MKL1_ERR_KIND_UNCORRECTABLE   2u
#define MKL1_ERR_KIND_TAG_CLEAN       3u
#define MKL1_ERR_KIND_TAG_DIRTY       4u
#define MKL1_ERR_KIND_POISON_IN       5u

/* COUNTER_CTRL */
#define MKL1_COUNTER_ENABLE       (1u << 0)
#define MKL1_COUNTER_CLEAR        (1u << 1)

/* COUNTER(n): per-thread events of thread t, then global events */
#define MKL1_CNT_ACCESS(t)        (0u + (t))
#define MKL1_CNT_HIT(t)           (8u + (t))
#define MKL1_CNT_MISS(t)          (16u + (t))
#define MKL1_CNT_PARK(t)          (24u + (t))
#define MKL1_CNT_WAKE(t)          (32u + (t))
#define MKL1_CNT_REPLAY(t)        (40u + (t))
#define MKL1_CNT_SNOOP            48u
#define MKL1_CNT_SNOOP_DATA       49u
#define MKL1_CNT_FILL             50u
#define MKL1_CNT_WRITEBACK        51u
#define MKL1_CNT_MSHR_MERGE       52u
#define MKL1_CNT_MSHR_FULL        53u
#define MKL1_CNT_PREFETCH_DROP    54u
#define MKL1_CNT_HOLD_EXPIRY      55u
#define MKL1_CNT_ERROR            56u
#define MKL1_CNT_PF_PASS          57u
#define MKL1_CNT_PF_SENT          58u
#define MKL1_CNT_PF_DROP          59u
#define MKL1_CNT_PF_USEFUL        60u
#define MKL1_CNT_PF_LATE          61u
#define MKL1_CNT_WORD_READS       62u
#define MKL1_CNT_WAYS_READ        63u
#define MKL1_NUM_COUNTERS         64u

#endif
