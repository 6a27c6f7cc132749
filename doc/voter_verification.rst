=============================================
Biya Sensor Voter Verification Results
=============================================

1 Formal proofs
===============

1.1 Proofs
----------

``make formal`` runs the SymbiYosys tasks below together with those of the
lockstep checker, ``FORMAL_JOBS`` at a time, and ``make formal-voter`` runs
the voter's alone, ``FORMAL_VOTER_JOBS`` at a time (2 by default). Only a run that ends in PASS counts. An error, a failed assertion,
an unknown result and a time-out (1,200 s a task by default) each fail the
target. The frame, result, latch and clear tasks prove the whole voter at
one or two groups. The vote tasks prove the value unit of the vote pipeline
alone, which has a sample-width parameter.

The results of the last run, two tasks at a time
(``make formal-voter``), are listed in the following table. Times are
wall-clock times on a shared machine under load. The whole run took 8
minutes 30 seconds.

.. table:: Formal tasks (make formal-voter)

   ========= ======== ========================================= =================== ================
   Task      Size     Property                                  Engine              Result
   ========= ======== ========================================= =================== ================
   frame     1 group  One frame done exactly GROUPS + 8 cycles  smtbmc bitwuzla     Proved, 37 s
                      after each accepted tick and none
                      otherwise. Every other raised tick
                      increments OVERRUN_COUNT and sets
                      IRQ_STATUS.OVERRUN
   frame2    2 groups Same                                      smtbmc bitwuzla     Proved, 52 s
   result    2 groups ``result_o`` and ``fail_o`` change only   abc pdr             Proved, 44 s
                      in the frame-done cycle
   latch     1 group  A latched-out channel stays out until     smtbmc bitwuzla     Proved, 23 s
                      its clear is applied
   clear     1 group  CHAN_CLEAR reads back the pending set,    smtbmc bitwuzla     Proved, 31 s
                      which is applied at the next accepted
                      tick and at no other
   reach     1 group  Covers of a frame done after an overrun,  smtbmc yices        Reached, 16 s
                      a valid result and a released channel
   vote      6 bits   Vote equals a sorted reference            smtbmc bitwuzla     Proved, 29 s
   vote_full 24 bits  Same, at the full sample width            smtbmc bitwuzla     Proved, 401 s
   deviation 6 bits   Each usable channel's deviation is its    smtbmc bitwuzla     Proved, 20 s
                      value minus the result
   ========= ======== ========================================= =================== ================

Every task is an unbounded proof. The frame, latch and clear tasks are
12-induction at one group, the frame task at two groups is 14-induction,
and the vote tasks are 6-induction. The result task is proved by PDR. The
clear task was first run by PDR as well, and timed out after 1,200 s. The
reach task is a cover to depth 40, in which the three covers are reached at
steps 11, 11 and 13.

1.2 Property checker
--------------------

The properties of the frame, result, latch and clear tasks are written once,
in the property checker ``bya_voter_prop_chk``. The checker holds a
reference of the frame sequencing, written from the Biya Sensor Voter
Interface Specification (sections 5.1, 5.2 and 7). It follows the APB writes
that take effect to CTRL, FRAME_PERIOD, CHAN_CLEAR and IRQ_STATUS, and keeps
its own period timer, frame-in-flight counter, overrun count, overrun
interrupt bit, pending clears and applied clear pulse. It also keeps a sorted
reference of the vote, built for every enabled group's commit from the
usable samples of its slot six cycles earlier.

Each property is a clocked assertion of one expression, so that the proof
front end can prove it and the simulators can run it. The checker's
parameters select the property groups listed in the following table. Every
group is enabled in simulation.

.. table:: Property groups of the checker

   ============ ============================================================
   Parameter    Properties
   ============ ============================================================
   CHECK_FRAME  ``frame_done_o`` follows the frame-in-flight counter, and
                OVERRUN_COUNT and IRQ_STATUS.OVERRUN follow the reference,
                in the register block and on every APB read
   CHECK_RESULT ``result_o`` and ``fail_o`` change only in the frame-done
                cycle
   CHECK_LATCH  A latched-out channel stays out until its clear pulse
   CHECK_CLEAR  The pending clears follow the reference and read back on
                CHAN_CLEAR, and the clear pulse equals the pending set of
                the previous accepted tick and is zero otherwise
   CHECK_VOTE   The vote of three, two, one and no usable channels equals
                the sorted reference
   ============ ============================================================

