=====================================================
Biya Current-Loop Controller Interface Specification
=====================================================

1 Overview
==========

The current-loop controller closes the phase-current loops of the pitch
motors. Each blade's pitch axis is driven by a permanent-magnet synchronous
motor on a three-phase two-level inverter. In every PWM period the block
triggers the phase-current ADC, captures each rotor's electrical angle,
transforms the measured currents into the rotor frame (d, q), runs a PI
controller for each of id and iq toward references set by software, limits
the voltage vector, transforms it back and drives the inverter with
center-aligned space-vector PWM with dead time. It trips an axis, turning its
six gates off, on overcurrent, on a gate-driver fault, on the system trip
input, on a software request and after repeated bad steps.

The block ``bya_foc`` stands alone. It has one clock (``clk_i``) and one
active-low asynchronous reset (``rst_ni``), which the integrator must
deassert synchronously to the clock. The ADC sample stream, the angle
inputs, the system trip and APB are synchronous to ``clk_i``. The gate-driver
fault inputs are asynchronous and pass a two-flop synchronizer. The
reference implementation targets 575 MHz on ASAP7.

Throughout this document, "in cycle t" means sampled by the rising edge that
ends cycle t. A register written at the end of cycle t shows its new value
from cycle t + 1, and an APB write whose access phase is in cycle t takes
effect at the end of cycle t. sat16(v) saturates v to the range -32,768 to
32,767. The operator ``>>>`` is an arithmetic right shift, which rounds
toward minus infinity. No step rounds in any other way.

2 Parameters and formats
========================

The following table gives the parameter and the number formats.

.. table:: Parameter and formats

   ================== ====================================================================
   Item               Value
   ================== ====================================================================
   ``AXES``           Number of axes, 1 to 4, default 3. CHANNELS = 3 x AXES
   Channel index      Channel c = 3a + p carries phase p (0 = a, 1 = b, 2 = c) of axis a
   Current            16-bit two's complement per unit of the ADC full scale (Q1.15)
   Voltage            16-bit two's complement per unit of the DC-link voltage (Q1.15).
                      The linear range of the modulator is a magnitude of 18,918
   Duty               Unsigned, 32,768 is a duty of 1
   Angle              16-bit unsigned electrical angle, a full turn is 65,536. Angle sums
                      and differences wrap modulo 65,536; every other result saturates or
                      is shown below to fit
   Integrator         32-bit two's complement with 16 fraction bits below the voltage LSB
   PERIOD             256 to 65,535 cycles from the valley to the peak of the time base
   Dead time          0 to 1,023 cycles
   ================== ====================================================================

The block does not compensate the DC-link voltage. Software scales the
gains and limits.

3 Port list
===========

All struct types are defined in the package ``bya_foc_pkg``.

.. table:: Ports of ``bya_foc``

   ===================== ====== ================================ ==================================================
   Port                  Dir    Type / width                     Description
   ===================== ====== ================================ ==================================================
   ``clk_i``             in     1                                Clock
   ``rst_ni``            in     1                                Asynchronous reset, active low
   ``adc_trigger_o``     out    1                                Conversion request, one-cycle pulse, from a flop
   ``adc_sample_i``      in     bya_foc_sample_t                 ADC sample, at most one per cycle, no ready
   ``angle_i``           in     bya_foc_angle_t [AXES-1:0]       Electrical angle per axis, a level
   ``gate_o``            out    [AXES-1:0][5:0]                  Gate enables per axis, from flops, 1 = switch on
   ``gate_fault_ni``     in     [AXES-1:0]                       Gate-driver fault per axis, active low, asynchronous
   ``system_trip_i``     in     1                                System trip, level, trips every axis while high
   ``tripped_o``         out    [AXES-1:0]                       Axis tripped, level, from a flop
   ``step_done_o``       out    [AXES-1:0]                       Step committed, one-cycle pulse, from a flop
   ``irq_o``             out    1                                Interrupt, level, from a flop
   ``apb_psel_i``        in     1                                APB4 select
   ``apb_penable_i``     in     1                                APB4 enable
   ``apb_pwrite_i``      in     1                                APB4 write
   ``apb_paddr_i``       in     12                               APB4 byte address
   ``apb_pwdata_i``      in     32                               APB4 write data
   ``apb_pstrb_i``       in     4                                APB4 write strobes
   ``apb_pprot_i``       in     3                                APB4 protection, ignored
   ``apb_prdata_o``      out    32                               APB4 read data
   ``apb_pready_o``      out    1                                APB4 ready, high in every cycle outside reset
   ``apb_pslverr_o``     out    1                                APB4 error
   ===================== ====== ================================ ==================================================

