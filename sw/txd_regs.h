/* Texoma-DFA register map */

#ifndef TXD_REGS_H
#define TXD_REGS_H

/* Block registers */
#define TXD_REG_ID              0x0000u
#define TXD_REG_CONFIG          0x0004u
#define TXD_REG_STATUS          0x0008u
#define TXD_REG_EPOCH           0x000Cu
#define TXD_REG_SLOT_EPOCH      0x0010u
#define TXD_REG_COMMIT          0x0014u
#define TXD_REG_INT_STATUS      0x0018u
#define TXD_REG_INT_ENABLE      0x001Cu
#define TXD_REG_BYTE_LIMIT      0x0020u
#define TXD_REG_WARP_CTRL       0x0024u
#define TXD_REG_CTX_BASE_LO     0x0028u
#define TXD_REG_CTX_BASE_HI     0x002Cu
#define TXD_REG_CTX_FLOWS       0x0030u
#define TXD_REG_ERR_FLOW        0x0034u
#define TXD_REG_FLOW_ADJ        0x0038u
#define TXD_REG_SLOT0_FLOWS     0x0040u
#define TXD_REG_SLOT1_FLOWS     0x0044u
#define TXD_REG_SLOT0_SEGS      0x0048u
#define TXD_REG_SLOT1_SEGS      0x004Cu
#define TXD_REG_PAR_CAPTURE     0x0050u
#define TXD_REG_PAR_INJECT      0x0054u

/* Counters, 32-bit wrapping, read-only */
#define TXD_REG_CNT_BASE        0x0100u
#define TXD_REG_CNT(index)      (TXD_REG_CNT_BASE + 4u * (unsigned)(index))
#define TXD_CNT_SEG_IN          0u
#define TXD_CNT_BYTES_IN        1u
#define TXD_CNT_SEG_OUT         2u
#define TXD_CNT_EVENTS          3u
#define TXD_CNT_STEPS           4u
#define TXD_CNT_ISSUE_LANES     5u
#define TXD_CNT_L1_MISSES       6u
#define TXD_CNT_CONFLICTS       7u
#define TXD_CNT_MSHR_FULL       8u
#define TXD_CNT_L2_MISSES       9u
#define TXD_CNT_IN_STALLS       10u
#define TXD_CNT_TABLE_READ_ERR  11u
#define TXD_CNT_TABLE_ERR       12u
#define TXD_CNT_CTX_READ_ERR    13u
#define TXD_CNT_CTX_WRITE_ERR   14u
#define TXD_CNT_MALFORMED       15u
#define TXD_CNT_OVERSIZE        16u
#define TXD_CNT_ZERO_LEN        17u
#define TXD_CNT_INVALID_CTX     18u
#define TXD_CNT_WINDOW_FETCH    19u
#define TXD_CNT_CTX_MISSES      20u
#define TXD_CNT_CTX_WRITEBACKS  21u
#define TXD_CNT_REBINDS         22u
#define TXD_CNT_OUT_HELD        23u
#define TXD_CNT_NO_WARP         24u
#define TXD_CNT_L2_MSHR_FULL    25u
#define TXD_CNT_READ_TAGS_FULL  26u
#define TXD_CNT_HOT_HITS        27u
#define TXD_CNT_CYCLES          28u
#define TXD_NUM_COUNTERS        29u

/* Cluster counters, 32-bit wrapping, read-only; absent clusters read 0 */
#define TXD_REG_CCNT_BASE       0x0180u
#define TXD_CCNT_CLUSTER_STRIDE 0x20u
#define TXD_REG_CCNT(cluster, index) \
    (TXD_REG_CCNT_BASE + TXD_CCNT_CLUSTER_STRIDE * (unsigned)(cluster) + 4u * (unsigned)(index))
#define TXD_CCNT_MAX_CLUSTERS   4u
#define TXD_CCNT_STEPS          0u
#define TXD_CCNT_ISSUE_LANES    1u
#define TXD_CCNT_L1_MISSES      2u
#define TXD_CCNT_CONFLICTS      3u
#define TXD_CCNT_MSHR_FULL      4u
#define TXD_CCNT_HOT_HITS       5u
#define TXD_CCNT_NO_WARP        6u
#define TXD_CCNT_WINDOW_FETCH   7u
#define TXD_NUM_CLUSTER_COUNTERS 8u