Because a reset can be shorter than a clock cycle, the result and latch
checks leave out the first cycle after a reset.

1.3 Harnesses
-------------

The voter's harness instantiates the voter and the property checker, and
selects the checker's groups from its own task parameters. The clear group
is enabled in the frame and latch tasks as well, because their induction
needs it. The vote group is disabled, so the vote properties run in
simulation only. The vote value is proven on its own unit instead.

The harness adds the assumption and the strengthening invariants. The
invariants tie the checker's reference to the voter's control register,
period timer and frame step in the frame, latch and clear tasks. The inputs
are free in every cycle, with one assumption: ``apb_penable_i`` is high only
with ``apb_psel_i``. Reset is applied in the first cycle only, so a reset
during a frame is not covered by the proofs.

In simulation the checker is bound to ``bya_voter`` at the configured GROUPS
by a separate bind file, which the simulations list and the proofs do not
read.

The vote harness drives the value unit with free samples, usable flags,
SINGLE_OK and DEV_LIMIT, and sorts the usable samples itself. It checks the
value, ``valid``, ``degraded``, ``fail`` and ``disagree`` for three, two,
one and no usable channels (section 6.2 and 6.3 of the specification). The
usable flags come from the pipeline stage before the unit and are not part
of the proof. Its sorted reference is separate from the checker's, because
it works on the unit's ports at a parameterised sample width, where the
checker works on the voter's slot and commit records at the full width.

1.4 Planted fault
-----------------

The following table gives the deliberate test bug that was applied to a copy
of the RTL to show that the frame proof and the checker can fail.

.. table:: Deliberate test bug (copy of the RTL)

   ============================================ ============================================
   Fault                                        Outcome
   ============================================ ============================================
   An overrun is not counted in the first cycle Frame task fails with a counterexample at
   of a frame in flight                         step 4; ``a_overrun_counted`` fails in the
                                                ``overrun`` test
   ============================================ ============================================

The simulation outcome was recorded with an earlier checker, in which
``a_overrun_counted`` was a property of its own. Its check is now part of
``a_overrun_count``, and the test bug has not been rerun against it.

1.5 Proof front end
-------------------

The proof front end sign-extends a one-bit select of a signed variable when
it is cast back to the variable's signed type, where the simulators
zero-extend it as the language requires. The pair deviation in the value
unit was first written that way, and the deviation task failed on it. Its
rounding bit is now built at full width, which every tool reads alike, and
the task passes.

2 Coverage
==========

2.1 Line and branch coverage
----------------------------

``make coverage`` depends on ``make coverage-voter``, so it fails when
either block misses. The voter target builds the voter's testbench with
Verilator line coverage at GROUPS = 4, runs its random, directed and cover
lists, merges the data of the passing runs and counts the lines and
branches of the voter's RTL (``rtl/bya_voter*.sv``). The bound checkers in
``rtl/chk/`` are not counted. The target fails below 90 % of lines or of
branches, on a run that fails and is not a known failure, and on a waiver
that no longer matches a coverage point. Every excluded line is listed in
``dv/voter/coverage_waivers.txt`` with its reason.

The extra seeds of ``make test SEEDS=N`` are not run, and neither is the
list of ``make test-voter-long``, whose one frame of 2^24 cycles takes
minutes. The GROUPS = 8 build is not measured, since a second coverage
build would double the build time in CI.

The figures of the last run (``make coverage`` in the CI line of
2026-12-21, with apb_pready_o low in reset) are given in the following
table. That run merged the 61 passing runs of the lists. The
package and the top level hold no counted line of their own.

