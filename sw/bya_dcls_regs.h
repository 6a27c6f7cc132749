/* ============================================================================
 * bya_dcls_regs.h : register map of the lockstep checker
 * ============================================================================
 */

#ifndef BYA_DCLS_REGS_H
#define BYA_DCLS_REGS_H

/* ============================================================================
 * Offsets
 * ============================================================================
 */
#define BYA_DCLS_ID_OFFSET                   0x000u
#define BYA_DCLS_VERSION_OFFSET              0x004u
#define BYA_DCLS_CTRL_OFFSET                 0x008u
#define BYA_DCLS_STATUS_OFFSET               0x00Cu
#define BYA_DCLS_DELAY_OFFSET                0x010u
#define BYA_DCLS_INTERVAL_OFFSET             0x014u
#define BYA_DCLS_DEV_BASE_OFFSET             0x018u
#define BYA_DCLS_DEV_MASK_OFFSET             0x01Cu
#define BYA_DCLS_ACT_BASE_OFFSET             0x020u
#define BYA_DCLS_ACT_MASK_OFFSET             0x024u
#define BYA_DCLS_RETRY_BUDGET_OFFSET         0x028u
#define BYA_DCLS_RETRY_WINDOW_OFFSET         0x02Cu
#define BYA_DCLS_WATCHDOG_OFFSET             0x030u
#define BYA_DCLS_ECC_INJECT_OFFSET           0x034u
#define BYA_DCLS_SPEC_BASE_OFFSET            0x038u
#define BYA_DCLS_SPEC_MASK_OFFSET            0x03Cu
#define BYA_DCLS_ACTIVE_OFFSET               0x040u
#define BYA_DCLS_ACTIVE_DELAY_OFFSET         0x050u
#define BYA_DCLS_ACTIVE_INTERVAL_OFFSET      0x054u
#define BYA_DCLS_ACTIVE_DEV_BASE_OFFSET      0x058u
#define BYA_DCLS_ACTIVE_DEV_MASK_OFFSET      0x05Cu
#define BYA_DCLS_ACTIVE_ACT_BASE_OFFSET      0x060u
#define BYA_DCLS_ACTIVE_ACT_MASK_OFFSET      0x064u
#define BYA_DCLS_ACTIVE_RETRY_BUDGET_OFFSET  0x068u
#define BYA_DCLS_ACTIVE_RETRY_WINDOW_OFFSET  0x06Cu
#define BYA_DCLS_ACTIVE_WATCHDOG_OFFSET      0x070u
#define BYA_DCLS_ACTIVE_SPEC_BASE_OFFSET     0x078u
#define BYA_DCLS_ACTIVE_SPEC_MASK_OFFSET     0x07Cu
#define BYA_DCLS_FAULT_CAUSE_OFFSET          0x080u
#define BYA_DCLS_FAULT_INSTR_IDX_OFFSET      0x084u
#define BYA_DCLS_FAULT_PC_OFFSET             0x088u
#define BYA_DCLS_FAULT_PRI_SIG_LO_OFFSET     0x08Cu
#define BYA_DCLS_FAULT_PRI_SIG_HI_OFFSET     0x090u
#define BYA_DCLS_FAULT_CHK_SIG_LO_OFFSET     0x094u
#define BYA_DCLS_FAULT_CHK_SIG_HI_OFFSET     0x098u
#define BYA_DCLS_FAULT_CYCLE_LO_OFFSET       0x09Cu
#define BYA_DCLS_FAULT_CYCLE_HI_OFFSET       0x0A0u
#define BYA_DCLS_WERR_ADDR_OFFSET            0x0A4u
#define BYA_DCLS_CYCLES_LO_OFFSET            0x0C0u
#define BYA_DCLS_CYCLES_HI_OFFSET            0x0C4u
#define BYA_DCLS_STALL_CYCLES_OFFSET         0x0C8u
#define BYA_DCLS_CONFIRMED_EPOCHS_OFFSET     0x0CCu
#define BYA_DCLS_ROLLBACKS_OFFSET            0x0D0u
#define BYA_DCLS_ECC_CORRECTED_OFFSET        0x0D4u
#define BYA_DCLS_REPLAY_DIFFS_OFFSET         0x0D8u

/* ============================================================================
 * Fixed values
 * ============================================================================
 */
#define BYA_DCLS_ID_VALUE                    0x42594443u
#define BYA_DCLS_VERSION_VALUE               0x00010000u
#define BYA_DCLS_ID_RESET                    BYA_DCLS_ID_VALUE
#define BYA_DCLS_VERSION_RESET               BYA_DCLS_VERSION_VALUE

/* ============================================================================
 * CTRL (write only, reads 0)
 * ============================================================================
 */
