// ============================================================================
// bya_foc_ideal.sv : double-precision step and its tolerance check
// ============================================================================

`timescale 1ns / 1ps

package bya_foc_ideal_pkg;
  import bya_foc_ref_pkg::tb_step_t;

  // ==========================================================================
  // Tolerances
  // ==========================================================================
  localparam real PI_VALUE          = 3.14159265358979323846;
  localparam real TURN              = 65536.0;
  localparam real FULL_SCALE        = 32768.0;
  localparam real CURRENT_TOLERANCE = 6.0;
  localparam real MAGNITUDE_TOLERANCE = 3.0;
  localparam real ANGLE_TOLERANCE   = 16.0;
  localparam real ANGLE_MAGNITUDE   = 1024.0;
  localparam real COMPARE_BASE      = 2.0;
  localparam real COMPARE_SCALE     = 12.0;

  typedef struct {
    real id;
    real iq;
    real m;
    real phi;
    real compare[3];
  } tb_ideal_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic real limit(real value, real low, real high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // Difference of two angles in LSB, folded into half a turn either way.
  function automatic real angle_difference(real first, real second);
    real difference = first - second;
    while (difference > TURN / 2.0) difference -= TURN;
    while (difference < -TURN / 2.0) difference += TURN;
    return difference;
  endfunction

  // ==========================================================================
  // Ideal step
  // ==========================================================================
  // Park uses the calibrated currents and step angle, the vector limit uses
  // ud and uq, and the duty chain starts from the step's own m and output
  // angle, so each stage is judged alone.
  function automatic tb_ideal_t ideal_step(tb_step_t step);
    tb_ideal_t ideal;
    real i_alpha, i_beta, theta, v_alpha, v_beta, v_max, v_min, zero_sequence, duty;
    real v[3];

    // Clarke and Park
    i_alpha  = (2.0 * step.ia - step.ib - step.ic) / 3.0;
    i_beta   = (real'(step.ib) - step.ic) / $sqrt(3.0);
    theta    = -2.0 * PI_VALUE * step.step_angle / TURN;
    ideal.id = i_alpha * $cos(theta) - i_beta * $sin(theta);
    ideal.iq = i_alpha * $sin(theta) + i_beta * $cos(theta);

    // polar form of the voltage
    ideal.m   = $sqrt(real'(step.ud) * step.ud + real'(step.uq) * step.uq);
    ideal.phi = $atan2(real'(step.uq), real'(step.ud)) / (2.0 * PI_VALUE) * TURN;
    if (ideal.phi < 0.0) ideal.phi += TURN;

    // inverse Park and modulator
    theta   = 2.0 * PI_VALUE * step.out_angle / TURN + $atan2(real'(step.uq), real'(step.ud));
    v_alpha = step.m * $cos(theta);
    v_beta  = step.m * $sin(theta);
    v[0]    = v_alpha;
    v[1]    = -v_alpha / 2.0 + v_beta * $sqrt(3.0) / 2.0;
    v[2]    = -v_alpha / 2.0 - v_beta * $sqrt(3.0) / 2.0;
    v_max   = v[0];
    v_min   = v[0];
    for (int p = 1; p < 3; p++) begin
      if (v[p] > v_max) v_max = v[p];
      if (v[p] < v_min) v_min = v[p];
    end
    zero_sequence = (v_max + v_min) / 2.0;
    for (int p = 0; p < 3; p++) begin
      duty             = limit(FULL_SCALE / 2.0 + v[p] - zero_sequence, step.duty_min, step.duty_max);
      ideal.compare[p] = duty * step.period / FULL_SCALE;
    end
    return ideal;
  endfunction

  // ==========================================================================
  // Tolerance check
  // ==========================================================================
  // Returns "" when the step is within every tolerance. Currents are compared
  // after saturating the ideal value to 16 bits.
  function automatic string check_step(tb_step_t step);
    tb_ideal_t ideal = ideal_step(step);
    string     message = "";
    real       compare_tolerance = COMPARE_BASE + COMPARE_SCALE * step.period / FULL_SCALE;

    if (magnitude(step.id - limit(ideal.id, -32768.0, 32767.0)) > CURRENT_TOLERANCE)
      message = {message, $sformatf(" id %0d ideal %0.2f;", step.id, ideal.id)};
    if (magnitude(step.iq - limit(ideal.iq, -32768.0, 32767.0)) > CURRENT_TOLERANCE)
      message = {message, $sformatf(" iq %0d ideal %0.2f;", step.iq, ideal.iq)};
    if (magnitude(step.m_raw - ideal.m) > MAGNITUDE_TOLERANCE)
      message = {message, $sformatf(" m_raw %0d ideal %0.2f;", step.m_raw, ideal.m)};
    if (ideal.m >= ANGLE_MAGNITUDE && magnitude(angle_difference(step.phi, ideal.phi)) > ANGLE_TOLERANCE)
      message = {message, $sformatf(" phi %0d ideal %0.2f;", step.phi, ideal.phi)};
    for (int p = 0; p < 3; p++) begin
      if (magnitude(step.compare[p] - ideal.compare[p]) > compare_tolerance)
        message = {message, $sformatf(" compare %0d %0d ideal %0.2f;", p, step.compare[p], ideal.compare[p])};
    end
    if (message != "") message = $sformatf("axis %0d step issued at %0d:%s", step.axis, step.issue_cycle, message);
    return message;
  endfunction

endpackage