Bit 2p of an axis's ``gate_o`` is the high-side switch of phase p and bit
2p + 1 is its low-side switch. The following table gives the fields of the
two port structs. The packed order is the order of the table, first field
most significant.

.. table:: Port structs

   ================== ============ ====== ======================================================
   Struct             Field        Width  Meaning
   ================== ============ ====== ======================================================
   bya_foc_sample_t   ``valid``    1      A sample is present in this cycle
                      ``channel``  4      Channel index
                      ``value``    16     Raw ADC value, two's complement
                      ``error``    1      The ADC flags this conversion as faulty
   bya_foc_angle_t    ``value``    16     Electrical angle
                      ``error``    1      The encoder flags the angle as invalid
   ================== ============ ====== ======================================================

4 Time base and PWM
===================

4.1 Time base
-------------

One up-down counter serves every axis. In the first cycle after reset it is
zero and counts up. It counts 0, 1, ..., PERIOD, PERIOD - 1, ..., 1, 0, 1 and
so on, so a PWM period lasts 2 x PERIOD cycles. The cycles whose value was
reached counting up, from the valley value 0 to the peak value PERIOD, form
the up half. The cycles with the values PERIOD - 1 down to 1 form the down
half. A valley cycle is a cycle in which the counter is zero. A write of
PERIOD restarts the counter, which is zero and counts up in the cycle after
the write. The time base runs whether any axis is enabled or not.

``adc_trigger_o`` is high in exactly the cycles of the up half in which the
counter equals TRIGGER_COUNT as it was in the cycle before, because the
trigger comes from a flop. A write of TRIGGER_COUNT in cycle t therefore
moves the trigger from cycle t + 2 on. Such a cycle is the trigger cycle T of every
axis. With TRIGGER_COUNT equal to PERIOD the trigger falls on the peak, the
middle of the zero vector with every low side on, where low-side shunts are
sampled.

4.2 Compares
------------

Each axis has three active compares, three shadow compares and a pending
flag. A committed step writes the shadow compares and sets the pending flag
(section 6.9). At the end of every valley cycle V, an axis whose pending
flag is set in V copies its shadow compares into its active compares and
clears the flag. A step whose ``step_done_o`` pulse is in cycle V or earlier
is therefore loaded at V, and a step committed in the valley cycle itself
(pulse in V + 1) waits for the next valley. A shadow written twice before a
valley is loaded with its second value. The pending flag is cleared when the
axis stops.

The high-side command of phase p is on in cycle t while the counter is
below the phase's active compare, so the high-side pulse is centred on the
valley. The low-side command is its complement. A compare of zero keeps the
high side off, and a compare of PERIOD keeps it on in every cycle but the
peak.

4.3 Dead time and gates
-----------------------

Each of the six gates of an axis turns on only after its own command has
been on for more than DEAD_TIME cycles while the axis's gates are enabled,
and turns off in the cycle after its command goes off. With n(t) the number
of consecutive cycles up to and including t in which the gate's command has
been on and enable has been true (zero when either is false in t), the gate
flop follows

   gate(t + 1) = command(t) and n(t) > DEAD_TIME and enable(t),

where enable(t) is true when the axis is RUNNING and STARTED and not TRIPPED
in cycle t. A command pulse of L cycles therefore gives a gate pulse of
L - DEAD_TIME cycles, and none when L is DEAD_TIME or less. Every turn-on of
a gate follows at least DEAD_TIME cycles with both gates of its phase off,
also when the axis's gates are enabled again after a stop, and both gates of
a phase are never on in one cycle. Reset turns every gate
off at once.

An axis becomes STARTED at the end of the first valley cycle at which it is
running and loads a committed step of its current run. Until then its gates
stay off.

5 Axis state and control step
=============================

5.1 Axis state
--------------

An axis is enabled by CTRL.ENABLE. It starts at the first trigger cycle T in
which it is enabled, not tripped and not running, and it is RUNNING from
T + 1. At the start trigger both integrators are cleared, the previous angle
is made invalid, the consecutive bad-step count is cleared, and the
configuration shadow is loaded whatever UPDATE_LOCK holds. A trigger in
which the axis also trips, or in which a write clears ENABLE, does not start
it, and BAD_RUN and the shadow keep their values.