.. table:: Voter line and branch coverage (make coverage-voter)

   ============================ ============ ============ ========
   RTL file                     Lines        Branches     Waived
   ============================ ============ ============ ========
   bya_voter_capture.sv         31/31        12/12        0
   bya_voter_drift.sv           58/58        28/28        0
   bya_voter_frame_seq.sv       69/69        20/20        0
   bya_voter_regs.sv            307/307      85/85        1
   bya_voter_vote.sv            142/142      56/56        0
   bya_voter_vote_value.sv      161/161      27/27        0
   Total                        768/768      228/228      1
   ============================ ============ ============ ========

The waived point is the default arm of the group register case in the
register unit. An offset above DRIFT_LIMIT is unmapped and refused with
PSLVERR, so no group write reaches it.

2.2 Cover points
----------------

The cover points of the test plan are counted by
``dv/voter/tb/bya_voter_cover.sv``, which is bound into ``bya_voter``. The
result and APB points are sampled at the ports. The others are taken at
unit boundaries and from the access decode and interrupt flags of the
register unit. Each run prints every point with its count, and the target
adds them up over the passing runs and fails on a point that has no hit
and no waiver. The points are listed in the following table.

.. table:: Voter cover points

   ======================== ==============================================================
   Point                    Condition
   ======================== ==============================================================
   usable_gG_N              Group G enabled with N usable channels (0 to 3) at frame done
   fail_no_usable           Group fails with no usable channel
   fail_single              Group fails with one usable channel and SINGLE_OK clear
   fail_disagree            Group fails with two usable channels that disagree
   single_degraded          Degraded result from one usable channel with SINGLE_OK set
   latch_persist            Channel latched out by persistence
   latch_drift              Channel latched out by drift
   latch_both               Channel latched out by both causes in one frame
   latch_two_channels       Two channels of a group latched out in one commit
   persist_1, persist_15    Latch-out by persistence with PERSIST 1 or 15
   drift_shift_0, _15       Drift update with DRIFT_SHIFT 0 or 15
   apb_error_unmapped       PSLVERR for an unmapped address, with no other cause
   apb_error_read_only      PSLVERR for a write to a read-only register alone
   apb_error_strobe         PSLVERR for a partial strobe alone
   apb_error_value          PSLVERR for an out-of-range value alone
   overrun                  Tick raised while a frame is in flight
   tick_internal            Tick accepted from the frame timer
   tick_external            Tick accepted from ``frame_sync_i``
   clear_applied            Channel clear applied at a tick
   clear_latched            Clear applied to a latched-out channel
   w1c_irq_meets_set        IRQ_STATUS W1C in the cycle that sets the same bit
   w1c_status_meets_set     CHAN_STATUS W1C in the cycle that sets the same sticky bit
   ======================== ==============================================================

In the last run all 39 points were hit and none was waived. The test
``cover_usable_counts`` gives every group every usable count, with and
without SINGLE_OK, and a pair of usable channels that disagree. Its
expected values are those of the testbench's reference model, which the
scoreboard compares in every cycle.

2.3 Port digest
---------------

Every run of the voter's testbench ends with a ``DIGEST`` line, a 64-bit
hash of the cycle, the results and ``fail_o`` of every frame done seen at
the ports. ``make coverage-voter`` compares the line of every run with the
line of the same test and seed in the Verilator logs of ``make test`` at
the same GROUPS, and fails on a difference or a missing log or line.
``make test`` must therefore run first in the same build folder, with the
cover list in its lists. ``make coverage-voter-digests`` repeats the
comparison on the logs of the last runs.

In the run of section 2.1 the digests of all 61 runs matched those of the
test build.

3 Mutants
=========

3.1 Rows
--------

The voter has 30 rows of the project's mutant table (M32 to M61). Every row
is a deliberate test bug, a single changed line of the voter's RTL that
``make mutants`` applies to a copy of the repository and never to the
design. The rows were drawn once with
``draw.sh --add 30 --units "capture frame_seq vote drift regs"`` from the
seeded stream ``bya-dcls-mutants-32`` and committed before the first run.
Each of the five units holds six rows, three in control logic and three in
the datapath.

A row builds the voter's testbench with four groups on the simulator
(``MUTANT_SIM=`` builds it with Verilator instead) and runs the voter's
test lists, and once a test has killed it, that test alone. A row is
killed only by a failed self-check, a failed assertion or the testbench's
cycle watchdog in a test that passes on the unchanged copy. A build error
or a wall-clock time-out is never a kill.

