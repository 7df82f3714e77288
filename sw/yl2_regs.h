#ifndef YL2_REGS_H
#define YL2_REGS_H

/* offsets in the 4 KiB APB window */
#define YL2_IDENT              0x000u
#define YL2_BUILD              0x004u
#define YL2_STATUS             0x008u
#define YL2_CLASS_MAP          0x010u
#define YL2_WAY_MASK(k)        (0x014u + 4u * (unsigned)(k))
#define YL2_PREF_CTRL          0x030u
#define YL2_SCRUB_CTRL         0x040u
#define YL2_SCRUB_INTERVAL     0x044u
#define YL2_MNT_ADDR_LO        0x050u
#define YL2_MNT_ADDR_HI        0x054u
#define YL2_MNT_SETWAY         0x058u
#define YL2_MNT_CMD            0x05Cu
#define YL2_FLUSH_CMD          0x070u
#define YL2_IRQ_STATUS         0x080u
#define YL2_IRQ_ENABLE         0x084u
#define YL2_COUNTER_CLEAR      0x090u
#define YL2_ERR_LOG            0x100u
#define YL2_ERR_ADDR_LO        0x104u
#define YL2_ERR_ADDR_HI        0x108u
#define YL2_ERR_SET            0x10Cu
#define YL2_ERR_LOST_LO        0x110u
#define YL2_ERR_LOST_HI        0x114u
#define YL2_CNT_BASE           0x200u
#define YL2_CNT_BANK_STRIDE    0x80u
#define YL2_CNT_STRIDE         8u
#define YL2_CNT_LO(b, e) \
  (YL2_CNT_BASE + YL2_CNT_BANK_STRIDE * (unsigned)(b) + YL2_CNT_STRIDE * (unsigned)(e))
#define YL2_CNT_HI(b, e)       (YL2_CNT_LO(b, e) + 4u)

#define YL2_WAY_MASKS          4u
#define YL2_BANKS              4u
#define YL2_COUNTER_EVENTS     15u

/* reset values */
#define YL2_IDENT_VALUE        0x594C3201u
#define YL2_PREF_CTRL_RESET    0x00001821u
#define YL2_SCRUB_INTERVAL_RESET 0x00010000u

/* BUILD */
#define YL2_BUILD_SETS_LOG2_SHIFT 0u
#define YL2_BUILD_SETS_LOG2_MASK  0x0000001Fu
#define YL2_BUILD_PREF_EN_SHIFT   8u
#define YL2_BUILD_PREF_EN_MASK    0x00000100u
#define YL2_BUILD_PART_EN_SHIFT   9u
#define YL2_BUILD_PART_EN_MASK    0x00000200u
#define YL2_BUILD_AMO_EN_SHIFT    10u
#define YL2_BUILD_AMO_EN_MASK     0x00000400u
#define YL2_BUILD_IOP_EN_SHIFT    11u
#define YL2_BUILD_IOP_EN_MASK     0x00000800u

/* STATUS */
#define YL2_STATUS_INIT_DONE_SHIFT  0u
#define YL2_STATUS_INIT_DONE_MASK   0x00000001u
#define YL2_STATUS_MNT_BUSY_SHIFT   1u
#define YL2_STATUS_MNT_BUSY_MASK    0x00000002u
#define YL2_STATUS_FLUSH_BUSY_SHIFT 2u
#define YL2_STATUS_FLUSH_BUSY_MASK  0x00000004u

/* CLASS_MAP, two bits per source 0 to 8 */
#define YL2_CLASS_MAP_SOURCES       9u
#define YL2_CLASS_MAP_SHIFT(s)      (2u * (unsigned)(s))
#define YL2_CLASS_MAP_FIELD_MASK    0x00000003u
#define YL2_CLASS_MAP_MASK          0x0003FFFFu

/* WAY_MASK0 to WAY_MASK3 */
#define YL2_WAY_MASK_WAYS_SHIFT     0u
#define YL2_WAY_MASK_WAYS_MASK      0x0000FFFFu

/* PREF_CTRL */
#define YL2_PREF_CTRL_EN_SHIFT        0u
#define YL2_PREF_CTRL_EN_MASK         0x00000001u
#define YL2_PREF_CTRL_DEGREE_SHIFT    4u
#define YL2_PREF_CTRL_DEGREE_MASK     0x000000F0u
#define YL2_PREF_CTRL_THRESHOLD_SHIFT 8u
#define YL2_PREF_CTRL_THRESHOLD_MASK  0x00003F00u
#define YL2_PREF_DEGREE_MAX           8u

/* SCRUB_CTRL and SCRUB_INTERVAL */
#define YL2_SCRUB_CTRL_EN_SHIFT       0u
#define YL2_SCRUB_CTRL_EN_MASK        0x00000001u
#define YL2_SCRUB_INTERVAL_SHIFT      0u
#define YL2_SCRUB_INTERVAL_MASK       0x00FFFFFFu
#define YL2_SCRUB_INTERVAL_MIN        64u

/* MNT_ADDR_LO, MNT_ADDR_HI and MNT_SETWAY */
#define YL2_MNT_ADDR_LO_SHIFT         6u
#define YL2_MNT_ADDR_LO_MASK          0xFFFFFFC0u
#define YL2_MNT_ADDR_HI_SHIFT         0u
#define YL2_MNT_ADDR_HI_MASK          0x0000FFFFu
#define YL2_MNT_SETWAY_BANK_SHIFT     0u
#define YL2_MNT_SETWAY_BANK_MASK      0x00000003u
#define YL2_MNT_SETWAY_SET_SHIFT      4u
#define YL2_MNT_SETWAY_SET_MASK       0x00001FF0u
#define YL2_MNT_SETWAY_WAY_SHIFT      16u
#define YL2_MNT_SETWAY_WAY_MASK       0x000F0000u