The axis stops at the end of a cycle in which it trips or in which a write
clears ENABLE. A write of ENABLE = 0 in cycle t therefore gives RUNNING = 0
from t + 1 and every gate of the axis off from t + 2. A stop clears STARTED,
the pending flag, the sample window and its phase records, and makes a step
of the axis in flight stale (section 6.9).

5.2 Trigger
-----------

In each trigger cycle T, for every axis that is running in T or starts at T:

1. The configuration shadow is loaded from the registers as they are in
   cycle T, unless UPDATE_LOCK is set in T and the trigger is not a start.
   A register write in the trigger cycle therefore takes effect at the next
   trigger. The shadow holds every per-axis configuration register (REF, FF,
   GAIN_D, GAIN_Q, SHIFT, LIMIT, OC_LIMIT, ANGLE_CFG), the calibration of the
   axis's three channels, and the block's SAMPLE_WINDOW, DUTY, SUM_LIMIT and
   BAD_LIMIT. Every step uses the shadow only, and PERIOD, which cannot
   change while an axis is enabled.
2. The angle input and its error flag are registered at the end of T. In
   T + 1 the step angle is formed as raw + ANGLE_OFFSET, and delta as raw
   minus the previous angle, as a signed 16-bit value, or zero while the
   previous angle is invalid. The previous angle then becomes raw if the
   flag is clear, and invalid if it is set.
3. The phase records are cleared and the axis's sample window opens. It
   covers the samples presented in cycles T + 1 to T + SAMPLE_WINDOW and
   ends early at the axis's issue.

A trigger whose angle carries the error flag gives a bad step of cause
ANGLE at the end of T + 1. Its window still opens, and its samples are
recorded and compared with the overcurrent limit, but the axis never becomes
ready in it and no incomplete bad step follows.

5.3 Samples
-----------

A sample is classified in the cycle t in which it is presented at the port:

* a channel of CHANNELS or above is stray,
* a sample of an axis that is not running in t is ignored (no status bit, no
  overcurrent compare),
* a sample of a running axis in its window (T + 1 <= t <= T + SAMPLE_WINDOW,
  and the axis has not issued before t) is a window sample,
* any other sample of a running axis is stray, a sample in the trigger cycle
  itself included.

Every sample of a running axis, window or stray, clean or error-flagged, is
calibrated with its channel's shadow values as they are in cycle t, as

   d = value - OFFSET (17 bits), p = d x GAIN (33 bits), cal = sat16(p >>> 14),

with GAIN unsigned, so a GAIN of 16,384 is a gain of one. A calibrated value
above OC_LIMIT or below -OC_LIMIT trips the axis with cause OVERCURRENT. The
flag is registered at the end of t + 4 and the axis is tripped from t + 6,
also when it stopped after the sample was presented.

A window sample is recorded at the end of cycle t + 4. A clean one sets its
phase's value to cal and its recorded flag, the latest one winning. An
error-flagged one clears its phase's recorded flag and sets
SAMPLE_STATUS.ERROR, so a later clean sample of that phase in the same window
still completes the set. A record write is dropped if the axis issued in cycle t + 4 or earlier or has
stopped. A stray sample sets SAMPLE_STATUS.STRAY and IRQ_STATUS.STRAY at the
end of t + 4. Every error-flagged window sample sets SAMPLE_STATUS.ERROR,
also when its record write is dropped.

5.4 Issue
---------

An axis is ready in cycle x when its three phases are recorded, its
trigger's angle was clean, it has not issued in this window, its window has
not timed out, it has no step in flight and it is running. In every cycle
the lowest ready axis issues and takes the record contents of that cycle.
Other ready axes stay ready. An axis whose third phase is presented in
cycle t is ready, and issues, in t + 5. Because at most one sample arrives
per cycle, at most one set becomes ready per cycle, so an issue never waits
for a lower axis and every step issues in the cycle its set becomes ready.

5.5 Bad steps
-------------

A bad step has one of three causes:

* ANGLE: the trigger's angle carried the error flag (end of T + 1),
* INCOMPLETE: the axis has not issued and is not ready in cycle
  T + SAMPLE_WINDOW + 5, the cycle after the last possible record write of
  the window (end of that cycle),
* SUM: the step's phase sum failed its check (end of its commit cycle,
  section 6.9).