/* Parity counters, 32-bit wrapping, read-only */
#define TXD_REG_PCNT_BASE       0x0300u
#define TXD_PCNT_KIND_STRIDE    0x8u
#define TXD_REG_PCNT(kind, uncorrected) \
    (TXD_REG_PCNT_BASE + TXD_PCNT_KIND_STRIDE * (unsigned)(kind) + 4u * (unsigned)(uncorrected))
#define TXD_NUM_PAR_COUNTERS    10u

/* Memory kinds of PCNT, PAR_CAPTURE and PAR_INJECT */
#define TXD_PAR_L1_DATA         0u
#define TXD_PAR_HOT_ROW         1u
#define TXD_PAR_CLASS           2u
#define TXD_PAR_L2_TAG          3u
#define TXD_PAR_L2_DATA         4u
#define TXD_PAR_KINDS           5u

/* Group descriptors of a slot */
#define TXD_NUM_SLOTS           2u
#define TXD_NUM_GROUPS          16u
#define TXD_REG_GROUP_BASE      0x1000u
#define TXD_GROUP_SLOT_STRIDE   0x400u
#define TXD_GROUP_STRIDE        0x40u
#define TXD_REG_GROUP(slot, group) \
  (TXD_REG_GROUP_BASE + TXD_GROUP_SLOT_STRIDE * (unsigned)(slot) + \
   TXD_GROUP_STRIDE * (unsigned)(group))
#define TXD_GD_TBL_BASE_LO      0x00u
#define TXD_GD_TBL_BASE_HI      0x04u
#define TXD_GD_TBL_CFG          0x08u
#define TXD_GD_START_STATE      0x0Cu
#define TXD_GD_CLASS_MAP_LO     0x10u
#define TXD_GD_CLASS_MAP_HI     0x14u
#define TXD_GD_MATCH_BASE_LO    0x18u
#define TXD_GD_MATCH_BASE_HI    0x1Cu
#define TXD_GD_HOT_KEY          0x20u
#define TXD_GD_HOT_STATE        0x24u

/* HOT_KEY and HOT_STATE fields */
#define TXD_HOT_KEY_MASK        0x3Fu
#define TXD_HOT_KEY_SHIFT(row)  (8u * (unsigned)(row))
#define TXD_HOT_KEY_RESET(slot, group, row) \
  (4u * (unsigned)(group) + 2u * (unsigned)(row) + (unsigned)(slot))
#define TXD_HOT_STATE_MASK      0x00FFFFFFu
#define TXD_HOT_STATE_VALID     (1u << 31)

/* Profile table of a slot */
#define TXD_NUM_PROFILES        64u
#define TXD_REG_PROFILE_BASE    0x2000u
#define TXD_PROFILE_SLOT_STRIDE 0x100u
#define TXD_REG_PROFILE(slot, profile) \
  (TXD_REG_PROFILE_BASE + TXD_PROFILE_SLOT_STRIDE * (unsigned)(slot) + \
   4u * (unsigned)(profile))

/* ID */
#define TXD_ID_VALUE            0x54584401u

/* CONFIG fields */
#define TXD_CONFIG_CLUSTERS_SHIFT   0u
#define TXD_CONFIG_CLUSTERS_MASK    0x000000FFu
#define TXD_CONFIG_LANES_SHIFT      8u
#define TXD_CONFIG_LANES_MASK       0x0000FF00u
#define TXD_CONFIG_L2_BANK_LOG_SHIFT 16u
#define TXD_CONFIG_L2_BANK_LOG_MASK 0x00FF0000u
#define TXD_CONFIG_CTX_LOG_SHIFT    24u
#define TXD_CONFIG_CTX_LOG_MASK     0xFF000000u

/* STATUS fields */
#define TXD_ST_READY_SHIFT          0u
#define TXD_ST_READY_MASK           0x00000001u
#define TXD_ST_ACTIVE_VALID_SHIFT   1u
#define TXD_ST_ACTIVE_VALID_MASK    0x00000002u
#define TXD_ST_ACTIVE_SLOT_SHIFT    2u
#define TXD_ST_ACTIVE_SLOT_MASK     0x00000004u
#define TXD_ST_SLOT0_STATE_SHIFT    3u
#define TXD_ST_SLOT0_STATE_MASK     0x00000018u
#define TXD_ST_SLOT1_STATE_SHIFT    5u
#define TXD_ST_SLOT1_STATE_MASK     0x00000060u
#define TXD_ST_COMMIT_BUSY_SHIFT    7u
#define TXD_ST_COMMIT_BUSY_MASK     0x00000080u
#define TXD_ST_INPUT_OPEN_SHIFT     8u
#define TXD_ST_INPUT_OPEN_MASK      0x00000100u
#define TXD_ST_COMMIT_ERR_SHIFT     9u
#define TXD_ST_COMMIT_ERR_MASK      0x00000200u
#define TXD_ST_CTX_CLEAR_BUSY_SHIFT 10u
#define TXD_ST_CTX_CLEAR_BUSY_MASK  0x00000400u
#define TXD_ST_RELOAD_BUSY_SHIFT    11u
#define TXD_ST_RELOAD_BUSY_MASK     0x00000800u

