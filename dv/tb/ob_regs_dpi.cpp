// Offsets and field masks of the register header, looked up by macro name for the testbench.
// A macro that the header does not define is reported as missing, so that the test fails.
#include <cstring>

#include "../../sw/ob_regs.h"

namespace {

struct HeaderItem {
  const char *name;
  long value;
};

#define OB_ITEM(m) {#m, static_cast<long>(m)}

const HeaderItem header_items[] = {
#ifdef OB_REG_ID
    OB_ITEM(OB_REG_ID),
#endif
#ifdef OB_REG_CONTROL
    OB_ITEM(OB_REG_CONTROL),
#endif
#ifdef OB_REG_STATUS
    OB_ITEM(OB_REG_STATUS),
#endif
#ifdef OB_REG_INST_COUNT
    OB_ITEM(OB_REG_INST_COUNT),
#endif
#ifdef OB_REG_DIR_INDEX
    OB_ITEM(OB_REG_DIR_INDEX),
#endif
#ifdef OB_REG_DIR_CTRL
    OB_ITEM(OB_REG_DIR_CTRL),
#endif
#ifdef OB_REG_DIR_BAND_LO
    OB_ITEM(OB_REG_DIR_BAND_LO),
#endif
#ifdef OB_REG_DIR_BAND_HI
    OB_ITEM(OB_REG_DIR_BAND_HI),
#endif
#ifdef OB_REG_DIR_TICK
    OB_ITEM(OB_REG_DIR_TICK),
#endif
#ifdef OB_REG_DIR_CMD
    OB_ITEM(OB_REG_DIR_CMD),
#endif
#ifdef OB_REG_DIR_STATUS
    OB_ITEM(OB_REG_DIR_STATUS),
#endif
#ifdef OB_REG_DIR_PENDING
    OB_ITEM(OB_REG_DIR_PENDING),
#endif
#ifdef OB_REG_RB_CTRL
    OB_ITEM(OB_REG_RB_CTRL),
#endif
#ifdef OB_REG_RB_BAND_LO
    OB_ITEM(OB_REG_RB_BAND_LO),
#endif
#ifdef OB_REG_RB_BAND_HI
    OB_ITEM(OB_REG_RB_BAND_HI),
#endif
#ifdef OB_REG_RB_TICK
    OB_ITEM(OB_REG_RB_TICK),
#endif
#ifdef OB_REG_EPOCH
    OB_ITEM(OB_REG_EPOCH),
#endif
#ifdef OB_REG_OCCUPANCY
    OB_ITEM(OB_REG_OCCUPANCY),
#endif
#ifdef OB_REG_FIFO_LEVEL
    OB_ITEM(OB_REG_FIFO_LEVEL),
#endif
#ifdef OB_REG_CAM_HWM
    OB_ITEM(OB_REG_CAM_HWM),
#endif
#ifdef OB_REG_FAULT
    OB_ITEM(OB_REG_FAULT),
#endif
#ifdef OB_REG_IRQ_STATUS
    OB_ITEM(OB_REG_IRQ_STATUS),
#endif
#ifdef OB_REG_IRQ_ENABLE
    OB_ITEM(OB_REG_IRQ_ENABLE),
#endif
#ifdef OB_REG_FAULT_COUNT
    OB_ITEM(OB_REG_FAULT_COUNT),
#endif
#ifdef OB_REG_SEQ_SYNC
    OB_ITEM(OB_REG_SEQ_SYNC),
#endif
#ifdef OB_REG_STALE_COUNT
    OB_ITEM(OB_REG_STALE_COUNT),
#endif
#ifdef OB_REG_COUNT_CLEAR
    OB_ITEM(OB_REG_COUNT_CLEAR),
#endif
#ifdef OB_REG_COUNT_HIGH
    OB_ITEM(OB_REG_COUNT_HIGH),
#endif
#ifdef OB_REG_ORDER_COUNT
    OB_ITEM(OB_REG_ORDER_COUNT),
#endif
#ifdef OB_REG_MIGR_STATUS
    OB_ITEM(OB_REG_MIGR_STATUS),
#endif
#ifdef OB_REG_MIGR_COUNT
    OB_ITEM(OB_REG_MIGR_COUNT),
#endif
#ifdef OB_REG_MIGR_WORST
    OB_ITEM(OB_REG_MIGR_WORST),
#endif
#ifdef OB_REG_RESCAN_STATUS
    OB_ITEM(OB_REG_RESCAN_STATUS),
#endif
#ifdef OB_REG_RESCAN_COUNT
    OB_ITEM(OB_REG_RESCAN_COUNT),
#endif
#ifdef OB_REG_RESCAN_ABORT
    OB_ITEM(OB_REG_RESCAN_ABORT),
#endif
#ifdef OB_ID_VALUE
    OB_ITEM(OB_ID_VALUE),
#endif
#ifdef OB_CONTROL_INTAKE_EN_MASK
    OB_ITEM(OB_CONTROL_INTAKE_EN_MASK),
#endif
#ifdef OB_CONTROL_BOOK_RESET_MASK
    OB_ITEM(OB_CONTROL_BOOK_RESET_MASK),
#endif
#ifdef OB_STATUS_INIT_DONE_MASK
    OB_ITEM(OB_STATUS_INIT_DONE_MASK),
#endif
#ifdef OB_STATUS_DIR_BUSY_MASK
    OB_ITEM(OB_STATUS_DIR_BUSY_MASK),
#endif
#ifdef OB_INST_COUNT_MASK
    OB_ITEM(OB_INST_COUNT_MASK),
#endif
#ifdef OB_INST_MAX
    OB_ITEM(OB_INST_MAX),
#endif
#ifdef OB_DIR_INDEX_MASK
    OB_ITEM(OB_DIR_INDEX_MASK),
#endif
#ifdef OB_DIR_CTRL_ENABLE_MASK
    OB_ITEM(OB_DIR_CTRL_ENABLE_MASK),
#endif
#ifdef OB_DIR_CTRL_HOT_MASK
    OB_ITEM(OB_DIR_CTRL_HOT_MASK),
#endif
#ifdef OB_DIR_CTRL_CHANNEL_MASK
    OB_ITEM(OB_DIR_CTRL_CHANNEL_MASK),
#endif
#ifdef OB_DIR_CTRL_CHANNEL_SHIFT
    OB_ITEM(OB_DIR_CTRL_CHANNEL_SHIFT),
#endif
#ifdef OB_DIR_CMD_COMMIT
    OB_ITEM(OB_DIR_CMD_COMMIT),
#endif
#ifdef OB_DIR_CMD_APPLY
    OB_ITEM(OB_DIR_CMD_APPLY),
#endif
#ifdef OB_DIR_CMD_READ
    OB_ITEM(OB_DIR_CMD_READ),
#endif
#ifdef OB_DIR_STATUS_BUSY_MASK
    OB_ITEM(OB_DIR_STATUS_BUSY_MASK),
#endif
#ifdef OB_DIR_STATUS_ERROR_MASK
    OB_ITEM(OB_DIR_STATUS_ERROR_MASK),
#endif
#ifdef OB_DIR_STATUS_ERROR_SHIFT
    OB_ITEM(OB_DIR_STATUS_ERROR_SHIFT),
#endif
#ifdef OB_DIR_STATUS_PENDING_MASK
    OB_ITEM(OB_DIR_STATUS_PENDING_MASK),
#endif
#ifdef OB_DIR_ERR_TICK_ZERO
    OB_ITEM(OB_DIR_ERR_TICK_ZERO),
#endif
#ifdef OB_DIR_ERR_INDEX
    OB_ITEM(OB_DIR_ERR_INDEX),
#endif
#ifdef OB_EPOCH_MASK
    OB_ITEM(OB_EPOCH_MASK),
#endif
#ifdef OB_OCCUPANCY_CAM_MASK
    OB_ITEM(OB_OCCUPANCY_CAM_MASK),
#endif
#ifdef OB_OCCUPANCY_PURGE_MASK
    OB_ITEM(OB_OCCUPANCY_PURGE_MASK),
#endif
#ifdef OB_OCCUPANCY_INFLIGHT_MASK
    OB_ITEM(OB_OCCUPANCY_INFLIGHT_MASK),
#endif
#ifdef OB_FIFO_LEVEL_NOW_MASK
    OB_ITEM(OB_FIFO_LEVEL_NOW_MASK),
#endif
#ifdef OB_FIFO_LEVEL_HIGH_MASK
    OB_ITEM(OB_FIFO_LEVEL_HIGH_MASK),
#endif
#ifdef OB_CAM_HWM_MASK
    OB_ITEM(OB_CAM_HWM_MASK),
#endif
#ifdef OB_FAULT_INST_MASK
    OB_ITEM(OB_FAULT_INST_MASK),
#endif
#ifdef OB_FAULT_VALID_MASK
    OB_ITEM(OB_FAULT_VALID_MASK),
#endif
#ifdef OB_FAULT_CAUSE_MASK
    OB_ITEM(OB_FAULT_CAUSE_MASK),
#endif
#ifdef OB_FAULT_LEVEL_OVER_MASK
    OB_ITEM(OB_FAULT_LEVEL_OVER_MASK),
#endif
#ifdef OB_FAULT_LEVEL_UNDER_MASK
    OB_ITEM(OB_FAULT_LEVEL_UNDER_MASK),
#endif
#ifdef OB_FAULT_BEYOND_OVER_MASK
    OB_ITEM(OB_FAULT_BEYOND_OVER_MASK),
#endif
#ifdef OB_FAULT_BEYOND_UNDER_MASK
    OB_ITEM(OB_FAULT_BEYOND_UNDER_MASK),
#endif
#ifdef OB_FAULT_DUP_KEY_MASK
    OB_ITEM(OB_FAULT_DUP_KEY_MASK),
#endif
#ifdef OB_IRQ_INTEGRITY_MASK
    OB_ITEM(OB_IRQ_INTEGRITY_MASK),
#endif
#ifdef OB_BIND_INST_MASK
    OB_ITEM(OB_BIND_INST_MASK),
#endif
#ifdef OB_BIND_BOUND_MASK
    OB_ITEM(OB_BIND_BOUND_MASK),
#endif
#ifdef OB_MIGR_STATUS_BUSY_MASK
    OB_ITEM(OB_MIGR_STATUS_BUSY_MASK),
#endif
#ifdef OB_MIGR_WORST_CYCLES_MASK
    OB_ITEM(OB_MIGR_WORST_CYCLES_MASK),
#endif
#ifdef OB_MIGR_WORST_STALL_MASK
    OB_ITEM(OB_MIGR_WORST_STALL_MASK),
#endif
#ifdef OB_SEQ_SYNC_MASK
    OB_ITEM(OB_SEQ_SYNC_MASK),
#endif
#ifdef OB_RESCAN_STATUS_BUSY_MASK
    OB_ITEM(OB_RESCAN_STATUS_BUSY_MASK),
#endif
#ifdef OB_RESCAN_STATUS_WAITING_MASK
    OB_ITEM(OB_RESCAN_STATUS_WAITING_MASK),
#endif
#ifdef OB_STALE_COUNT_MASK
    OB_ITEM(OB_STALE_COUNT_MASK),
#endif
#ifdef OB_COUNT_CLEAR_REJ_MASK
    OB_ITEM(OB_COUNT_CLEAR_REJ_MASK),
#endif
#ifdef OB_COUNT_CLEAR_ACC_MASK
    OB_ITEM(OB_COUNT_CLEAR_ACC_MASK),
#endif
#ifdef OB_COUNT_CLEAR_GAP_MASK
    OB_ITEM(OB_COUNT_CLEAR_GAP_MASK),
#endif
#ifdef OB_COUNT_CLEAR_FAULT_MASK
    OB_ITEM(OB_COUNT_CLEAR_FAULT_MASK),
#endif
#ifdef OB_COUNT_HIGH_MASK
    OB_ITEM(OB_COUNT_HIGH_MASK),
#endif
#ifdef OB_ORDER_COUNT_MASK
    OB_ITEM(OB_ORDER_COUNT_MASK),
#endif
#ifdef OB_REJ_BAD_TYPE
    OB_ITEM(OB_REJ_BAD_TYPE),
#endif
#ifdef OB_REJ_SEQ_STALE
    OB_ITEM(OB_REJ_SEQ_STALE),
#endif
#ifdef OB_REJ_BAD_INSTRUMENT
    OB_ITEM(OB_REJ_BAD_INSTRUMENT),
#endif
#ifdef OB_REJ_DISABLED
    OB_ITEM(OB_REJ_DISABLED),
#endif
#ifdef OB_REJ_PRICE_BAND
    OB_ITEM(OB_REJ_PRICE_BAND),
#endif
#ifdef OB_REJ_TICK
    OB_ITEM(OB_REJ_TICK),
#endif
#ifdef OB_REJ_BAD_QTY
    OB_ITEM(OB_REJ_BAD_QTY),
#endif
#ifdef OB_REJ_DUP_ORDER
    OB_ITEM(OB_REJ_DUP_ORDER),
#endif
#ifdef OB_REJ_UNKNOWN_ORDER
    OB_ITEM(OB_REJ_UNKNOWN_ORDER),
#endif
#ifdef OB_REJ_TABLE_FULL
    OB_ITEM(OB_REJ_TABLE_FULL),
#endif
#ifdef OB_REJ_SNAP_STATE
    OB_ITEM(OB_REJ_SNAP_STATE),
#endif
#ifdef OB_TYPE_ADD
    OB_ITEM(OB_TYPE_ADD),
#endif
#ifdef OB_TYPE_MODIFY
    OB_ITEM(OB_TYPE_MODIFY),
#endif
#ifdef OB_TYPE_EXECUTE
    OB_ITEM(OB_TYPE_EXECUTE),
#endif
#ifdef OB_TYPE_CANCEL
    OB_ITEM(OB_TYPE_CANCEL),
#endif
#ifdef OB_TYPE_DELETE
    OB_ITEM(OB_TYPE_DELETE),
#endif
#ifdef OB_TYPE_CLEAR
    OB_ITEM(OB_TYPE_CLEAR),
#endif
#ifdef OB_TYPE_SNAP_BEGIN
    OB_ITEM(OB_TYPE_SNAP_BEGIN),
#endif
#ifdef OB_TYPE_SNAP_LEVEL
    OB_ITEM(OB_TYPE_SNAP_LEVEL),
#endif
#ifdef OB_TYPE_SNAP_END
    OB_ITEM(OB_TYPE_SNAP_END),
#endif
#ifdef OB_TYPE_EPOCH
    OB_ITEM(OB_TYPE_EPOCH),
#endif
    {nullptr, 0}};

}  // namespace

