// ============================================================================
// bya_foc_ref_pkg.sv : reference model of the current-loop controller
// ============================================================================

`timescale 1ns / 1ps

package bya_foc_ref_pkg;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int AXES_MAX         = 4;
  localparam int TB_AXES_DEFAULT  = 3;
  localparam int TB_PHASES        = 3;
  localparam int TB_GATES         = 6;
  localparam int TB_CHANNELS_MAX  = TB_PHASES * AXES_MAX;
  localparam int TB_CAUSE_W       = 7;

  // ==========================================================================
  // Latencies in cycles
  // ==========================================================================
  localparam int CAPTURE_LATENCY  = 4;
  localparam int STEP_LATENCY     = 79;
  localparam int CORDIC_LATENCY   = 19;
  localparam int COMMIT_OFFSET    = STEP_LATENCY - 1;
  localparam int INCOMPLETE_EXTRA = 5;

  // gate off, counted from the cause's cycle
  localparam int GATE_OFF_SYSTEM     = 2;
  localparam int GATE_OFF_SOFTWARE   = 2;
  localparam int GATE_OFF_DRIVER     = 4;
  localparam int GATE_OFF_OVERCURRENT = 7;
  localparam int GATE_OFF_DISABLE    = 2;

  // ==========================================================================
  // Arithmetic constants
  // ==========================================================================
  localparam longint CLARKE_ALPHA   = 21845;
  localparam longint CLARKE_BETA    = 37837;
  localparam longint MOD_SQRT3      = 56756;
  localparam longint CORDIC_GAIN    = 39797;
  localparam int     CORDIC_ITER    = 16;
  localparam longint DUTY_HALF      = 16384;
  localparam longint DUTY_FULL      = 32768;
  localparam longint TB_ATAN[16] = '{
      131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
      652,    326,   163,   81,    41,    20,    10,   5
  };

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam bit [11:0] TB_REG_ID            = 12'h000;
  localparam bit [11:0] TB_REG_PERIOD        = 12'h004;
  localparam bit [11:0] TB_REG_DEAD_TIME     = 12'h008;
  localparam bit [11:0] TB_REG_TRIGGER_COUNT = 12'h00C;
  localparam bit [11:0] TB_REG_SAMPLE_WINDOW = 12'h010;
  localparam bit [11:0] TB_REG_DUTY          = 12'h014;
  localparam bit [11:0] TB_REG_SUM_LIMIT     = 12'h018;
  localparam bit [11:0] TB_REG_BAD_LIMIT     = 12'h01C;
  localparam bit [11:0] TB_REG_TRIP_CTRL     = 12'h020;
  localparam bit [11:0] TB_REG_TRIP_STATUS   = 12'h024;
  localparam bit [11:0] TB_REG_FAULT_RECORD  = 12'h028;
  localparam bit [11:0] TB_REG_FAULT_STEP    = 12'h02C;
  localparam bit [11:0] TB_REG_IRQ_STATUS    = 12'h030;
  localparam bit [11:0] TB_REG_IRQ_ENABLE    = 12'h034;
  localparam bit [11:0] TB_REG_SAMPLE_STATUS = 12'h038;
  localparam bit [11:0] TB_REG_TIMEBASE      = 12'h03C;
  localparam bit [11:0] TB_REG_CAL_BASE      = 12'h040;

  localparam bit [11:0] TB_AXIS_BASE         = 12'h100;
  localparam bit [11:0] TB_AXIS_STRIDE       = 12'h080;

  // per-axis offsets
  localparam bit [11:0] TB_REG_CTRL          = 12'h00;
  localparam bit [11:0] TB_REG_STATUS        = 12'h04;
  localparam bit [11:0] TB_REG_REF           = 12'h08;
  localparam bit [11:0] TB_REG_FF            = 12'h0C;
  localparam bit [11:0] TB_REG_GAIN_D        = 12'h10;
  localparam bit [11:0] TB_REG_GAIN_Q        = 12'h14;
  localparam bit [11:0] TB_REG_SHIFT         = 12'h18;
  localparam bit [11:0] TB_REG_LIMIT         = 12'h1C;
  localparam bit [11:0] TB_REG_OC_LIMIT      = 12'h20;
  localparam bit [11:0] TB_REG_ANGLE_CFG     = 12'h24;
  localparam bit [11:0] TB_REG_ID_IQ         = 12'h28;
  localparam bit [11:0] TB_REG_UD_UQ         = 12'h2C;
  localparam bit [11:0] TB_REG_STEP_ANGLE    = 12'h30;
  localparam bit [11:0] TB_REG_COMPARE_AB    = 12'h34;
  localparam bit [11:0] TB_REG_COMPARE_C     = 12'h38;
  localparam bit [11:0] TB_REG_STEP_COUNT    = 12'h3C;
  localparam bit [11:0] TB_REG_BAD_COUNT     = 12'h40;

  // ==========================================================================
  // Reset values and ranges
  // ==========================================================================
  localparam bit [31:0] TB_ID_BASE           = 32'h464F_0100;
  localparam int        TB_PERIOD_RESET      = 14375;
  localparam int        TB_PERIOD_MIN        = 256;
  localparam int        TB_PERIOD_MAX        = 65535;
  localparam int        TB_DEAD_TIME_RESET   = 58;
  localparam int        TB_DEAD_TIME_MAX     = 1023;
  localparam int        TB_TRIGGER_RESET     = 14375;
  localparam int        TB_WINDOW_RESET      = 1024;
  localparam int        TB_WINDOW_MARGIN     = 128;
  localparam bit [31:0] TB_DUTY_RESET        = 32'h8000_0000;
  localparam int        TB_SUM_LIMIT_RESET   = 2048;
  localparam int        TB_BAD_LIMIT_RESET   = 3;
  localparam bit [31:0] TB_CAL_RESET         = 32'h4000_0000;
  localparam bit [31:0] TB_LIMIT_RESET       = 32'h49E6_7FFF;
  localparam bit [31:0] TB_OC_LIMIT_RESET    = 32'h0000_7FFF;
  localparam int        TB_ADVANCE_MAX       = 512;
  localparam bit [31:0] TB_FAULT_CLEAR       = 32'h8000_0000;

  // ==========================================================================
  // Field positions
  // ==========================================================================
  // CTRL
  localparam int TB_CTRL_ENABLE      = 0;
  localparam int TB_CTRL_UPDATE_LOCK = 1;

  // STATUS
  localparam int TB_STATUS_RUNNING   = 0;
  localparam int TB_STATUS_TRIPPED   = 1;
  localparam int TB_STATUS_STARTED   = 2;
  localparam int TB_STATUS_IN_FLIGHT = 3;
  localparam int TB_STATUS_BAD_RUN   = 8;
  localparam int TB_STATUS_CAUSE     = 16;

  // TRIP_CTRL and TRIP_STATUS
  localparam int TB_TRIP_SOFT        = 0;
  localparam int TB_TRIP_CLEAR       = 8;
  localparam int TB_TRIP_RUNNING     = 8;
  localparam int TB_TRIP_SYSTEM      = 16;

  // FAULT_RECORD
  localparam int TB_FAULT_VALID      = 31;
  localparam int TB_FAULT_AXIS       = 0;
  localparam int TB_FAULT_CAUSE      = 8;

  // IRQ_STATUS
  localparam int TB_IRQ_STEP_DONE    = 0;
  localparam int TB_IRQ_TRIP         = 1;
  localparam int TB_IRQ_BAD_STEP     = 2;
  localparam int TB_IRQ_LIMITED      = 3;
  localparam int TB_IRQ_STRAY        = 4;
  localparam int TB_IRQ_W            = 5;

  // SAMPLE_STATUS
  localparam int TB_SAMPLE_STRAY     = 0;
  localparam int TB_SAMPLE_ERROR     = 1;

  // TIMEBASE
  localparam int TB_TIMEBASE_DOWN    = 16;

  // STEP_ANGLE
  localparam int TB_STEP_LIMITED     = 16;

  // trip causes
  localparam int TB_CAUSE_OVERCURRENT    = 0;
  localparam int TB_CAUSE_DRIVER_FAULT   = 1;
  localparam int TB_CAUSE_SYSTEM         = 2;
  localparam int TB_CAUSE_SOFTWARE       = 3;
  localparam int TB_CAUSE_BAD_INCOMPLETE = 4;
  localparam int TB_CAUSE_BAD_ANGLE      = 5;
  localparam int TB_CAUSE_BAD_SUM        = 6;

  // ==========================================================================
  // Port and step records
  // ==========================================================================
  typedef struct packed {
    logic               valid;
    logic        [ 3:0] channel;
    logic signed [15:0] value;
    logic               error;
  } tb_sample_t;

  typedef struct {
    tb_sample_t  sample;
    logic [15:0] angle_value[4];
    logic        angle_error[4];
    logic        fault_n[4];
    logic        system_trip;
    logic        psel, penable, pwrite;
    logic [11:0] paddr;
    logic [31:0] pwdata;
    logic [3:0]  pstrb;
  } tb_in_t;

  typedef struct {
    logic        adc_trigger;
    logic [5:0]  gate[4];
    logic        tripped[4];
    logic        step_done[4];
    logic        irq;
    logic        pready;
    logic        pslverr;
    logic [31:0] prdata;
  } tb_out_t;

  typedef struct {
    int     axis;
    longint issue_cycle;
    longint done_cycle;
    bit     committed;
    int     ia, ib, ic;
    int     step_angle, delta, out_angle, phi;
    int     id, iq, ud, uq, m_raw, m;
    bit     limited;
    int     v_alpha, v_beta;
    int     compare[3];
    int     period, duty_min, duty_max, vmax;
  } tb_step_t;

  // ==========================================================================
  // Per-axis step configuration (the shadow)
  // ==========================================================================
  typedef struct {
    bit [31:0] ref_word;
    bit [31:0] ff_word;
    bit [31:0] gain_d_word;
    bit [31:0] gain_q_word;
    bit [31:0] shift_word;
    bit [31:0] limit_word;
    bit [31:0] oc_limit_word;
    bit [31:0] angle_cfg_word;
    bit [31:0] cal_word[TB_PHASES];
    int        sample_window;
    bit [31:0] duty_word;
    int        sum_limit;
    int        bad_limit;
  } tb_axis_config_t;

  typedef struct {
    tb_step_t step;
    bit       sum_bad;
    int       psum;
    longint   integ_d;
    longint   integ_q;
  } tb_step_result_t;

  // ==========================================================================
  // Fixed-point helpers
  // ==========================================================================
  // Wraps a value to a width-bit two's complement number.
  function automatic longint wrap_signed(longint value, int width);
    longint span = longint'(1) << width;
    longint low  = value & (span - 1);
    return (low >= (span >> 1)) ? low - span : low;
  endfunction

  function automatic longint saturate(longint value, int width);
    longint high = (longint'(1) << (width - 1)) - 1;
    longint low  = -(longint'(1) << (width - 1));
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic longint clamp(longint value, longint low, longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic longint field_unsigned(bit [31:0] word, int lsb, int width);
    return longint'((word >> lsb) & ((32'd1 << width) - 1));
  endfunction

  function automatic longint field_signed(bit [31:0] word, int lsb, int width);
    return wrap_signed(field_unsigned(word, lsb, width), width);
  endfunction

  function automatic int angle_wrap(longint value);
    return int'(value & 64'hFFFF);
  endfunction

  // ==========================================================================
  // Calibration
  // ==========================================================================
  function automatic int calibrate(int value, bit [31:0] cal_word);
    longint difference = longint'(value) - field_signed(cal_word, 0, 16);
    longint product    = difference * field_unsigned(cal_word, 16, 16);
    return int'(saturate(product >>> 14, 16));
  endfunction

  // ==========================================================================
  // CORDIC
  // ==========================================================================
  localparam int CORDIC_W = 20;
  localparam int CORDIC_IN_W = 18;

  typedef struct {
    longint x;
    longint y;
    int     angle;
  } tb_cordic_t;

  function automatic tb_cordic_t cordic_gain(longint x, longint y, longint z);
    tb_cordic_t result;
    result.x     = wrap_signed((x * CORDIC_GAIN) >>> 18, CORDIC_IN_W);
    result.y     = wrap_signed((y * CORDIC_GAIN) >>> 18, CORDIC_IN_W);
    result.angle = int'((z & ((longint'(1) << CORDIC_W) - 1)) >> 4);
    return result;
  endfunction

  function automatic tb_cordic_t cordic_rotate(longint x_in, longint y_in, int angle);
    longint x = wrap_signed(x_in <<< 2, CORDIC_W);
    longint y = wrap_signed(y_in <<< 2, CORDIC_W);
    longint z;
    longint x_next, y_next, swap;
    int     quadrant = ((angle + 'h2000) & 'hFFFF) >> 14;
    longint residual = wrap_signed(longint'(angle) - (longint'(quadrant) << 14), 16);
    tb_cordic_t result;

    // quadrant pre-rotation
    case (quadrant)
      1: begin
        swap = x;
        x    = wrap_signed(-y, CORDIC_W);
        y    = swap;
      end
      2: begin
        x = wrap_signed(-x, CORDIC_W);
        y = wrap_signed(-y, CORDIC_W);
      end
      3: begin
        swap = x;
        x    = y;
        y    = wrap_signed(-swap, CORDIC_W);
      end
      default: ;
    endcase
    z = wrap_signed(residual <<< 4, CORDIC_W);

    // micro-rotations
    for (int i = 0; i < CORDIC_ITER; i++) begin
      if (z >= 0) begin
        x_next = x - (y >>> i);
        y_next = y + (x >>> i);
        z      = z - TB_ATAN[i];
      end else begin
        x_next = x + (y >>> i);
        y_next = y - (x >>> i);
        z      = z + TB_ATAN[i];
      end
      x = wrap_signed(x_next, CORDIC_W);
      y = wrap_signed(y_next, CORDIC_W);
      z = wrap_signed(z, CORDIC_W);
    end

    result       = cordic_gain(x, y, z);
    result.angle = 0;
    return result;
  endfunction

  function automatic tb_cordic_t cordic_vector(longint x_in, longint y_in);
    longint x = wrap_signed(x_in <<< 2, CORDIC_W);
    longint y = wrap_signed(y_in <<< 2, CORDIC_W);
    longint z = 0;
    longint x_next, y_next;

    // half-turn pre-rotation
    if (x < 0) begin
      x = wrap_signed(-x, CORDIC_W);
      y = wrap_signed(-y, CORDIC_W);
      z = wrap_signed(longint'(1) << 19, CORDIC_W);
    end

    // micro-rotations
    for (int i = 0; i < CORDIC_ITER; i++) begin
      if (y < 0) begin
        x_next = x - (y >>> i);
        y_next = y + (x >>> i);
        z      = z - TB_ATAN[i];
      end else begin
        x_next = x + (y >>> i);
        y_next = y - (x >>> i);
        z      = z + TB_ATAN[i];
      end
      x = wrap_signed(x_next, CORDIC_W);
      y = wrap_signed(y_next, CORDIC_W);
      z = wrap_signed(z, CORDIC_W);
    end

    return cordic_gain(x, y, z);
  endfunction

  // ==========================================================================
  // PI controller of one frame axis
  // ==========================================================================
  function automatic void pi_axis(input longint error, input longint kp, input longint ki,
                                  input int kp_shift, input int ki_shift, input longint ilimit,
                                  input longint feed_forward, input longint integ,
                                  output longint integ_new, output int voltage);
    longint proportional = (kp * error) >>> kp_shift;
    longint increment    = (ki * error) >>> ki_shift;
    longint bound        = ilimit <<< 16;
    integ_new = clamp(integ + increment, -bound, bound);
    voltage   = int'(saturate(proportional + (integ_new >>> 16) + feed_forward, 16));
  endfunction

  // ==========================================================================
  // One step, from the three calibrated currents to the compares
  // ==========================================================================
  function automatic tb_step_result_t compute_step(tb_axis_config_t cfg, int ia, int ib, int ic,
                                                   int step_angle, int delta, longint integ_d,
                                                   longint integ_q, int period);
    tb_step_result_t result;
    tb_step_t        step;
    longint s_alpha, s_beta, i_alpha, i_beta;
    longint advance, rotation;
    longint v[3];
    longint w, h, v_max, v_min, zero_sequence, duty;
    longint duty_min, duty_max;
    tb_cordic_t park, polar, inverse;

    step            = '{default: 0};
    step.ia         = ia;
    step.ib         = ib;
    step.ic         = ic;
    step.step_angle = step_angle;
    step.delta      = delta;
    step.period     = period;
    duty_min        = field_unsigned(cfg.duty_word, 0, 16);
    duty_max        = field_unsigned(cfg.duty_word, 16, 16);
    step.duty_min   = int'(duty_min);
    step.duty_max   = int'(duty_max);
    step.vmax       = int'(field_unsigned(cfg.limit_word, 16, 15));

    // Clarke and phase sum
    s_alpha        = 2 * longint'(ia) - ib - ic;
    s_beta         = longint'(ib) - ic;
    result.psum    = ia + ib + ic;
    i_alpha        = (s_alpha * CLARKE_ALPHA) >>> 16;
    i_beta         = (s_beta * CLARKE_BETA) >>> 16;
    result.sum_bad = (result.psum > cfg.sum_limit) || (result.psum < -cfg.sum_limit);

    // Park
    park    = cordic_rotate(i_alpha, i_beta, angle_wrap(-longint'(step_angle)));
    step.id = int'(saturate(park.x, 16));
    step.iq = int'(saturate(park.y, 16));

    // PI
    pi_axis(field_signed(cfg.ref_word, 0, 16) - step.id, field_unsigned(cfg.gain_d_word, 0, 16),
            field_unsigned(cfg.gain_d_word, 16, 16), int'(field_unsigned(cfg.shift_word, 0, 5)),
            int'(field_unsigned(cfg.shift_word, 8, 5)), field_unsigned(cfg.limit_word, 0, 15),
            field_signed(cfg.ff_word, 0, 16), integ_d, result.integ_d, step.ud);
    pi_axis(field_signed(cfg.ref_word, 16, 16) - step.iq, field_unsigned(cfg.gain_q_word, 0, 16),
            field_unsigned(cfg.gain_q_word, 16, 16), int'(field_unsigned(cfg.shift_word, 16, 5)),
            int'(field_unsigned(cfg.shift_word, 24, 5)), field_unsigned(cfg.limit_word, 0, 15),
            field_signed(cfg.ff_word, 16, 16), integ_q, result.integ_q, step.uq);

    // vector limit
    polar        = cordic_vector(step.ud, step.uq);
    step.m_raw   = int'(polar.x);
    step.phi     = polar.angle;
    step.limited = step.m_raw > step.vmax;
    step.m       = step.limited ? step.vmax : step.m_raw;

    // angle advance
    advance        = (longint'(delta) * field_unsigned(cfg.angle_cfg_word, 16, 10)) >>> 8;
    step.out_angle = angle_wrap(longint'(step_angle) + advance);
    rotation       = angle_wrap(longint'(step.out_angle) + step.phi);

    // inverse Park
    inverse      = cordic_rotate(step.m, 0, int'(rotation));
    step.v_alpha = int'(saturate(inverse.x, 16));
    step.v_beta  = int'(saturate(inverse.y, 16));

    // modulator
    w     = (longint'(step.v_beta) * MOD_SQRT3) >>> 16;
    h     = longint'(step.v_alpha) >>> 1;
    v[0]  = step.v_alpha;
    v[1]  = w - h;
    v[2]  = -w - h;
    v_max = v[0];
    v_min = v[0];
    for (int p = 1; p < TB_PHASES; p++) begin
      if (v[p] > v_max) v_max = v[p];
      if (v[p] < v_min) v_min = v[p];
    end
    zero_sequence = (v_max + v_min) >>> 1;
    for (int p = 0; p < TB_PHASES; p++) begin
      duty            = clamp(DUTY_HALF + v[p] - zero_sequence, duty_min, duty_max);
      step.compare[p] = int'((duty * period) >>> 15);
    end

    result.step = step;
    return result;
  endfunction

  // ==========================================================================
  // Model
  // ==========================================================================
`include "bya_foc_ref_model.svh"

endpackage
