/* ============================================================================
 * bya_voter_regs.h : register map of the sensor voter
 * ============================================================================
 */

#ifndef BYA_VOTER_REGS_H
#define BYA_VOTER_REGS_H

/* ============================================================================
 * Block registers
 * ============================================================================
 */
#define BYA_VOTER_ID_OFFSET                       0x000u
#define BYA_VOTER_VERSION_OFFSET                  0x004u
#define BYA_VOTER_CONFIG_OFFSET                   0x008u
#define BYA_VOTER_CTRL_OFFSET                     0x00Cu
#define BYA_VOTER_STATUS_OFFSET                   0x010u
#define BYA_VOTER_FRAME_PERIOD_OFFSET             0x014u
#define BYA_VOTER_PRESCALE_OFFSET                 0x018u
#define BYA_VOTER_CHAN_ENABLE_OFFSET              0x01Cu
#define BYA_VOTER_GROUP_ENABLE_OFFSET             0x020u
#define BYA_VOTER_CHAN_CLEAR_OFFSET               0x024u
#define BYA_VOTER_LATCHED_OFFSET                  0x028u
#define BYA_VOTER_FRAME_COUNT_OFFSET              0x02Cu
#define BYA_VOTER_OVERRUN_COUNT_OFFSET            0x030u
#define BYA_VOTER_FAULT_RECORD_OFFSET             0x034u
#define BYA_VOTER_FAULT_FRAME_OFFSET              0x038u
#define BYA_VOTER_IRQ_STATUS_OFFSET               0x03Cu
#define BYA_VOTER_IRQ_ENABLE_OFFSET               0x040u

/* ============================================================================
 * Group, result and channel registers
 * ============================================================================
 * Group g is below GROUPS and channel c below 3 x GROUPS.
 */
#define BYA_VOTER_GROUP_BASE                      0x100u
#define BYA_VOTER_GROUP_STRIDE                    0x20u
#define BYA_VOTER_GROUP_CFG_OFFSET                0x00u
#define BYA_VOTER_DEV_LIMIT_OFFSET                0x04u
#define BYA_VOTER_TIMEOUT_OFFSET                  0x08u
#define BYA_VOTER_RANGE_MIN_OFFSET                0x0Cu
#define BYA_VOTER_RANGE_MAX_OFFSET                0x10u
#define BYA_VOTER_DRIFT_WARN_OFFSET               0x14u
#define BYA_VOTER_DRIFT_LIMIT_OFFSET              0x18u

#define BYA_VOTER_RESULT_BASE                     0x200u
#define BYA_VOTER_RESULT_STRIDE                   0x8u
#define BYA_VOTER_RESULT_VALUE_OFFSET             0x0u
#define BYA_VOTER_RESULT_STATUS_OFFSET            0x4u

#define BYA_VOTER_CHAN_BASE                       0x400u
#define BYA_VOTER_CHAN_STRIDE                     0x10u
#define BYA_VOTER_CHAN_STATUS_OFFSET              0x0u
#define BYA_VOTER_DRIFT_LO_OFFSET                 0x4u
#define BYA_VOTER_DRIFT_HI_OFFSET                 0x8u
#define BYA_VOTER_CHAN_SAMPLE_OFFSET              0xCu

#define BYA_VOTER_GROUP_REG(g, off)               (BYA_VOTER_GROUP_BASE + (g) * BYA_VOTER_GROUP_STRIDE + (off))
#define BYA_VOTER_RESULT_REG(g, off)              (BYA_VOTER_RESULT_BASE + (g) * BYA_VOTER_RESULT_STRIDE + (off))
#define BYA_VOTER_CHAN_REG(c, off)                (BYA_VOTER_CHAN_BASE + (c) * BYA_VOTER_CHAN_STRIDE + (off))
#define BYA_VOTER_CHANNEL(g, k)                   (3u * (g) + (k))