At a bad step BAD_COUNT counts up by one (32 bits, wrapping), the
consecutive count BAD_RUN counts up by one (saturating at 15),
IRQ_STATUS.BAD_STEP is set and the compares hold. When the new BAD_RUN
reaches BAD_LIMIT, the axis trips at the same clock edge with cause
BAD_INCOMPLETE, BAD_ANGLE or BAD_SUM, the cause of this bad step. A
committed step clears BAD_RUN.

5.6 Window bound
----------------

SAMPLE_WINDOW + 128 must not exceed 2 x PERIOD. Writes of SAMPLE_WINDOW and
of PERIOD that would break the bound are refused (section 8). A window, its
issue and its step therefore end before the next trigger, so no trigger
meets an open window or a step of the same axis in flight, and the shadow
never changes under a step. Should a trigger still find an axis's window
open, the window is closed as an INCOMPLETE bad step first.

6 Step arithmetic
=================

6.1 Inputs
----------

A step takes the three recorded phase currents ia, ib and ic, the step
angle and delta of its trigger, and the axis's shadow. Every width below is
a two's complement width unless the value is said to be unsigned.

6.2 Clarke transform and phase-sum check
-----------------------------------------

The following table gives the Clarke transform.

.. table:: Clarke transform

   ============ ============================================== ========
   Value        Definition                                     Width
   ============ ============================================== ========
   s_alpha      2 ia - ib - ic                                 18
   s_beta       ib - ic                                        17
   psum         ia + ib + ic                                   18
   i_alpha      (s_alpha x 21,845) >>> 16                      18
   i_beta       (s_beta x 37,837) >>> 16                       18
   ============ ============================================== ========

The constants are round(2^16 / 3) and round(2^16 / sqrt(3)). The step fails
its phase-sum check when psum is above SUM_LIMIT or below -SUM_LIMIT.

6.3 Park transform
------------------

(x, y) is (i_alpha, i_beta) rotated by the CORDIC (section 6.8) by the angle
(0 - step angle) modulo 65,536. Then id = sat16(x) and iq = sat16(y).

6.4 PI controller
-----------------

The same steps apply to the d axis and to the q axis, each with its own
reference, feed-forward, gains, shifts and integrator I.

.. table:: PI controller

   ============ ================================================================ ========
   Value        Definition                                                       Width
   ============ ================================================================ ========
   e            REF - i                                                          17
   P            (KP x e) >>> KP_SHIFT, KP unsigned                               33
   inc          (KI x e) >>> KI_SHIFT, KI unsigned                               33
   Isum         I + inc                                                          34
   I_new        Isum clamped to -(ILIMIT x 2^16) .. +(ILIMIT x 2^16)              32
   u            sat16(P + (I_new >>> 16) + FF)                                   16
   ============ ================================================================ ========

The step reads the integrator as the axis's previous committed step left it.
It writes I_new back only when it commits and is not limited.

6.5 Voltage limit
-----------------

(m_raw, phi) is the magnitude and angle of (ud, uq) from the CORDIC in
vectoring mode (section 6.8). m_raw fits 17 bits unsigned. When m_raw is
above VMAX, m is VMAX and the step is limited. Otherwise m is m_raw and the
step is not limited.

6.6 Angle advance
-----------------

The output angle advances the step angle by a fraction of the angle's
change over the last period.

.. table:: Angle advance

   ============ ================================================================ ========
   Value        Definition                                                       Width
   ============ ================================================================ ========
   adv          (delta x ADVANCE) >>> 8, delta signed, ADVANCE 0 to 512          18
   out_angle    step angle + adv, modulo 65,536                                  16
   rot_angle    out_angle + phi, modulo 65,536                                   16
   ============ ================================================================ ========

An ADVANCE of 384 compensates the usual delay of one and a half periods.

6.7 Inverse Park and modulation
-------------------------------

(x, y) is (m, 0) rotated by the CORDIC by rot_angle, and v_alpha = sat16(x),
v_beta = sat16(y). The modulator then forms the three duties and compares.

.. table:: Modulator

   ============ ================================================================ ========
   Value        Definition                                                       Width
   ============ ================================================================ ========
   w            (v_beta x 56,756) >>> 16                                         16
   h            v_alpha >>> 1                                                    16
   va, vb, vc   v_alpha, w - h, -w - h                                           18
   zs           (max(va, vb, vc) + min(va, vb, vc)) >>> 1                        18
   duty_p       16,384 + v_p - zs                                                19
   dc_p         duty_p clamped to DUTY_MIN .. DUTY_MAX                           16
   compare_p    (dc_p x PERIOD) >>> 15, unsigned                                 16
   ============ ================================================================ ========