/* Slot states in STATUS */
#define TXD_SLOT_FREE           0u
#define TXD_SLOT_LOADING        1u
#define TXD_SLOT_ACTIVE         2u
#define TXD_SLOT_RETIRING       3u

/* EPOCH and SLOT_EPOCH fields */
#define TXD_EPOCH_SHIFT             0u
#define TXD_EPOCH_MASK              0x0000FFFFu
#define TXD_SLOT_EPOCH0_SHIFT       0u
#define TXD_SLOT_EPOCH0_MASK        0x0000FFFFu
#define TXD_SLOT_EPOCH1_SHIFT       16u
#define TXD_SLOT_EPOCH1_MASK        0xFFFF0000u

/* COMMIT fields */
#define TXD_COMMIT_SLOT_SHIFT       0u
#define TXD_COMMIT_SLOT_MASK        0x00000001u

/* INT_STATUS and INT_ENABLE bits */
#define TXD_INT_COMMIT_DONE     (1u << 0)
#define TXD_INT_COMMIT_FAIL     (1u << 1)
#define TXD_INT_RETIRE          (1u << 2)
#define TXD_INT_TABLE_READ_ERR  (1u << 3)
#define TXD_INT_TABLE_ERR       (1u << 4)
#define TXD_INT_CTX_READ_ERR    (1u << 5)
#define TXD_INT_CTX_WRITE_ERR   (1u << 6)
#define TXD_INT_MALFORMED       (1u << 7)
#define TXD_INT_INVALID_CTX     (1u << 8)
#define TXD_INT_REG_ERR         (1u << 9)
#define TXD_INT_RING            (1u << 10)
#define TXD_INT_RING_ERR        (1u << 11)
#define TXD_INT_PARITY          (1u << 12)
#define TXD_INT_ALL_MASK        0x00001FFFu

/* WARP_CTRL fields */
#define TXD_WARP_THRESHOLD_SHIFT    0u
#define TXD_WARP_THRESHOLD_MASK     0x0000003Fu
#define TXD_OLDEST_BOUND_SHIFT      16u
#define TXD_OLDEST_BOUND_MASK       0xFFFF0000u

/* CTX_BASE and CTX_FLOWS fields */
#define TXD_CTX_BASE_LO_MASK        0xFFFFFFC0u
#define TXD_CTX_BASE_HI_MASK        0x000000FFu
#define TXD_CTX_FLOWS_SHIFT         0u
#define TXD_CTX_FLOWS_MASK          0x0000001Fu
#define TXD_CTX_FLOWS_MIN           1u
#define TXD_CTX_FLOWS_MAX           20u

/* ERR_FLOW fields */
#define TXD_ERR_FLOW_ID_SHIFT       0u
#define TXD_ERR_FLOW_ID_MASK        0x000FFFFFu
#define TXD_ERR_FLOW_VALID_SHIFT    31u
#define TXD_ERR_FLOW_VALID_MASK     0x80000000u

/* FLOW_ADJ fields */
#define TXD_FLOW_ADJ_SLOT_SHIFT     0u
#define TXD_FLOW_ADJ_SLOT_MASK      0x00000001u

/* PAR_CAPTURE and PAR_INJECT fields */
#define TXD_PAR_INDEX_SHIFT         0u
#define TXD_PAR_INDEX_MASK          0x0000FFFFu
#define TXD_PAR_LANE_SHIFT          16u
#define TXD_PAR_LANE_MASK           0x001F0000u
#define TXD_PAR_UNIT_SHIFT          21u
#define TXD_PAR_UNIT_MASK           0x00E00000u
#define TXD_PAR_KIND_SHIFT          24u
#define TXD_PAR_KIND_MASK           0x07000000u
#define TXD_PAR_WORD_MASK           0x07FFFFFFu
#define TXD_PAR_CAPTURE_VALID_MASK  0x80000000u
#define TXD_PAR_INJECT_DONE_MASK    0x40000000u
#define TXD_PAR_INJECT_ARMED_MASK   0x80000000u
#define TXD_PAR_WORD(kind, unit, lane, index) \
  (((unsigned)(kind) << TXD_PAR_KIND_SHIFT) | ((unsigned)(unit) << TXD_PAR_UNIT_SHIFT) | \
   ((unsigned)(lane) << TXD_PAR_LANE_SHIFT) | ((unsigned)(index) & TXD_PAR_INDEX_MASK))

