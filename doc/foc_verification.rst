=====================================================
Biya Current-Loop Controller Verification Results
=====================================================

1 Testbench
===========

1.1 Structure
-------------

The controller's top-level testbench (``bya_foc_tb``) places ``bya_foc``
with its bound checkers and drives every port. It was written from the Biya
Current-Loop Controller Interface Specification by engineers who had not
read the RTL, and it imports only the two port types ``bya_foc_sample_t``
and ``bya_foc_angle_t`` from the design's package. Its register map, field
positions, reset values, latencies and arithmetic constants are typed from
the specification in the testbench's own package.

The following table lists the parts of the testbench.

.. table:: Parts of the controller testbench

   ============================ ==================================================================
   Part                         Role
   ============================ ==================================================================
   Reference model              Cycle-accurate model of every output port and register. Each step
                                is computed as a transaction at its issue, exact to the bit, and
                                applied STEP_LATENCY cycles later
   Scoreboard                   Compares every output port with the model in every cycle, and
                                every APB read with the model's register value
   Double-precision check       An independent computation of each decided step, checked against
                                the tolerances of the specification (section 6.10)
   Port checker                 Both gates of a phase never on together, every turn-on after the
                                dead time, the gate-off bounds of every trip cause, one trigger
                                per PWM period
   Motor, inverter, ADC,        A PMSM in d-q per axis at a set speed or a ramp, an inverter driven
   encoder                      by the gates with dead-time behaviour, an ADC that returns the
                                phase currents in random channel order after a conversion delay
                                with noise, offset, gain errors and error flags, and an encoder
                                with an error flag
   Digest                       A hash of every output change with its cycle, printed at the end
                                of each run
   ============================ ==================================================================

Each test runs from reset with a fixed seed, on Verilator from a random
initial state and on the simulator from X, at three and four axes, with
every assertion of the bound checkers on. A cycle watchdog ends a run that
does not finish.

1.2 Tests
---------

``make test`` runs the list of 69 tests at three and at four axes on both
simulators. The following table groups them.

.. table:: Test groups

   ====================== ==================================================================
   Group                  Tests
   ====================== ==================================================================
   Closed loop            ``smoke``, ``iq_step``, ``id_step``
   Controller limits      ``vlimit_conditional_integration``, ``integrator_clamp``,
                          ``duty_clamp_min``, ``duty_clamp_max``
   Angle                  ``angle_wrap_advance``, ``angle_flag_between_valid``
   Bad steps              ``bad_incomplete``, ``bad_angle``, ``bad_sum``, ``bad_limit_trip``
   Samples                ``stray_and_late_samples``, ``error_then_clean_samples``
   Trips                  ``trip_overcurrent``, ``trip_driver_fault``, ``trip_system``,
                          ``trip_software``, ``trip_clear_cause_gone``,
                          ``trip_clear_cause_present``
   Mode changes           ``events_in_one_cycle``, ``disable_enable_mid_step``,
                          ``reenable_stale_step``, ``update_lock``,
                          ``restart_within_flight``, ``trip_clear_within_flight``,
                          ``timebase_write_within_flight``
   Configuration range    ``period_256``, ``period_65535``, ``dead_time_0``,
                          ``dead_time_1023``, ``trigger_count_0``, ``trigger_count_period``,
                          ``sample_window_bound``, ``sample_window_past_bound``
   Reset and APB          ``reset_alone``, ``reset_mid_step``, ``reset_mid_pulse``,
                          ``apb_first_cycle_after_reset``, ``sample_first_cycle_after_reset``,
                          ``apb_errors``
   Review findings        ``fr1_window_bound``, ``fr2_saturated_vector``,
                          ``fr3_flagged_angle_advance``, ``fr4_stray_before_trigger``,
                          ``fr5_dead_time_short_pulse``, ``fr6_error_then_clean``,
                          ``fr6_valley_commit``, ``fr6_clear_needs_enable``,
                          ``fr6_trip_latency``
   Measurements           ``measure_latency_one_axis``, ``measure_latency_all_axes``,
                          ``measure_step_time``
   Random, fixed seeds    ``random_config``, ``random_motor``, ``random_adc``,
                          ``random_trips``, ``random_apb``, ``random_reset``, two or three
                          seeds each; ``SEEDS=N`` adds N seeds of each
   ====================== ==================================================================

Because at most one sample arrives per cycle, no two axes can become ready
in one cycle. ``measure_latency_all_axes`` therefore presents the last phase
of every axis back to back, in both orders, and measures from the first
ready cycle to the last ``step_done_o`` pulse.

1.3 Results
-----------

The last run of the lists passed every test at both sizes on both
simulators, with an empty known-failures list. The measurements are listed
in the following table (``make test``).

