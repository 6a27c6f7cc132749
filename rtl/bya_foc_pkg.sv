// ============================================================================
// bya_foc_pkg.sv : shared types and constants of the current-loop controller
// ============================================================================

package bya_foc_pkg;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned AXES_DEFAULT = 3;
  localparam int unsigned AXES_MAX = 4;
  localparam int unsigned PHASES = 3;
  localparam int unsigned CHANNELS_MAX = PHASES * AXES_MAX;
  localparam int unsigned AXIS_IDX_W = 2;
  localparam int unsigned CHANNEL_IDX_W = 4;
  localparam int unsigned PHASE_IDX_W = 2;
  localparam int unsigned GATES = 2 * PHASES;

  localparam int unsigned VALUE_W = 16;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned LIMIT_W = 15;
  localparam int unsigned SUM_LIMIT_W = 17;
  localparam int unsigned ADVANCE_W = 10;
  localparam int unsigned DUTY_W = 16;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned DEAD_TIME_W = 10;
  localparam int unsigned WINDOW_W = 16;
  localparam int unsigned BAD_LIMIT_W = 4;
  localparam int unsigned EVENT_COUNT_W = 32;
  localparam int unsigned INTEG_W = 32;
  localparam int unsigned INTEG_FRAC_W = 16;
  localparam int unsigned IRQ_W = 5;
  localparam int unsigned TRIP_CAUSE_W = 7;

  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;

  // ==========================================================================
  // Arithmetic constants
  // ==========================================================================
  localparam int unsigned CAL_SHIFT = 14;
  localparam int unsigned CONST_SHIFT = 16;
  localparam int unsigned ADVANCE_SHIFT = 8;
  localparam int unsigned DUTY_SCALE_SHIFT = 15;
  localparam logic [GAIN_W-1:0] CLARKE_THIRD = 16'd21845;
  localparam logic [GAIN_W-1:0] CLARKE_INV_SQRT3 = 16'd37837;
  localparam logic [GAIN_W-1:0] MOD_SQRT3_HALF = 16'd56756;
  localparam logic [DUTY_W-1:0] DUTY_HALF = 16'd16384;
  localparam logic [DUTY_W-1:0] DUTY_ONE = 16'd32768;
  localparam int unsigned ADVANCE_MAX = 512;

  // ==========================================================================
  // CORDIC
  // ==========================================================================
  // Operands enter at 18 bits on the Q1.15 LSB; two guard bits below and two
  // growth bits above keep K times a Clarke vector of 1.77 from wrapping.
  localparam int unsigned CORDIC_IN_W = 18;
  localparam int unsigned CORDIC_GUARD_W = 2;
  localparam int unsigned CORDIC_W = CORDIC_IN_W + CORDIC_GUARD_W;
  localparam int unsigned CORDIC_Z_W = 20;
  localparam int unsigned CORDIC_Z_FRAC_W = CORDIC_Z_W - ANGLE_W;
  localparam int unsigned CORDIC_ITERATIONS = 16;
  localparam int unsigned CORDIC_GAIN_SHIFT = CONST_SHIFT + CORDIC_GUARD_W;
  localparam logic [GAIN_W-1:0] CORDIC_INV_GAIN = 16'd39797;

  // round(atan(2^-i) / (2 pi) * 2^20)
  localparam logic [CORDIC_Z_W-1:0] CORDIC_ATAN[CORDIC_ITERATIONS] = '{
      20'd131072,
      20'd77376,
      20'd40884,
      20'd20753,
      20'd10417,
      20'd5213,
      20'd2607,
      20'd1304,
      20'd652,
      20'd326,
      20'd163,
      20'd81,
      20'd41,
      20'd20,
      20'd10,
      20'd5
  };

  // ==========================================================================
  // Latencies
  // ==========================================================================
  // A sample at the port in cycle t is recorded at the end of t + 4. A step
  // issued in cycle R enters the transform in R + 1 and its result reaches
  // the commit decision in R + 78; step done pulses in R + 79.
  localparam int unsigned CAPTURE_LATENCY = 4;
  localparam int unsigned CORDIC_LATENCY = 19;
  localparam int unsigned XFM_LATENCY = 22;
  localparam int unsigned PI_LATENCY = 6;
  localparam int unsigned VLIMIT_LATENCY = 40;
  localparam int unsigned MOD_LATENCY = 9;
  localparam int unsigned STEP_LATENCY = 1 + XFM_LATENCY + PI_LATENCY + VLIMIT_LATENCY +
      MOD_LATENCY + 1;
  localparam int unsigned WINDOW_TAIL = CAPTURE_LATENCY + 1;
  localparam int unsigned WINDOW_MARGIN = 128;

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_PERIOD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_DEAD_TIME = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_TRIGGER_COUNT = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_SAMPLE_WINDOW = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_DUTY = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_SUM_LIMIT = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_BAD_LIMIT = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_TRIP_CTRL = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_TRIP_STATUS = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_RECORD = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_STEP = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_SAMPLE_STATUS = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_TIMEBASE = 12'h03C;

  // Per channel c: base + c * stride
  localparam logic [APB_ADDR_W-1:0] REG_CAL_BASE = 12'h040;
  localparam int unsigned REG_CAL_STRIDE = 'h4;

  // Per axis a: base + a * stride
  localparam logic [APB_ADDR_W-1:0] REG_AXIS_BASE = 12'h100;
  localparam int unsigned REG_AXIS_STRIDE = 'h80;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_REF = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_FF = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_GAIN_D = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_GAIN_Q = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_SHIFT = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_LIMIT = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_OC_LIMIT = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_ANGLE_CFG = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_ID_IQ = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_UD_UQ = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_STEP_ANGLE = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_COMPARE_AB = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_COMPARE_C = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_STEP_COUNT = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_BAD_COUNT = 12'h040;

  localparam logic [15:0] FOC_ID = 16'h464F;
  localparam logic [7:0] FOC_VERSION = 8'h01;

  // ==========================================================================
  // Reset values and ranges
  // ==========================================================================
  localparam logic [COUNT_W-1:0] PERIOD_RESET = 16'd14375;
  localparam logic [COUNT_W-1:0] PERIOD_MIN = 16'd256;
  localparam logic [DEAD_TIME_W-1:0] DEAD_TIME_RESET = 10'd58;
  localparam logic [COUNT_W-1:0] TRIGGER_COUNT_RESET = 16'd14375;
  localparam logic [WINDOW_W-1:0] SAMPLE_WINDOW_RESET = 16'd1024;
  localparam logic [DUTY_W-1:0] DUTY_MIN_RESET = 16'd0;
  localparam logic [DUTY_W-1:0] DUTY_MAX_RESET = 16'd32768;
  localparam logic [SUM_LIMIT_W-1:0] SUM_LIMIT_RESET = 17'd2048;
  localparam logic [BAD_LIMIT_W-1:0] BAD_LIMIT_RESET = 4'd3;
  localparam logic [LIMIT_W-1:0] ILIMIT_RESET = 15'd32767;
  localparam logic [LIMIT_W-1:0] VMAX_RESET = 15'd18918;
  localparam logic [LIMIT_W-1:0] OC_LIMIT_RESET = 15'd32767;
  localparam logic [GAIN_W-1:0] CAL_GAIN_RESET = 16'd16384;

  // ==========================================================================
  // Field positions
  // ==========================================================================
  // CTRL
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_UPDATE_LOCK = 1;

  // STATUS
  localparam int unsigned STATUS_RUNNING = 0;
  localparam int unsigned STATUS_TRIPPED = 1;
  localparam int unsigned STATUS_STARTED = 2;
  localparam int unsigned STATUS_IN_FLIGHT = 3;
  localparam int unsigned STATUS_BAD_RUN_LSB = 8;
  localparam int unsigned STATUS_CAUSE_LSB = 16;

  // TRIP_CTRL and TRIP_STATUS
  localparam int unsigned TRIP_SOFT_LSB = 0;
  localparam int unsigned TRIP_CLEAR_LSB = 8;
  localparam int unsigned TRIP_STATUS_TRIPPED_LSB = 0;
  localparam int unsigned TRIP_STATUS_RUNNING_LSB = 8;
  localparam int unsigned TRIP_STATUS_SYSTEM = 16;

  // FAULT_RECORD
  localparam int unsigned FAULT_AXIS_LSB = 0;
  localparam int unsigned FAULT_CAUSE_LSB = 8;
  localparam int unsigned FAULT_VALID = 31;

  // IRQ_STATUS and IRQ_ENABLE
  localparam int unsigned IRQ_STEP_DONE = 0;
  localparam int unsigned IRQ_TRIP = 1;
  localparam int unsigned IRQ_BAD_STEP = 2;
  localparam int unsigned IRQ_LIMITED = 3;
  localparam int unsigned IRQ_STRAY = 4;

  // SAMPLE_STATUS
  localparam int unsigned SAMPLE_STRAY = 0;
  localparam int unsigned SAMPLE_ERROR = 1;

  // TIMEBASE
  localparam int unsigned TIMEBASE_DOWN = 16;

  // STEP_ANGLE
  localparam int unsigned STEP_ANGLE_LIMITED = 16;

  // Trip causes
  localparam int unsigned CAUSE_OVERCURRENT = 0;
  localparam int unsigned CAUSE_DRIVER_FAULT = 1;
  localparam int unsigned CAUSE_SYSTEM = 2;
  localparam int unsigned CAUSE_SOFTWARE = 3;
  localparam int unsigned CAUSE_BAD_INCOMPLETE = 4;
  localparam int unsigned CAUSE_BAD_ANGLE = 5;
  localparam int unsigned CAUSE_BAD_SUM = 6;

  // ==========================================================================
  // Scalar types
  // ==========================================================================
  typedef logic signed [VALUE_W-1:0] bya_foc_value_t;
  typedef logic [ANGLE_W-1:0] bya_foc_angle_value_t;
  typedef logic [AXIS_IDX_W-1:0] bya_foc_axis_idx_t;
  typedef logic [TRIP_CAUSE_W-1:0] bya_foc_cause_t;

  // ==========================================================================
  // Ports
  // ==========================================================================
  // One ADC sample, at most one per cycle
  typedef struct packed {
    logic                     valid;
    logic [CHANNEL_IDX_W-1:0] channel;
    bya_foc_value_t           value;
    logic                     error;
  } bya_foc_sample_t;

  // One axis's encoder angle
  typedef struct packed {
    bya_foc_angle_value_t value;
    logic                 error;
  } bya_foc_angle_t;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  // One channel's calibration
  typedef struct packed {
    logic [GAIN_W-1:0] gain;
    bya_foc_value_t    offset;
  } bya_foc_cal_t;

  // One frame axis's controller gains
  typedef struct packed {
    bya_foc_value_t     ref_value;
    bya_foc_value_t     feed_forward;
    logic [GAIN_W-1:0]  kp;
    logic [GAIN_W-1:0]  ki;
    logic [SHIFT_W-1:0] kp_shift;
    logic [SHIFT_W-1:0] ki_shift;
  } bya_foc_pi_cfg_t;

  // Per-axis shadow, loaded at the axis's trigger
  typedef struct packed {
    bya_foc_cal_t [PHASES-1:0]  cal;
    bya_foc_pi_cfg_t            d;
    bya_foc_pi_cfg_t            q;
    logic [LIMIT_W-1:0]         ilimit;
    logic [LIMIT_W-1:0]         vmax;
    logic [LIMIT_W-1:0]         oc_limit;
    bya_foc_angle_value_t       angle_offset;
    logic [ADVANCE_W-1:0]       advance;
    logic [WINDOW_W-1:0]        sample_window;
    logic [DUTY_W-1:0]          duty_min;
    logic [DUTY_W-1:0]          duty_max;
    logic [SUM_LIMIT_W-1:0]     sum_limit;
    logic [BAD_LIMIT_W-1:0]     bad_limit;
  } bya_foc_axis_cfg_t;

  // Time base configuration, changed only while every axis is idle
  typedef struct packed {
    logic [COUNT_W-1:0]     period;
    logic [DEAD_TIME_W-1:0] dead_time;
    logic [COUNT_W-1:0]     trigger_count;
  } bya_foc_pwm_cfg_t;

  // ==========================================================================
  // Between units
  // ==========================================================================
  // Phase record of one axis's window
  typedef struct packed {
    logic [PHASES-1:0]                 recorded;
    logic [PHASES-1:0][VALUE_W-1:0]    value;
  } bya_foc_record_t;

  // Step into the transform
  typedef struct packed {
    logic              valid;
    bya_foc_axis_idx_t axis;
    bya_foc_value_t    ia;
    bya_foc_value_t    ib;
    bya_foc_value_t    ic;
  } bya_foc_issue_t;

  // Transform to PI
  typedef struct packed {
    logic              valid;
    bya_foc_axis_idx_t axis;
    logic              sum_bad;
    bya_foc_value_t    id;
    bya_foc_value_t    iq;
  } bya_foc_current_t;

  // PI to voltage limit
  typedef struct packed {
    logic              valid;
    bya_foc_axis_idx_t axis;
    logic              sum_bad;
    bya_foc_value_t    ud;
    bya_foc_value_t    uq;
  } bya_foc_voltage_t;

  // Voltage limit to modulator
  typedef struct packed {
    logic                 valid;
    bya_foc_axis_idx_t    axis;
    logic                 sum_bad;
    logic                 limited;
    bya_foc_angle_value_t out_angle;
    bya_foc_value_t       v_alpha;
    bya_foc_value_t       v_beta;
  } bya_foc_vector_t;

  // Modulator result, in the commit cycle
  typedef struct packed {
    logic                             valid;
    bya_foc_axis_idx_t                axis;
    logic                             sum_bad;
    logic                             limited;
    bya_foc_angle_value_t             out_angle;
    logic [PHASES-1:0][COUNT_W-1:0]   compare;
  } bya_foc_result_t;

  // Commit decision, in the commit cycle
  typedef struct packed {
    logic                             commit;
    logic                             bad;
    bya_foc_axis_idx_t                axis;
    logic                             limited;
    bya_foc_angle_value_t             out_angle;
    logic [PHASES-1:0][COUNT_W-1:0]   compare;
  } bya_foc_commit_t;

  // Bad step of one axis, by cause
  typedef struct packed {
    logic incomplete;
    logic angle;
    logic sum;
  } bya_foc_bad_t;

endpackage
