#ifndef OB_REGS_H
#define OB_REGS_H

#include <stdint.h>

/* Register offsets */
#define OB_REG_ID            0x000u
#define OB_REG_CONTROL       0x004u
#define OB_REG_STATUS        0x008u
#define OB_REG_INST_COUNT    0x00Cu
#define OB_REG_HASH_KEY0     0x010u
#define OB_REG_HASH_KEY1     0x014u
#define OB_REG_HASH_KEY2     0x018u
#define OB_REG_HASH_KEY3     0x01Cu
#define OB_REG_HASH_KEY(n)   (OB_REG_HASH_KEY0 + 4u * (n))
#define OB_REG_DIR_INDEX     0x020u
#define OB_REG_DIR_CTRL      0x024u
#define OB_REG_DIR_BAND_LO   0x028u
#define OB_REG_DIR_BAND_HI   0x02Cu
#define OB_REG_DIR_TICK      0x030u
#define OB_REG_DIR_CMD       0x034u
#define OB_REG_DIR_STATUS    0x038u
#define OB_REG_DIR_PENDING   0x03Cu
#define OB_REG_RB_CTRL       0x040u
#define OB_REG_RB_BAND_LO    0x044u
#define OB_REG_RB_BAND_HI    0x048u
#define OB_REG_RB_TICK       0x04Cu
#define OB_REG_EPOCH         0x050u
#define OB_REG_OCCUPANCY     0x054u
#define OB_REG_FIFO_LEVEL    0x058u
#define OB_REG_CAM_HWM       0x05Cu
#define OB_REG_FAULT         0x060u
#define OB_REG_IRQ_STATUS    0x064u
#define OB_REG_IRQ_ENABLE    0x068u
#define OB_REG_FAULT_COUNT   0x06Cu
#define OB_REG_SEQ_SYNC      0x070u
#define OB_REG_STALE_COUNT   0x074u
#define OB_REG_COUNT_CLEAR   0x078u                      /* write only */
#define OB_REG_COUNT_HIGH    0x07Cu
#define OB_REG_REJ_COUNT(r)  (0x080u + 4u * ((r) - 1u))  /* r from 1 to 11 */
#define OB_REG_ORDER_COUNT   0x0ACu
#define OB_REG_BIND(e)       (0x0C0u + 4u * (e))         /* e from 0 to 7 */
#define OB_REG_MIGR_STATUS   0x0E0u
#define OB_REG_MIGR_COUNT    0x0E4u
#define OB_REG_MIGR_WORST    0x0E8u                      /* a write clears it */
#define OB_REG_SEQ_LAST(c)   (0x100u + 4u * (c))         /* c from 0 to 15 */
#define OB_REG_ACC_COUNT(t)  (0x140u + 4u * ((t) - 1u))  /* t from 1 to 10, low word */
#define OB_REG_GAP_COUNT(c)  (0x180u + 4u * (c))         /* c from 0 to 15 */

#define OB_REG_RESCAN_STATUS 0x0F0u
#define OB_REG_RESCAN_COUNT  0x0F4u
#define OB_REG_RESCAN_ABORT  0x0F8u

#define OB_ID_VALUE          0x4F420100u

/* CONTROL */
#define OB_CONTROL_INTAKE_EN_SHIFT   0
#define OB_CONTROL_INTAKE_EN_MASK    0x00000001u
#define OB_CONTROL_BOOK_RESET_SHIFT  1
#define OB_CONTROL_BOOK_RESET_MASK   0x00000002u

/* STATUS */
#define OB_STATUS_INIT_DONE_SHIFT    0
#define OB_STATUS_INIT_DONE_MASK     0x00000001u
#define OB_STATUS_DIR_BUSY_SHIFT     1
#define OB_STATUS_DIR_BUSY_MASK      0x00000002u

/* INST_COUNT and DIR_INDEX */
#define OB_INST_COUNT_MASK           0x0000FFFFu
#define OB_INST_MAX                  2048u
#define OB_DIR_INDEX_MASK            0x0000FFFFu

