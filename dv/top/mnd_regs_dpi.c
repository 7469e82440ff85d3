/* ============================================================================
 * mnd_regs_dpi.c : register header values for the testbench
 * ============================================================================
 */

#include <string.h>

#include "../../sw/include/mnd_regs.h"

/* Some simulators compile this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* ============================================================================
 * Named values
 * ============================================================================
 */

struct mnd_named_value {
  const char *name;
  unsigned int value;
};

#define MND_ENTRY(name) {#name, (unsigned int)(name)}

static const struct mnd_named_value mnd_values[] = {
    MND_ENTRY(MND_ID_VALUE),
    MND_ENTRY(MND_VERSION_VALUE),
    MND_ENTRY(MND_ID),
    MND_ENTRY(MND_VERSION),
    MND_ENTRY(MND_BUILD),
    MND_ENTRY(MND_GEOMETRY),
    MND_ENTRY(MND_STATUS),
    MND_ENTRY(MND_CTRL),
    MND_ENTRY(MND_EPOCH_ADVANCE),
    MND_ENTRY(MND_COMMIT),
    MND_ENTRY(MND_IRQ_STATUS),
    MND_ENTRY(MND_IRQ_ENABLE),
    MND_ENTRY(MND_MAINT_CTRL),
    MND_ENTRY(MND_MAINT_BASE_LO),
    MND_ENTRY(MND_MAINT_BASE_HI),
    MND_ENTRY(MND_MAINT_LIMIT_LO),
    MND_ENTRY(MND_MAINT_LIMIT_HI),
    MND_ENTRY(MND_MAINT_SEL),
    MND_ENTRY(MND_REMAP_CTRL),
    MND_ENTRY(MND_ERRLOG_STATUS),
    MND_ENTRY(MND_ERRLOG_ADDR_LO),
    MND_ENTRY(MND_ERRLOG_ADDR_HI),
    MND_ENTRY(MND_BUILD_SLICES_SHIFT),
    MND_ENTRY(MND_BUILD_PORTS_SHIFT),
    MND_ENTRY(MND_BUILD_MEM_PORTS_SHIFT),
    MND_ENTRY(MND_BUILD_LOG2_SETS_SHIFT),
    MND_ENTRY(MND_BUILD_FIELD_MASK),
    MND_ENTRY(MND_GEOMETRY_WAYS_SHIFT),
    MND_ENTRY(MND_GEOMETRY_MSHRS_SHIFT),
    MND_ENTRY(MND_GEOMETRY_FIELD_MASK),
    MND_ENTRY(MND_STATUS_INIT_DONE),
    MND_ENTRY(MND_STATUS_DRAIN_BUSY),
    MND_ENTRY(MND_STATUS_REMAP_BUSY),
    MND_ENTRY(MND_STATUS_MAINT_BUSY),
    MND_ENTRY(MND_STATUS_POISON_FULL),
    MND_ENTRY(MND_STATUS_GEN),
    MND_ENTRY(MND_CTRL_PART_EN),
    MND_ENTRY(MND_IRQ_ERR_UNCORR),
    MND_ENTRY(MND_IRQ_LOST_DATA),
    MND_ENTRY(MND_IRQ_POISON_FULL),
    MND_ENTRY(MND_IRQ_MAINT_DONE),
    MND_ENTRY(MND_MAINT_CTRL_OP_SHIFT),
    MND_ENTRY(MND_MAINT_CTRL_OP_MASK),
    MND_ENTRY(MND_MAINT_CTRL_KIND_SHIFT),
    MND_ENTRY(MND_MAINT_CTRL_KIND_MASK),
    MND_ENTRY(MND_MAINT_CTRL_START),
    MND_ENTRY(MND_MAINT_SEL_PART_SHIFT),
    MND_ENTRY(MND_MAINT_SEL_PART_MASK),
    MND_ENTRY(MND_MAINT_SEL_WAY_SHIFT),
    MND_ENTRY(MND_MAINT_SEL_WAY_MASK),
    MND_ENTRY(MND_MAINT_SEL_SET_SHIFT),
    MND_ENTRY(MND_MAINT_SEL_SET_MASK),
    MND_ENTRY(MND_MAINT_SEL_SLICE_SHIFT),
    MND_ENTRY(MND_MAINT_SEL_SLICE_MASK),
    MND_ENTRY(MND_REMAP_CTRL_REGION_SHIFT),
    MND_ENTRY(MND_REMAP_CTRL_REGION_MASK),
    MND_ENTRY(MND_REMAP_CTRL_START),
    MND_ENTRY(MND_ERRLOG_VALID),
    MND_ENTRY(MND_ERRLOG_OVERFLOW),
    MND_ENTRY(MND_ERRLOG_KIND_SHIFT),
    MND_ENTRY(MND_ERRLOG_KIND_MASK),
    MND_ENTRY(MND_ERRLOG_SLICE_SHIFT),
    MND_ENTRY(MND_ERRLOG_SLICE_MASK),
    MND_ENTRY(MND_ERRLOG_PART_SHIFT),
    MND_ENTRY(MND_ERRLOG_PART_MASK),
    MND_ENTRY(MND_ERRLOG_WAY_SHIFT),
    MND_ENTRY(MND_ERRLOG_WAY_MASK),
    MND_ENTRY(MND_ERRLOG_SET_SHIFT),
    MND_ENTRY(MND_ERRLOG_SET_MASK),
    MND_ENTRY(MND_PARTITIONS),
    MND_ENTRY(MND_PART_BASE),
    MND_ENTRY(MND_PART_STRIDE),
    MND_ENTRY(MND_PART_WAY_MASK),
    MND_ENTRY(MND_PART_POLICY),
    MND_ENTRY(MND_PART_EPOCH_TIMER),
    MND_ENTRY(MND_PART_ACTIVE_WAY_MASK),
    MND_ENTRY(MND_PART_ACTIVE_POLICY),
    MND_ENTRY(MND_PART_EPOCH),
    MND_ENTRY(MND_POLICY_READ_ALLOC),
    MND_ENTRY(MND_POLICY_WRITE_ALLOC),
    MND_ENTRY(MND_POLICY_STASH_EN),
    MND_ENTRY(MND_POLICY_PROT_CAP_SHIFT),
    MND_ENTRY(MND_POLICY_PROT_CAP_MASK),
    MND_ENTRY(MND_POLICY_MAX_AGE_SHIFT),
    MND_ENTRY(MND_POLICY_MAX_AGE_MASK),
    MND_ENTRY(MND_POLICY_CLASS_SHIFT),
    MND_ENTRY(MND_POLICY_CLASS_MASK),
    MND_ENTRY(MND_CLASS_CRITICAL),
    MND_ENTRY(MND_CLASS_REALTIME),
    MND_ENTRY(MND_CLASS_BULK),
    MND_ENTRY(MND_PART_WAY_MASK_RESET),
    MND_ENTRY(MND_PART_POLICY_RESET),
    MND_ENTRY(MND_QOS_MAP_BASE),
    MND_ENTRY(MND_QOS_MAP_PORT_STRIDE),
    MND_ENTRY(MND_QOS_MAP_ENTRIES),
    MND_ENTRY(MND_QOS_MAP_ENTRIES_PER_REG),
    MND_ENTRY(MND_QOS_MAP_ENTRY_BITS),
    MND_ENTRY(MND_QOS_MAP_ENTRY_MASK),
    MND_ENTRY(MND_REGIONS),
    MND_ENTRY(MND_REGION_BASE),
    MND_ENTRY(MND_REGION_STRIDE),
    MND_ENTRY(MND_REGION_START),
    MND_ENTRY(MND_REGION_LIMIT),
    MND_ENTRY(MND_REGION_CTRL),
    MND_ENTRY(MND_REGION_ACTIVE_CTRL),
    MND_ENTRY(MND_REGION_PAGE_SHIFT),
    MND_ENTRY(MND_REGION_PAGE_MASK),
    MND_ENTRY(MND_REGION_CTRL_ENABLE),
    MND_ENTRY(MND_REGION_CTRL_PINNED),
    MND_ENTRY(MND_REGION_CTRL_SLICE_SHIFT),
    MND_ENTRY(MND_REGION_CTRL_SLICE_MASK),
    MND_ENTRY(MND_CNT_BASE),
    MND_ENTRY(MND_CNT_STRIDE),
    MND_ENTRY(MND_CNT_HIT),
    MND_ENTRY(MND_CNT_MISS),
    MND_ENTRY(MND_CNT_BYPASS),
    MND_ENTRY(MND_CNT_PROT_OVERFLOW),
    MND_ENTRY(MND_CNT_ERR_CORR),
    MND_ENTRY(MND_CNT_ERR_UNCORR),
    MND_ENTRY(MND_POISON_BASE),
    MND_ENTRY(MND_POISON_SLICE_STRIDE),
    MND_ENTRY(MND_POISON_ENTRY_STRIDE),
    MND_ENTRY(MND_POISON_ENTRIES),
    MND_ENTRY(MND_POISON_LO),
    MND_ENTRY(MND_POISON_HI),
    MND_ENTRY(MND_POISON_LO_VALID),
    MND_ENTRY(MND_APB_WINDOW),
};

