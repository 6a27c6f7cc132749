// ============================================================================
// pitch_store.c : pitch loop with a record log ahead of each command
// ============================================================================

#include "pitch.h"
#include "samples.h"

#define TICKS       12
#define LOG_ENTRIES 8
#define HISTORY     8

typedef struct {
  uint32_t tick;
  int32_t  angle_mdeg;
  uint16_t speed_crpm;
  uint8_t  axis;
  uint8_t  flags;
  uint32_t error;
  uint32_t integral;
  uint32_t command;
  uint8_t  tag[4];
  uint16_t fault_count;
  uint16_t sequence;
  uint32_t checksum;
} log_record_t;

static axis_state_t      axes[AXES];
static log_record_t      record_log[LOG_ENTRIES];
static int32_t           history[AXES][HISTORY];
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

// Each word is read back right after it was written, so most loads forward
static uint32_t record_checksum(volatile log_record_t *record) {
  volatile uint32_t *words = (volatile uint32_t *)record;
  uint32_t           sum   = 0;
  for (uint32_t index = 0; index < sizeof(log_record_t) / 4 - 1; index++) {
    sum = (sum << 5 | sum >> 27) ^ words[index];
  }
  return sum;
}

static int32_t filtered_angle(uint32_t axis, uint32_t tick, int32_t angle) {
  volatile int32_t *ring = history[axis];
  int32_t           sum  = 0;
  ring[tick % HISTORY]   = angle;
  for (uint32_t index = 0; index < HISTORY; index++) sum += ring[index];
  return tick < HISTORY ? angle : sum / HISTORY;
}

int main(void) {
  uint32_t seen     = 0;
  uint32_t faults   = 0;
  uint32_t sequence = 0;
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
      volatile log_record_t          *record = &record_log[sequence % LOG_ENTRIES];
      int32_t                         angle  = sample->angle_mdeg;
      uint32_t                        speed  = sample->speed_crpm;
      uint32_t                        status = sample->status;
      int32_t                         smooth = filtered_angle(axis, tick, angle);
      uint32_t command = control_step(&axes[axis], smooth, speed, status);

      // Record ahead of the actuator write
      record->tick        = tick;
      record->angle_mdeg  = angle;
      record->speed_crpm  = (uint16_t)speed;
      record->axis        = (uint8_t)axis;
      record->flags       = (uint8_t)axes[axis].flags;
      record->error       = float_bits(axes[axis].error);
      record->integral    = float_bits(axes[axis].integral);
      record->command     = command;
      record->tag[0]      = 'P';
      record->tag[1]      = (uint8_t)('0' + axis);
      record->tag[2]      = (uint8_t)tick;
      record->tag[3]      = (uint8_t)(sequence >> 8);
      record->fault_count = (uint16_t)axes[axis].fault_count;
      record->sequence    = (uint16_t)sequence;
      record->checksum    = record_checksum(record);
      sequence++;

      ACTUATOR[axis].command  = command;
      ACTUATOR[axis].flags    = axes[axis].flags;
      ACTUATOR[axis].sequence = record->checksum;
    }
  }

  disable_interrupts();
  for (uint32_t axis = 0; axis < AXES; axis++) faults += axes[axis].fault_count;
  return (int)(0x600D0000u | (faults << 8) | unexpected_traps);
}
