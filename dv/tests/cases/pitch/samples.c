// ============================================================================
// samples.c : preloaded sensor rings of the three axes
// ============================================================================

#include "samples.h"

// Blade angle in millidegrees, rotor speed in 0.01 rpm, status bit 0 = bad
#define ANGLE(t, a)  (4000 + 350 * (t) - 1100 * (a) + 41 * (((t) * 7 + (a) * 13) % 11))
#define SPEED(t, a)  (1420 + 9 * (t) + 4 * (a) + ((t) % 13 == 9 ? 700 : 0))
#define STATUS(t, a) (((t) * 3 + (a)) % 29 == 17 ? 1 : 0)

#define SAMPLE(t, a) {ANGLE(t, a), SPEED(t, a), STATUS(t, a)}
#define TICK(t)      {SAMPLE(t, 0), SAMPLE(t, 1), SAMPLE(t, 2)}

const sensor_sample_t sensor_ring[SENSOR_TICKS][AXES] __attribute__((section(".sensors"))) = {
    TICK(0),  TICK(1),  TICK(2),  TICK(3),  TICK(4),  TICK(5),  TICK(6),  TICK(7),
    TICK(8),  TICK(9),  TICK(10), TICK(11), TICK(12), TICK(13), TICK(14), TICK(15),
    TICK(16), TICK(17), TICK(18), TICK(19), TICK(20), TICK(21), TICK(22), TICK(23),
    TICK(24), TICK(25), TICK(26), TICK(27), TICK(28), TICK(29), TICK(30), TICK(31),
    TICK(32), TICK(33), TICK(34), TICK(35), TICK(36), TICK(37), TICK(38), TICK(39),
    TICK(40), TICK(41), TICK(42), TICK(43), TICK(44), TICK(45), TICK(46), TICK(47)};