3.2 Results
-----------

The results of the last ``make mutants`` over the voter's units are listed
in the following table. No row is waived or open.

.. table:: Voter mutant results (make mutants)

   ================= ===== ====================================================
   Result            Rows  Rows and closure
   ================= ===== ====================================================
   Killed            28    M32 to M49, M51, M53 to M61
   Proved equivalent 2     M50 and M52, by a miter over the drift unit
   Waived            0
   Open              0
   ================= ===== ====================================================

The tests that killed the rows are given in the following table. Every one
was already in the voter's lists, so no test was written for a row.

.. table:: Killing tests (seed 1)

   =============== ===== ===================================================
   Test            Rows  Rows
   =============== ===== ===================================================
   random_vote     12    M32, M35, M37, M40, M44, M47 to M49, M58 to M61
   measure_latency 12    M33, M34, M39, M41 to M43, M45, M46, M51, M53,
                         M54, M56
   measure_period  2     M38, M57
   random_reset    1     M36
   extreme_samples 1     M55
   =============== ===== ===================================================

In 22 of the 28 kills the first failure is an assertion of a bound checker.
The scoreboard was the first to fail for M44, M56 and M58 to M61. The 22
other mutants were run once more on the simulator against the voter's lists
without the bound checkers, and in every one at least one test failed on a
scoreboard or testbench check (2 of 57 tests for M55, 4 for M36 and 11 or
more for the rest). That run was made by hand and is not part of
``make mutants``.

Four rows (M32, M41, M55 and M58) were also run on Verilator
(``make mutants MUTANT_SIM= MUTANT_IDS="M32 M41 M55 M58"``), and the same
tests killed them. That run took 23 min 6 s, most of it in the Verilator
builds of the bench and in the baseline, which passed all 58 tests.

M50 changes only the reset value of the stage 6 valid flag of the drift
unit, and M52 that of stage 5. The update mask of the same stage resets to
zero, so no estimate is written while the two copies' flags differ.
``dv/mutants/equiv_miter.sh`` proves both by 4-induction over a harness of
the drift unit with one group, in 46 s and 43 s. With four groups the same
proofs took 165 s (M50) and 238 s (M52) when run by hand, and both ran past
the 300 s limit under heavier load, so the harness keeps one group. The
harness was also run on two killed rows of the same unit. It found a
counterexample for M53, and M54 broke an invariant and ended undecided, so
the harness does not prove a fault equivalent.

The first run, with a whole test list for every row, took 15 min 17 s.
With one test a row and the two proofs, the voter's 30 rows took 1 min
32 s (``make mutants`` with ``MUTANT_UNITS`` set to the voter's five units
and ``JOBS=8``), with a baseline of 58 tests. The full ``make mutants`` over all 60 rows of the
table took 13 min 16 s with ``JOBS=8`` and ended with 51 killed, 7 proved
equivalent and the checker's 2 waived rows. More than 10 minutes of it went
to the baselines, which run every bench's whole list. All times are
wall-clock times on a shared machine under load.

