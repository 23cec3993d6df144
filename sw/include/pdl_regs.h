/* Porpoise-DCLS registers and reserved window. Hand-written; it matches the register map
 * of the frame and must be kept in step with rtl/pdl_regs.sv and rtl/pdl_pkg.sv. */
#ifndef PDL_REGS_H
#define PDL_REGS_H

/* APB register offsets */
#define PDL_REG_ID               0x000u
#define PDL_REG_VERSION          0x004u
#define PDL_REG_WIN_BASE         0x008u
#define PDL_REG_RESTORE_LO       0x00Cu
#define PDL_REG_RESTORE_HI       0x010u
#define PDL_REG_ELIGIBLE         0x014u
#define PDL_REG_JOIN_CFG         0x018u
#define PDL_REG_JOIN_CMD         0x01Cu
#define PDL_REG_JOIN_STATUS      0x020u
#define PDL_REG_GROUP_STATUS     0x024u
#define PDL_REG_GROUP0           0x028u
#define PDL_REG_GROUP1           0x02Cu
#define PDL_REG_GROUP(g)         (0x028u + 4u * (unsigned)(g))
#define PDL_REG_TIMER_BARRIER    0x030u
#define PDL_REG_TIMER_DRAIN      0x034u
#define PDL_REG_TIMER_RESET      0x038u
#define PDL_REG_TIMER_RELEASE    0x03Cu
#define PDL_REG_TIMER_EXIT       0x040u
#define PDL_REG_TIMER_QUIESCE    0x044u
#define PDL_REG_HEARTBEAT        0x048u
#define PDL_REG_CYCLE_LO         0x04Cu
#define PDL_REG_CYCLE_HI         0x050u
#define PDL_REG_ERR_STATUS       0x060u
#define PDL_REG_ERR_PORT         0x064u
#define PDL_REG_ERR_FIRST        0x068u
#define PDL_REG_ERR_STAMP_LO     0x06Cu
#define PDL_REG_ERR_STAMP_HI     0x070u
#define PDL_REG_SAFE_RELEASE     0x080u
#define PDL_REG_ISOLATED         0x084u
#define PDL_REG_ISO_RELEASE      0x088u
#define PDL_REG_SELFTEST_EXP_LO  0x08Cu
#define PDL_REG_SELFTEST_EXP_HI  0x090u
#define PDL_REG_SELFTEST_STATUS  0x094u
#define PDL_REG_CST_CTRL         0x0A0u
#define PDL_REG_CST_STATUS       0x0A4u
#define PDL_REG_FW_CTRL          0x0C0u
#define PDL_REG_FW_STATUS        0x0C4u
#define PDL_REG_REGION_BASE(n)   (0x100u + 16u * (unsigned)(n))
#define PDL_REG_REGION_LIMIT(n)  (0x104u + 16u * (unsigned)(n))
#define PDL_REG_REGION_CTRL(n)   (0x108u + 16u * (unsigned)(n))

#define PDL_NUM_CORES    4u
#define PDL_NUM_GROUPS   2u
#define PDL_NUM_REGIONS  16u

/* Fixed values */
#define PDL_ID_VALUE       0x50444C53u
#define PDL_VERSION_VALUE  0x00010000u

/* Reset values */
#define PDL_WIN_BASE_RESET      0x0FFFFFFFu
#define PDL_ELIGIBLE_RESET      0xFu
#define PDL_JOIN_CFG_RESET      0x2u
#define PDL_TIMER_RESET         1024u
#define PDL_HEARTBEAT_RESET     0u

/* Clamps: timer writes below PDL_TIMER_MIN store PDL_TIMER_MIN, heartbeat writes of
 * 1 to PDL_HEARTBEAT_MIN - 1 store PDL_HEARTBEAT_MIN */
#define PDL_TIMER_MIN      32u
#define PDL_HEARTBEAT_MIN  64u

/* WIN_BASE: window granule, address bits 39:12 */
#define PDL_WIN_BASE_SHIFT  0u
#define PDL_WIN_BASE_MASK   0x0FFFFFFFu

/* RESTORE_HI: restore vector bits 39:32 */
#define PDL_RESTORE_HI_MASK  0xFFu

/* ELIGIBLE */
#define PDL_ELIGIBLE_MASK  0xFu

/* JOIN_CFG */
#define PDL_JOIN_CFG_TRIGGER_SIZE_SHIFT  0u
#define PDL_JOIN_CFG_TRIGGER_SIZE_MASK   0x3u
#define PDL_JOIN_CFG_TRIGGER_EN_SHIFT    4u
#define PDL_JOIN_CFG_TRIGGER_EN_MASK     0x10u

/* JOIN_CMD */
#define PDL_JOIN_CMD_SIZE_SHIFT  0u
#define PDL_JOIN_CMD_SIZE_MASK   0x3u