/* DIR_CTRL and RB_CTRL */
#define OB_DIR_CTRL_ENABLE_SHIFT     0
#define OB_DIR_CTRL_ENABLE_MASK      0x00000001u
#define OB_DIR_CTRL_HOT_SHIFT        1
#define OB_DIR_CTRL_HOT_MASK         0x00000002u
#define OB_DIR_CTRL_CHANNEL_SHIFT    4
#define OB_DIR_CTRL_CHANNEL_MASK     0x000000F0u

/* DIR_CMD */
#define OB_DIR_CMD_COMMIT            1u
#define OB_DIR_CMD_APPLY             2u
#define OB_DIR_CMD_READ              4u

/* DIR_STATUS */
#define OB_DIR_STATUS_BUSY_SHIFT     0
#define OB_DIR_STATUS_BUSY_MASK      0x00000001u
#define OB_DIR_STATUS_ERROR_SHIFT    4
#define OB_DIR_STATUS_ERROR_MASK     0x000000F0u
#define OB_DIR_STATUS_PENDING_SHIFT  8
#define OB_DIR_STATUS_PENDING_MASK   0x00000100u

/* DIR_STATUS.ERROR codes */
#define OB_DIR_ERR_NONE              0u
#define OB_DIR_ERR_TICK_ZERO         1u
#define OB_DIR_ERR_HOT_COUNT         2u
#define OB_DIR_ERR_APPLY_INTAKE      3u
#define OB_DIR_ERR_INDEX             4u
#define OB_DIR_ERR_BUSY              5u

/* EPOCH */
#define OB_EPOCH_MASK                0x0000FFFFu

/* OCCUPANCY */
#define OB_OCCUPANCY_CAM_SHIFT       0u
#define OB_OCCUPANCY_CAM_MASK        0x000001FFu
#define OB_OCCUPANCY_PURGE_SHIFT     16u
#define OB_OCCUPANCY_PURGE_MASK      0x007F0000u
#define OB_OCCUPANCY_INFLIGHT_SHIFT  24u
#define OB_OCCUPANCY_INFLIGHT_MASK   0xFF000000u

/* FIFO_LEVEL (a write of any value sets HIGH to the present level) */
#define OB_FIFO_LEVEL_NOW_SHIFT      0u
#define OB_FIFO_LEVEL_NOW_MASK       0x000003FFu
#define OB_FIFO_LEVEL_HIGH_SHIFT     16u
#define OB_FIFO_LEVEL_HIGH_MASK      0x03FF0000u

/* CAM_HWM (a write of any value sets it to the present CAM occupancy) */
#define OB_CAM_HWM_SHIFT             0u
#define OB_CAM_HWM_MASK              0x000001FFu

/* FAULT */
#define OB_FAULT_INST_SHIFT          0
#define OB_FAULT_INST_MASK           0x0000FFFFu
#define OB_FAULT_CAUSE_SHIFT         16
#define OB_FAULT_CAUSE_MASK          0x001F0000u
#define OB_FAULT_VALID_SHIFT         31
#define OB_FAULT_VALID_MASK          0x80000000u

/* FAULT.CAUSE bits, as positions in FAULT */
#define OB_FAULT_LEVEL_OVER_SHIFT    16
#define OB_FAULT_LEVEL_OVER_MASK     0x00010000u
#define OB_FAULT_LEVEL_UNDER_SHIFT   17
#define OB_FAULT_LEVEL_UNDER_MASK    0x00020000u
#define OB_FAULT_BEYOND_OVER_SHIFT   18
#define OB_FAULT_BEYOND_OVER_MASK    0x00040000u
#define OB_FAULT_BEYOND_UNDER_SHIFT  19
#define OB_FAULT_BEYOND_UNDER_MASK   0x00080000u
#define OB_FAULT_DUP_KEY_SHIFT       20
#define OB_FAULT_DUP_KEY_MASK        0x00100000u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define OB_IRQ_INTEGRITY_SHIFT       0
#define OB_IRQ_INTEGRITY_MASK        0x00000001u

