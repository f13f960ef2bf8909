#ifndef OB_REGS_H
#define OB_REGS_H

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
#define OB_REG_FAULT         0x060u
#define OB_REG_IRQ_STATUS    0x064u
#define OB_REG_IRQ_ENABLE    0x068u
#define OB_REG_SEQ_SYNC      0x070u
#define OB_REG_REJ_COUNT(r)  (0x080u + 4u * ((r) - 1u))  /* r from 1 to 11 */
#define OB_REG_BIND(e)       (0x0C0u + 4u * (e))         /* e from 0 to 7 */
#define OB_REG_MIGR_STATUS   0x0E0u
#define OB_REG_MIGR_COUNT    0x0E4u
#define OB_REG_MIGR_WORST    0x0E8u                      /* a write clears it */
#define OB_REG_SEQ_LAST(c)   (0x100u + 4u * (c))         /* c from 0 to 15 */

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

/* FAULT */
#define OB_FAULT_INST_SHIFT          0
#define OB_FAULT_INST_MASK           0x0000FFFFu
#define OB_FAULT_VALID_SHIFT         31
#define OB_FAULT_VALID_MASK          0x80000000u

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

#endif
