=============================================
Biya Sensor Voter Verification Results
=============================================

1 Formal proofs
===============

1.1 Proofs
----------

``make formal-voter`` runs the SymbiYosys tasks below through the proof
runner of the lockstep checker, ``FORMAL_VOTER_JOBS`` at a time (2 by
default). Only a run that ends in PASS counts. An error, a failed assertion,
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

1.2 Harnesses
-------------

The voter's harness holds a reference of the frame sequencing, written from
the Biya Sensor Voter Interface Specification (sections 5.1, 5.2 and 7). It
follows the APB writes that take effect to CTRL, FRAME_PERIOD, CHAN_CLEAR
and IRQ_STATUS, and keeps its own period timer, frame-in-flight counter,
overrun count, overrun interrupt bit and pending clears. Each property is an
immediate assertion against this reference. The overrun count, the overrun
bit and the pending clears are checked at the ports, on every APB read of
OVERRUN_COUNT, IRQ_STATUS and CHAN_CLEAR. The frame, latch and clear tasks
add strengthening invariants that tie the reference to the voter's control
register, period timer, frame step, pending clears and clear pulse, and the
frame tasks also to its overrun counter and interrupt bit. The latch task reads the latch state
at the output of the vote pipeline, and the clear task compares the clear
pulse of the frame sequencer with the reference.

The inputs are free in every cycle, with one assumption: ``apb_penable_i``
is high only with ``apb_psel_i``. Reset is applied in the first cycle only,
so a reset during a frame is not covered by the proofs.

The vote harness drives the value unit with free samples, usable flags,
SINGLE_OK and DEV_LIMIT, and sorts the usable samples itself. It checks the
value, ``valid``, ``degraded``, ``fail`` and ``disagree`` for three, two,
one and no usable channels (section 6.2 and 6.3 of the specification). The
usable flags come from the pipeline stage before the unit and are not part
of the proof.

1.3 Property checker in simulation
----------------------------------

The property checker ``bya_voter_prop_chk`` states the same properties as
concurrent assertions and is bound to ``bya_voter`` in every simulation of
the voter's testbench, at the configured GROUPS. It keeps the same tick and
clear reference, compares the vote of every enabled group's commit with the
sorted reference of its slot six cycles earlier, and checks the overrun
count and interrupt bit in the register block directly. Because a reset can
be shorter than a clock cycle, the result check leaves out the first cycle
after a reset.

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

1.5 Proof front end
-------------------

The proof front end sign-extends a one-bit select of a signed variable when
it is cast back to the variable's signed type, where the simulators
zero-extend it as the language requires. The pair deviation in the value
unit was first written that way, and the deviation task failed on it. Its
rounding bit is now built at full width, which every tool reads alike, and
the task passes.