/* MNT_CMD */
#define YL2_MNT_CMD_OP_SHIFT          0u
#define YL2_MNT_CMD_OP_MASK           0x00000003u
#define YL2_MNT_CMD_BY_WAY_SHIFT      4u
#define YL2_MNT_CMD_BY_WAY_MASK       0x00000010u
#define YL2_MNT_OP_CLEAN              1u
#define YL2_MNT_OP_INVALIDATE         2u
#define YL2_MNT_OP_CLEAN_INVALIDATE   3u

/* FLUSH_CMD and COUNTER_CLEAR */
#define YL2_FLUSH_CMD_START_SHIFT     0u
#define YL2_FLUSH_CMD_START_MASK      0x00000001u
#define YL2_COUNTER_CLEAR_ALL_SHIFT   0u
#define YL2_COUNTER_CLEAR_ALL_MASK    0x00000001u

/* IRQ_STATUS and IRQ_ENABLE */
#define YL2_IRQ_DATA_SHIFT            0u
#define YL2_IRQ_DATA_MASK             0x00000001u
#define YL2_IRQ_FATAL_SHIFT           1u
#define YL2_IRQ_FATAL_MASK            0x00000002u
#define YL2_IRQ_READ_RESPONSE_SHIFT   2u
#define YL2_IRQ_READ_RESPONSE_MASK    0x00000004u
#define YL2_IRQ_WRITE_RESPONSE_SHIFT  3u
#define YL2_IRQ_WRITE_RESPONSE_MASK   0x00000008u
#define YL2_IRQ_OVERFLOW_SHIFT        4u
#define YL2_IRQ_OVERFLOW_MASK         0x00000010u
#define YL2_IRQ_MNT_DONE_SHIFT        5u
#define YL2_IRQ_MNT_DONE_MASK         0x00000020u
#define YL2_IRQ_FLUSH_DONE_SHIFT      6u
#define YL2_IRQ_FLUSH_DONE_MASK       0x00000040u
#define YL2_IRQ_ALL_MASK              0x0000007Fu

/* ERR_LOG */
#define YL2_ERR_LOG_VALID_SHIFT       0u
#define YL2_ERR_LOG_VALID_MASK        0x00000001u
#define YL2_ERR_LOG_OVERFLOW_SHIFT    1u
#define YL2_ERR_LOG_OVERFLOW_MASK     0x00000002u
#define YL2_ERR_LOG_KIND_SHIFT        4u
#define YL2_ERR_LOG_KIND_MASK         0x000000F0u
#define YL2_ERR_LOG_BANK_SHIFT        8u
#define YL2_ERR_LOG_BANK_MASK         0x00000300u
#define YL2_ERR_LOG_WAY_SHIFT         10u
#define YL2_ERR_LOG_WAY_MASK          0x00003C00u
#define YL2_ERR_LOG_BEAT_SHIFT        14u
#define YL2_ERR_LOG_BEAT_MASK         0x00004000u
#define YL2_ERR_LOG_SYNDROME_SHIFT    16u
#define YL2_ERR_LOG_SYNDROME_MASK     0xFFFF0000u
#define YL2_ERR_KIND_DATA             1u
#define YL2_ERR_KIND_FATAL            3u
#define YL2_ERR_KIND_WRITE_RESPONSE   4u
#define YL2_ERR_KIND_READ_RESPONSE    5u

/* ERR_ADDR_LO, ERR_ADDR_HI and ERR_SET */
#define YL2_ERR_ADDR_LO_MASK          0xFFFFFFFFu
#define YL2_ERR_ADDR_HI_SHIFT         0u
#define YL2_ERR_ADDR_HI_MASK          0x0000FFFFu
#define YL2_ERR_SET_SHIFT             0u
#define YL2_ERR_SET_MASK              0x000001FFu

/* ERR_LOST_LO and ERR_LOST_HI */
#define YL2_ERR_LOST_LO_MASK          0xFFFFFFFFu
#define YL2_ERR_LOST_HI_SHIFT         0u
#define YL2_ERR_LOST_HI_MASK          0x0000FFFFu
#define YL2_ERR_LOST_VALID            0x80000000u

/* CNT_HI */
#define YL2_CNT_HI_SHIFT              0u
#define YL2_CNT_HI_MASK               0x0000FFFFu

/* event numbers of the counters */
#define YL2_EVT_READ_HIT              0u
#define YL2_EVT_MISS                  1u
#define YL2_EVT_L1_EVICT              2u
#define YL2_EVT_WRITEBACK             3u
#define YL2_EVT_SNOOP                 4u
#define YL2_EVT_BACK_INVAL            5u
#define YL2_EVT_PARK                  6u
#define YL2_EVT_PREF_ISSUED           7u
#define YL2_EVT_PREF_DROPPED          8u
#define YL2_EVT_TAG_CORR              9u
#define YL2_EVT_TAG_UNCORR            10u
#define YL2_EVT_STATE_CORR            11u
#define YL2_EVT_STATE_UNCORR          12u
#define YL2_EVT_DATA_CORR             13u
#define YL2_EVT_DATA_UNCORR           14u

#endif
