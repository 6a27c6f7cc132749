/* ============================================================================
 * bya_foc_regs.h : register map of the current-loop controller
 * ============================================================================
 */

#ifndef BYA_FOC_REGS_H
#define BYA_FOC_REGS_H

/* ============================================================================
 * Block registers
 * ============================================================================
 */
#define BYA_FOC_ID_OFFSET                          0x000u
#define BYA_FOC_PERIOD_OFFSET                      0x004u
#define BYA_FOC_DEAD_TIME_OFFSET                   0x008u
#define BYA_FOC_TRIGGER_COUNT_OFFSET               0x00Cu
#define BYA_FOC_SAMPLE_WINDOW_OFFSET               0x010u
#define BYA_FOC_DUTY_OFFSET                        0x014u
#define BYA_FOC_SUM_LIMIT_OFFSET                   0x018u
#define BYA_FOC_BAD_LIMIT_OFFSET                   0x01Cu
#define BYA_FOC_TRIP_CTRL_OFFSET                   0x020u
#define BYA_FOC_TRIP_STATUS_OFFSET                 0x024u
#define BYA_FOC_FAULT_RECORD_OFFSET                0x028u
#define BYA_FOC_FAULT_STEP_OFFSET                  0x02Cu
#define BYA_FOC_IRQ_STATUS_OFFSET                  0x030u
#define BYA_FOC_IRQ_ENABLE_OFFSET                  0x034u
#define BYA_FOC_SAMPLE_STATUS_OFFSET               0x038u
#define BYA_FOC_TIMEBASE_OFFSET                    0x03Cu

/* ============================================================================
 * Calibration and axis registers
 * ============================================================================
 * Axis a is below AXES and channel c below 3 x AXES. Channel 3a + p is
 * phase p (0 = a, 1 = b, 2 = c) of axis a.
 */
#define BYA_FOC_CAL_BASE                           0x040u
#define BYA_FOC_CAL_STRIDE                         0x4u
#define BYA_FOC_AXIS_BASE                          0x100u
#define BYA_FOC_AXIS_STRIDE                        0x80u
#define BYA_FOC_CTRL_OFFSET                        0x00u
#define BYA_FOC_STATUS_OFFSET                      0x04u
#define BYA_FOC_REF_OFFSET                         0x08u
#define BYA_FOC_FF_OFFSET                          0x0Cu
#define BYA_FOC_GAIN_D_OFFSET                      0x10u
#define BYA_FOC_GAIN_Q_OFFSET                      0x14u
#define BYA_FOC_SHIFT_OFFSET                       0x18u
#define BYA_FOC_LIMIT_OFFSET                       0x1Cu
#define BYA_FOC_OC_LIMIT_OFFSET                    0x20u
#define BYA_FOC_ANGLE_CFG_OFFSET                   0x24u
#define BYA_FOC_ID_IQ_OFFSET                       0x28u
#define BYA_FOC_UD_UQ_OFFSET                       0x2Cu
#define BYA_FOC_STEP_ANGLE_OFFSET                  0x30u
#define BYA_FOC_COMPARE_AB_OFFSET                  0x34u
#define BYA_FOC_COMPARE_C_OFFSET                   0x38u
#define BYA_FOC_STEP_COUNT_OFFSET                  0x3Cu
#define BYA_FOC_BAD_COUNT_OFFSET                   0x40u

#define BYA_FOC_CAL_REG(c)                         (BYA_FOC_CAL_BASE + (c) * BYA_FOC_CAL_STRIDE)
#define BYA_FOC_AXIS_REG(a, off)                   (BYA_FOC_AXIS_BASE + (a) * BYA_FOC_AXIS_STRIDE + (off))
#define BYA_FOC_CHANNEL(a, p)                      (3u * (a) + (p))

/* ============================================================================
 * Fixed values
 * ============================================================================
 */
