// ============================================================================
// samples.h : sensor ring declaration
// ============================================================================

#ifndef SAMPLES_H
#define SAMPLES_H

#include "pitch.h"

#define SENSOR_TICKS 48

// Device memory: each field is read once, so every access must stay volatile
extern const sensor_sample_t sensor_ring[SENSOR_TICKS][AXES];
extern const uint32_t        sample_sequence[SEQUENCE_WORDS];

static inline const volatile sensor_sample_t *sensor_sample(uint32_t tick, uint32_t axis) {
  return &((const volatile sensor_sample_t(*)[AXES])sensor_ring)[tick][axis];
}

// Pops the sequence FIFO once and returns the ring slot it names
static inline uint32_t sample_slot(uint32_t tick) {
  uint32_t word = SEQUENCE_FIFO[tick % SEQUENCE_WORDS];
  uint32_t slot = word & 0xFFu;
  return slot < SENSOR_TICKS ? slot : 0u;
}

#endif