/* JOIN_STATUS */
#define PDL_JOIN_STATUS_STATE_SHIFT     0u
#define PDL_JOIN_STATUS_STATE_MASK      0x3u
#define PDL_JOIN_STATUS_CALL_SHIFT      4u
#define PDL_JOIN_STATUS_CALL_MASK       0xF0u
#define PDL_JOIN_STATUS_ARRIVED_SHIFT   8u
#define PDL_JOIN_STATUS_ARRIVED_MASK    0xF00u
#define PDL_JOIN_STATUS_ACCEPTED_SHIFT  12u
#define PDL_JOIN_STATUS_ACCEPTED_MASK   0xF000u
#define PDL_JOIN_STATUS_SIZE_SHIFT      16u
#define PDL_JOIN_STATUS_SIZE_MASK       0x30000u
#define PDL_JOIN_STATUS_REFUSED_SHIFT   24u
#define PDL_JOIN_STATUS_REFUSED_MASK    0x1000000u
#define PDL_JOIN_STATUS_OPENED_SHIFT    25u
#define PDL_JOIN_STATUS_OPENED_MASK     0x2000000u

#define PDL_JOIN_IDLE     0u
#define PDL_JOIN_BARRIER  1u
#define PDL_JOIN_DRAIN    2u

/* GROUP_STATUS: one byte per core, core c at bits 8c+7:8c */
#define PDL_GROUP_STATUS_SHIFT(c)        (8u * (unsigned)(c))
#define PDL_GROUP_STATUS_MEMBER_MASK     0x01u
#define PDL_GROUP_STATUS_GROUP_ID_SHIFT  1u
#define PDL_GROUP_STATUS_GROUP_ID_MASK   0x02u
#define PDL_GROUP_STATUS_SLOT_SHIFT      2u
#define PDL_GROUP_STATUS_SLOT_MASK       0x0Cu
#define PDL_GROUP_STATUS_ISOLATED_MASK   0x10u
#define PDL_GROUP_STATUS_UNTESTED_MASK   0x20u
#define PDL_GROUP_STATUS_HELD_MASK       0x40u

/* GROUP0, GROUP1 */
#define PDL_GROUP_STATE_SHIFT    0u
#define PDL_GROUP_STATE_MASK     0x7u
#define PDL_GROUP_MEMBERS_SHIFT  4u
#define PDL_GROUP_MEMBERS_MASK   0xF0u
#define PDL_GROUP_SIZE_SHIFT     8u
#define PDL_GROUP_SIZE_MASK      0x300u
#define PDL_GROUP_PORT_SHIFT     12u
#define PDL_GROUP_PORT_MASK      0x3000u

#define PDL_GROUP_NONE     0u
#define PDL_GROUP_LOCKED   1u
#define PDL_GROUP_EXIT     2u
#define PDL_GROUP_QUIESCE  3u
#define PDL_GROUP_RESET    4u
#define PDL_GROUP_RELEASE  5u
#define PDL_GROUP_SAFE     6u

/* TIMER_* */
#define PDL_TIMER_LIMIT_MASK  0xFFFFu

/* CYCLE_HI and ERR_STAMP_HI: bits 47:32 */
#define PDL_HIGH16_MASK  0xFFFFu

/* Error sources, the bit numbers of ERR_STATUS */
#define PDL_ERR_MISMATCH       1u
#define PDL_ERR_OUTVOTE        2u
#define PDL_ERR_NO_MAJORITY    3u
#define PDL_ERR_PAR_DELAY      4u
#define PDL_ERR_PAR_BUFFER     5u
#define PDL_ERR_PAR_PORT       6u
#define PDL_ERR_BUF_INDEX      7u
#define PDL_ERR_RAIL           8u
#define PDL_ERR_CMP_CODE       9u
#define PDL_ERR_CTRL_COPY      10u
#define PDL_ERR_FW_PARITY      11u
#define PDL_ERR_FW_COPY        12u
#define PDL_ERR_SELFTEST       13u
#define PDL_ERR_CMP_SELFTEST   14u
#define PDL_ERR_TIMER_BARRIER  15u
#define PDL_ERR_TIMER_DRAIN    16u
#define PDL_ERR_TIMER_RESET    17u
#define PDL_ERR_TIMER_RELEASE  18u
#define PDL_ERR_TIMER_EXIT     19u
#define PDL_ERR_TIMER_QUIESCE  20u
#define PDL_ERR_HEARTBEAT      21u
#define PDL_ERR_JOIN_ABANDON   22u
#define PDL_ERR_STATUS_MASK    0x007FFFFEu

/* Sources reported on the availability pins; the others are integrity errors */
#define PDL_ERR_AVAILABILITY_MASK                                              \
  ((1u << PDL_ERR_NO_MAJORITY) | (1u << PDL_ERR_TIMER_BARRIER) |               \
   (1u << PDL_ERR_TIMER_DRAIN) | (1u << PDL_ERR_TIMER_RESET) |                 \
   (1u << PDL_ERR_TIMER_RELEASE) | (1u << PDL_ERR_TIMER_EXIT) |                \
   (1u << PDL_ERR_TIMER_QUIESCE) | (1u << PDL_ERR_HEARTBEAT) |                 \
   (1u << PDL_ERR_JOIN_ABANDON))