/* ============================================================================
 * Fixed values
 * ============================================================================
 */
#define BYA_VOTER_ID_VALUE                        0x4259564Fu
#define BYA_VOTER_VERSION_VALUE                   0x00010000u
#define BYA_VOTER_ID_RESET                        BYA_VOTER_ID_VALUE
#define BYA_VOTER_VERSION_RESET                   BYA_VOTER_VERSION_VALUE
#define BYA_VOTER_GROUPS_MAX                      8u
#define BYA_VOTER_GROUP_CHANNELS                  3u

/* ============================================================================
 * CONFIG
 * ============================================================================
 */
#define BYA_VOTER_CONFIG_GROUPS_SHIFT             0u
#define BYA_VOTER_CONFIG_GROUPS_MASK              0x0000000Fu
#define BYA_VOTER_CONFIG_CHANNELS_SHIFT           8u
#define BYA_VOTER_CONFIG_CHANNELS_MASK            0x00001F00u

/* ============================================================================
 * CTRL
 * ============================================================================
 */
#define BYA_VOTER_CTRL_ENABLE_SHIFT               0u
#define BYA_VOTER_CTRL_ENABLE_MASK                0x00000001u
#define BYA_VOTER_CTRL_TICK_SRC_SHIFT             1u
#define BYA_VOTER_CTRL_TICK_SRC_MASK              0x00000002u
#define BYA_VOTER_CTRL_RESET                      0x00000000u

/* ============================================================================
 * STATUS
 * ============================================================================
 */
#define BYA_VOTER_STATUS_BUSY_SHIFT               0u
#define BYA_VOTER_STATUS_BUSY_MASK                0x00000001u
#define BYA_VOTER_STATUS_FAIL_SHIFT               1u
#define BYA_VOTER_STATUS_FAIL_MASK                0x00000002u
#define BYA_VOTER_STATUS_RESET                    0x00000000u

/* ============================================================================
 * Time bases
 * ============================================================================
 */
#define BYA_VOTER_FRAME_PERIOD_SHIFT              0u
#define BYA_VOTER_FRAME_PERIOD_MASK               0x00FFFFFFu
#define BYA_VOTER_FRAME_PERIOD_MIN                31u
#define BYA_VOTER_FRAME_PERIOD_MAX                16777215u
#define BYA_VOTER_FRAME_PERIOD_RESET              57499u

#define BYA_VOTER_PRESCALE_SHIFT                  0u
#define BYA_VOTER_PRESCALE_MASK                   0x0000FFFFu
#define BYA_VOTER_PRESCALE_RESET                  574u

/* ============================================================================
 * Enables, clears and latched channels
 * ============================================================================
 * Bit c is channel c, bit g is group g.
 */
#define BYA_VOTER_CHAN_ENABLE_RESET(n)            ((1u << (n)) - 1u)
#define BYA_VOTER_GROUP_ENABLE_RESET(n)           ((1u << (n)) - 1u)
#define BYA_VOTER_CHAN_CLEAR_RESET                0x00000000u
#define BYA_VOTER_LATCHED_RESET                   0x00000000u
#define BYA_VOTER_FRAME_COUNT_RESET               0x00000000u
#define BYA_VOTER_OVERRUN_COUNT_RESET             0x00000000u

/* ============================================================================
 * FAULT_RECORD and FAULT_FRAME
 * ============================================================================
 * Writing BYA_VOTER_FAULT_RECORD_VALID_MASK clears the record.
 */
