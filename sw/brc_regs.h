/* Boracite-RS register map */

#ifndef BRC_REGS_H
#define BRC_REGS_H

/* Identification */
#define BRC_ID                      0x000u
#define BRC_ID_VALUE                0x42520103u
#define BRC_ID_CODE_SHIFT           16u
#define BRC_ID_CODE_MASK            0xFFFF0000u
#define BRC_ID_MAJOR_SHIFT          8u
#define BRC_ID_MAJOR_MASK           0x0000FF00u
#define BRC_ID_MINOR_SHIFT          0u
#define BRC_ID_MINOR_MASK           0x000000FFu

#define BRC_BUILD                   0x004u
#define BRC_BUILD_P_SHIFT           0u
#define BRC_BUILD_P_MASK            0x0000000Fu
#define BRC_BUILD_OBUF_SLOTS_SHIFT  4u
#define BRC_BUILD_OBUF_SLOTS_MASK   0x000007F0u
#define BRC_BUILD_SOFT_EN           (1u << 16)
#define BRC_BUILD_COMBINE_EN        (1u << 17)
#define BRC_BUILD_SOFT_ENGINES_SHIFT 18u
#define BRC_BUILD_SOFT_ENGINES_MASK 0x000C0000u

/* Control and status */
#define BRC_CTRL                    0x008u
#define BRC_CTRL_APPLY              (1u << 0)

#define BRC_STATUS                  0x00Cu
#define BRC_STATUS_APPLY_PENDING    (1u << 0)
#define BRC_STATUS_APPLY_REFUSED    (1u << 1)
#define BRC_STATUS_ENGINE_BUSY(e)   (1u << (2u + (e)))
#define BRC_STATUS_BACKLOG_WAIT     (1u << 4)
#define BRC_SOFT_ENGINES_MAX        2u

/* Interrupts */
#define BRC_IRQ_STATUS              0x010u
#define BRC_IRQ_ENABLE              0x014u
#define BRC_IRQ_REC_AVAIL           (1u << 0)
#define BRC_IRQ_REC_DROP            (1u << 1)
#define BRC_IRQ_LENGTH              (1u << 2)
#define BRC_IRQ_INTEGRITY           (1u << 3)
#define BRC_IRQ_COMBINE             (1u << 4)
#define BRC_IRQ_UNCORRECTABLE       (1u << 5)
#define BRC_IRQ_EXPIRED             (1u << 6)
#define BRC_IRQ_APPLIED             (1u << 7)
#define BRC_IRQ_ADAPT_BOUND         (1u << 8)
#define BRC_IRQ_ALL                 0x000001FFu

/* Cycle counter */
#define BRC_TIME                    0x018u
#define BRC_TIME_MASK               0x00FFFFFFu

/* Completion records */
#define BRC_REC_STATUS              0x020u
#define BRC_REC_STATUS_COUNT_SHIFT  0u
#define BRC_REC_STATUS_COUNT_MASK   0x000000FFu
#define BRC_REC_STATUS_DROP_SHIFT   16u
#define BRC_REC_STATUS_DROP_MASK    0xFFFF0000u

#define BRC_REC_DATA0               0x024u
#define BRC_REC_DATA1               0x028u
#define BRC_REC_DATA2               0x02Cu
#define BRC_REC_POP                 0x030u
#define BRC_REC_DEPTH               16u

/* Threshold controller state per profile */
#define BRC_ADAPT_STATUS(p)         (0x040u + 0x8u * (p))
#define BRC_ADAPT_STATUS_TAU_SHIFT  0u
#define BRC_ADAPT_STATUS_TAU_MASK   0x0000000Fu
#define BRC_ADAPT_STATUS_DIR_UP     (1u << 4)
#define BRC_ADAPT_STATUS_AT_BOUND   (1u << 5)
#define BRC_ADAPT_STATUS_PROBING    (1u << 6)
#define BRC_ADAPT_STATUS_BOUND_SEEN (1u << 7)
#define BRC_ADAPT_STATUS_COUNT_SHIFT 16u
#define BRC_ADAPT_STATUS_COUNT_MASK 0x07FF0000u
#define BRC_ADAPT_STATUS_RESET      0x00000012u

#define BRC_ADAPT_FAILS(p)          (0x044u + 0x8u * (p))
#define BRC_ADAPT_FAILS_FAILS_SHIFT 0u
#define BRC_ADAPT_FAILS_FAILS_MASK  0x000007FFu
#define BRC_ADAPT_FAILS_LAST_SHIFT  16u
#define BRC_ADAPT_FAILS_LAST_MASK   0x07FF0000u

