// ============================================================================
// bya_foc_motor.svh : PMSM in the rotor frame
// ============================================================================

// Per-unit values: current in ADC full scale, voltage in DC-link volts and
// time in clock cycles, so R is in volts per full scale, L in volt-cycles
// per full scale and the flux in volt-cycles per electrical radian.
class bya_foc_motor;
  real resistance;
  real inductance_d;
  real inductance_q;
  real flux;
  int  pole_pairs;

  real speed;
  real speed_target;
  real speed_ramp;

  real theta;
  real current_d;
  real current_q;

  function new();
    resistance   = 0.5;
    inductance_d = 2560.0;
    inductance_q = 2560.0;
    flux         = 0.0;
    pole_pairs   = 4;
    speed        = 0.0;
    speed_target = 0.0;
    speed_ramp   = 0.0;
    theta        = 0.0;
    current_d    = 0.0;
    current_q    = 0.0;
  endfunction

  // mechanical speed in radians per cycle, ramp in radians per cycle squared
  function void set_speed(real target, real ramp = 0.0);
    speed_target = target;
    speed_ramp   = ramp;
    if (ramp == 0.0) speed = target;
  endfunction

  // speed given as electrical angle LSB per cycle
  function void set_electrical_speed(real lsb_per_cycle, real ramp = 0.0);
    set_speed(lsb_per_cycle * 2.0 * 3.14159265358979 / 65536.0 / pole_pairs, ramp);
  endfunction

  function real electrical_angle();
    return theta * pole_pairs;
  endfunction

  function real electrical_speed();
    return speed * pole_pairs;
  endfunction

  // electrical angle as 16-bit encoder counts
  function int angle_counts();
    real turns;
    turns = electrical_angle() / (2.0 * 3.14159265358979);
    turns = turns - $floor(turns);
    return int'($floor(turns * 65536.0)) & 16'hFFFF;
  endfunction

  // phase current p
  function real phase_current(int p);
    real angle;
    real alpha;
    real beta;
    angle = electrical_angle();
    alpha = current_d * $cos(angle) - current_q * $sin(angle);
    beta  = current_d * $sin(angle) + current_q * $cos(angle);
    case (p)
      0:       return alpha;
      1:       return -0.5 * alpha + 0.8660254037844386 * beta;
      default: return -0.5 * alpha - 0.8660254037844386 * beta;
    endcase
  endfunction

  // One explicit Euler step of dt cycles from the pole voltages of the three
  // phases, measured from the negative DC rail
  function void integrate(real pole_a, real pole_b, real pole_c, real dt);
    real neutral;
    real alpha;
    real beta;
    real angle;
    real volt_d;
    real volt_q;
    real omega;
    real next_d;
    real next_q;

    neutral = (pole_a + pole_b + pole_c) / 3.0;
    alpha   = pole_a - neutral;
    beta    = ((pole_b - neutral) - (pole_c - neutral)) / 1.7320508075688772;
    angle   = electrical_angle();
    volt_d  = alpha * $cos(angle) + beta * $sin(angle);
    volt_q  = -alpha * $sin(angle) + beta * $cos(angle);
    omega   = electrical_speed();

    next_d = current_d + dt * (volt_d - resistance * current_d
                               + omega * inductance_q * current_q) / inductance_d;
    next_q = current_q + dt * (volt_q - resistance * current_q
                               - omega * inductance_d * current_d - omega * flux) / inductance_q;
    current_d = next_d;
    current_q = next_q;

    theta = theta + speed * dt;
    if (theta > 6.283185307179586) theta = theta - 6.283185307179586;
    if (theta < 0.0) theta = theta + 6.283185307179586;

    if (speed < speed_target) begin
      speed = speed + speed_ramp * dt;
      if (speed > speed_target || speed_ramp == 0.0) speed = speed_target;
    end else if (speed > speed_target) begin
      speed = speed - speed_ramp * dt;
      if (speed < speed_target || speed_ramp == 0.0) speed = speed_target;
    end
  endfunction
endclass