#define BYA_FOC_ID_VALUE(n)                        (0x464F0100u + (n))
#define BYA_FOC_ID_CODE_SHIFT                      16u
#define BYA_FOC_ID_CODE_MASK                       0xFFFF0000u
#define BYA_FOC_ID_VERSION_SHIFT                   8u
#define BYA_FOC_ID_VERSION_MASK                    0x0000FF00u
#define BYA_FOC_ID_AXES_SHIFT                      0u
#define BYA_FOC_ID_AXES_MASK                       0x000000FFu
#define BYA_FOC_AXES_MAX                           4u
#define BYA_FOC_PHASES                             3u

/* ============================================================================
 * Time base
 * ============================================================================
 * PERIOD, DEAD_TIME and TRIGGER_COUNT are refused while any axis is
 * enabled, running or has a step in flight. A write of PERIOD restarts the
 * time base.
 */
#define BYA_FOC_PERIOD_MASK                        0x0000FFFFu
#define BYA_FOC_PERIOD_MIN                         256u
#define BYA_FOC_PERIOD_MAX                         65535u
#define BYA_FOC_PERIOD_RESET                       14375u
#define BYA_FOC_DEAD_TIME_MASK                     0x000003FFu
#define BYA_FOC_DEAD_TIME_RESET                    58u
#define BYA_FOC_TRIGGER_COUNT_MASK                 0x0000FFFFu
#define BYA_FOC_TRIGGER_COUNT_RESET                14375u
#define BYA_FOC_TIMEBASE_COUNT_SHIFT               0u
#define BYA_FOC_TIMEBASE_COUNT_MASK                0x0000FFFFu
#define BYA_FOC_TIMEBASE_DOWN_SHIFT                16u
#define BYA_FOC_TIMEBASE_DOWN_MASK                 0x00010000u
#define BYA_FOC_TIMEBASE_RESET                     0x00000000u

/* ============================================================================
 * Step configuration
 * ============================================================================
 * SAMPLE_WINDOW + BYA_FOC_WINDOW_MARGIN must not exceed 2 x PERIOD.
 */
#define BYA_FOC_SAMPLE_WINDOW_MASK                 0x0000FFFFu
#define BYA_FOC_SAMPLE_WINDOW_MIN                  1u
#define BYA_FOC_SAMPLE_WINDOW_RESET                1024u
#define BYA_FOC_WINDOW_MARGIN                      128u
#define BYA_FOC_DUTY_MIN_SHIFT                     0u
#define BYA_FOC_DUTY_MIN_MASK                      0x0000FFFFu
#define BYA_FOC_DUTY_MAX_SHIFT                     16u
#define BYA_FOC_DUTY_MAX_MASK                      0xFFFF0000u
#define BYA_FOC_DUTY_ONE                           32768u
#define BYA_FOC_DUTY_RESET                         0x80000000u
#define BYA_FOC_SUM_LIMIT_MASK                     0x0001FFFFu
#define BYA_FOC_SUM_LIMIT_RESET                    2048u
#define BYA_FOC_BAD_LIMIT_MASK                     0x0000000Fu
#define BYA_FOC_BAD_LIMIT_MIN                      1u
#define BYA_FOC_BAD_LIMIT_MAX                      15u
#define BYA_FOC_BAD_LIMIT_RESET                    3u

/* ============================================================================
 * TRIP_CTRL and TRIP_STATUS
 * ============================================================================
 * TRIP_CTRL is write-only and reads zero. A SOFT_TRIP and a TRIP_CLEAR of one
 * axis in one write leave the axis tripped.
 */
#define BYA_FOC_TRIP_CTRL_SOFT_TRIP(a)             (1u << (a))
#define BYA_FOC_TRIP_CTRL_TRIP_CLEAR(a)            (1u << (8u + (a)))
#define BYA_FOC_TRIP_STATUS_TRIPPED(a)             (1u << (a))
#define BYA_FOC_TRIP_STATUS_RUNNING(a)             (1u << (8u + (a)))
#define BYA_FOC_TRIP_STATUS_SYSTEM_SHIFT           16u
#define BYA_FOC_TRIP_STATUS_SYSTEM_MASK            0x00010000u
#define BYA_FOC_TRIP_CTRL_RESET                    0x00000000u
#define BYA_FOC_TRIP_STATUS_RESET                  0x00000000u

