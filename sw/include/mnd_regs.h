/* ============================================================================
 * mnd_regs.h : APB register map of the Minden-LLC cache
 * ============================================================================
 */

#ifndef MND_REGS_H
#define MND_REGS_H

/* Identification */
#define MND_ID_VALUE                 0x4D4E4443u
#define MND_VERSION_VALUE            0x00010000u

/* Global registers */
#define MND_ID                       0x0000u
#define MND_VERSION                  0x0004u
#define MND_BUILD                    0x0008u
#define MND_GEOMETRY                 0x000Cu
#define MND_STATUS                   0x0010u
#define MND_CTRL                     0x0014u
#define MND_EPOCH_ADVANCE            0x0018u
#define MND_COMMIT                   0x001Cu
#define MND_IRQ_STATUS               0x0020u
#define MND_IRQ_ENABLE               0x0024u
#define MND_MAINT_CTRL               0x0030u
#define MND_MAINT_BASE_LO            0x0034u
#define MND_MAINT_BASE_HI            0x0038u
#define MND_MAINT_LIMIT_LO           0x003Cu
#define MND_MAINT_LIMIT_HI           0x0040u
#define MND_MAINT_SEL                0x0044u
#define MND_REMAP_CTRL               0x0048u
#define MND_PF_DISABLE               0x004Cu
#define MND_ERRLOG_STATUS            0x0050u
#define MND_ERRLOG_ADDR_LO           0x0054u
#define MND_ERRLOG_ADDR_HI           0x0058u

/* MND_BUILD fields */
#define MND_BUILD_SLICES_SHIFT       0
#define MND_BUILD_PORTS_SHIFT        8
#define MND_BUILD_MEM_PORTS_SHIFT    16
#define MND_BUILD_LOG2_SETS_SHIFT    24
#define MND_BUILD_FIELD_MASK         0xFFu

/* MND_GEOMETRY fields */
#define MND_GEOMETRY_WAYS_SHIFT      0
#define MND_GEOMETRY_MSHRS_SHIFT     8
#define MND_GEOMETRY_FIELD_MASK      0xFFu

/* MND_STATUS fields */
#define MND_STATUS_INIT_DONE         (1u << 0)
#define MND_STATUS_DRAIN_BUSY        (1u << 1)
#define MND_STATUS_REMAP_BUSY        (1u << 2)
#define MND_STATUS_MAINT_BUSY        (1u << 3)
#define MND_STATUS_POISON_FULL       (1u << 4)
#define MND_STATUS_GEN               (1u << 5)

/* MND_CTRL fields */
#define MND_CTRL_PART_EN             (1u << 0)

/* MND_IRQ_STATUS and MND_IRQ_ENABLE fields */
#define MND_IRQ_ERR_UNCORR           (1u << 0)
#define MND_IRQ_LOST_DATA            (1u << 1)
#define MND_IRQ_POISON_FULL          (1u << 2)
#define MND_IRQ_MAINT_DONE           (1u << 3)
#define MND_IRQ_MEM_RESP             (1u << 4)

/* MND_MAINT_CTRL fields */
#define MND_MAINT_CTRL_OP_SHIFT      0
#define MND_MAINT_CTRL_OP_MASK       0x3u
#define MND_MAINT_OP_CLEAN           0u
#define MND_MAINT_OP_INVALIDATE      1u
#define MND_MAINT_OP_CLEAN_INV       2u
#define MND_MAINT_CTRL_KIND_SHIFT    2
#define MND_MAINT_CTRL_KIND_MASK     0x3u
#define MND_MAINT_KIND_RANGE         0u
#define MND_MAINT_KIND_PART          1u
#define MND_MAINT_KIND_SET_WAY       2u
#define MND_MAINT_CTRL_START         (1u << 31)
#define MND_MAINT_CTRL_BUSY          (1u << 31)

/* MND_MAINT_BASE and MND_MAINT_LIMIT address fields, line address bits */
#define MND_MAINT_ADDR_LO_MASK       0xFFFFFFC0u
#define MND_MAINT_ADDR_HI_MASK       0x000000FFu

/* MND_MAINT_SEL fields */
#define MND_MAINT_SEL_PART_SHIFT     0
#define MND_MAINT_SEL_PART_MASK      0x7u
#define MND_MAINT_SEL_WAY_SHIFT      4
#define MND_MAINT_SEL_WAY_MASK       0xFu
#define MND_MAINT_SEL_SET_SHIFT      16
#define MND_MAINT_SEL_SET_MASK       0x1FFu
#define MND_MAINT_SEL_SLICE_SHIFT    28
#define MND_MAINT_SEL_SLICE_MASK     0x7u

