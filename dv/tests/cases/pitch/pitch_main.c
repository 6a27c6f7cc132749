// ============================================================================
// pitch_main.c : timer-driven pitch loop for three blade axes
// ============================================================================

#include "pitch.h"
#include "samples.h"

#define TICKS 16

static axis_state_t      axes[AXES];
static volatile uint32_t tick_count;
static volatile uint32_t unexpected_traps;
static uint32_t          next_compare;

void handle_trap(uint32_t cause) {
  if (cause == MCAUSE_MTI) {
    next_compare += TIMER_PERIOD;
    write_reg(CLINT_MTIMECMP, next_compare);
    tick_count++;
  } else {
    unexpected_traps++;
  }
}

int main(void) {
  uint32_t seen = 0;
  uint32_t faults = 0;
  uint32_t slot;

  for (uint32_t axis = 0; axis < AXES; axis++) control_reset(&axes[axis]);

  // Timer
  next_compare = TIMER_PERIOD;
  write_reg(CLINT_MTIMECMP + 4, 0);
  write_reg(CLINT_MTIMECMP, next_compare);
  set_mie(MIE_MTIE);
  enable_interrupts();

  // Control loop
  for (uint32_t tick = 0; tick < TICKS; tick++) {
    while (tick_count == seen) wait_for_interrupt();
    seen = tick_count;
    slot = sample_slot(tick);

    for (uint32_t axis = 0; axis < AXES; axis++) {
      const volatile sensor_sample_t *sample = sensor_sample(slot, axis);
      int32_t  angle   = sample->angle_mdeg;
      uint32_t speed   = sample->speed_crpm;
      uint32_t status  = sample->status;
      uint32_t command = control_step(&axes[axis], angle, speed, status);

      ACTUATOR[axis].command  = command;
      ACTUATOR[axis].flags    = axes[axis].flags;
      ACTUATOR[axis].sequence = (tick << 8) | slot;
    }
  }

  // Last tick with interrupts masked: the WFI wakes on the pending timer
  // without taking the trap
  disable_interrupts();
  next_compare += TIMER_PERIOD;
  write_reg(CLINT_MTIMECMP, next_compare);
  wait_for_interrupt();
  clear_mie(MIE_MTIE);

  for (uint32_t axis = 0; axis < AXES; axis++) faults += axes[axis].fault_count;
  return (int)(0x600D0000u | (faults << 8) | unexpected_traps);
}
