// ============================================================================
// pitch.h : shared definitions of the pitch-loop programs
// ============================================================================

#ifndef PITCH_H
#define PITCH_H

#include <stdint.h>

// ============================================================================
// Memory map
// ============================================================================
#define ACTUATOR_BASE   0x50000000u
#define SEQUENCE_BASE   0x40001000u
#define CLINT_MSIP      0x02000000u
#define CLINT_MTIMECMP  0x02004000u

#define AXES            3
#define MCAUSE_MSI      0x80000003u
#define MCAUSE_MTI      0x80000007u
#define MIE_MSIE        0x008u
#define MIE_MTIE        0x080u
#define MSTATUS_MIE     0x008u

// The simulator checks interrupts only between batches of 5,000 steps or
// after a WFI, and mtime runs ahead while every hart sleeps
#define TIMER_PERIOD    2000u

// ============================================================================
// Devices
// ============================================================================
// Sensor ring entry of one axis; every field is read exactly once
typedef struct {
  int32_t  angle_mdeg;
  uint16_t speed_crpm;
  uint16_t status;
} sensor_sample_t;

// Actuator registers of one axis
typedef struct {
  uint32_t command;
  uint32_t flags;
  uint32_t sequence;
  uint32_t reserved;
} actuator_t;

#define ACTUATOR ((volatile actuator_t *)ACTUATOR_BASE)

// Sample sequence FIFO of the sensor front end. A read of any word of its
// 256-byte window pops the oldest entry, which names the ring slot of the
// newest sample set. Pops walk the window so that Spike's plain memory returns
// the same words as the device.
#define SEQUENCE_WORDS  64u
#define SEQUENCE_TAG    0x5E900000u
#define SEQUENCE_FIFO   ((volatile const uint32_t *)SEQUENCE_BASE)

#define FLAG_ANGLE_CLAMP 0x01u
#define FLAG_RATE_CLAMP  0x02u
#define FLAG_OVERSPEED   0x04u
#define FLAG_SENSOR      0x08u
#define FLAG_FAULT       0x80u

// ============================================================================
// Control law
// ============================================================================
typedef struct {
  float    integral;
  float    command;
  float    error;
  uint32_t flags;
  uint32_t fault_count;
} axis_state_t;

void     control_reset(axis_state_t *state);
uint32_t control_step(axis_state_t *state, int32_t angle_mdeg, uint32_t speed_crpm,
                      uint32_t status);

static inline void write_reg(uint32_t addr, uint32_t value) {
  *(volatile uint32_t *)addr = value;
}

static inline void set_mie(uint32_t mask) {
  __asm__ volatile("csrs mie, %0" : : "r"(mask));
}

static inline void clear_mie(uint32_t mask) {
  __asm__ volatile("csrc mie, %0" : : "r"(mask));
}

static inline void enable_interrupts(void) {
  __asm__ volatile("csrsi mstatus, 8");
}

static inline void disable_interrupts(void) {
  __asm__ volatile("csrci mstatus, 8");
}

static inline void wait_for_interrupt(void) {
  __asm__ volatile("wfi");
}

static inline uint32_t float_bits(float value) {
  union {
    float    f;
    uint32_t u;
  } convert;
  convert.f = value;
  return convert.u;
}

#endif