56,756 is round(2^16 x sqrt(3) / 2). The zero-sequence offset zs makes the
modulation equivalent to space-vector modulation. compare_p never exceeds
PERIOD.

6.8 CORDIC
----------

One CORDIC definition serves the Park transform, the vector magnitude and
the inverse Park transform. It takes x and y as 18-bit values on the LSB of
the Q1.15 format. Inside, x and y are 20 bits wide: the input shifted left
by two, which gives two guard bits below the LSB and leaves two growth bits
above the 16-bit range. The angle accumulator z is 20 bits wide in units of
2^-20 of a turn.

In rotation mode by an angle A (16 bits), the pre-rotation takes the
quadrant q = ((A + 8,192) modulo 65,536) >> 14 and the residue
r = A - q x 16,384 as a signed 16-bit value (-8,192 to 8,191). It replaces
(x, y) by (x, y), (-y, x), (-x, -y) or (y, -x) for q = 0, 1, 2 and 3, and
starts z at r x 16. In vectoring mode z starts at zero, and when x is
negative (x, y) is replaced by (-x, -y) and z starts at 2^19, a half turn.

Sixteen iterations i = 0 to 15 then update all three values at once:

   x' = x - d (y >>> i),   y' = y + d (x >>> i),   z' = z - d ATAN(i),

where d is +1 when z is zero or positive (rotation mode, z signed) or when y
is negative (vectoring mode), and -1 otherwise. In vectoring mode z wraps
modulo 2^20. ATAN(i) is round(atan(2^-i) / (2 pi) x 2^20), as the following
table gives.

.. table:: CORDIC angle table

   ==== ========= ==== ========= ==== ========= ==== =========
   i    ATAN(i)   i    ATAN(i)   i    ATAN(i)   i    ATAN(i)
   ==== ========= ==== ========= ==== ========= ==== =========
   0    131,072   4    10,417    8    652       12   41
   1    77,376    5    5,213     9    326       13   20
   2    40,884    6    2,607     10   163       14   10
   3    20,753    7    1,304     11   81        15   5
   ==== ========= ==== ========= ==== ========= ==== =========

The gain K = 1.646760 of the iterations is removed by one constant multiply:
x_out = (x x 39,797) >>> 18 and y_out = (y x 39,797) >>> 18, back on the
Q1.15 LSB, where 39,797 is round(2^16 / K). In vectoring mode the angle out
is bits [19:4] of z. Inputs up to a magnitude of 1.77 (the Clarke transform
of full-scale phase currents) or sqrt(2) (two saturated PI outputs) grow to
less than 4 inside, so the 20-bit values never wrap.

6.9 Commit
----------

A step issued in cycle R reaches its decision in its commit cycle R + 78,
and everything it changes is visible from R + 79, the cycle in which
``step_done_o`` pulses. In the commit cycle:

* A step whose axis was not RUNNING in some cycle from R to the commit cycle
  is stale and is dropped. Nothing changes: no pulse, no counter, no bad
  step. A trip or a disable first visible in the cycle after the commit
  cycle does not stop the commit.
* A step that failed its phase-sum check is a bad step of cause SUM.
* Any other step commits. The shadow compares take compare_a, compare_b and
  compare_c and the pending flag is set. ID_IQ, UD_UQ, STEP_ANGLE (with
  LIMITED), COMPARE_AB and COMPARE_C change together. The integrators take
  I_new when the step is not limited. STEP_COUNT counts up by one, BAD_RUN
  is cleared, IRQ_STATUS.STEP_DONE is set, and IRQ_STATUS.LIMITED is set
  when the step is limited.

6.10 Tolerances
---------------

The arithmetic above is exact to the bit. Against a computation of the same
step in double precision, from the same recorded currents, angles and
configuration, a step that does not saturate meets the tolerances of the
following table.

.. table:: Tolerances against double precision

   =============================================== ============================================
   Value                                           Tolerance
   =============================================== ============================================
   id, iq                                          +-6 LSB of the exact Clarke and Park
                                                   transforms of ia, ib, ic
   m_raw                                           +-3 LSB of the magnitude of (ud, uq)
   phi, when that magnitude is 1,024 or more       +-16 angle LSB of the angle of (ud, uq)
   Each compare                                    +-(2 + 12 x PERIOD / 32,768) counts of the
                                                   duty chain from m and out_angle + the exact
                                                   angle of (ud, uq)
   =============================================== ============================================