/* Parity word index of each kind */
#define TXD_PAR_L1_INDEX(bank, ram_word, entry) \
  (((unsigned)(bank) << 8) | ((unsigned)(ram_word) << 4) | (unsigned)(entry))
#define TXD_PAR_L1_RAM_WORD(set, way) (((unsigned)(set) << 1) | (unsigned)(way))
#define TXD_PAR_HOT_INDEX(bank, slot, group, row) \
  (((unsigned)(bank) << 6) | ((unsigned)(slot) << 5) | ((unsigned)(group) << 1) | (unsigned)(row))
#define TXD_PAR_CLASS_INDEX(slot, group, byte) \
  (((unsigned)(slot) << 12) | ((unsigned)(group) << 8) | (unsigned)(byte))
#define TXD_PAR_L2_TAG_INDEX(set, way) (((unsigned)(set) << 2) | (unsigned)(way))
#define TXD_PAR_L2_DATA_INDEX(set, way, entry) \
  (((unsigned)(set) << 6) | ((unsigned)(way) << 4) | (unsigned)(entry))

/* Slot count fields */
#define TXD_SLOT_FLOWS_MASK         0x001FFFFFu
#define TXD_SLOT_SEGS_MASK          0x00000FFFu

/* Group descriptor fields */
#define TXD_GD_TBL_BASE_LO_MASK     0xFFFFFFFCu
#define TXD_GD_TBL_BASE_HI_MASK     0x000000FFu
#define TXD_GD_STATE_BITS_SHIFT     0u
#define TXD_GD_STATE_BITS_MASK      0x0000001Fu
#define TXD_GD_STATE_BITS_MIN       1u
#define TXD_GD_STATE_BITS_MAX       24u
#define TXD_GD_ROW_SHIFT_SHIFT      8u
#define TXD_GD_ROW_SHIFT_MASK       0x00000700u
#define TXD_GD_ROW_SHIFT_MAX        6u
#define TXD_GD_BASE_BANK_SHIFT      16u
#define TXD_GD_BASE_BANK_MASK       0x003F0000u
#define TXD_GD_START_STATE_MASK     0x00FFFFFFu
#define TXD_GD_CLASS_MAP_LO_MASK    0xFFFFFFC0u
#define TXD_GD_CLASS_MAP_HI_MASK    0x000000FFu
#define TXD_GD_MATCH_BASE_LO_MASK   0xFFFFFFFCu
#define TXD_GD_MATCH_BASE_HI_MASK   0x000000FFu

/* Rule IDs of match records and events */
#define TXD_RULE_ID_MAX             0xFFFEu
#define TXD_RULE_READ_ERROR         0xFFFFu

/* Profile fields */
#define TXD_PROFILE_GROUP_SHIFT(index) (4u * (unsigned)(index))
#define TXD_PROFILE_GROUP_MASK(index)  (0xFu << TXD_PROFILE_GROUP_SHIFT(index))
#define TXD_PROFILE_COUNT_SHIFT     16u
#define TXD_PROFILE_COUNT_MASK      0x00070000u
#define TXD_PROFILE_COUNT_MAX       4u

/* Reset values */
#define TXD_BYTE_LIMIT_RESET        0x00100000u
#define TXD_WARP_THRESHOLD_RESET    24u
#define TXD_OLDEST_BOUND_RESET      256u
#define TXD_WARP_CTRL_RESET         0x01000018u
#define TXD_CTX_FLOWS_RESET         20u
#define TXD_INT_ENABLE_RESET        0x00000000u
#define TXD_CTX_BASE_RESET          0x00000000u

