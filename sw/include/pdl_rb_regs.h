/* Porpoise-DCLS rollback unit registers and window. Hand-written; it matches the register
 * map of the rollback unit and must be kept in step with rtl/pdl_rb_pkg.sv. */
#ifndef PDL_RB_REGS_H
#define PDL_RB_REGS_H

/* APB register offsets */
#define PDL_RB_REG_ID              0x000u
#define PDL_RB_REG_VERSION         0x004u
#define PDL_RB_REG_CTRL            0x008u
#define PDL_RB_REG_WIN_BASE        0x00Cu
#define PDL_RB_REG_VECTOR_LO       0x010u
#define PDL_RB_REG_VECTOR_HI       0x014u
#define PDL_RB_REG_ROLLBACK_LIMIT  0x018u
#define PDL_RB_REG_EPOCH           0x01Cu
#define PDL_RB_REG_IRQ_ENABLE      0x020u
#define PDL_RB_REG_IRQ_STATUS      0x024u
#define PDL_RB_REG_COMMITS         0x030u
#define PDL_RB_REG_ROLLBACKS       0x034u
#define PDL_RB_REG_OVERFLOWS       0x038u
#define PDL_RB_REG_BUS_ERR_LO      0x040u
#define PDL_RB_REG_BUS_ERR_HI      0x044u
#define PDL_RB_REG_BUS_ERR_INFO    0x048u
#define PDL_RB_REG_ERR_STATUS      0x050u
#define PDL_RB_REG_ERR_FIRST       0x054u
#define PDL_RB_REG_ERR_STAMP_LO    0x058u
#define PDL_RB_REG_ERR_STAMP_HI    0x05Cu
#define PDL_RB_REG_CYCLE_LO        0x060u
#define PDL_RB_REG_CYCLE_HI        0x064u

/* Fixed values */
#define PDL_RB_ID_VALUE       0x50445242u
#define PDL_RB_VERSION_VALUE  0x00010000u

/* Reset values */
#define PDL_RB_CTRL_RESET            0x20u
#define PDL_RB_WIN_BASE_RESET        0x0FFFFFFEu
#define PDL_RB_ROLLBACK_LIMIT_RESET  2u

/* CTRL */
#define PDL_RB_CTRL_ARM_EN_MASK       0x1u
#define PDL_RB_CTRL_DRAIN_PROT_SHIFT  4u
#define PDL_RB_CTRL_DRAIN_PROT_MASK   0x70u

/* WIN_BASE: window granule, address bits 39:12 */
#define PDL_RB_WIN_BASE_MASK  0x0FFFFFFFu
#define PDL_RB_GRANULE_SHIFT  12u

/* VECTOR_HI, BUS_ERR_HI: address bits 39:32 */
#define PDL_RB_ADDR_HI_MASK  0xFFu

/* ROLLBACK_LIMIT */
#define PDL_RB_ROLLBACK_LIMIT_MASK  0xFu

/* IRQ_ENABLE and IRQ_STATUS */
#define PDL_RB_IRQ_OVERFLOW_MASK   0x1u
#define PDL_RB_IRQ_BUS_ERROR_MASK  0x2u
#define PDL_RB_IRQ_OWN_ERROR_MASK  0x4u

/* BUS_ERR_INFO; writing PDL_RB_BUS_ERR_VALID_MASK re-arms the record */
#define PDL_RB_BUS_ERR_RESP_MASK   0x3u
#define PDL_RB_BUS_ERR_VALID_MASK  0x80000000u

/* Own error sources, the bit numbers of ERR_STATUS */
#define PDL_RB_ERR_ECC          1u
#define PDL_RB_ERR_DRAIN_ECC    2u
#define PDL_RB_ERR_TAG_PARITY   3u
#define PDL_RB_ERR_DATA_PARITY  4u
#define PDL_RB_ERR_CTRL_FRONT   5u
#define PDL_RB_ERR_CTRL_MERGE   6u
#define PDL_RB_ERR_CTRL_DRAIN   7u
#define PDL_RB_ERR_CTRL_EPOCH   8u
#define PDL_RB_ERR_LOCK_CODE    9u
#define PDL_RB_ERR_EVENT_CODE   10u
#define PDL_RB_ERR_PHASE        11u
#define PDL_RB_ERR_STATUS_MASK  0x00000FFEu

/* ERR_FIRST; writing PDL_RB_ERR_FIRST_VALID_MASK re-arms the record */
#define PDL_RB_ERR_FIRST_SOURCE_MASK  0xFu
#define PDL_RB_ERR_FIRST_VALID_MASK   0x80000000u

/* ERR_STAMP_HI and CYCLE_HI: bits 47:32 */
#define PDL_RB_HIGH16_MASK  0xFFFFu

/* Window: offsets from the window base (WIN_BASE << 12) */
#define PDL_RB_WIN_COMMIT  0x000u
#define PDL_RB_WIN_STATUS  0x008u

/* STATUS read word; bits 31:0 also read as EPOCH */
#define PDL_RB_STATUS_STATE_SHIFT        0u
#define PDL_RB_STATUS_STATE_MASK         0x7u
#define PDL_RB_STATUS_ARMED_MASK         0x8u
#define PDL_RB_STATUS_REVOCABLE_MASK     0x10u
#define PDL_RB_STATUS_EMPTY_MASK         0x20u
#define PDL_RB_STATUS_COUNT_SHIFT        8u
#define PDL_RB_STATUS_COUNT_MASK         0xF00u
#define PDL_RB_STATUS_OVERFLOW_MASK      0x1000u
#define PDL_RB_STATUS_IRREVOCABLE_MASK   0x2000u
#define PDL_RB_STATUS_OWN_ERROR_MASK     0x4000u
#define PDL_RB_STATUS_BUS_ERROR_MASK     0x8000u
#define PDL_RB_STATUS_COMMITS_SHIFT      16u
#define PDL_RB_STATUS_COMMITS_MASK       0xFFFF0000u

/* Epoch states */
#define PDL_RB_EPOCH_FREE       0u
#define PDL_RB_EPOCH_FIXED      1u
#define PDL_RB_EPOCH_REVOCABLE  2u
#define PDL_RB_EPOCH_COMMIT     3u
#define PDL_RB_EPOCH_FORCE      4u
#define PDL_RB_EPOCH_DISCARD    5u
#define PDL_RB_EPOCH_UNLOCK     6u

#endif /* PDL_RB_REGS_H */
