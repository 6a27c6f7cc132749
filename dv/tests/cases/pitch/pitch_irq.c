// ============================================================================
// pitch_irq.c : pitch loop with one software interrupt per axis read
// ============================================================================

#include "pitch.h"
#include "samples.h"

#define TICKS      16
#define BUSY_READS 2

typedef struct {
  int32_t  angle_mdeg;
  uint32_t speed_crpm;
  uint32_t status;
  uint32_t valid;
} mailbox_t;

static axis_state_t      axes[AXES];
static mailbox_t         mailbox;
static volatile uint32_t tick_count;
static volatile uint32_t soft_count;
static volatile uint32_t request_tick;
static volatile uint32_t request_axis;
static volatile uint32_t unexpected_traps;
static uint32_t          next_compare;
static uint32_t          command_history[AXES];
static volatile uint32_t background_sum;

// The sensor read runs in the software interrupt, posted by the loop itself
static void read_sensors(void) {
  const volatile sensor_sample_t *sample = sensor_sample(request_tick, request_axis);
  volatile mailbox_t             *box    = &mailbox;
  box->angle_mdeg = sample->angle_mdeg;
  box->speed_crpm = sample->speed_crpm;
  box->status     = sample->status;
  box->valid      = 1u;
}

void handle_trap(uint32_t cause) {
  if (cause == MCAUSE_MTI) {
    next_compare += TIMER_PERIOD;
    write_reg(CLINT_MTIMECMP, next_compare);
    tick_count++;
  } else if (cause == MCAUSE_MSI) {
    write_reg(CLINT_MSIP, 0);
    read_sensors();
    soft_count++;
  } else {
    unexpected_traps++;
  }
}

// Background work while polling for the mailbox, so that the software
// interrupt lands in ordinary code and not after a WFI
static void background_step(void) {
  uint32_t sum = background_sum;
  for (uint32_t axis = 0; axis < AXES; axis++) sum = (sum << 3 | sum >> 29) + command_history[axis];
  background_sum = sum;
}

int main(void) {
  volatile mailbox_t *box    = &mailbox;
  uint32_t            seen   = 0;
  uint32_t            faults = 0;
  uint32_t            slot;

  for (uint32_t axis = 0; axis < AXES; axis++) control_reset(&axes[axis]);

  // Timer and software interrupt
  next_compare = TIMER_PERIOD;
  write_reg(CLINT_MTIMECMP + 4, 0);
  write_reg(CLINT_MTIMECMP, next_compare);
  set_mie(MIE_MTIE | MIE_MSIE);
  enable_interrupts();

  // Control loop
  for (uint32_t tick = 0; tick < TICKS; tick++) {
    while (tick_count == seen) wait_for_interrupt();
    seen = tick_count;
    slot = sample_slot(tick);

    for (uint32_t axis = 0; axis < AXES; axis++) {
      uint32_t command;

      box->valid   = 0u;
      request_tick = slot;
      request_axis = axis;
      // The last reads poll instead of sleeping, which costs up to one step batch
      write_reg(CLINT_MSIP, 1);
      if (tick * AXES + axis < TICKS * AXES - BUSY_READS) {
        wait_for_interrupt();
        while (!box->valid) {
        }
      } else {
        while (!box->valid) background_step();
      }

      command = control_step(&axes[axis], box->angle_mdeg, box->speed_crpm, box->status);
      ACTUATOR[axis].command  = command;
      ACTUATOR[axis].flags    = axes[axis].flags;
      ACTUATOR[axis].sequence = soft_count;
      command_history[axis]   = command;
    }
  }

  disable_interrupts();
  for (uint32_t axis = 0; axis < AXES; axis++) faults += axes[axis].fault_count;
  return (int)(0x600D0000u | (faults << 8) | unexpected_traps);
}