/* ============================================================================
 * Trip causes
 * ============================================================================
 * Masks within the TRIP_CAUSE field of STATUS and the CAUSE field of
 * FAULT_RECORD, counted from the field's lowest bit.
 */
#define BYA_FOC_CAUSE_OVERCURRENT                  (1u << 0u)
#define BYA_FOC_CAUSE_DRIVER_FAULT                 (1u << 1u)
#define BYA_FOC_CAUSE_SYSTEM                       (1u << 2u)
#define BYA_FOC_CAUSE_SOFTWARE                     (1u << 3u)
#define BYA_FOC_CAUSE_BAD_INCOMPLETE               (1u << 4u)
#define BYA_FOC_CAUSE_BAD_ANGLE                    (1u << 5u)
#define BYA_FOC_CAUSE_BAD_SUM                      (1u << 6u)
#define BYA_FOC_CAUSE_ALL                          0x7Fu

/* ============================================================================
 * FAULT_RECORD and FAULT_STEP
 * ============================================================================
 * Writing exactly BYA_FOC_FAULT_RECORD_VALID_MASK clears the record.
 */
#define BYA_FOC_FAULT_RECORD_AXIS_SHIFT            0u
#define BYA_FOC_FAULT_RECORD_AXIS_MASK             0x00000003u
#define BYA_FOC_FAULT_RECORD_CAUSE_SHIFT           8u
#define BYA_FOC_FAULT_RECORD_CAUSE_MASK            0x00007F00u
#define BYA_FOC_FAULT_RECORD_VALID_SHIFT           31u
#define BYA_FOC_FAULT_RECORD_VALID_MASK            0x80000000u
#define BYA_FOC_FAULT_RECORD_RESET                 0x00000000u
#define BYA_FOC_FAULT_STEP_RESET                   0x00000000u

/* ============================================================================
 * IRQ_STATUS and IRQ_ENABLE
 * ============================================================================
 * IRQ_STATUS bits are cleared by a write of one.
 */
#define BYA_FOC_IRQ_STEP_DONE_SHIFT                0u
#define BYA_FOC_IRQ_STEP_DONE_MASK                 0x00000001u
#define BYA_FOC_IRQ_TRIP_SHIFT                     1u
#define BYA_FOC_IRQ_TRIP_MASK                      0x00000002u
#define BYA_FOC_IRQ_BAD_STEP_SHIFT                 2u
#define BYA_FOC_IRQ_BAD_STEP_MASK                  0x00000004u
#define BYA_FOC_IRQ_LIMITED_SHIFT                  3u
#define BYA_FOC_IRQ_LIMITED_MASK                   0x00000008u
#define BYA_FOC_IRQ_STRAY_SHIFT                    4u
#define BYA_FOC_IRQ_STRAY_MASK                     0x00000010u
#define BYA_FOC_IRQ_ALL_MASK                       0x0000001Fu
#define BYA_FOC_IRQ_STATUS_RESET                   0x00000000u
#define BYA_FOC_IRQ_ENABLE_RESET                   0x00000000u

/* ============================================================================
 * SAMPLE_STATUS
 * ============================================================================
 * Both bits are cleared by a write of one.
 */
#define BYA_FOC_SAMPLE_STATUS_STRAY_SHIFT          0u
#define BYA_FOC_SAMPLE_STATUS_STRAY_MASK           0x00000001u
#define BYA_FOC_SAMPLE_STATUS_ERROR_SHIFT          1u
#define BYA_FOC_SAMPLE_STATUS_ERROR_MASK           0x00000002u
#define BYA_FOC_SAMPLE_STATUS_RESET                0x00000000u