/* Lookaside rings, in the variant window */
#define TXD_REG_SQ_BASE_LO      0x0200u
#define TXD_REG_SQ_BASE_HI      0x0204u
#define TXD_REG_SQ_SIZE         0x0208u
#define TXD_REG_SQ_TAIL         0x020Cu
#define TXD_REG_SQ_HEAD         0x0210u
#define TXD_REG_RING_STATUS     0x0214u
#define TXD_REG_CQ_BASE_LO      0x0220u
#define TXD_REG_CQ_BASE_HI      0x0224u
#define TXD_REG_CQ_SIZE         0x0228u
#define TXD_REG_CQ_HEAD         0x022Cu
#define TXD_REG_CQ_TAIL         0x0230u
#define TXD_REG_CQ_IRQ          0x0234u
#define TXD_REG_PAGES_FREE      0x0238u
#define TXD_REG_RING_CNT_BASE   0x0240u
#define TXD_REG_RING_CNT(index) (TXD_REG_RING_CNT_BASE + 4u * (unsigned)(index))
#define TXD_RING_CNT_DESC       0u
#define TXD_RING_CNT_DESC_ERR   1u
#define TXD_RING_CNT_PAYLOAD_ERR 2u
#define TXD_RING_CNT_RECORD_ERR 3u
#define TXD_RING_CNT_LEN_ERR    4u
#define TXD_RING_CNT_RECORDS    5u
#define TXD_NUM_RING_COUNTERS   6u

/* Ring register fields */
#define TXD_RING_BASE_LO_MASK       0xFFFFFFC0u
#define TXD_RING_BASE_HI_MASK       0x000000FFu
#define TXD_RING_SIZE_MASK          0x0000001Fu
#define TXD_RING_SIZE_MIN           4u
#define TXD_RING_SIZE_MAX           16u
#define TXD_RING_SIZE_RESET         4u
#define TXD_RING_IDX_MASK           0x0000FFFFu
#define TXD_CQ_TAIL_PHASE_SHIFT     16u
#define TXD_CQ_TAIL_PHASE_MASK      0x00010000u
#define TXD_RING_ST_IDLE_MASK       0x00000001u
#define TXD_RING_ST_SQ_STOPPED_MASK 0x00000002u
#define TXD_RING_ST_CQ_FULL_MASK    0x00000004u
#define TXD_CQ_IRQ_COUNT_SHIFT      0u
#define TXD_CQ_IRQ_COUNT_MASK       0x0000FFFFu
#define TXD_CQ_IRQ_WAIT_SHIFT       16u
#define TXD_CQ_IRQ_WAIT_MASK        0xFFFF0000u
#define TXD_CQ_IRQ_RESET            0x00000001u

/* Submission descriptor, 32 bytes, little-endian */
#define TXD_DESC_BYTES              32u
#define TXD_DESC_ADDR_MASK          0x000000FFFFFFFFFFull
#define TXD_DESC_LEN_LO_SHIFT       40u
#define TXD_DESC_LEN_HI_SHIFT       0u
#define TXD_DESC_LEN_MAX            65535u
#define TXD_DESC_FLOW_ID_SHIFT      8u
#define TXD_DESC_SVC_SHIFT          28u
#define TXD_DESC_FLOW_START         (1ull << 34)
#define TXD_DESC_FLOW_END           (1ull << 35)

struct txd_desc {
  unsigned long long addr_len;   /* [39:0] payload address, [63:40] length [23:0] */
  unsigned long long len_flow;   /* [7:0] length [31:24], [27:8] flow ID, [33:28] svc,
                                    [34] flow_start, [35] flow_end */
  unsigned long long cookie;
  unsigned long long reserved;
};

/* Completion record, 32 bytes, little-endian */
#define TXD_RECORD_BYTES            32u
#define TXD_REC_PHASE_MASK          0x1u
#define TXD_REC_SEGMENT_MASK        0x2u

/* Segment record fields in the upper 128 bits */
#define TXD_SEG_FLOW_ID_SHIFT       0u
#define TXD_SEG_FLOW_ID_MASK        0x00000000000FFFFFull
#define TXD_SEG_MATCH_COUNT_SHIFT   20u
#define TXD_SEG_MATCH_COUNT_MASK    0x0000000FFFF00000ull
#define TXD_SEG_ERR_MASK            (1ull << 36)
#define TXD_SEG_RESCAN_MASK         (1ull << 37)
#define TXD_SEG_LEN_ERR_MASK        (1ull << 38)
#define TXD_SEG_DMA_ERR_MASK        (1ull << 39)
#define TXD_SEG_EPOCH_SHIFT         40u
#define TXD_SEG_EPOCH_MASK          0x00FFFF0000000000ull
#define TXD_SEG_SLOT_MASK           (1ull << 56)

struct txd_record {
  unsigned long long flags;      /* [0] phase, [1] segment record */
  unsigned long long cookie;
  unsigned long long body_lo;    /* event record [63:0], or the segment fields */
  unsigned long long body_hi;    /* event record [127:64] */
};

#endif