The voter's 30 rows were run again with the testbench of section 4, on a
copy of the repository (``make mutants`` with ``MUTANT_UNITS`` set to the
voter's five units and ``JOBS=1``). The baseline passed all 60 tests, the
same tests killed the same 28 rows, and M50 and M52 were again proved
equivalent. The run took 4 min 47 s.

4 Testbench
===========

4.1 Constants and timing
------------------------

The testbench and its reference model hold their own register map, field
positions, reset values and frame timing, typed from the Biya Sensor Voter
Interface Specification (sections 2, 5.3 and 7). Of the design's package
``bya_voter_pkg`` they import only the port types ``bya_voter_sample_t`` and
``bya_voter_result_t``. A wrong address, field, reset value or latency in
the RTL therefore fails the tests instead of moving the expected values with
it. The cover module ``bya_voter_cover`` still imports the whole design
package, because it is bound into the voter and samples unit boundaries of
the design's own types. It counts cover points and computes no expected
value.

``measure_latency`` checks that frame done comes exactly GROUPS + 8 cycles
after each tick and, at four groups, within the target of 20 cycles.
``drift_read_straddle`` reads DRIFT_LO and DRIFT_HI in the cycles on either
side of a group's commit and of a clear, and checks the outcome and the
coherent-read rule of section 7.6 of the specification.

4.2 Register header
-------------------

``make test-voter-header``, which ``make test-voter`` runs, compares the C
register header with the testbench's map at both sizes. The ``header_map``
test prints every offset, field, fixed value and reset value as a C
statement, and these are compiled with the header and run. The target fails
on a value that differs, on a header macro that the map does not name, on a
missing C compiler and on a ``header_map`` run that does not pass. In the
last run all 154 values agreed at four and at eight groups.

4.3 Deliberate test bugs on copies
----------------------------------

Two deliberate test bugs were applied to copies of the repository outside
it, to show that the tests fail on a moved register and on an added pipeline
stage. They are not rows of the mutant table. Each copy was run with
``make test-voter-sim JOBS=3``, once with this testbench and once with the
testbench as it was before it had its own constants. The runs are listed in
the following table.

.. table:: Deliberate test bugs on copies (make test-voter-sim)

   ================================ ======================================== ==================================
   Change in the copy               This testbench, failing runs at 4 and    Earlier testbench, failing runs
                                    at 8 groups                              at 4 and at 8 groups
   ================================ ======================================== ==================================
   IRQ_ENABLE moved from 0x040 to   25 of 60 at each size: all 17 random     1 of 58 at each size:
   0x044 in ``bya_voter_pkg``       runs, ``directed_smoke``, ``overrun``,   ``apb_errors``, which names
                                    ``reset_alone``, ``reset_mid_frame``,    0x044 as unmapped
                                    ``apb_errors``, ``irq_output``,
                                    ``header_map`` and
                                    ``cover_usable_counts``
   One more vote stage: the vote    58 of 60 at each size, all but           1 of 58 at each size:
   unit registers its slot input,   ``reset_alone`` and ``header_map``.      ``w1c_same_cycle``, which times
   COMMIT_LEAD is 9 and the vote    ``measure_latency`` measures 13 and 17   a clear against the commit of
   checker's drift depth is 4       cycles against 12 and 16                 group 1. ``measure_latency``
                                                                             passes
   ================================ ======================================== ==================================

In both copies the first failure of every failing run is a scoreboard or
testbench check. With the earlier testbench each copy was caught only by a
directed test that spells a value out, and the scoreboard and the latency
measurement followed the design.

4.4 Build time
--------------

Verilator inlines every task into its caller. When one process called every
test, the tests became a single C++ function of 142,038 lines, which the C++
compiler took minutes to build on one core. Each test now runs in a process
of its own, started by its name, so the largest function has 10,106 lines
and the generated code is spread over files that compile in parallel.
``make test-voter-build`` builds the two sizes side by side, each with half
of ``JOBS``, and ``make test-voter-vl``, ``make test-voter-sim`` and
``make test-voter-long`` run the two sizes' lists side by side in the same
way.

The build times before and after the change are given in the following
table. Each pair was measured back to back with ``JOBS=3`` on the shared
8-core machine, whose load average is given, and the CPU time is the user
time of all processes of the build.

.. table:: Voter testbench build (make test-voter-build JOBS=3)

   ================================ ================== ================== ============
   Build                            Before             After              Load average
   ================================ ================== ================== ============
   Four groups alone                6 min 8 s          1 min 43 s         7 / 13 to 26
   (``VOTER_GROUPS=4``)             (432 s CPU)        (227 s CPU)
   Four groups alone, second pair   8 min 2 s          4 min 4 s          29 to 57
                                    (503 s CPU)        (251 s CPU)
   Both sizes                       15 min 13 s        5 min 31 s         26 to 46
                                    (971 s CPU)        (518 s CPU)
   ================================ ================== ================== ============

Before the change the sizes were built one after the other. The load came
from other builds on the machine, so the wall-clock times are upper bounds.