// Value of a plain macro, or -1 with found low
extern "C" long long ob_header_value(const char *name, int *found) {
  for (const HeaderItem *item = header_items; item->name != nullptr; item++) {
    if (std::strcmp(item->name, name) == 0) {
      *found = 1;
      return item->value;
    }
  }
  *found = 0;
  return -1;
}

// Offset of one register of an indexed group (REJ_COUNT, BIND, SEQ_LAST, HASH_KEY, ACC_COUNT,
// GAP_COUNT), or -1 with found low
extern "C" long long ob_header_indexed(const char *name, int index, int *found) {
  *found = 1;
#ifdef OB_REG_REJ_COUNT
  if (std::strcmp(name, "OB_REG_REJ_COUNT") == 0) return OB_REG_REJ_COUNT(index);
#endif
#ifdef OB_REG_BIND
  if (std::strcmp(name, "OB_REG_BIND") == 0) return OB_REG_BIND(index);
#endif
#ifdef OB_REG_SEQ_LAST
  if (std::strcmp(name, "OB_REG_SEQ_LAST") == 0) return OB_REG_SEQ_LAST(index);
#endif
#ifdef OB_REG_HASH_KEY
  if (std::strcmp(name, "OB_REG_HASH_KEY") == 0) return OB_REG_HASH_KEY(index);
#endif
#ifdef OB_REG_ACC_COUNT
  if (std::strcmp(name, "OB_REG_ACC_COUNT") == 0) return OB_REG_ACC_COUNT(index);
#endif
#ifdef OB_REG_GAP_COUNT
  if (std::strcmp(name, "OB_REG_GAP_COUNT") == 0) return OB_REG_GAP_COUNT(index);
#endif
  *found = 0;
  return -1;
}