7 Protection
============

7.1 Trip causes
---------------

An axis trips on any of the causes of the following table. Several causes
in one cycle set all their bits.

.. table:: Trip causes

   ===== ================= ================================================ ===================
   Bit   Cause             Condition                                        Gates off from
   ===== ================= ================================================ ===================
   0     OVERCURRENT       Calibrated sample of a running axis beyond       t + 7 (sample at
                           OC_LIMIT (section 5.3)                           the port in t)
   1     DRIVER_FAULT      ``gate_fault_ni`` low, after the synchronizer,   t + 4 (low at the
                           whether the axis runs or not                     edge ending t)
   2     SYSTEM            ``system_trip_i`` high, every axis, whether it   t + 2 (high in t)
                           runs or not                                      
   3     SOFTWARE          TRIP_CTRL.SOFT_TRIP write, whether it runs or    t + 2 (write in t)
                           not                                              
   4     BAD_INCOMPLETE    BAD_LIMIT consecutive bad steps, the last one    two cycles after
                           INCOMPLETE                                       the bad step's edge
   5     BAD_ANGLE         The same, the last one ANGLE                     the same
   6     BAD_SUM           The same, the last one SUM                       the same
   ===== ================= ================================================ ===================

A trip at the end of cycle t sets TRIPPED, clears ENABLE and RUNNING, ORs its
causes into the axis's TRIP_CAUSE and sets IRQ_STATUS.TRIP when TRIPPED was
clear. ``tripped_o`` follows TRIPPED. While the axis is tripped, further
causes are ORed into TRIP_CAUSE. Disabling an axis turns its gates off two
cycles after the write.

7.2 Trip clear
--------------

A write of TRIP_CTRL.TRIP_CLEAR for an axis in cycle t clears TRIPPED and
TRIP_CAUSE at the end of t, unless a cause of section 7.1 is present in t,
for example the system trip high, the synchronized driver fault active, an
overcurrent flag, or a SOFT_TRIP of the same axis in the same write. The
axis then trips again at once. TRIPPED stays set,
TRIP_CAUSE takes exactly the causes present in t, IRQ_STATUS.TRIP is set,
and the fault record takes the trip if it is empty. After a clear the axis
runs again only once ENABLE is written to one.

7.3 Fault record
----------------

FAULT_RECORD holds the first trip since it was last cleared, a trip being
a rise of TRIPPED or a trip again at a clear. It holds the axis, the
axis's cause bits of the trip cycle, and in FAULT_STEP the axis's
STEP_COUNT as it is in the trip cycle. When several axes trip in one cycle
the record takes the lowest axis. A write of 0x8000_0000 to FAULT_RECORD
clears it, and FAULT_RECORD and FAULT_STEP then read zero. A cause that
comes while the axis is already tripped is ORed into its TRIP_CAUSE but is
not a new trip. A clear and a new trip in one cycle record the new trip.

7.4 Interrupts and counters
---------------------------

IRQ_STATUS holds five sticky bits, each cleared by writing a one. A write
and a setting event in one cycle leave the bit set. ``irq_o`` is a flop:
in cycle t + 1 it is the OR of IRQ_STATUS and IRQ_ENABLE as they are in
cycle t. STEP_COUNT and BAD_COUNT are 32-bit counters per axis that wrap and
are cleared by reset only.

8 Registers
===========

8.1 APB4 target
---------------

The target has no wait states: ``apb_pready_o`` is high in every cycle
outside reset. Reads return the register value in the access phase. An
access completes with ``apb_pslverr_o`` high and changes nothing when any
of these hold:

* the address is not in the register map for this AXES (including every
  address with bits [1:0] not zero),
* it is a write to a read-only register,
* it is a write with ``apb_pstrb_i`` not all ones,
* it is a write of a value out of range (section 8.2),
* it is a write of PERIOD, DEAD_TIME or TRIGGER_COUNT while any axis is
  enabled or running or has a step in flight.

A read that answers PSLVERR returns zero, and ``apb_prdata_o`` is zero
during a write. Reads never fail on a mapped address. ``apb_pprot_i`` is
ignored. An access in the first cycle after reset is served as in any other
cycle.

8.2 Register map
----------------

