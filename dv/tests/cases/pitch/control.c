// ============================================================================
// control.c : blade pitch control law of one axis
// ============================================================================

#include "pitch.h"

// ============================================================================
// Gains and limits (degrees, rpm, one tick per step)
// ============================================================================
#define RATED_SPEED_RPM    15.0f
#define REFERENCE_GAIN     1.6f
#define GAIN_PROPORTIONAL  0.35f
#define GAIN_INTEGRAL      0.08f
#define GAIN_FEED_FORWARD  0.9f
#define INTEGRAL_LIMIT     12.0f
#define ANGLE_MIN          0.0f
#define ANGLE_MAX          90.0f
#define RATE_LIMIT         0.75f
#define ERROR_LIMIT        25.0f
#define OVERSPEED_CRPM     2000u
#define SENSOR_BAD         0x0001u

void control_reset(axis_state_t *state) {
  state->integral    = 0.0f;
  state->command     = 0.0f;
  state->error       = 0.0f;
  state->flags       = 0u;
  state->fault_count = 0u;
}

uint32_t control_step(axis_state_t *state, int32_t angle_mdeg, uint32_t speed_crpm,
                      uint32_t status) {
  float    angle  = (float)angle_mdeg * 0.001f;
  float    speed  = (float)speed_crpm * 0.01f;
  float    excess = speed - RATED_SPEED_RPM;
  float    reference;
  float    error;
  float    target;
  float    delta;
  uint32_t flags = 0u;

  // Reference and PI terms
  reference = excess > 0.0f ? REFERENCE_GAIN * excess : 0.0f;
  error     = reference - angle;

  state->integral += GAIN_INTEGRAL * error;
  if (state->integral > INTEGRAL_LIMIT) state->integral = INTEGRAL_LIMIT;
  if (state->integral < -INTEGRAL_LIMIT) state->integral = -INTEGRAL_LIMIT;

  // Feed-forward scaled down as the blade turns out of the wind
  target = angle + GAIN_PROPORTIONAL * error + state->integral
         + GAIN_FEED_FORWARD * excess / (1.0f + angle * 0.05f);

  // Fault checks
  if (speed_crpm > OVERSPEED_CRPM) flags |= FLAG_OVERSPEED;
  if (status & SENSOR_BAD) flags |= FLAG_SENSOR;
  if (__builtin_fabsf(error) > ERROR_LIMIT) flags |= FLAG_FAULT;
  if (flags & (FLAG_OVERSPEED | FLAG_SENSOR | FLAG_FAULT)) {
    flags |= FLAG_FAULT;
    state->fault_count++;
    target = ANGLE_MAX;
  }

  // Rate and angle clamps
  delta = target - state->command;
  if (delta > RATE_LIMIT) {
    target = state->command + RATE_LIMIT;
    flags |= FLAG_RATE_CLAMP;
  } else if (delta < -RATE_LIMIT) {
    target = state->command - RATE_LIMIT;
    flags |= FLAG_RATE_CLAMP;
  }
  if (target > ANGLE_MAX) {
    target = ANGLE_MAX;
    flags |= FLAG_ANGLE_CLAMP;
  } else if (target < ANGLE_MIN) {
    target = ANGLE_MIN;
    flags |= FLAG_ANGLE_CLAMP;
  }

  state->command = target;
  state->error   = error;
  state->flags   = flags;
  return float_bits(target);
}