/* ============================================================================
 * CAL
 * ============================================================================
 * OFFSET is signed. A GAIN of BYA_FOC_CAL_GAIN_ONE is unity.
 */
#define BYA_FOC_CAL_OFFSET_SHIFT                   0u
#define BYA_FOC_CAL_OFFSET_MASK                    0x0000FFFFu
#define BYA_FOC_CAL_GAIN_SHIFT                     16u
#define BYA_FOC_CAL_GAIN_MASK                      0xFFFF0000u
#define BYA_FOC_CAL_GAIN_ONE                       16384u
#define BYA_FOC_CAL_RESET                          0x40000000u

/* ============================================================================
 * CTRL and STATUS
 * ============================================================================
 * Setting ENABLE while the axis is tripped is refused.
 */
#define BYA_FOC_CTRL_ENABLE_SHIFT                  0u
#define BYA_FOC_CTRL_ENABLE_MASK                   0x00000001u
#define BYA_FOC_CTRL_UPDATE_LOCK_SHIFT             1u
#define BYA_FOC_CTRL_UPDATE_LOCK_MASK              0x00000002u
#define BYA_FOC_CTRL_RESET                         0x00000000u
#define BYA_FOC_STATUS_RUNNING_SHIFT               0u
#define BYA_FOC_STATUS_RUNNING_MASK                0x00000001u
#define BYA_FOC_STATUS_TRIPPED_SHIFT               1u
#define BYA_FOC_STATUS_TRIPPED_MASK                0x00000002u
#define BYA_FOC_STATUS_STARTED_SHIFT               2u
#define BYA_FOC_STATUS_STARTED_MASK                0x00000004u
#define BYA_FOC_STATUS_IN_FLIGHT_SHIFT             3u
#define BYA_FOC_STATUS_IN_FLIGHT_MASK              0x00000008u
#define BYA_FOC_STATUS_BAD_RUN_SHIFT               8u
#define BYA_FOC_STATUS_BAD_RUN_MASK                0x00000F00u
#define BYA_FOC_STATUS_TRIP_CAUSE_SHIFT            16u
#define BYA_FOC_STATUS_TRIP_CAUSE_MASK             0x007F0000u
#define BYA_FOC_STATUS_RESET                       0x00000000u

/* ============================================================================
 * Controller configuration
 * ============================================================================
 * References and feed-forward are signed, gains unsigned. Every shift is
 * 0 to 31.
 */
#define BYA_FOC_REF_ID_REF_SHIFT                   0u
#define BYA_FOC_REF_ID_REF_MASK                    0x0000FFFFu
#define BYA_FOC_REF_IQ_REF_SHIFT                   16u
#define BYA_FOC_REF_IQ_REF_MASK                    0xFFFF0000u
#define BYA_FOC_REF_RESET                          0x00000000u
#define BYA_FOC_FF_FF_D_SHIFT                      0u
#define BYA_FOC_FF_FF_D_MASK                       0x0000FFFFu
#define BYA_FOC_FF_FF_Q_SHIFT                      16u
#define BYA_FOC_FF_FF_Q_MASK                       0xFFFF0000u
#define BYA_FOC_FF_RESET                           0x00000000u
#define BYA_FOC_GAIN_D_KP_SHIFT                    0u
#define BYA_FOC_GAIN_D_KP_MASK                     0x0000FFFFu
#define BYA_FOC_GAIN_D_KI_SHIFT                    16u
#define BYA_FOC_GAIN_D_KI_MASK                     0xFFFF0000u
#define BYA_FOC_GAIN_D_RESET                       0x00000000u
#define BYA_FOC_GAIN_Q_KP_SHIFT                    0u
#define BYA_FOC_GAIN_Q_KP_MASK                     0x0000FFFFu
#define BYA_FOC_GAIN_Q_KI_SHIFT                    16u
#define BYA_FOC_GAIN_Q_KI_MASK                     0xFFFF0000u
#define BYA_FOC_GAIN_Q_RESET                       0x00000000u
#define BYA_FOC_SHIFT_KP_D_SHIFT                   0u
#define BYA_FOC_SHIFT_KP_D_MASK                    0x0000001Fu
#define BYA_FOC_SHIFT_KI_D_SHIFT                   8u
#define BYA_FOC_SHIFT_KI_D_MASK                    0x00001F00u
#define BYA_FOC_SHIFT_KP_Q_SHIFT                   16u
#define BYA_FOC_SHIFT_KP_Q_MASK                    0x001F0000u
#define BYA_FOC_SHIFT_KI_Q_SHIFT                   24u
#define BYA_FOC_SHIFT_KI_Q_MASK                    0x1F000000u
#define BYA_FOC_SHIFT_RESET                        0x00000000u