Registers are 32 bits wide. Every value is checked as the whole 32-bit word,
so a write with a bit set outside the fields listed is out of range, for
write-only and write-one-to-clear registers too. The block's C register
header gives the same map. Types are RW (read and write), RO
(read only), WO (write only, reads zero) and W1C (write one to clear).

.. table:: Block registers

   ========= ============== ==== ============== =========================================================
   Offset    Name           Type Reset          Fields and legal values
   ========= ============== ==== ============== =========================================================
   0x000     ID             RO   0x464F_0100    [31:16] 0x464F, [15:8] version 1, [7:0] AXES
                                 + AXES
   0x004     PERIOD         RW   14,375         [15:0], 256 to 65,535, not below TRIGGER_COUNT, and
                                                SAMPLE_WINDOW + 128 <= 2 x PERIOD. Restarts the time base
   0x008     DEAD_TIME      RW   58             [9:0]
   0x00C     TRIGGER_COUNT  RW   14,375         [15:0], 0 to PERIOD
   0x010     SAMPLE_WINDOW  RW   1,024          [15:0], 1 or more, and SAMPLE_WINDOW + 128 <= 2 x PERIOD
   0x014     DUTY           RW   0x8000_0000    [15:0] DUTY_MIN, [31:16] DUTY_MAX, each 0 to 32,768,
                                                DUTY_MIN <= DUTY_MAX
   0x018     SUM_LIMIT      RW   2,048          [16:0]
   0x01C     BAD_LIMIT      RW   3              [3:0], 1 to 15
   0x020     TRIP_CTRL      WO   0              [AXES-1:0] SOFT_TRIP, [8+AXES-1:8] TRIP_CLEAR
   0x024     TRIP_STATUS    RO   0              [AXES-1:0] TRIPPED, [8+AXES-1:8] RUNNING, [16]
                                                ``system_trip_i`` of the previous cycle
   0x028     FAULT_RECORD   RO,  0              [31] VALID, [14:8] CAUSE, [1:0] AXIS. A write of
                            W1C                 0x8000_0000 clears it; other values are out of range
   0x02C     FAULT_STEP     RO   0              [31:0] STEP_COUNT of the axis in the trip cycle
   0x030     IRQ_STATUS     W1C  0              [0] STEP_DONE, [1] TRIP, [2] BAD_STEP, [3] LIMITED,
                                                [4] STRAY
   0x034     IRQ_ENABLE     RW   0              [4:0], as IRQ_STATUS
   0x038     SAMPLE_STATUS  W1C  0              [0] STRAY, [1] ERROR
   0x03C     TIMEBASE       RO   0              [15:0] counter in the access cycle, [16] DOWN (down half)
   0x040+4c  CAL(c)         RW   0x4000_0000    [15:0] OFFSET (signed), [31:16] GAIN (unsigned), for
                                                c below CHANNELS
   ========= ============== ==== ============== =========================================================

PERIOD, DEAD_TIME and TRIGGER_COUNT act at once. Every other configuration
register acts through the axes' shadows (section 5.2). The registers of
axis a are at 0x100 + 0x80 x a for a below AXES.

.. table:: Per-axis registers

   ========= ============== ==== ============== =========================================================
   Offset    Name           Type Reset          Fields and legal values
   ========= ============== ==== ============== =========================================================
   0x00      CTRL           RW   0              [0] ENABLE, [1] UPDATE_LOCK. Setting ENABLE while the
                                                axis is tripped is out of range
   0x04      STATUS         RO   0              [0] RUNNING, [1] TRIPPED, [2] STARTED, [3] IN_FLIGHT,
                                                [11:8] BAD_RUN, [22:16] TRIP_CAUSE
   0x08      REF            RW   0              [15:0] ID_REF, [31:16] IQ_REF, signed
   0x0C      FF             RW   0              [15:0] FF_D, [31:16] FF_Q, signed
   0x10      GAIN_D         RW   0              [15:0] KP_D, [31:16] KI_D, unsigned
   0x14      GAIN_Q         RW   0              [15:0] KP_Q, [31:16] KI_Q, unsigned
   0x18      SHIFT          RW   0              [4:0] KP_D_SHIFT, [12:8] KI_D_SHIFT, [20:16] KP_Q_SHIFT,
                                                [28:24] KI_Q_SHIFT
   0x1C      LIMIT          RW   0x49E6_7FFF    [14:0] ILIMIT, [30:16] VMAX
   0x20      OC_LIMIT       RW   0x7FFF         [14:0]
   0x24      ANGLE_CFG      RW   0              [15:0] ANGLE_OFFSET, [25:16] ADVANCE, 0 to 512
   0x28      ID_IQ          RO   0              [15:0] id, [31:16] iq of the last committed step
   0x2C      UD_UQ          RO   0              [15:0] ud, [31:16] uq
   0x30      STEP_ANGLE     RO   0              [15:0] out_angle, [16] LIMITED
   0x34      COMPARE_AB     RO   0              [15:0] shadow compare of phase a, [31:16] of phase b
   0x38      COMPARE_C      RO   0              [15:0] shadow compare of phase c
   0x3C      STEP_COUNT     RO   0              [31:0]
   0x40      BAD_COUNT      RO   0              [31:0]
   ========= ============== ==== ============== =========================================================