#define BYA_DCLS_CTRL_APPLY_SHIFT            0u
#define BYA_DCLS_CTRL_APPLY_MASK             0x00000001u
#define BYA_DCLS_CTRL_CLR_FAULT_SHIFT        1u
#define BYA_DCLS_CTRL_CLR_FAULT_MASK         0x00000002u
#define BYA_DCLS_CTRL_CLR_COUNTERS_SHIFT     2u
#define BYA_DCLS_CTRL_CLR_COUNTERS_MASK      0x00000004u
#define BYA_DCLS_CTRL_CLR_WERR_SHIFT         3u
#define BYA_DCLS_CTRL_CLR_WERR_MASK          0x00000008u
#define BYA_DCLS_CTRL_RESET                  0x00000000u

/* ============================================================================
 * STATUS
 * ============================================================================
 */
#define BYA_DCLS_STATUS_SAFE_STATE_SHIFT     0u
#define BYA_DCLS_STATUS_SAFE_STATE_MASK      0x00000001u
#define BYA_DCLS_STATUS_RECOVERY_SHIFT       1u
#define BYA_DCLS_STATUS_RECOVERY_MASK        0x00000002u
#define BYA_DCLS_STATUS_REPLAY_SHIFT         2u
#define BYA_DCLS_STATUS_REPLAY_MASK          0x00000004u
#define BYA_DCLS_STATUS_APPLY_PENDING_SHIFT  3u
#define BYA_DCLS_STATUS_APPLY_PENDING_MASK   0x00000008u
#define BYA_DCLS_STATUS_FAULT_VALID_SHIFT    4u
#define BYA_DCLS_STATUS_FAULT_VALID_MASK     0x00000010u
#define BYA_DCLS_STATUS_WRITE_ERROR_SHIFT    5u
#define BYA_DCLS_STATUS_WRITE_ERROR_MASK     0x00000020u
#define BYA_DCLS_STATUS_IDLE_SHIFT           6u
#define BYA_DCLS_STATUS_IDLE_MASK            0x00000040u
#define BYA_DCLS_STATUS_REPLAY_DIFF_SHIFT    7u
#define BYA_DCLS_STATUS_REPLAY_DIFF_MASK     0x00000080u
#define BYA_DCLS_STATUS_UNCONFIRMED_SHIFT    8u
#define BYA_DCLS_STATUS_UNCONFIRMED_MASK     0x00000300u
#define BYA_DCLS_STATUS_RESET                0x00000040u

/* ============================================================================
 * Run-time parameters (shadow and active copies)
 * ============================================================================
 * Each active copy sits at its shadow's offset plus BYA_DCLS_ACTIVE_OFFSET and
 * has the shadow's fields and reset value.
 */
#define BYA_DCLS_DELAY_SHIFT                 0u
#define BYA_DCLS_DELAY_MASK                  0x0000003Fu
#define BYA_DCLS_DELAY_MIN                   1u
#define BYA_DCLS_DELAY_MAX                   32u
#define BYA_DCLS_DELAY_RESET                 8u

#define BYA_DCLS_INTERVAL_SHIFT              0u
#define BYA_DCLS_INTERVAL_MASK               0x0001FFFFu
#define BYA_DCLS_INTERVAL_MIN                16u
#define BYA_DCLS_INTERVAL_MAX                65536u
#define BYA_DCLS_INTERVAL_RESET              256u

#define BYA_DCLS_DEV_BASE_RESET              0x40000000u
#define BYA_DCLS_DEV_MASK_RESET              0xF0000000u
#define BYA_DCLS_ACT_BASE_RESET              0x50000000u
#define BYA_DCLS_ACT_MASK_RESET              0xFFFF0000u

#define BYA_DCLS_RETRY_BUDGET_SHIFT          0u
#define BYA_DCLS_RETRY_BUDGET_MASK           0x0000000Fu
#define BYA_DCLS_RETRY_BUDGET_MAX            15u
#define BYA_DCLS_RETRY_BUDGET_RESET          3u

#define BYA_DCLS_RETRY_WINDOW_MIN            1u
#define BYA_DCLS_RETRY_WINDOW_MAX            0xFFFFFFFFu
#define BYA_DCLS_RETRY_WINDOW_RESET          1000000u

#define BYA_DCLS_WATCHDOG_SHIFT              0u
#define BYA_DCLS_WATCHDOG_MASK               0x000FFFFFu
#define BYA_DCLS_WATCHDOG_MIN                64u
#define BYA_DCLS_WATCHDOG_MAX                0x000FFFFFu
#define BYA_DCLS_WATCHDOG_RESET              4096u

/* ============================================================================
 * Speculative-read window
 * ============================================================================
 * SPEC_BASE bits [31:2] and SPEC_MASK follow the region rules, and bits [1:0]
 * of SPEC_MASK and bit 1 of SPEC_BASE are zero.
 */