.. table:: Measurements

   ============================================= ========= ========= =================
   Figure                                        3 axes    4 axes    Target
   ============================================= ========= ========= =================
   Ready set to step done, one axis              79        79        100
   First ready set to last step done, all axes   81        82        100 + AXES - 1
   Trigger to last commit, PERIOD 256,           340       340       511
   SAMPLE_WINDOW 256
   Gates off after the system trip               2         2         3
   Gates off after a software trip               2         2         3
   Gates off after a gate-driver fault           4         4         4
   Gates off after an overcurrent sample         7         7         8
   iq step settling, cycles                      8,704     9,216     none stated
   id step settling, cycles                      4,608     4,608     none stated
   ============================================= ========= ========= =================

The settling tests accept up to 30 PWM periods, a limit of the testbench.
AXES = 1 and 2 are checked by lint only, and AXES = 1 ran the list once
during development.

2 Reference model and unit benches
==================================

The reference model has a self-test of its own (``bya_foc_ref_selftest``)
that does not need the RTL. It drives the model through cases worked by hand
from the specification (trigger timing, APB errors, two known steps, dead
time, each trip cause's gate-off cycle, bad steps, integrators, UPDATE_LOCK,
a limited step, stale steps) and checks 5,000 random steps against the
double-precision computation. Its step arithmetic was also compared bit for
bit with a separate script on 20,000 random steps during development; the
script is not part of the repository. Over 200,000 random steps the largest
errors against double precision were 3.8 LSB for id and iq, 1.5 LSB for
the magnitude, 5.7 angle LSB for the vector angle and 7.2 counts for a
compare at the largest period.

Two units have benches of their own:

* the CORDIC (``bya_foc_cordic_tb``): both modes against a reference of the
  specification's iteration written in the testbench and against double
  precision, at corners, quadrant edges, 20,000 random vectors per seed and a
  reset in mid-run. ``phase_edge`` probes the angle error just above the
  magnitude floor of 1,024, where truncation in the iterations gives up to 13
  angle LSB,
* the PWM unit (``bya_foc_pwm_tb``): the time base, trigger, STARTED and
  every gate against a behavioural model of section 4 of the specification,
  400,000 cycles per seed with random periods, dead times, commits, trips and
  restarts.

3 Mutants
=========

The controller's 30 rows, M62 to M91, are deliberate test bugs drawn over
its six units with the project's draw script (Mutants of the RTL, section
3). Each is applied to a copy of the repository and run against the
controller's testbench at three axes, or against the CORDIC's unit bench for
the CORDIC's rows. The last run (``make mutants``, on the simulator) gave
the results of the following table, which also stand in the mutant table and
in Mutants of the RTL.

.. table:: Results of the controller's mutant rows

   ============ ===============================================================
   Result       Rows
   ============ ===============================================================
   Killed       26: M62 to M64, M66 to M68, M70, M72 to M84 and M86 to M91
   Equivalent   4: M65, by a miter of the capture unit, M69 and M71, by a
                miter of the step sequencer, and M85, by a miter of the
                transform
   ============ ===============================================================

M71 and M85 change only a reset value that no output can show. M69 was
listed at first as a reset value too, but it changes the line that marks a
step stale when its axis stops during the flight. The mutant then drops
such a step only if the axis is not RUNNING in the commit cycle. The tests
``restart_within_flight``, ``trip_clear_within_flight`` and
``timebase_write_within_flight`` stop an axis during a flight in every way
the specification allows, and none kills M69, because an axis runs again
only after the next trigger, which comes after the commit cycle (sections
5.1, 5.6 and 8.1 of the specification). The sequencer's miter proves this
under those rules (Mutants of the RTL, section 4).

4 Not yet run
=============

The controller's line and branch coverage, its cover points and port
digests against a coverage build, and its SymbiYosys proofs have not been
run. On the synthesized netlist, ``iq_step`` and the reset check from X
pass (``make gls BLOCK=foc``).

5 Specification points settled by verification
==============================================

The engineers who wrote the reference model and the testbench reported the
following readings, which are now stated in the specification:

* a stray sample in or near the trigger cycle is calibrated with the shadow
  of the cycle it is presented in (section 5.3),
* every error-flagged window sample sets SAMPLE_STATUS.ERROR, also when its
  record write is dropped (section 5.3),
* a clear while any cause is present trips the axis again, an overcurrent
  flag included (section 7.2),
* a start trigger with a write that clears ENABLE does not start the axis
  (section 5.1),
* a fault record clear zeroes the whole record (section 7.3),
* a trip or disable whose RUNNING = 0 first shows in the cycle after the
  commit cycle does not stop the commit (section 10),
* a write of TRIGGER_COUNT moves the trigger from the second cycle after it
  (section 4.1),
* a gate's dead-time count restarts while its axis's gates are held off, so
  every turn-on follows the dead time with both gates off, also after a
  restart (section 4.3),
* the angle tolerance above the magnitude floor is 16 LSB (section 6.10).