#define BYA_VOTER_FAULT_RECORD_CHANNEL_SHIFT      0u
#define BYA_VOTER_FAULT_RECORD_CHANNEL_MASK       0x0000001Fu
#define BYA_VOTER_FAULT_RECORD_PERSIST_SHIFT      8u
#define BYA_VOTER_FAULT_RECORD_PERSIST_MASK       0x00000100u
#define BYA_VOTER_FAULT_RECORD_DRIFT_SHIFT        9u
#define BYA_VOTER_FAULT_RECORD_DRIFT_MASK         0x00000200u
#define BYA_VOTER_FAULT_RECORD_VALID_SHIFT        31u
#define BYA_VOTER_FAULT_RECORD_VALID_MASK         0x80000000u
#define BYA_VOTER_FAULT_RECORD_RESET              0x00000000u
#define BYA_VOTER_FAULT_FRAME_RESET               0x00000000u

/* ============================================================================
 * IRQ_STATUS and IRQ_ENABLE
 * ============================================================================
 */
#define BYA_VOTER_IRQ_FRAME_DONE_SHIFT            0u
#define BYA_VOTER_IRQ_FRAME_DONE_MASK             0x00000001u
#define BYA_VOTER_IRQ_LATCH_OUT_SHIFT             1u
#define BYA_VOTER_IRQ_LATCH_OUT_MASK              0x00000002u
#define BYA_VOTER_IRQ_DRIFT_WARN_SHIFT            2u
#define BYA_VOTER_IRQ_DRIFT_WARN_MASK             0x00000004u
#define BYA_VOTER_IRQ_GROUP_FAIL_SHIFT            3u
#define BYA_VOTER_IRQ_GROUP_FAIL_MASK             0x00000008u
#define BYA_VOTER_IRQ_OVERRUN_SHIFT               4u
#define BYA_VOTER_IRQ_OVERRUN_MASK                0x00000010u
#define BYA_VOTER_IRQ_ALL_MASK                    0x0000001Fu
#define BYA_VOTER_IRQ_STATUS_RESET                0x00000000u
#define BYA_VOTER_IRQ_ENABLE_RESET                0x00000000u

/* ============================================================================
 * GROUP_CFG
 * ============================================================================
 */
#define BYA_VOTER_GROUP_CFG_PERSIST_SHIFT         0u
#define BYA_VOTER_GROUP_CFG_PERSIST_MASK          0x0000000Fu
#define BYA_VOTER_GROUP_CFG_PERSIST_MIN           1u
#define BYA_VOTER_GROUP_CFG_PERSIST_MAX           15u
#define BYA_VOTER_GROUP_CFG_DRIFT_SHIFT_SHIFT     4u
#define BYA_VOTER_GROUP_CFG_DRIFT_SHIFT_MASK      0x000000F0u
#define BYA_VOTER_GROUP_CFG_SINGLE_OK_SHIFT       8u
#define BYA_VOTER_GROUP_CFG_SINGLE_OK_MASK        0x00000100u
#define BYA_VOTER_GROUP_CFG_RESET                 0x00000083u

/* ============================================================================
 * Group limits
 * ============================================================================
 * RANGE_MIN and RANGE_MAX are signed and sign-extended to 32 bits.
 */
#define BYA_VOTER_LIMIT_MASK                      0x00FFFFFFu
#define BYA_VOTER_DEV_LIMIT_RESET                 64u
#define BYA_VOTER_TIMEOUT_MASK                    0x0000FFFFu
#define BYA_VOTER_TIMEOUT_RESET                   1000u
#define BYA_VOTER_RANGE_MIN_RESET                 0xFF800000u
#define BYA_VOTER_RANGE_MAX_RESET                 0x007FFFFFu
#define BYA_VOTER_DRIFT_WARN_RESET                32u
#define BYA_VOTER_DRIFT_LIMIT_RESET               128u

/* ============================================================================
 * RESULT_VALUE and RESULT_STATUS
 * ============================================================================
 */