/* ============================================================================
 * Limits and angle
 * ============================================================================
 */
#define BYA_FOC_LIMIT_ILIMIT_SHIFT                 0u
#define BYA_FOC_LIMIT_ILIMIT_MASK                  0x00007FFFu
#define BYA_FOC_LIMIT_VMAX_SHIFT                   16u
#define BYA_FOC_LIMIT_VMAX_MASK                    0x7FFF0000u
#define BYA_FOC_LIMIT_RESET                        0x49E67FFFu
#define BYA_FOC_OC_LIMIT_MASK                      0x00007FFFu
#define BYA_FOC_OC_LIMIT_RESET                     0x00007FFFu
#define BYA_FOC_ANGLE_CFG_OFFSET_SHIFT             0u
#define BYA_FOC_ANGLE_CFG_OFFSET_MASK              0x0000FFFFu
#define BYA_FOC_ANGLE_CFG_ADVANCE_SHIFT            16u
#define BYA_FOC_ANGLE_CFG_ADVANCE_MASK             0x03FF0000u
#define BYA_FOC_ANGLE_CFG_ADVANCE_MAX              512u
#define BYA_FOC_ANGLE_CFG_RESET                    0x00000000u

/* ============================================================================
 * Step results
 * ============================================================================
 * The results of the last committed step change together with its step done.
 */
#define BYA_FOC_ID_IQ_ID_SHIFT                     0u
#define BYA_FOC_ID_IQ_ID_MASK                      0x0000FFFFu
#define BYA_FOC_ID_IQ_IQ_SHIFT                     16u
#define BYA_FOC_ID_IQ_IQ_MASK                      0xFFFF0000u
#define BYA_FOC_UD_UQ_UD_SHIFT                     0u
#define BYA_FOC_UD_UQ_UD_MASK                      0x0000FFFFu
#define BYA_FOC_UD_UQ_UQ_SHIFT                     16u
#define BYA_FOC_UD_UQ_UQ_MASK                      0xFFFF0000u
#define BYA_FOC_STEP_ANGLE_ANGLE_SHIFT             0u
#define BYA_FOC_STEP_ANGLE_ANGLE_MASK              0x0000FFFFu
#define BYA_FOC_STEP_ANGLE_LIMITED_SHIFT           16u
#define BYA_FOC_STEP_ANGLE_LIMITED_MASK            0x00010000u
#define BYA_FOC_COMPARE_AB_A_SHIFT                 0u
#define BYA_FOC_COMPARE_AB_A_MASK                  0x0000FFFFu
#define BYA_FOC_COMPARE_AB_B_SHIFT                 16u
#define BYA_FOC_COMPARE_AB_B_MASK                  0xFFFF0000u
#define BYA_FOC_COMPARE_C_C_SHIFT                  0u
#define BYA_FOC_COMPARE_C_C_MASK                   0x0000FFFFu
#define BYA_FOC_RESULT_RESET                       0x00000000u
#define BYA_FOC_STEP_COUNT_RESET                   0x00000000u
#define BYA_FOC_BAD_COUNT_RESET                    0x00000000u

#endif /* BYA_FOC_REGS_H */
