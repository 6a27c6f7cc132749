==============================
Biya-DCLS Verification Results
==============================

1 Testbench
===========

The block is verified by self-checking simulation, bounded and full
SymbiYosys proofs, and deliberate one-line faults (mutants). Simulation runs
the unit benches of the sync controller and the store FIFO and the top-level
bench. The top-level bench holds the transaction-level reference model, the
AXI and APB models, two pairs of core models and the following independent
checks, all on in every test:

* the reference model, written from the Biya-DCLS Interface Specification,
  which checks every load, store, device read, release and rollback;
* the signature monitor, which folds both commit streams with its own
  bit-serial CRC-64 (section 4.2 of the specification) and checks both
  signatures that the design compares at every checker close;
* the bound checker modules of every unit, with the property checkers of
  the stagger line, store FIFO and replay log that mirror the proofs of
  section 3;
* the cycle watchdog of the testbench.

The signature monitor checks its CRC against the published check value of
CRC-64 (0x6C40DF5F0B497347 over the ASCII string "123456789" from a zero
start) before the first cycle.

2 Coverage
==========

2.1 Line and branch coverage
----------------------------

``make coverage`` builds the benches with Verilator line coverage, runs the
unit lists and every top-level list, merges the data of the passing runs and
counts the lines and branches of ``rtl/*.sv``. The bound checkers in
``rtl/chk/`` are not counted. Verilator 5.052 records every ``if``, ``else``,
``case`` item and ``?:`` arm as a branch point. The target fails below 90 %
of lines or of branches. Every excluded line is listed in
``dv/coverage_waivers.txt`` with its reason, and a waiver that no longer
matches a coverage point fails the target.

The figures of the last run are given in the following table. That run
left out the store FIFO's unit bench, whose build stopped on the new
``miss`` field of the replay response, so its figures come from the
118 passing top-level tests and the 31 unit tests of the sync controller.
The package files hold no counted line of their own.

.. table:: Line and branch coverage (make coverage)

   =============================== ============ ============ ========
   RTL file                        Lines        Branches     Waived
   =============================== ============ ============ ========
   bya_crc64.sv                    3/3          1/1          26
   bya_dcls.sv                     4/4          0/0          0
   bya_ram_sp.sv                   6/6          4/4          0
   bya_recovery_regs.sv            190/190      32/32        0
   bya_recovery_seq.sv             74/74        31/31        6
   bya_replay_log.sv               232/232      84/85        0
   bya_signature.sv                100/100      50/50        0
   bya_stagger.sv                  54/54        20/20        2
   bya_state_ckpt.sv               79/79        51/51        6
   bya_state_ckpt_restore.sv       61/65        28/31        0
   bya_store_fifo.sv               101/101      46/46        0
   bya_store_fifo_drain.sv         25/25        12/12        0
   bya_store_fifo_entries.sv       80/80        39/39        0
   bya_store_fifo_fwd.sv           17/17        6/6          0
   bya_store_fifo_read.sv          54/54        40/40        0
   bya_sync_ctrl.sv                174/174      211/211      0
   Total                           1254/1258    655/659      40
   Total, per cent                 99.7 %       99.4 %
   =============================== ============ ============ ========

The waived points are the elaboration-time functions of the CRC and the
reset image, the clamp of a D of zero, which the DELAY register refuses,
the default arm of the recovery sequencer's state case and its fault for a
restore that overruns its bound. The points left open are the restore
sequencer's wait for a merge that is still pending when a restore starts,
which no test has yet produced, and one arm in the replay log.

2.2 Cover points
----------------

The cover points of the test plan are counted by ``dv/tb/bya_cover.sv``,
which is bound into the top level. Each run prints every point with its
count, and ``make coverage`` adds them up over the passing top-level runs.
The target names every point with no hit and then fails. The points are
listed in the following table.

.. table:: Cover points

   ================================= =============================================================
   Point                             Condition
   ================================= =============================================================
   corner_mismatch_later_epoch       Mismatch fault while two or more epochs are unconfirmed
   corner_rollback_forwarded_store   A load took bytes from the store FIFO since every epoch was
                                     last confirmed, and the next flush drops stores
   corner_ecc_mid_restore            Corrected or uncorrectable image word while a restore runs
   corner_irq_in_stagger             Rollback starts after an interrupt entry of the primary that
                                     the checker has not yet committed
   corner_fifo_full_i16_d32          Store FIFO full with INTERVAL 16 and D 32 active
   close_*                           Each close trigger of table 4.1 of the specification in a
                                     cycle with a close, forced closes by their reason
   fault_*                           Each fault cause that can occur (all but REPLAY)
   reg_read_*, reg_write_*           Every readable register read and every writable register
                                     written without PSLVERR, active copies included
   cfg_dN_iM                         A confirm with D of 1, 8 or 32 and INTERVAL of 16, 256 or 65,536
   store_fifo_full                   64 entries in the store FIFO
   replay_log_full                   256 entries in the replay log
   replay_log_high_water             The log's high-water mark of 192 entries
   rollback_later_0, _1, _2          Rollback halts both cores with 0, 1 or 2 epochs behind the
                                     failed one
   read_speculative, read_checked    Device-class read issued on AR inside or outside the window
   replay_difference                 A replay ends at a difference
   ================================= =============================================================

In the last run 86 of the 99 points were hit. The points not hit fall into
two groups:

* the speculative-read window, checked reads, replay differences and their
  registers (SPEC_BASE, SPEC_MASK, their active copies and REPLAY_DIFFS),
  which this version of the design does not have yet;
* a full replay log, a store that waits for a slot while its epoch holds
  instructions, and a device read that waits for log space. The high-water
  marks of 48 store entries and 192 log entries close every epoch that
  holds an instruction, and at most three epochs may be unconfirmed, so the
  log cannot reach 256 entries and the store FIFO is only full of confirmed
  stores. The closure test ``store_wait_close`` holds the FIFO full behind
  ALU instructions and still finds the high-water close first. No stimulus
  was found that reaches these points.

3 Formal proofs
===============

3.1 Proofs in CI
----------------

``make formal`` runs the SymbiYosys tasks below, ``FORMAL_JOBS`` at a time
(2 by default). Each verdict line states whether the task is a full proof,
a bounded proof with its depth or a cover with its depth. Only a run that
ends in PASS counts. An error, a failed assertion, an unknown result and a
time-out (1,200 s a task by default) each fail the target. The results of
the last run, with two tasks at a time, are listed in the following table.
The whole run took 5 minutes 19 seconds.

.. table:: Formal tasks (make formal)

   ============== =========== ============================== ============= ==============
   Harness        Task        Property group                 Kind          Result
   ============== =========== ============================== ============= ==============
   stagger line   d1          Primary register, checker      Full proof    Proved, 1 s
                              bundle delayed by D, halt
   stagger line   d2          Same, D = 2                    Full proof    Proved, 5 s
   stagger line   d3          Same, D = 3                    Full proof    Proved, 12 s
   store FIFO     order_bmc3  Store order on AXI, only       Bounded, 20   Passed, 306 s
                              confirmed stores, drain bound
   store FIFO     fwd_bmc3    Forwarded load data            Bounded, 18   Passed, 241 s
   store FIFO     reach       Five reachability covers       Cover, 24     Reached, 18 s
   replay log     replay_bmc3 Replay once and in order       Bounded, 14   Passed, 38 s
   replay log     reach       Three reachability covers      Cover, 30     Reached, 7 s
   ============== =========== ============================== ============= ==============

The stagger line proofs are made at a line of four entries. The store FIFO
and replay log harnesses use four-entry FIFOs. An earlier run of the same
tasks one after another, on the machine loaded by other work, took 34
minutes, and the forwarding task then passed its former limit of 900 s in
step 16 of 18.

3.2 Full proofs
---------------

``make formal-full`` runs outside CI and tries the full proofs of store
ordering (which also covers that no unconfirmed store reaches AXI),
forwarding and replay once-only. Each is tried first with the engine of its
proof file (``abc pdr``) and then with k-induction (``smtbmc`` with yices,
depth ``FORMAL_KIND_DEPTH``, 24 by default). A proof that neither engine
decides within ``FORMAL_FULL_TIMEOUT`` is reported as not proved. This
round did not run ``make formal-full``, so the three full proofs stand as not
proved.

3.3 Simulation twins
--------------------

Every proven property is also written as concurrent SVA in a property
checker in ``rtl/chk/``, which is bound in the top-level bench and runs in
every test on Verilator and on the simulator. The pairs are given in the
following table.

.. table:: Proven properties and their assertions

   ============ ================================================ =================================
   Harness      Proven property                                  Assertion in rtl/chk/
   ============ ================================================ =================================
   stagger      Primary bundle zero in the first cycle           a_pri_reset_value
   stagger      Primary bundle is the registered next bundle     a_pri_register
   stagger      Checker bundle, less halt, is the primary's of   a_chk_delayed
                D cycles before
   stagger      Checker halt is the primary's of D cycles        a_chk_halt_delayed
                before, outside a forced halt
   stagger      Forced halt holds the checker                    a_chk_halt_forced
   store FIFO   AW of confirmed stores only, in commit order     a_aw_confirmed_in_order
   store FIFO   W of confirmed stores only, in order, with data  a_w_confirmed_in_order
   store FIFO   AW single beat, INCR, unprivileged               a_aw_single_beat
   store FIFO   W always last                                    a_w_last
   store FIFO   Confirmed stores drain within the bound          a_drain_progress
   store FIFO   Stores held never exceed the depth               a_store_entries_bounded
   store FIFO   No response without a request                    a_response_has_request
   store FIFO   Forwarded bytes equal in-order memory            a_forwarded_bytes
   store FIFO   AR single beat, INCR, unprivileged               none
   store FIFO   No access fault on a normal load                 none
   replay log   Log answer only to a waiting request             a_answer_has_request
   replay log   Replayed data is the data first read             a_answer_is_first_read
   replay log   No replay fault                                  none
   replay log   Replay or read answered within the bound         none
   ============ ================================================ =================================

Four proven properties have no assertion twin yet. The store FIFO twin of
the entry bound checks the held entries alone, without the stores already
answered to the core.

4 Mutants
=========

The mutant table holds 30 deliberate one-line test bugs, drawn once across
the seven units, half of them in control logic. ``make mutants`` applies
each row to a copy of the repository and runs the row's test on the
simulator, or the whole top-level or unit list for a row without one. A row
is found by its old text, so an edited file does not lose it. A text that is
gone is reported as ``line-gone`` and stays until it is removed by hand with
its reason. A kill counts only for a failed self-check, assertion or cycle
watchdog of a test that passes on the unchanged copy. A build error or a
wall-clock time-out is never a kill. A survivor is closed by a new test, by
a proof of equivalence with Yosys's equivalence passes
(``dv/mutants/equiv.sh``), or by a waiver with its reason in
``dv/mutants/waivers.txt``, at most two. The equivalence script reads the
unit twice, makes asynchronous resets synchronous and runs
``equiv_make``, ``equiv_simple`` and ``equiv_induct`` on the whole unit.
eqy was tried first on M01, and its per-bit partitions of the stagger line
had not finished after five minutes. The team's equivalence checker
compares a netlist with its RTL and was not tried on two RTL versions.

The state of the table is summarized in the following table.

.. table:: Mutant results (make mutants)

   ===================== ===== =========================================================
   Result                Rows  Rows and closure
   ===================== ===== =========================================================
   Killed in first run   18    M02 to M05, M08, M09, M12 to M17, M20, M26 to M30
   Killed by new tests   3     M07 (signature monitor), M18 (rb_ecc_then_merge_w83),
                                M21 (ckpt_upset_writeback)
   Killed, not counted   1     M24 fails rb_irq_external through the reference model,
                                but that test also fails on the unchanged copy until the
                                REPLAY_DIFFS register is in the design
   Proved equivalent     1     M01: the pointer wrap gives the same index at a line of
                                32 entries
   Waived                2     M23, M25: reset values reloaded at the first clock edge
   Survived              5     M06, M10, M11, M19, M22
   ===================== ===== =========================================================

The five survivors are not yet closed, so ``make mutants`` fails. M06, M10,
M11 and M19 depend on the behaviour of a neighbouring unit. M06 only
matters if hold-confirm rises more than one cycle after a mismatch fault,
M10 only if a checker timeout or the watchdog is not muted during a
rollback halt, M19 only if a restore start arrives during a restore, and
M11 removes the count trigger, which the age trigger replaces at the same
instruction at one commit a cycle. Their equivalence needs a proof over the
neighbouring units. M22 sits in the replay log's fault logic, which is
being replaced by replay differences.

5 Continuous integration
========================

CI runs ``make lint elab test`` and then ``make coverage formal mutants``.
The parts were timed on this machine with two jobs while other work loaded
it. The table below gives those times. The whole CI line has not been timed
in one run.

.. table:: Wall times of the CI targets

   ===================================== ===================================================
   Part                                  Wall time with two jobs
   ===================================== ===================================================
   make coverage, benches built anew     15 min build and 7 min runs, under heavy load
   make coverage, benches up to date     4 min 35 s
   make formal                           5 min 19 s
   make mutants, baseline of the bench   4 min
   make mutants, one row with its test   under 1 min
   make mutants, one row without a test  about 4 min (the whole top-level list)
   ===================================== ===================================================