#define BYA_VOTER_RESULT_STATUS_VALID_SHIFT       0u
#define BYA_VOTER_RESULT_STATUS_VALID_MASK        0x00000001u
#define BYA_VOTER_RESULT_STATUS_DEGRADED_SHIFT    1u
#define BYA_VOTER_RESULT_STATUS_DEGRADED_MASK     0x00000002u
#define BYA_VOTER_RESULT_STATUS_FAIL_SHIFT        2u
#define BYA_VOTER_RESULT_STATUS_FAIL_MASK         0x00000004u
#define BYA_VOTER_RESULT_STATUS_USABLE_SHIFT      4u
#define BYA_VOTER_RESULT_STATUS_USABLE_MASK       0x00000070u
#define BYA_VOTER_RESULT_STATUS_DISAGREE_SHIFT    8u
#define BYA_VOTER_RESULT_STATUS_DISAGREE_MASK     0x00000700u
#define BYA_VOTER_RESULT_VALUE_RESET              0x00000000u
#define BYA_VOTER_RESULT_STATUS_RESET             0x00000000u

/* ============================================================================
 * CHAN_STATUS
 * ============================================================================
 * Bits [6:0] are sticky and cleared by a write of one, the others read only.
 */
#define BYA_VOTER_CHAN_STATUS_ERROR_SHIFT         0u
#define BYA_VOTER_CHAN_STATUS_ERROR_MASK          0x00000001u
#define BYA_VOTER_CHAN_STATUS_STALE_SHIFT         1u
#define BYA_VOTER_CHAN_STATUS_STALE_MASK          0x00000002u
#define BYA_VOTER_CHAN_STATUS_RANGE_SHIFT         2u
#define BYA_VOTER_CHAN_STATUS_RANGE_MASK          0x00000004u
#define BYA_VOTER_CHAN_STATUS_DISABLED_SHIFT      3u
#define BYA_VOTER_CHAN_STATUS_DISABLED_MASK       0x00000008u
#define BYA_VOTER_CHAN_STATUS_LATCHED_OUT_SHIFT   4u
#define BYA_VOTER_CHAN_STATUS_LATCHED_OUT_MASK    0x00000010u
#define BYA_VOTER_CHAN_STATUS_DISAGREE_SHIFT      5u
#define BYA_VOTER_CHAN_STATUS_DISAGREE_MASK       0x00000020u
#define BYA_VOTER_CHAN_STATUS_DRIFT_WARN_SHIFT    6u
#define BYA_VOTER_CHAN_STATUS_DRIFT_WARN_MASK     0x00000040u
#define BYA_VOTER_CHAN_STATUS_LATCHED_SHIFT       8u
#define BYA_VOTER_CHAN_STATUS_LATCHED_MASK        0x00000100u
#define BYA_VOTER_CHAN_STATUS_CAUSE_PERSIST_SHIFT 9u
#define BYA_VOTER_CHAN_STATUS_CAUSE_PERSIST_MASK  0x00000200u
#define BYA_VOTER_CHAN_STATUS_CAUSE_DRIFT_SHIFT   10u
#define BYA_VOTER_CHAN_STATUS_CAUSE_DRIFT_MASK    0x00000400u
#define BYA_VOTER_CHAN_STATUS_PERSIST_COUNT_SHIFT 12u
#define BYA_VOTER_CHAN_STATUS_PERSIST_COUNT_MASK  0x0000F000u
#define BYA_VOTER_CHAN_STATUS_STICKY_MASK         0x0000007Fu
#define BYA_VOTER_CHAN_STATUS_RESET               0x00000000u

/* ============================================================================
 * DRIFT_LO, DRIFT_HI and CHAN_SAMPLE
 * ============================================================================
 * The drift estimate has 16 fraction bits, DRIFT_HI holds bits [40:32] sign-extended.
 */
#define BYA_VOTER_DRIFT_FRAC_BITS                 16u
#define BYA_VOTER_DRIFT_LO_RESET                  0x00000000u
#define BYA_VOTER_DRIFT_HI_RESET                  0x00000000u
#define BYA_VOTER_CHAN_SAMPLE_RESET               0x00000000u

#endif /* BYA_VOTER_REGS_H */