/* Value of a macro by its name; *known is 0 for a name the header lacks */
unsigned int mnd_reg_value(const char *name, int *known) {
  size_t index;
  for (index = 0; index < sizeof(mnd_values) / sizeof(mnd_values[0]); index++) {
    if (strcmp(mnd_values[index].name, name) == 0) {
      *known = 1;
      return mnd_values[index].value;
    }
  }
  *known = 0;
  return 0;
}

/* ============================================================================
 * Address macros
 * ============================================================================
 */

unsigned int mnd_part_reg(int partition, int reg) { return MND_PART_REG(partition, reg); }

unsigned int mnd_qos_map_index(int partition_id, int qos) {
  return MND_QOS_MAP_INDEX(partition_id, qos);
}

unsigned int mnd_qos_map_reg(int port, int index) { return MND_QOS_MAP_REG(port, index); }

unsigned int mnd_qos_map_shift(int index) { return MND_QOS_MAP_SHIFT(index); }

unsigned int mnd_region_reg(int region, int reg) { return MND_REGION_REG(region, reg); }

unsigned int mnd_cnt_reg(int partition, int counter) { return MND_CNT_REG(partition, counter); }

unsigned int mnd_poison_reg(int slice, int entry, int reg) {
  return MND_POISON_REG(slice, entry, reg);
}

#ifdef __cplusplus
}
#endif