/* MND_REMAP_CTRL fields */
#define MND_REMAP_CTRL_REGION_SHIFT  0
#define MND_REMAP_CTRL_REGION_MASK   0xFu
#define MND_REMAP_CTRL_REFUSED       (1u << 30)
#define MND_REMAP_CTRL_START         (1u << 31)
#define MND_REMAP_CTRL_BUSY          (1u << 31)

/* MND_ERRLOG_STATUS fields */
#define MND_ERRLOG_VALID             (1u << 0)
#define MND_ERRLOG_OVERFLOW          (1u << 1)
#define MND_ERRLOG_KIND_SHIFT        4
#define MND_ERRLOG_KIND_MASK         0xFu
#define MND_ERRLOG_SLICE_SHIFT       8
#define MND_ERRLOG_SLICE_MASK        0x7u
#define MND_ERRLOG_PART_SHIFT        12
#define MND_ERRLOG_PART_MASK         0x7u
#define MND_ERRLOG_WAY_SHIFT         16
#define MND_ERRLOG_WAY_MASK          0xFu
#define MND_ERRLOG_SET_SHIFT         20
#define MND_ERRLOG_SET_MASK          0x1FFu

/* MND_ERRLOG_ADDR fields, line address bits */
#define MND_ERRLOG_ADDR_LO_MASK      0xFFFFFFC0u
#define MND_ERRLOG_ADDR_HI_MASK      0x000000FFu

/* Error kinds in MND_ERRLOG_STATUS */
#define MND_ERR_DATA_CORR            1u
#define MND_ERR_TAG_CORR             2u
#define MND_ERR_DATA_UNCORR_CLEAN    3u
#define MND_ERR_DATA_UNCORR_DIRTY    4u
#define MND_ERR_TAG_UNCORR           5u
#define MND_ERR_POISON_ENTER         6u
#define MND_ERR_POISON_FULL          7u
#define MND_ERR_FILL_RESP            8u
#define MND_ERR_WB_RESP              9u
#define MND_ERR_MERGE_LOST           10u
#define MND_ERR_MEM_RESP             11u

/* Partition settings, one block per partition */
#define MND_PARTITIONS               8u
#define MND_PART_BASE                0x0100u
#define MND_PART_STRIDE              0x0020u
#define MND_PART_WAY_MASK            0x00u
#define MND_PART_POLICY              0x04u
#define MND_PART_EPOCH_TIMER         0x08u
#define MND_PART_ACTIVE_WAY_MASK     0x0Cu
#define MND_PART_ACTIVE_POLICY       0x10u
#define MND_PART_EPOCH               0x14u
#define MND_PART_PREFETCH            0x18u
#define MND_PART_ACTIVE_PREFETCH     0x1Cu
#define MND_PART_REG(p, r)           (MND_PART_BASE + (p) * MND_PART_STRIDE + (r))

/* MND_PART_EPOCH field */
#define MND_EPOCH_COUNT_SHIFT        0
#define MND_EPOCH_COUNT_MASK         0xFFFFu

/* MND_PART_POLICY fields */
#define MND_POLICY_READ_ALLOC        (1u << 0)
#define MND_POLICY_WRITE_ALLOC       (1u << 1)
#define MND_POLICY_STASH_EN          (1u << 2)
#define MND_POLICY_PROT_CAP_SHIFT    4
#define MND_POLICY_PROT_CAP_MASK     0xFu
#define MND_POLICY_MAX_AGE_SHIFT     8
#define MND_POLICY_MAX_AGE_MASK      0xFu
#define MND_POLICY_CLASS_SHIFT       12
#define MND_POLICY_CLASS_MASK        0x3u
#define MND_CLASS_CRITICAL           0u
#define MND_CLASS_REALTIME           1u
#define MND_CLASS_BULK               2u

/* MND_PART_PREFETCH fields, DISTANCE in lines from 1 to 32 */
#define MND_PREFETCH_ENABLE          (1u << 0)
#define MND_PREFETCH_DISTANCE_SHIFT  8
#define MND_PREFETCH_DISTANCE_MASK   0x3Fu
#define MND_PREFETCH_DISTANCE_MAX    32u

