/* =============================================================================
 * hwd_dcoh_regs.h : Holywood-DCOH register offsets and fields
 * ============================================================================= */

#ifndef HWD_DCOH_REGS_H
#define HWD_DCOH_REGS_H

/* ============================================================================
 * Offsets
 * ============================================================================ */

#define HWD_REG_ID              0x000u
#define HWD_REG_VERSION         0x004u
#define HWD_REG_STATUS          0x008u
#define HWD_REG_OCC_TRK         0x00Cu
#define HWD_REG_OCC_SNP_VB      0x010u
#define HWD_REG_FLUSH_BASE_LO   0x020u
#define HWD_REG_FLUSH_BASE_HI   0x024u
#define HWD_REG_FLUSH_LIMIT_LO  0x028u
#define HWD_REG_FLUSH_LIMIT_HI  0x02Cu
#define HWD_REG_FLUSH_CTRL      0x030u
#define HWD_REG_FLUSH_STATUS    0x034u
#define HWD_REG_ERR_STATUS      0x040u
#define HWD_REG_ERR_FIRST       0x044u
#define HWD_REG_ERR_FIRST_ID    0x048u
#define HWD_REG_ERR_COUNT       0x04Cu
#define HWD_REG_IRQ_ENABLE      0x050u
#define HWD_REG_IRQ_STATUS      0x054u
#define HWD_REG_PORT_CTRL       0x060u

/* ============================================================================
 * Constant registers
 * ============================================================================ */

#define HWD_ID_VALUE            0x4844434Fu
#define HWD_VERSION_VALUE       0x00010100u

/* ============================================================================
 * STATUS
 * ============================================================================ */

#define HWD_STATUS_INIT_DONE_SHIFT   0u
#define HWD_STATUS_INIT_DONE_MASK    0x00000001u
#define HWD_STATUS_FLUSH_BUSY_SHIFT  1u
#define HWD_STATUS_FLUSH_BUSY_MASK   0x00000002u
#define HWD_STATUS_ERROR_SHIFT       2u
#define HWD_STATUS_ERROR_MASK        0x00000004u

/* ============================================================================
 * Occupancy
 * ============================================================================ */

#define HWD_OCC_TRK_SHIFT            0u
#define HWD_OCC_TRK_MASK             0x000001FFu

#define HWD_OCC_SNP_SHIFT            0u
#define HWD_OCC_SNP_MASK             0x0000003Fu
#define HWD_OCC_VB_SHIFT             16u
#define HWD_OCC_VB_MASK              0x001F0000u

/* ============================================================================
 * Flush
 * ============================================================================ */

/* The low word ignores bits 5:0, so a range always covers whole lines. */
#define HWD_FLUSH_ADDR_LO_MASK       0xFFFFFFC0u
#define HWD_FLUSH_ADDR_HI_MASK       0x000FFFFFu

#define HWD_FLUSH_CTRL_START_SHIFT   0u
#define HWD_FLUSH_CTRL_START_MASK    0x00000001u
#define HWD_FLUSH_CTRL_ALL_SHIFT     1u
#define HWD_FLUSH_CTRL_ALL_MASK      0x00000002u

#define HWD_FLUSH_STATUS_BUSY_SHIFT  0u
#define HWD_FLUSH_STATUS_BUSY_MASK   0x00000001u
#define HWD_FLUSH_STATUS_DONE_SHIFT  1u
#define HWD_FLUSH_STATUS_DONE_MASK   0x00000002u

/* ============================================================================
 * Error log
 * ============================================================================ */

#define HWD_ERR_RSP_CQID             0u
#define HWD_ERR_DATA_CQID            1u
#define HWD_ERR_DUP_GO               2u
#define HWD_ERR_DUP_HALF             3u
#define HWD_ERR_DATA_NONE            4u
#define HWD_ERR_GO_STATE             5u
#define HWD_ERR_PULL_ORDER           6u
#define HWD_ERR_CMP_ORDER            7u
#define HWD_ERR_SNP_DUP              8u
#define HWD_ERR_REQ_CREDIT           9u
#define HWD_ERR_RSP_CREDIT           10u
#define HWD_ERR_DATA_CREDIT          11u
#define HWD_ERR_NUM_CLASSES          12u

#define HWD_ERR_STATUS_MASK          0x00000FFFu
#define HWD_ERR_STATUS_BIT(cls)      (1u << (cls))

#define HWD_ERR_FIRST_CLASS_SHIFT    0u
#define HWD_ERR_FIRST_CLASS_MASK     0x0000000Fu
#define HWD_ERR_FIRST_VALID_SHIFT    31u
#define HWD_ERR_FIRST_VALID_MASK     0x80000000u

#define HWD_ERR_FIRST_CQID_SHIFT     0u
#define HWD_ERR_FIRST_CQID_MASK      0x000001FFu
#define HWD_ERR_FIRST_UQID_SHIFT     16u
#define HWD_ERR_FIRST_UQID_MASK      0x0FFF0000u

/* ============================================================================
 * Interrupts
 * ============================================================================ */

#define HWD_IRQ_ERR_SHIFT            0u
#define HWD_IRQ_ERR_MASK             0x00000001u
#define HWD_IRQ_FLUSH_SHIFT          1u
#define HWD_IRQ_FLUSH_MASK           0x00000002u

/* ============================================================================
 * Port control
 * ============================================================================ */

#define HWD_PORT_CTRL_OWN_READ_SHIFT 0u
#define HWD_PORT_CTRL_OWN_READ_MASK  0x0000000Fu
#define HWD_PORT_CTRL_OWN_READ(port) (1u << (port))

#endif /* HWD_DCOH_REGS_H */