#define BYA_DCLS_SPEC_BASE_EN_SHIFT          0u
#define BYA_DCLS_SPEC_BASE_EN_MASK           0x00000001u
#define BYA_DCLS_SPEC_BASE_BASE_SHIFT        2u
#define BYA_DCLS_SPEC_BASE_BASE_MASK         0xFFFFFFFCu
#define BYA_DCLS_SPEC_BASE_RESET             0x00000000u

#define BYA_DCLS_SPEC_MASK_ZERO_MASK         0x00000003u
#define BYA_DCLS_SPEC_MASK_RESET             0x00000000u

/* ============================================================================
 * ECC_INJECT
 * ============================================================================
 */
#define BYA_DCLS_ECC_INJECT_INDEX_SHIFT      0u
#define BYA_DCLS_ECC_INJECT_INDEX_MASK       0x0000007Fu
#define BYA_DCLS_ECC_INJECT_INDEX_MAX        83u
#define BYA_DCLS_ECC_INJECT_BIT_A_SHIFT      8u
#define BYA_DCLS_ECC_INJECT_BIT_A_MASK       0x00003F00u
#define BYA_DCLS_ECC_INJECT_BIT_B_SHIFT      16u
#define BYA_DCLS_ECC_INJECT_BIT_B_MASK       0x003F0000u
#define BYA_DCLS_ECC_INJECT_BIT_MAX          38u
#define BYA_DCLS_ECC_INJECT_DOUBLE_SHIFT     24u
#define BYA_DCLS_ECC_INJECT_DOUBLE_MASK      0x01000000u
#define BYA_DCLS_ECC_INJECT_ARMED_SHIFT      31u
#define BYA_DCLS_ECC_INJECT_ARMED_MASK       0x80000000u
#define BYA_DCLS_ECC_INJECT_RESET            0x00000000u

/* ============================================================================
 * FAULT_CAUSE
 * ============================================================================
 */
#define BYA_DCLS_FAULT_CAUSE_CAUSE_SHIFT     0u
#define BYA_DCLS_FAULT_CAUSE_CAUSE_MASK      0x0000000Fu
#define BYA_DCLS_FAULT_CAUSE_EPOCH_SHIFT     8u
#define BYA_DCLS_FAULT_CAUSE_EPOCH_MASK      0x00000300u
#define BYA_DCLS_FAULT_CAUSE_VALID_SHIFT     31u
#define BYA_DCLS_FAULT_CAUSE_VALID_MASK      0x80000000u
#define BYA_DCLS_FAULT_CAUSE_RESET           0x00000000u

#define BYA_DCLS_CAUSE_NONE                  0u
#define BYA_DCLS_CAUSE_MISMATCH              1u
#define BYA_DCLS_CAUSE_TIMEOUT               2u
#define BYA_DCLS_CAUSE_WATCHDOG              3u
#define BYA_DCLS_CAUSE_CHECKER_AHEAD         4u
#define BYA_DCLS_CAUSE_DEVREQ                5u
#define BYA_DCLS_CAUSE_REPLAY                6u  /* never reported */
#define BYA_DCLS_CAUSE_ECC                   7u
#define BYA_DCLS_CAUSE_BUDGET                8u

/* ============================================================================
 * Fault record, write error and counters (read only)
 * ============================================================================
 */
#define BYA_DCLS_FAULT_INSTR_IDX_RESET       0x00000000u
#define BYA_DCLS_FAULT_PC_RESET              0x00000000u
#define BYA_DCLS_FAULT_PRI_SIG_LO_RESET      0x00000000u
#define BYA_DCLS_FAULT_PRI_SIG_HI_RESET      0x00000000u
#define BYA_DCLS_FAULT_CHK_SIG_LO_RESET      0x00000000u
#define BYA_DCLS_FAULT_CHK_SIG_HI_RESET      0x00000000u
#define BYA_DCLS_FAULT_CYCLE_LO_RESET        0x00000000u
#define BYA_DCLS_FAULT_CYCLE_HI_RESET        0x00000000u
#define BYA_DCLS_WERR_ADDR_RESET             0x00000000u
#define BYA_DCLS_CYCLES_LO_RESET             0x00000000u
#define BYA_DCLS_CYCLES_HI_RESET             0x00000000u
#define BYA_DCLS_STALL_CYCLES_RESET          0x00000000u
#define BYA_DCLS_CONFIRMED_EPOCHS_RESET      0x00000000u
#define BYA_DCLS_ROLLBACKS_RESET             0x00000000u
#define BYA_DCLS_ECC_CORRECTED_RESET         0x00000000u
#define BYA_DCLS_REPLAY_DIFFS_RESET          0x00000000u

#endif /* BYA_DCLS_REGS_H */