/* Record fields as bit positions in the 81-bit record */
#define BRC_REC_STREAM_LSB          0u
#define BRC_REC_STREAM_BITS         5u
#define BRC_REC_TAG_LSB             5u
#define BRC_REC_TAG_BITS            16u
#define BRC_REC_OUTCOME_LSB         21u
#define BRC_REC_OUTCOME_BITS        2u
#define BRC_REC_REASON_LSB          23u
#define BRC_REC_REASON_BITS         3u
#define BRC_REC_SOFT_LSB            26u
#define BRC_REC_COMBINED_LSB        27u
#define BRC_REC_ERR_COUNT_LSB       28u
#define BRC_REC_ERR_COUNT_BITS      7u
#define BRC_REC_ERASURES_LSB        35u
#define BRC_REC_ERASURES_BITS       10u
#define BRC_REC_TV_INDEX_LSB        45u
#define BRC_REC_TV_INDEX_BITS       10u
#define BRC_REC_RETAIN_SLOT_LSB     55u
#define BRC_REC_RETAIN_SLOT_BITS    2u
#define BRC_REC_RETAINED_LSB        57u
#define BRC_REC_LATENCY_LSB         58u
#define BRC_REC_LATENCY_BITS        16u
#define BRC_REC_MARGIN_LSB          74u
#define BRC_REC_MARGIN_BITS         6u
#define BRC_REC_SOFT_ENGINE_LSB     80u

/* Outcome values */
#define BRC_OUTCOME_CLEAN           0u
#define BRC_OUTCOME_CORRECTED       1u
#define BRC_OUTCOME_UNCORRECTABLE   2u

/* Reason values */
#define BRC_REASON_NONE             0u
#define BRC_REASON_LENGTH           1u
#define BRC_REASON_PROFILE          2u
#define BRC_REASON_ERASURES         3u
#define BRC_REASON_NOT_ADMITTED     4u
#define BRC_REASON_SOFT_FAILED      5u
#define BRC_REASON_INTEGRITY        6u
#define BRC_REASON_EXPIRED          7u

/* Profiles: shadow and active copies */
#define BRC_PROFILES                4u
#define BRC_PROF_SHADOW(p)          (0x100u + 0x20u * (p))
#define BRC_PROF_ACTIVE(p)          (0x180u + 0x20u * (p))

#define BRC_PROF_CODE               0x00u
#define BRC_PROF_CODE_N_SHIFT       0u
#define BRC_PROF_CODE_N_MASK        0x000003FFu
#define BRC_PROF_CODE_K_SHIFT       16u
#define BRC_PROF_CODE_K_MASK        0x03FF0000u

#define BRC_PROF_SOFT               0x04u
#define BRC_PROF_SOFT_ETA_SHIFT     0u
#define BRC_PROF_SOFT_ETA_MASK      0x0000000Fu
#define BRC_PROF_SOFT_THRESH_SHIFT  8u
#define BRC_PROF_SOFT_THRESH_MASK   0x00000F00u
#define BRC_PROF_SOFT_REL_KEEP_SHIFT 12u
#define BRC_PROF_SOFT_REL_KEEP_MASK 0x0000F000u
#define BRC_PROF_SOFT_REL_FIX_SHIFT 16u
#define BRC_PROF_SOFT_REL_FIX_MASK  0x000F0000u
#define BRC_PROF_SOFT_UNC_CAP_SHIFT 20u
#define BRC_PROF_SOFT_UNC_CAP_MASK  0x00F00000u
#define BRC_PROF_SOFT_RESET         0x0078B20Au

#define BRC_PROF_DEADLINE           0x08u
#define BRC_PROF_DEADLINE_MASK      0x000FFFFFu

#define BRC_PROF_GUARD              0x0Cu
#define BRC_PROF_GUARD_MASK         0x0000FFFFu

#define BRC_PROF_BUDGET             0x10u
#define BRC_PROF_BUDGET_MASK        0x0000FFFFu

#define BRC_PROF_FLAGS              0x14u
#define BRC_PROF_FLAGS_ENABLE       (1u << 0)
#define BRC_PROF_FLAGS_SOFT_EN      (1u << 1)
#define BRC_PROF_FLAGS_RETAIN       (1u << 2)
#define BRC_PROF_FLAGS_OUT_PARITY   (1u << 3)