IN_FLIGHT is set from the cycle after an issue up to and including the
step's commit cycle, also for a step that is dropped, up to the cycle in
which it would have committed.

9 Timing
========

The following table gives the block's timing targets and the exact figures
of the design, which follow from sections 4 to 7.

.. table:: Timing

   ================================================== ================= ===========================
   Figure                                             Target            Design
   ================================================== ================= ===========================
   Ready set to compare shadow, one axis              100 cycles        79 (issue to step done)
   All AXES axes ready together                       100 + AXES - 1    79 (section 5.4)
   Gates off after the system or software trip        3 cycles          2
   Gates off after a gate-driver fault                4 cycles          4
   Gates off after an overcurrent sample at the port  8 cycles          7
   Gates off after a disable                          2 cycles          2
   Steps of every axis at PERIOD = 256 with           one PWM period    within it
   SAMPLE_WINDOW = 256                                (512 cycles)
   Samples accepted                                   every cycle       every cycle
   Clock on ASAP7                                     575 MHz
   ================================================== ================= ===========================

A sample at the port in cycle t is recorded at the end of t + 4, so a step
whose last sample is presented in t is issued in t + 5 and commits with its
``step_done_o`` pulse in t + 84 when no lower axis is ready with it.

10 Events that meet
===================

The following table gives the outcome wherever two events meet on one
register, axis or cycle.

.. table:: Events in one cycle

   ================================================ =========================================================
   Case                                             Outcome
   ================================================ =========================================================
   Sample in the trigger cycle                      Stray (section 5.3)
   Two samples of one phase in a window             The later one is recorded
   Error-flagged sample, then a clean one of the    The error clears the phase, the clean one records it and
   same phase                                       can complete the set
   Configuration write in the trigger cycle         Takes effect at the next trigger
   Configuration write with UPDATE_LOCK set         Held until a trigger without the lock, or the next start
   Commit in a valley cycle                         Loaded at the next valley
   RUNNING = 0 in any cycle from the issue to the   The step is dropped
   commit cycle (a trip or disable before the
   commit cycle)
   Trip or disable in the commit cycle, so RUNNING  The step commits; the gates are off because the axis is
   = 0 from the cycle after it                      not running
   Trip clear while a cause persists                The axis trips again at once with the present causes
   Disable, then enable, while a step is in flight  The step is dropped; the axis restarts at the first
                                                    trigger after the enable, with cleared integrators
   Start trigger and a write clearing ENABLE        No start (section 5.1)
   Valley or commit in the cycle in which the axis  The stop wins: STARTED stays clear, and the next run
   stops                                            waits for a committed step of its own
   Several axes trip in one cycle                   Each has its own causes; the fault record takes the
                                                    lowest axis
   SOFT_TRIP and TRIP_CLEAR of one axis in a write  The trip wins (section 7.2)
   W1C write and a setting event in one cycle       The bit stays set
   FAULT_RECORD clear and a trip in one cycle       The new trip is recorded
   Sample presented after the issue cycle           Stray once the window has ended; a window sample whose
                                                    record write comes after the issue is dropped
   APB access in the first cycle after reset        Served
   Sample in the first cycle after reset            Ignored, because no axis is running
   ================================================ =========================================================

11 Reset
========

Reset turns every gate off at once, through the asynchronous reset of the
gate flops. After reset no axis is enabled, running or tripped, every
integrator, counter, shadow, compare, record, status bit and the fault
record are zero, the configuration holds its reset values, and the time
base is zero and counts up in the first cycle after reset. ADC samples are
ignored while the block is in reset. A reset in mid-step abandons the step.
The block has one reset domain, so a reset always resets all of it.