/* Reset values of the partition settings */
#define MND_PART_WAY_MASK_RESET      0x0000FFFFu
#define MND_PART_POLICY_RESET        (MND_POLICY_READ_ALLOC | MND_POLICY_WRITE_ALLOC | \
                                      (MND_CLASS_BULK << MND_POLICY_CLASS_SHIFT))
#define MND_PART_PREFETCH_RESET      (MND_PREFETCH_DISTANCE_MAX << MND_PREFETCH_DISTANCE_SHIFT)

/* QoS map: entry {partition ID, AxQOS} holds a partition, eight entries a word */
#define MND_QOS_MAP_BASE             0x0200u
#define MND_QOS_MAP_PORT_STRIDE      0x0040u
#define MND_QOS_MAP_ENTRIES          128u
#define MND_QOS_MAP_ENTRIES_PER_REG  8u
#define MND_QOS_MAP_ENTRY_BITS       4u
#define MND_QOS_MAP_ENTRY_MASK       0x7u
#define MND_QOS_MAP_INDEX(pid, qos)  (((pid) << 4) | (qos))
#define MND_QOS_MAP_REG(port, index) \
  (MND_QOS_MAP_BASE + (port) * MND_QOS_MAP_PORT_STRIDE + ((index) / MND_QOS_MAP_ENTRIES_PER_REG) * 4u)
#define MND_QOS_MAP_SHIFT(index)     (((index) % MND_QOS_MAP_ENTRIES_PER_REG) * MND_QOS_MAP_ENTRY_BITS)

/* Region table, shadow entries applied by the remap sequence */
#define MND_REGIONS                  16u
#define MND_REGION_BASE              0x0300u
#define MND_REGION_STRIDE            0x0010u
#define MND_REGION_START             0x0u
#define MND_REGION_LIMIT             0x4u
#define MND_REGION_CTRL              0x8u
#define MND_REGION_ACTIVE_CTRL       0xCu
#define MND_REGION_REG(r, reg)       (MND_REGION_BASE + (r) * MND_REGION_STRIDE + (reg))
#define MND_REGION_PAGE_SHIFT        12
#define MND_REGION_PAGE_MASK         0x0FFFFFFFu
#define MND_REGION_CTRL_ENABLE       (1u << 0)
#define MND_REGION_CTRL_PINNED       (1u << 1)
#define MND_REGION_CTRL_SLICE_SHIFT  4
#define MND_REGION_CTRL_SLICE_MASK   0x7u

/* Per-partition counters, saturating, cleared by a secure write */
#define MND_CNT_BASE                 0x0400u
#define MND_CNT_STRIDE               0x0020u
#define MND_CNT_HIT                  0x00u
#define MND_CNT_MISS                 0x04u
#define MND_CNT_BYPASS               0x08u
#define MND_CNT_PROT_OVERFLOW        0x0Cu
#define MND_CNT_ERR_CORR             0x10u
#define MND_CNT_ERR_UNCORR           0x14u
#define MND_CNT_REG(p, c)            (MND_CNT_BASE + (p) * MND_CNT_STRIDE + (c))

/* Poison table, four entries a slice */
#define MND_POISON_BASE              0x0500u
#define MND_POISON_SLICE_STRIDE      0x0020u
#define MND_POISON_ENTRY_STRIDE      0x0008u
#define MND_POISON_ENTRIES           4u
#define MND_POISON_LO                0x0u
#define MND_POISON_HI                0x4u
#define MND_POISON_REG(s, e, r)      \
  (MND_POISON_BASE + (s) * MND_POISON_SLICE_STRIDE + (e) * MND_POISON_ENTRY_STRIDE + (r))
#define MND_POISON_LO_VALID          (1u << 0)
#define MND_POISON_LO_ADDR_MASK      0xFFFFFFC0u
#define MND_POISON_HI_ADDR_MASK      0x000000FFu

/* Per-partition prefetch counters, saturating, cleared by a secure write */
#define MND_PF_CNT_BASE              0x0600u
#define MND_PF_CNT_STRIDE            0x0020u
#define MND_PF_CNT_ISSUED            0x00u
#define MND_PF_CNT_PRESENT           0x04u
#define MND_PF_CNT_FILLED            0x08u
#define MND_PF_CNT_DROPPED           0x0Cu
#define MND_PF_CNT_USEFUL            0x10u
#define MND_PF_CNT_REG(p, c)         (MND_PF_CNT_BASE + (p) * MND_PF_CNT_STRIDE + (c))

/* Window size */
#define MND_APB_WINDOW               0x0700u

#endif