/* Output reliability by margin class c, 0 to 3 */
#define BRC_PROF_REL                0x18u
#define BRC_REL_CLASSES             4u
#define BRC_PROF_REL_KEEP_SHIFT(c)  (4u * (c))
#define BRC_PROF_REL_KEEP_MASK(c)   (0xFu << BRC_PROF_REL_KEEP_SHIFT(c))
#define BRC_PROF_REL_FIX_SHIFT(c)   (16u + 4u * (c))
#define BRC_PROF_REL_FIX_MASK(c)    (0xFu << BRC_PROF_REL_FIX_SHIFT(c))
#define BRC_PROF_REL_RESET          0xBA98FEDCu

/* Threshold adaptation; a write to PROF_SOFT or PROF_ADAPT restarts the controller at APPLY */
#define BRC_PROF_ADAPT              0x1Cu
#define BRC_PROF_ADAPT_EN           (1u << 0)
#define BRC_PROF_ADAPT_WIN_SHIFT    4u
#define BRC_PROF_ADAPT_WIN_MASK     0x000000F0u
#define BRC_PROF_ADAPT_WIN_MAX      10u
#define BRC_PROF_ADAPT_PROBE_SHIFT  8u
#define BRC_PROF_ADAPT_PROBE_MASK   0x00000700u
#define BRC_PROF_ADAPT_TAU_MIN_SHIFT 16u
#define BRC_PROF_ADAPT_TAU_MIN_MASK 0x000F0000u
#define BRC_PROF_ADAPT_TAU_MAX_SHIFT 20u
#define BRC_PROF_ADAPT_TAU_MAX_MASK 0x00F00000u
#define BRC_PROF_ADAPT_HYST_SHIFT   24u
#define BRC_PROF_ADAPT_HYST_MASK    0xFF000000u
#define BRC_PROF_ADAPT_RESET        0x02F00260u

/* Outcome counters; any write clears one */
#define BRC_COUNTER(i)              (0x200u + 4u * (i))
#define BRC_CNT_HARD_CLEAN          0u
#define BRC_CNT_HARD_CORRECTED      1u
#define BRC_CNT_SOFT_CORRECTED      2u
#define BRC_CNT_UNC_LENGTH          3u
#define BRC_CNT_UNC_PROFILE         4u
#define BRC_CNT_UNC_ERASURES        5u
#define BRC_CNT_UNC_NOT_ADMITTED    6u
#define BRC_CNT_UNC_SOFT_FAILED     7u
#define BRC_CNT_UNC_INTEGRITY       8u
#define BRC_CNT_UNC_EXPIRED         9u
#define BRC_CNT_COMBINED            10u
#define BRC_CNT_COMBINE_MISMATCH    11u
#define BRC_COUNTERS                12u

/* Combine slots */
#define BRC_SLOTS                   4u
#define BRC_SLOT_STATE(s)           (0x300u + 0x10u * (s))
#define BRC_SLOT_TAG(s)             (0x304u + 0x10u * (s))
#define BRC_SLOT_ARM(s)             (0x308u + 0x10u * (s))
#define BRC_SLOT_FREE(s)            (0x30Cu + 0x10u * (s))

#define BRC_SLOT_STATE_SHIFT        0u
#define BRC_SLOT_STATE_MASK         0x00000003u
#define BRC_SLOT_STATE_FREE         0u
#define BRC_SLOT_STATE_BUSY         1u
#define BRC_SLOT_STATE_PENDING      2u
#define BRC_SLOT_STATE_ARMED        3u
#define BRC_SLOT_PROFILE_SHIFT      2u
#define BRC_SLOT_PROFILE_MASK       0x0000000Cu
#define BRC_SLOT_STREAM_SHIFT       4u
#define BRC_SLOT_STREAM_MASK        0x000001F0u
#define BRC_SLOT_REFUSED            (1u << 31)
#define BRC_SLOT_TAG_MASK           0x0000FFFFu
#define BRC_SLOT_ARM_TAG_SHIFT      0u
#define BRC_SLOT_ARM_TAG_MASK       0x0000FFFFu
#define BRC_SLOT_ARM_STREAM_SHIFT   16u
#define BRC_SLOT_ARM_STREAM_MASK    0x001F0000u
#define BRC_SLOT_ARM_VALUE(stream, tag) \
    ((((unsigned)(stream) << BRC_SLOT_ARM_STREAM_SHIFT) & BRC_SLOT_ARM_STREAM_MASK) | \
     ((unsigned)(tag) & BRC_SLOT_ARM_TAG_MASK))

#endif /* BRC_REGS_H */