/* BIND */
#define OB_BIND_INST_SHIFT           0
#define OB_BIND_INST_MASK            0x0000FFFFu
#define OB_BIND_BOUND_SHIFT          31
#define OB_BIND_BOUND_MASK           0x80000000u
#define OB_HOT_ENGINES               8u  /* full configuration */

/* MIGR_STATUS */
#define OB_MIGR_STATUS_BUSY_SHIFT    0
#define OB_MIGR_STATUS_BUSY_MASK     0x00000001u

/* MIGR_WORST, each field saturating at 65,535 */
#define OB_MIGR_WORST_CYCLES_SHIFT   0
#define OB_MIGR_WORST_CYCLES_MASK    0x0000FFFFu
#define OB_MIGR_WORST_STALL_SHIFT    16
#define OB_MIGR_WORST_STALL_MASK     0xFFFF0000u

/* STALE_COUNT */
#define OB_STALE_COUNT_MASK          0x00000FFFu

/* COUNT_CLEAR, a 1 clears the group */
#define OB_COUNT_CLEAR_REJ_SHIFT     0
#define OB_COUNT_CLEAR_REJ_MASK      0x00000001u
#define OB_COUNT_CLEAR_ACC_SHIFT     1
#define OB_COUNT_CLEAR_ACC_MASK      0x00000002u
#define OB_COUNT_CLEAR_GAP_SHIFT     2
#define OB_COUNT_CLEAR_GAP_MASK      0x00000004u
#define OB_COUNT_CLEAR_FAULT_SHIFT   3
#define OB_COUNT_CLEAR_FAULT_MASK    0x00000008u

/* COUNT_HIGH, bits 47:32 of the ACC_COUNT whose low word was read last */
#define OB_COUNT_HIGH_MASK           0x0000FFFFu
#define OB_ACC_COUNT_BITS            48u

/* ORDER_COUNT */
#define OB_ORDER_COUNT_MASK          0x0007FFFFu

/* SEQ_SYNC */
#define OB_SEQ_SYNC_MASK             0x0000FFFFu
#define OB_SEQ_CHANNELS              16u

/* Reject reasons, the index r of OB_REG_REJ_COUNT(r) */
#define OB_REJ_BAD_TYPE              1u
#define OB_REJ_SEQ_STALE             2u
#define OB_REJ_BAD_INSTRUMENT        3u
#define OB_REJ_DISABLED              4u
#define OB_REJ_PRICE_BAND            5u
#define OB_REJ_TICK                  6u
#define OB_REJ_BAD_QTY               7u
#define OB_REJ_DUP_ORDER             8u
#define OB_REJ_UNKNOWN_ORDER         9u
#define OB_REJ_TABLE_FULL            10u
#define OB_REJ_SNAP_STATE            11u
#define OB_REJ_REASONS               11u

/* Message types, the index t of OB_REG_ACC_COUNT(t) */
#define OB_TYPE_ADD                  1u
#define OB_TYPE_MODIFY               2u
#define OB_TYPE_EXECUTE              3u
#define OB_TYPE_CANCEL               4u
#define OB_TYPE_DELETE               5u
#define OB_TYPE_CLEAR                6u
#define OB_TYPE_SNAP_BEGIN           7u
#define OB_TYPE_SNAP_LEVEL           8u
#define OB_TYPE_SNAP_END             9u
#define OB_TYPE_EPOCH                10u
#define OB_TYPES                     10u

/* RESCAN_STATUS */
#define OB_RESCAN_STATUS_BUSY_SHIFT     0
#define OB_RESCAN_STATUS_BUSY_MASK      0x00000001u
#define OB_RESCAN_STATUS_WAITING_SHIFT  16
#define OB_RESCAN_STATUS_WAITING_MASK   0x0FFF0000u

/* A 48-bit accepted count read without tearing: low word first, then the
   high bits that the low-word read took into COUNT_HIGH. */
static inline uint64_t ob_acc_count_read(uint32_t (*read32)(uint32_t offset), uint32_t type)
{
  uint64_t low = read32(OB_REG_ACC_COUNT(type));
  uint64_t high = read32(OB_REG_COUNT_HIGH) & OB_COUNT_HIGH_MASK;
  return (high << 32) | low;
}

#endif
