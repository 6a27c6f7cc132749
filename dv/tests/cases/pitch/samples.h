// ============================================================================
// samples.h : sensor ring declaration
// ============================================================================

#ifndef SAMPLES_H
#define SAMPLES_H

#include "pitch.h"

#define SENSOR_TICKS 48

// Device memory: each field is read once, so every access must stay volatile
extern const sensor_sample_t sensor_ring[SENSOR_TICKS][AXES];

static inline const volatile sensor_sample_t *sensor_sample(uint32_t tick, uint32_t axis) {
  return &((const volatile sensor_sample_t(*)[AXES])sensor_ring)[tick][axis];
}

#endif
