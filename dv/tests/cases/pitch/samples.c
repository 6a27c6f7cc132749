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

// Slot of each tick's sample set, in pop order
#define SEQUENCE(t) (SEQUENCE_TAG | (((t) * 5u + 3u) % SENSOR_TICKS))

const uint32_t sample_sequence[SEQUENCE_WORDS] __attribute__((section(".sequence"))) = {
    SEQUENCE(0),  SEQUENCE(1),  SEQUENCE(2),  SEQUENCE(3),  SEQUENCE(4),  SEQUENCE(5),
    SEQUENCE(6),  SEQUENCE(7),  SEQUENCE(8),  SEQUENCE(9),  SEQUENCE(10), SEQUENCE(11),
    SEQUENCE(12), SEQUENCE(13), SEQUENCE(14), SEQUENCE(15), SEQUENCE(16), SEQUENCE(17),
    SEQUENCE(18), SEQUENCE(19), SEQUENCE(20), SEQUENCE(21), SEQUENCE(22), SEQUENCE(23),
    SEQUENCE(24), SEQUENCE(25), SEQUENCE(26), SEQUENCE(27), SEQUENCE(28), SEQUENCE(29),
    SEQUENCE(30), SEQUENCE(31), SEQUENCE(32), SEQUENCE(33), SEQUENCE(34), SEQUENCE(35),
    SEQUENCE(36), SEQUENCE(37), SEQUENCE(38), SEQUENCE(39), SEQUENCE(40), SEQUENCE(41),
    SEQUENCE(42), SEQUENCE(43), SEQUENCE(44), SEQUENCE(45), SEQUENCE(46), SEQUENCE(47),
    SEQUENCE(48), SEQUENCE(49), SEQUENCE(50), SEQUENCE(51), SEQUENCE(52), SEQUENCE(53),
    SEQUENCE(54), SEQUENCE(55), SEQUENCE(56), SEQUENCE(57), SEQUENCE(58), SEQUENCE(59),
    SEQUENCE(60), SEQUENCE(61), SEQUENCE(62), SEQUENCE(63)};