/* ERR_PORT */
#define PDL_ERR_PORT_INTEGRITY_SHIFT     0u
#define PDL_ERR_PORT_INTEGRITY_MASK      0xFu
#define PDL_ERR_PORT_AVAILABILITY_SHIFT  8u
#define PDL_ERR_PORT_AVAILABILITY_MASK   0xF00u

/* ERR_FIRST; writing PDL_ERR_FIRST_VALID_MASK re-arms the record */
#define PDL_ERR_FIRST_SOURCE_SHIFT  0u
#define PDL_ERR_FIRST_SOURCE_MASK   0x1Fu
#define PDL_ERR_FIRST_CORE_SHIFT    8u
#define PDL_ERR_FIRST_CORE_MASK     0x300u
#define PDL_ERR_FIRST_VALID_SHIFT   31u
#define PDL_ERR_FIRST_VALID_MASK    0x80000000u

/* SAFE_RELEASE */
#define PDL_SAFE_RELEASE_MASK  0x3u

/* ISOLATED and ISO_RELEASE */
#define PDL_ISOLATED_CORES_SHIFT    0u
#define PDL_ISOLATED_CORES_MASK     0xFu
#define PDL_ISOLATED_UNTESTED_SHIFT 8u
#define PDL_ISOLATED_UNTESTED_MASK  0xF00u
#define PDL_ISO_RELEASE_MASK        0xFu

/* SELFTEST_STATUS */
#define PDL_SELFTEST_STATUS_PASS_SHIFT  0u
#define PDL_SELFTEST_STATUS_PASS_MASK   0xFu
#define PDL_SELFTEST_STATUS_FAIL_SHIFT  8u
#define PDL_SELFTEST_STATUS_FAIL_MASK   0xF00u

/* CST_CTRL: entries are (0,1) (0,2) (0,3) (1,2) (1,3) (2,3); 6 and 7 are refused */
#define PDL_CST_CTRL_ENTRY_SHIFT  0u
#define PDL_CST_CTRL_ENTRY_MASK   0x7u
#define PDL_CST_CTRL_START_SHIFT  8u
#define PDL_CST_CTRL_START_MASK   0x100u
#define PDL_CST_NUM_ENTRIES       6u

/* CST_STATUS */
#define PDL_CST_STATUS_BUSY_MASK     0x1u
#define PDL_CST_STATUS_PASS_MASK     0x2u
#define PDL_CST_STATUS_FAIL_MASK     0x4u
#define PDL_CST_STATUS_REFUSED_MASK  0x8u

/* FW_CTRL and FW_STATUS */
#define PDL_FW_CTRL_PENDING_MASK         0x1u
#define PDL_FW_STATUS_PENDING_MASK       0x1u
#define PDL_FW_STATUS_PARITY_ERROR_MASK  0x2u

/* REGION_BASE, REGION_LIMIT: granules (address bits 39:12), limits inclusive */
#define PDL_REGION_GRANULE_MASK  0x0FFFFFFFu
#define PDL_REGION_CTRL_EN_MASK  0x1u
#define PDL_GRANULE_SHIFT        12u

/* Reserved window: offsets from the window base (WIN_BASE << 12) */
#define PDL_WIN_JOIN      0x000u
#define PDL_WIN_EXIT      0x008u
#define PDL_WIN_REQUEST   0x010u
#define PDL_WIN_STATUS    0x018u
#define PDL_WIN_SELFTEST  0x020u

/* JOIN and EXIT read data */
#define PDL_WIN_CODE_SUCCESS  0x0u
#define PDL_WIN_CODE_REJECT   0x1u
#define PDL_WIN_CODE_BUSY     0x2u

/* STATUS read word */
#define PDL_WIN_STATUS_CORE_SHIFT      0u
#define PDL_WIN_STATUS_CORE_MASK       0x3u
#define PDL_WIN_STATUS_SIZE_SHIFT      2u
#define PDL_WIN_STATUS_SIZE_MASK       0xCu
#define PDL_WIN_STATUS_GROUP_ID_SHIFT  4u
#define PDL_WIN_STATUS_GROUP_ID_MASK   0x10u
#define PDL_WIN_STATUS_SLOT_SHIFT      5u
#define PDL_WIN_STATUS_SLOT_MASK       0x60u
#define PDL_WIN_STATUS_ISOLATED_MASK   0x80u
#define PDL_WIN_STATUS_LOCKED_MASK     0x100u
#define PDL_WIN_STATUS_CALL_MASK       0x200u

#endif /* PDL_REGS_H */
